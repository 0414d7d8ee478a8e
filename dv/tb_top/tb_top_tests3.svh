// Tests of time events, resets, records and registers

// ---------------------------------------------------------------- pulse monitor
bit              pulse_check;
longint unsigned pulse_from;
longint unsigned pulse_target;
longint unsigned pulse_width;
longint unsigned pulse_period;
bit              pulse_enable;
longint unsigned pulse_last_count;
int unsigned     pulse_checked;
int unsigned     pulse_high;
int unsigned     pulse_errors;

function automatic bit pulse_expected(longint unsigned n);
  if (!pulse_enable || n < pulse_target) return 1'b0;
  if (pulse_period == 0) return n < pulse_target + pulse_width;
  return ((n - pulse_target) % pulse_period) < pulse_width;
endfunction

always @(negedge fe_clk) begin
  longint unsigned count;
  bit want;
  count = fe_samples();
  if (pulse_check && fe_rst_n && count != pulse_last_count && count > pulse_from) begin
    want = pulse_expected(count - 1);
    pulse_checked++;
    if (want) pulse_high++;
    if (pulse != want) begin
      pulse_errors++;
      if (pulse_errors <= 5)
        fail($sformatf("pulse_o %0b after sample %0d, expected %0b", pulse, count - 1, want));
    end
  end
  pulse_last_count = count;
end

task automatic program_pulse(longint unsigned target, int unsigned width, int unsigned period, bit enable);
  /*verilator no_inline_task*/
  bit [31:0] ctrl;
  int unsigned tries = 0;
  do begin
    reg_read(RegPulseCtrl, ctrl);
    tries++;
  end while (ctrl[PulseBusyBit] && tries < 1000);
  reg_write(RegPulseTargetLo, target[31:0]);
  reg_write(RegPulseTargetHi, target[63:32]);
  reg_write(RegPulseWidth, width);
  reg_write(RegPulsePeriod, period);
  pulse_check = 1'b0;
  reg_write(RegPulseCtrl, 32'(enable));
  pulse_target = target;
  pulse_width = width;
  pulse_period = period;
  pulse_enable = enable;
  // settings arrive through the crossing; checking restarts after it
  fe_cycles(64);
  pulse_from = fe_samples() + 1;
  pulse_check = 1'b1;
endtask

// ---------------------------------------------------------------- time marks
task automatic one_mark(real delay_ns, output longint unsigned low, output longint unsigned high);
  /*verilator no_inline_task*/
  longint unsigned counts[5];
  #(delay_ns);
  time_mark = 1'b1;
  for (int e = 1; e <= 4; e++) begin
    @(posedge fe_clk);
    @(negedge fe_clk);
    counts[e] = fe_samples();
  end
  low = counts[2];
  high = counts[3];
  fe_cycles(4);
  time_mark = 1'b0;
endtask

task automatic test_time_mark_pulse();
  /*verilator no_inline_task*/
  bit [31:0] lo, hi, count, count_before, overruns;
  longint unsigned low, high, captured;
  select_front_end(1'b1);
  u_fe_fast.set_gap_random(20);
  bring_up(1'b1);
  service_irq();
  irq_seen = 0;
  // time marks at random points against the clock
  for (int k = 0; k < 12; k++) begin
    reg_read(RegMarkCount, count_before);
    one_mark(37.0 + 13.37 * k, low, high);
    fe_cycles(100);
    reg_read(RegMarkCount, count);
    reg_read(RegMarkIndexLo, lo);
    reg_read(RegMarkIndexHi, hi);
    captured = {hi, lo};
    expect_true(count == count_before + 1, $sformatf("MARK_COUNT %0d after a mark, was %0d", count, count_before));
    expect_true(captured >= low && captured <= high,
                $sformatf("mark captured at index %0d, expected %0d or %0d", captured, low, high));
  end
  service_irq();
  expect_true(irq_seen[IrqTimeMark], "TIME_MARK interrupt not seen");
  // two marks in quick succession: the second one overruns or is captured
  reg_read(RegMarkCount, count_before);
  reg_read(RegMarkOverruns, overruns);
  time_mark = 1'b1;
  fe_cycles(3);
  time_mark = 1'b0;
  fe_cycles(3);
  time_mark = 1'b1;
  fe_cycles(3);
  time_mark = 1'b0;
  fe_cycles(100);
  // The overrun count crosses with the next captured mark (interface, "Time mark")
  time_mark = 1'b1;
  fe_cycles(3);
  time_mark = 1'b0;
  fe_cycles(100);
  reg_read(RegMarkCount, count);
  reg_read(RegMarkOverruns, lo);
  note($sformatf("close marks and one more: %0d captured, %0d overruns", count - count_before,
                 lo - overruns));
  expect_true(count - count_before + lo - overruns == 3,
              "close marks neither captured nor counted as overruns");

  // pulses: a single pulse, then a periodic one, with valid gaps
  program_pulse(fe_samples() + 3000, 17, 0, 1'b1);
  fe_cycles(6000);
  expect_true(pulse_high == 17, $sformatf("single pulse high for %0d samples, expected 17", pulse_high));
  program_pulse(fe_samples() + 2000, 5, 333, 1'b1);
  fe_cycles(8000);
  program_pulse(fe_samples() + 1000, 1, 2, 1'b1);
  fe_cycles(3000);
  // a target in the past gives pulses only on future periods
  program_pulse(fe_samples() - 100, 40, 256, 1'b1);
  fe_cycles(4000);
  program_pulse(0, 1, 0, 1'b0);
  fe_cycles(1000);
  note($sformatf("pulse checked on %0d samples, %0d high", pulse_checked, pulse_high));
  expect_true(pulse_checked > 15000, "too few pulse samples checked");
  // setting while BUSY
  reg_write(RegPulseCtrl, 32'h1);
  reg_read(RegPulseCtrl, lo);
  if (lo[PulseBusyBit]) reg_write(RegPulseCtrl, 32'h1, AxilSlvErr);
  else note("PULSE_CTRL BUSY already clear on the read after a write, SLVERR case not reached");
  pulse_check = 1'b0;
endtask

// ---------------------------------------------------------------- checker restart after a core reset
task automatic restart_checker();
  /*verilator no_inline_task*/
  model.reset();
  model_started = 1'b0;
  host_reqs.delete();
  lost_set.delete();
  lost_windows.delete();
  for (int r = 0; r < NumRings; r++) begin
    dut_records[r].delete();
    rings[r].enabled = 1'b0;
  end
  seen_dumps.delete();
  seen_meas.delete();
  max_block_seen.delete();
  events_epoch = 0;
  model_epoch = 0;
endtask

task automatic start_channels(int count, int periods = 1);
  /*verilator no_inline_task*/
  longint unsigned done;
  read_block_index(done);
  for (int c = 0; c < count; c++) commit_ca(c, c, 1 + 4 * c, done + 4, 0.0, 0.0, 0.0, periods);
  wait_channels_enabled(count);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 99, 1024 + 77);
endtask

// The first register access after the core reset starts at the first cycle
task automatic core_reset_and_restart(real hold_ns, int channels);
  /*verilator no_inline_task*/
  longint unsigned previous, later;
  bit [31:0] value;
  read_sample_index(previous);
  rst_n = 1'b0;
  #(hold_ns);
  @(negedge clk);
  rst_n = 1'b1;
  reg_write(RegIrqEnable, 32'h0000_0107);
  reg_read(RegIrqEnable, value);
  expect_true(value == 32'h0000_0107, "register write in the first cycle after the core reset lost");
  reg_read(RegId, value);
  expect_true(value == MgbIdValue, "ID wrong after the core reset");
  restart_checker();
  init_engine();
  set_signal(0, ca_signal());
  start_stream();
  read_sample_index(later);
  expect_true(later > previous, $sformatf("sample index %0d after the core reset, was %0d (front end keeps counting)",
                                        later, previous));
  if (channels > 0) start_channels(channels);
endtask

// ---------------------------------------------------------------- resets
task automatic test_reset_fe_alone();
  /*verilator no_inline_task*/
  longint unsigned done, lost_before;
  int unsigned from;
  bit [31:0] lo;
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  start_channels(4);
  run_blocks(70);
  // a front-end reset mid-traffic, samples offered from its first cycle
  u_fe_fast.reset_valid = 1'b1;
  allow_lost(model_epoch, last_block_done, last_block_done + 20);
  from = seen_events.size();
  read_counter(RegBlocksLost, lost_before);
  fe_reset(300.0);
  run_time(30000.0);
  check_restart_losses(from, lost_before, "front-end reset");
  expect_true(irq_seen[IrqFrontEndRestart], "FE_RESTART interrupt not seen");
  reg_read(RegChanErrorLo, lo);
  expect_true(lo[3:0] == 4'hf, $sformatf("CHAN_ERROR_LO %08h after the front-end reset", lo));
  reg_write(RegChanErrorLo, lo);
  for (int c = 0; c < 4; c++) model.clear_error(c);
  reg_read(RegChanErrorLo, lo);
  expect_true(lo == 0, "CHAN_ERROR_LO not cleared by W1C");
  u_fe_fast.reset_valid = 1'b0;
  start_channels(4);
  run_blocks(60);
  finish_stream();
  expect_true(restarts_stepped == 1, $sformatf("%0d restarts in the block stream, expected 1", restarts_stepped));
endtask

task automatic test_reset_core_alone();
  /*verilator no_inline_task*/
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  start_channels(4);
  run_blocks(40);
  core_reset_and_restart(40.0, 4);
  run_blocks(60);
  finish_stream();
endtask

// R6: front-end reset with commits, commands and the epoch schedule pending
task automatic test_fe_reset_pending();
  /*verilator no_inline_task*/
  longint unsigned done, lost_before;
  int unsigned from;
  bit [31:0] lo;
  select_front_end(1'b1);
  add_ca_sats(6);
  bring_up(1'b1);
  start_channels(4);
  run_blocks(70);
  read_block_index(done);
  // pending commits far ahead, pending commands, a running schedule, an armed capture
  commit_ca(4, 4, 17, done + 500);
  commit_ca(5, 5, 21, done + 600);
  issue_command(1, carrier_rate_of(55.0, fs_model), code_rate_of(CaChipRate, fs_model), done + 400);
  issue_command(2, carrier_rate_of(-55.0, fs_model), code_rate_of(CaChipRate, fs_model), done + 450);
  set_epochs(1'b1, 512 * (done + 300) + 5, 4096);
  run_blocks(2);
  allow_lost(model_epoch, last_block_done, last_block_done + 20);
  from = seen_events.size();
  read_counter(RegBlocksLost, lost_before);
  fe_reset(200.0);
  run_time(20000.0);
  check_restart_losses(from, lost_before, "front-end reset with requests pending");
  reg_read(RegCommitStatus, lo);
  expect_true(lo[7:0] == 0, $sformatf("%0d commit entries in use after the front-end reset", lo[7:0]));
  reg_read(RegChanErrorLo, lo);
  reg_write(RegChanErrorLo, lo);
  for (int c = 0; c < 4; c++) model.clear_error(c);
  // restart channels and measure
  start_channels(6);
  run_blocks(60);
  finish_stream();
  expect_true(restarts_stepped == 1, $sformatf("%0d restarts in the block stream, expected 1", restarts_stepped));
endtask

// R7: core reset in mid-burst and mid AXI4-Lite access
task automatic test_core_reset_traffic();
  /*verilator no_inline_task*/
  int unsigned aborted_before;
  int unsigned tries = 0;
  select_front_end(1'b1);
  add_ca_sats(6);
  bring_up(1'b1);
  start_channels(6);
  void'(mem.set_latency(200, 480));
  mem.w_ready_percent = 30;
  run_blocks(30);
  aborted_before = host.aborted;
  // wait for a burst in flight with its W beats half sent
  while (!(axi.wvalid && !axi.wlast && axi.aw_count > axi.b_count + 1) && tries < 200000) begin
    @(posedge clk);
    tries++;
  end
  expect_true(tries < 200000, "no burst in flight to reset");
  host.max_delay = 0;
  fork
    begin
      mgb_axil_resp_e resp;
      host.write({16'h0, RegPulseWidth}, 32'h1234, 4'hf, resp);
    end
    begin
      wait (axil.awvalid);
      @(posedge clk);
      rst_n = 1'b0;
    end
  join
  expect_true(mem.bursts_dropped > 0 || axi.aw_count == 0, "memory model kept no burst across the reset");
  expect_true(host.aborted == aborted_before + 1, "AXI4-Lite write in flight was not cut by the reset");
  #(30.0);
  @(negedge clk);
  rst_n = 1'b1;
  void'(mem.set_latency(1, 64));
  mem.w_ready_percent = 100;
  restart_checker();
  init_engine();
  set_signal(0, ca_signal());
  start_stream();
  start_channels(4);
  run_blocks(50);
  finish_stream();
  expect_true(mem.model_errors == 0, "memory model saw a late or stray response");
endtask

// Quiesce with STOP and IDLE, reset, resume
task automatic test_quiesce_reset();
  /*verilator no_inline_task*/
  bit [31:0] status;
  int unsigned tries = 0;
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  start_channels(4);
  run_blocks(40);
  reg_write(RegCtrl, 32'h1);
  do begin
    core_cycles(100);
    reg_read(RegStatus, status);
    tries++;
  end while (!status[StatusIdleBit] && tries < 1000);
  expect_true(status[StatusIdleBit], "STATUS.IDLE never set under STOP");
  expect_true(status[StatusStoppedBit], "STATUS.STOPPED low under STOP");
  // everything up to the last visited block is in memory and matches
  final_sync(0);
  report_leftovers();
  core_reset_and_restart(50.0, 4);
  run_blocks(50);
  finish_stream();
endtask

// Pulse settings survive a core reset
task automatic test_core_reset_pulse();
  /*verilator no_inline_task*/
  select_front_end(1'b1);
  bring_up(1'b1);
  program_pulse(fe_samples() + 1500, 9, 700, 1'b1);
  fe_cycles(5000);
  rst_n = 1'b0;
  fe_cycles(50);
  rst_n = 1'b1;
  fe_cycles(8000);
  note($sformatf("pulse checked on %0d samples across the core reset, %0d high", pulse_checked, pulse_high));
  expect_true(pulse_high > 100, "pulse stopped after the core reset");
  pulse_check = 1'b0;
endtask

// ---------------------------------------------------------------- records
bit hold_ring[NumRings];

task automatic test_ring_full();
  /*verilator no_inline_task*/
  bit [31:0] drops;
  select_front_end(1'b1);
  add_ca_sats(6);
  ring_size_of[0] = 8;
  bring_up(1'b1);
  allow_sequence_gaps = 1'b1;
  start_channels(6);
  // the host stops reading dumps for a while
  rings[0].enabled = 1'b0;
  run_blocks(40);
  rings[0].enabled = 1'b1;
  run_blocks(40);
  finish_stream();
  reg_read(ring_reg(0, RingDrops), drops);
  note($sformatf("dump ring: %0d drops counted, %0d sequence gaps, %0d model records unmatched", drops,
                 rings[0].gaps, model_dropped[0] + model.pending(RingDump)));
  expect_true(drops > 0, "full dump ring dropped nothing");
  expect_true(drops == rings[0].gaps, "DROPS differs from the sequence gaps");
  expect_true(model_dropped[0] + model.pending(RingDump) == rings[0].gaps,
              "dropped records differ from the model's unmatched records");
  expect_true(irq_seen[IrqRecordDrop], "RECORD_DROP interrupt not seen");
endtask

task automatic test_queue_full();
  /*verilator no_inline_task*/
  bit [31:0] drops;
  longint unsigned done;
  select_front_end(1'b0);
  add_ca_sats(8);
  bring_up(1'b0);
  allow_sequence_gaps = 1'b1;
  read_block_index(done);
  commit_all_one_block(64, done + 40, 10);
  wait_channels_enabled(64);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 3) + 50, 512);
  run_blocks(4);
  mem.aw_ready_percent = 0;
  run_blocks(5);
  mem.aw_ready_percent = 100;
  run_blocks(10);
  finish_stream();
  reg_read(RegQueueDrops, drops);
  note($sformatf("queue drops %0d, gaps dump %0d meas %0d event %0d", drops, rings[0].gaps, rings[1].gaps,
                 rings[2].gaps));
  expect_true(drops > 0, "record queue never overflowed");
  expect_true(drops == rings[0].gaps + rings[1].gaps + rings[2].gaps, "QUEUE_DROPS differs from the sequence gaps");
  expect_true(irq_seen[IrqRecordDrop], "RECORD_DROP interrupt not seen");
endtask

task automatic test_error_response();
  /*verilator no_inline_task*/
  bit [31:0] ctrl;
  mgb_axil_resp_e resp;
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  allow_sequence_gaps = 1'b1;
  start_channels(4);
  run_blocks(20);
  mem.error_on_range(rings[1].base, rings[1].base + 40'(64 * rings[1].size - 1), AxiSlvErr);
  run_blocks(20);
  reg_read(ring_reg(1, RingCtrl), ctrl);
  expect_true(ctrl[RingHaltedBit], "measurement ring not halted by an error response");
  expect_true(irq_seen[IrqRingHalted], "RING_HALTED interrupt not seen");
  mem.clear_errors();
  host.write({16'h0, ring_reg(1, RingCtrl)}, 32'h1, 4'hf, resp);
  if (resp != AxilOkay) begin
    reg_write(ring_reg(1, RingCtrl), 32'h0);
    reg_write(ring_reg(1, RingCtrl), 32'h1);
  end
  reg_read(ring_reg(1, RingCtrl), ctrl);
  expect_true(ctrl[0] && !ctrl[RingHaltedBit], $sformatf("ring CTRL %0h after the restart", ctrl));
  // A ring's sequence counter restarts at 0 when it is enabled (interface, "Rings")
  rings[1].next_sequence = 0;
  begin
    bit [31:0] w;
    reg_read(ring_reg(1, RingWriteIndex), w);
    rings[1].read_index = w[15:0];
    reg_write(ring_reg(1, RingReadIndex), w);
  end
  run_blocks(40);
  finish_stream();
  expect_true(matched[1] > 10, "no measurement records after the ring restart");
endtask

task automatic test_backpressure();
  /*verilator no_inline_task*/
  select_front_end(1'b1);
  add_ca_sats(6);
  void'(mem.set_latency(1, 480));
  mem.aw_ready_percent = 40;
  mem.w_ready_percent = 40;
  host.ready_percent = 50;
  host.max_delay = 3;
  host.order = AxilRandomOrder;
  bring_up(1'b1);
  start_channels(6);
  run_blocks(test_blocks(150));
  finish_stream();
  expect_true(matched[0] > 100, "too few dumps under backpressure");
endtask

// ---------------------------------------------------------------- registers
typedef struct {
  bit [15:0] addr;
  bit [31:0] mask;
} rw_reg_t;

task automatic check_rw(bit [15:0] addr, bit [31:0] mask, bit [31:0] value);
  /*verilator no_inline_task*/
  bit [31:0] got;
  reg_write(addr, value);
  reg_read(addr, got);
  if ((got & mask) != (value & mask))
    fail($sformatf("register 0x%04h reads %08h after writing %08h (mask %08h)", addr, got, value, mask));
endtask

task automatic test_registers();
  /*verilator no_inline_task*/
  rw_reg_t rw[$];
  bit [15:0] ro[$];
  bit [15:0] unmapped[$];
  bit [31:0] value, previous, later;
  mgb_axil_resp_e resp;
  select_front_end(1'b1);
  ring_size_of[0] = 0;
  bring_up(1'b1);
  reg_read(RegId, value);
  expect_true(value == MgbIdValue, $sformatf("ID %08h", value));

  // read-write fields
  rw.push_back('{RegIrqEnable, 32'h7f01_0107});
  rw.push_back('{RegPulseTargetLo, '1});
  rw.push_back('{RegPulseTargetHi, '1});
  rw.push_back('{RegPulseWidth, '1});
  rw.push_back('{RegPulsePeriod, '1});
  rw.push_back('{RegEpochStartLo, '1});
  rw.push_back('{RegEpochStartHi, '1});
  rw.push_back('{RegEpochPeriod, '1});
  for (int k = 0; k < 4; k++) rw.push_back('{RegStageCfg + 16'(4 * k), '1});
  rw.push_back('{RegStageCfg + 16'd16, 32'h3ff});
  rw.push_back('{RegStageCodeIndex, 32'h00ff_ffff});
  rw.push_back('{RegStageCodeFrac, '1});
  rw.push_back('{RegStageCodeRate, '1});
  rw.push_back('{RegStageCarrierRate, '1});
  rw.push_back('{RegStageCarrierPhaseLo, '1});
  rw.push_back('{RegStageCarrierPhaseHi, '1});
  rw.push_back('{RegStageLfsr1State, '1});
  rw.push_back('{RegStageLfsr2State, '1});
  rw.push_back('{RegStageLfsr1Count, 32'h00ff_ffff});
  rw.push_back('{RegStageLfsr2Count, 32'h00ff_ffff});
  rw.push_back('{RegStageIntCount, 32'hff});
  rw.push_back('{RegStagePeriodIndex, 32'hffff});
  rw.push_back('{RegCommitBlockLo, '1});
  rw.push_back('{RegCommitBlockHi, 32'h007f_ffff});
  rw.push_back('{RegCmdCarrierRate, '1});
  rw.push_back('{RegCmdCodeRate, '1});
  rw.push_back('{RegCmdBlockLo, '1});
  rw.push_back('{RegCmdBlockHi, 32'h007f_ffff});
  for (int e = 0; e < 8; e++) begin
    rw.push_back('{signal_reg(e, SigCtrl), 32'h1f1});
    rw.push_back('{signal_reg(e, SigLength), 32'h00ff_ffff});
    rw.push_back('{signal_reg(e, SigLfsr1Length), 32'h3f});
    rw.push_back('{signal_reg(e, SigLfsr1Taps), '1});
    rw.push_back('{signal_reg(e, SigLfsr1Reload), 32'h00ff_ffff});
    rw.push_back('{signal_reg(e, SigLfsr2Length), 32'h3f});
    rw.push_back('{signal_reg(e, SigLfsr2Taps), '1});
    rw.push_back('{signal_reg(e, SigLfsr2Reload), 32'h00ff_ffff});
  end
  foreach (rw[k]) begin
    check_rw(rw[k].addr, rw[k].mask, 32'ha5c3_5a3c ^ (32'h0101_0101 * k));
    check_rw(rw[k].addr, rw[k].mask, ~(32'ha5c3_5a3c ^ (32'h0101_0101 * k)));
  end

  // ring registers while disabled; bits 5..0 of BASE_LO read as zero
  reg_write(ring_reg(0, RingBaseLo), 32'hffff_ffff);
  reg_read(ring_reg(0, RingBaseLo), value);
  expect_true(value == 32'hffff_ffc0, $sformatf("ring BASE_LO reads %08h", value));
  check_rw(ring_reg(0, RingBaseHi), 32'hff, 32'h5a);
  check_rw(ring_reg(0, RingSize), 32'h1_ffff, 32'h1_0000);
  check_rw(ring_reg(0, RingReadIndex), 32'hffff, 32'h1234);
  setup_ring(0, 64);
  // BASE and SIZE while enabled get SLVERR and keep their value
  reg_read(ring_reg(0, RingSize), previous);
  reg_write(ring_reg(0, RingSize), 32'd100, AxilSlvErr);
  reg_read(ring_reg(0, RingSize), later);
  expect_true(previous == later, "ring SIZE changed by a refused write");
  reg_write(ring_reg(0, RingBaseLo), 32'h4000, AxilSlvErr);

  // strobes: a register write with a strobe clear changes nothing
  reg_write(RegPulseWidth, 32'h1111_1111);
  reg_write(RegPulseWidth, 32'h2222_2222, AxilSlvErr, 4'b0111);
  reg_write(RegPulseWidth, 32'h2222_2222, AxilSlvErr, 4'b1000);
  reg_read(RegPulseWidth, value);
  expect_true(value == 32'h1111_1111, "a write with strobes clear changed a register");
  // code memory honours byte strobes
  code_mem_write(77, 32'h1122_3344);
  code_mem_write(77, 32'haabb_ccdd, 4'b0101);
  reg_read(RegCodeMemBase + 16'(4 * 77), value);
  expect_true(value == 32'h11bb_33dd, $sformatf("code memory byte strobes give %08h", value));
  reg_read(RegCodeMemLast - 16'd3, value);

  // read-only registers refuse writes and keep their value
  ro = '{RegId, RegChanEnableLo, RegChanEnableHi, RegMarkIndexLo, RegMarkIndexHi, RegMarkCount,
         RegCommitStatus, RegChanStatusBase, RegChanStatusBase + 16'd252, ring_reg(1, RingWriteIndex),
         ring_reg(2, RingSequence)};
  foreach (ro[k]) begin
    reg_read(ro[k], previous);
    reg_write(ro[k], ~previous, AxilSlvErr);
    reg_read(ro[k], later);
    expect_true(previous == later, $sformatf("read-only 0x%04h changed by a write", ro[k]));
  end
  reg_write(RegStatus, 32'hffff_ffff, AxilSlvErr);
  reg_write(RegSampleIndexLo, 32'h0, AxilSlvErr);
  reg_write(RegBlockIndexHi, 32'h0, AxilSlvErr);
  // write-only registers read as zero
  for (int k = 0; k < 3; k++) begin
    bit [15:0] wo[3] = '{RegCommit, RegCommitCancel, RegCmdIssue};
    reg_read(wo[k], value);
    expect_true(value == 0, $sformatf("write-only 0x%04h reads %08h", wo[k], value));
  end

  // unmapped addresses get DECERR for reads and writes
  unmapped = '{16'h001C, 16'h0028, 16'h002C, 16'h0054, 16'h00FC, 16'h010C, 16'h0124, 16'h0140, 16'h0264,
               16'h0298, 16'h0380, 16'h0500, 16'h0900, 16'h1000, 16'h3FFC, 16'h8000, 16'hFFFC};
  foreach (unmapped[k]) begin
    reg_read(unmapped[k], value, AxilDecErr);
    reg_write(unmapped[k], 32'h0, AxilDecErr);
  end

  // SLVERR cases of COMMIT, CMD_ISSUE and EPOCH_CTRL
  begin
    mgb_commit_req_t req;
    longint unsigned done;
    req = '0;
    req.channel = 6'd3;
    req.start = 1'b1;
    read_block_index(done);
    req.target = 55'(done + 1000);
    req.cfg = make_cfg(0, 4, 32'h3ff, 32'h1);
    req.track.code_rate = 32'h8000_0000;
    req.track.int_count = 8'd0;
    stage_commit(req);
    reg_write(RegCommit, 32'h103, AxilSlvErr);
    req.track.int_count = 8'd5;
    stage_commit(req);
    reg_write(RegCommit, 32'h103, AxilSlvErr);
    req.cfg.int_periods = 8'd0;
    req.track.int_count = 8'd1;
    stage_commit(req);
    reg_write(RegCommit, 32'h103, AxilSlvErr);
    req.cfg = make_cfg(0, 4, 32'h3ff, 32'h1);
    req.cfg.tap_offset[4] = 10'sd257;
    stage_commit(req);
    reg_write(RegCommit, 32'h103, AxilSlvErr);
    // eight entries fill, the ninth and a second one for a channel are refused
    req.cfg = make_cfg(0, 4, 32'h3ff, 32'h1);
    stage_commit(req);
    for (int c = 0; c < 8; c++) reg_write(RegCommit, 32'h100 | c);
    reg_write(RegCommit, 32'h100 | 8, AxilSlvErr);
    reg_write(RegCommit, 32'h100 | 2, AxilSlvErr);
    reg_read(RegCommitStatus, value);
    expect_true(value[7:0] == 8, $sformatf("COMMIT_STATUS %0d with eight pending", value[7:0]));
    reg_read(RegChanStatusBase + 16'd8, value);
    expect_true(value[ChanStatusCommitBit], "CHAN_STATUS_2 shows no pending commit");
    for (int c = 0; c < 8; c++) reg_write(RegCommitCancel, 32'(c));
    reg_write(RegCommitCancel, 32'd40);
    reg_read(RegCommitStatus, value);
    expect_true(value[7:0] == 0, "COMMIT_CANCEL left entries in use");
  end
  reg_write(RegCmdIssue, 32'd9, AxilSlvErr);
  reg_write(RegEpochPeriod, 32'd511);
  reg_write(RegEpochCtrl, 32'h1, AxilSlvErr);
  reg_write(RegEpochCtrl, 32'h0);

  // W1C and counters
  core_gate = 1'b1;
  fe_cycles(400);
  core_gate = 1'b0;
  core_cycles(200);
  reg_read(RegIrqStatus, value);
  expect_true(value[IrqFifoDrop], "FIFO_DROP status not set by an overflow");
  reg_write(RegIrqStatus, 32'(1) << IrqFifoDrop);
  reg_read(RegIrqStatus, later);
  expect_true(!later[IrqFifoDrop], "IRQ_STATUS bit not cleared by writing 1");
  reg_read(RegFifoDrops, value);
  expect_true(value > 0, "FIFO_DROPS zero after an overflow");
  reg_read(RegBlocksLost, value);
  expect_true(value > 0, "BLOCKS_LOST zero after an overflow");
  reg_write(RegFifoDrops, 32'h1234_5678);
  reg_read(RegFifoDrops, value);
  expect_true(value == 0, "FIFO_DROPS not cleared by a write");
  reg_write(RegBlocksLost, 32'h0);
  reg_read(RegBlocksLost, value);
  expect_true(value == 0, "BLOCKS_LOST not cleared by a write");
  reg_write(RegIrqEnable, 32'(1) << IrqFifoDrop);
  reg_write(RegIrqStatus, '1);
  core_gate = 1'b1;
  fe_cycles(400);
  core_gate = 1'b0;
  core_cycles(200);
  expect_true(irq[3], "irq_o[3] low with FIFO_DROP enabled and set");
  reg_write(RegIrqEnable, 32'h0);
  core_cycles(5);
  expect_true(irq == 0, "irq_o high with every enable clear");

  // LO/HI latching of the 64-bit indices
  begin
    longint unsigned index;
    read_sample_index(index);
    expect_true(index <= fe_samples() && index + 200 >= fe_samples(),
                $sformatf("SAMPLE_INDEX %0d against %0d accepted samples", index, fe_samples()));
  end

  // AW and W in either order and with delays
  for (int k = 0; k < 4; k++) begin
    mgb_axil_order_e orders[4] = '{AxilAwFirst, AxilWFirst, AxilRandomOrder, AxilTogether};
    host.order = orders[k];
    host.max_delay = 4;
    host.ready_percent = 60;
    for (int n = 0; n < 8; n++) check_rw(RegEpochStartLo, '1, $urandom());
  end
  host.order = AxilTogether;
  host.max_delay = 0;
  host.ready_percent = 100;

  // a read and a write of one register together: the read sees the old
  // value when both are accepted in one cycle, else the order of acceptance
  for (int n = 0; n < 8; n++) begin
    bit [31:0] old_value = 32'h1000 + n;
    bit [31:0] new_value = 32'h9000 + n;
    bit [31:0] seen;
    longint unsigned ar_at, w_at;
    reg_write(RegPulsePeriod, old_value);
    fork
      begin
        mgb_axil_resp_e r;
        host.write({16'h0, RegPulsePeriod}, new_value, 4'hf, r);
      end
      begin
        mgb_axil_resp_e r;
        host.read({16'h0, RegPulsePeriod}, seen, r);
      end
      begin
        bit aw_done = 0, w_done = 0, ar_done = 0;
        ar_at = 0;
        w_at = 0;
        while (!(ar_done && aw_done && w_done)) begin
          @(posedge clk);
          if (axil.arvalid && axil.arready && !ar_done) begin ar_done = 1; ar_at = core_cycle; end
          if (axil.awvalid && axil.awready) aw_done = 1;
          if (axil.wvalid && axil.wready) w_done = 1;
          if (aw_done && w_done && w_at == 0) w_at = core_cycle;
        end
      end
    join
    if (ar_at <= w_at) expect_true(seen == old_value, $sformatf("read accepted with the write returned %08h", seen));
    else expect_true(seen == new_value, "read accepted after the write returned the old value");
  end
endtask
