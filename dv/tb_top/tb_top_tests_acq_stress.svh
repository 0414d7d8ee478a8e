// Acquisition tests of faults, races and load

// ---------------------------------------------------------------- two writes back to back
// Drives the AXI4-Lite pins without the BFM. The second write is offered
// gap cycles after both halves of the first were taken, and the slave
// takes it once the first has its response. Responses come back in order.
task automatic stress_two_writes(bit [15:0] first_addr, bit [31:0] first_data, bit [15:0] second_addr,
                                 bit [31:0] second_data, int unsigned gap, output bit [1:0] first_resp,
                                 output bit [1:0] second_resp, output int unsigned second_taken);
  /*verilator no_inline_task*/
  bit aw_fire, w_fire, b_fire, second_on;
  int unsigned aw_count, w_count, b_count, cycle, countdown;
  bit countdown_on;
  aw_count = 0;
  w_count = 0;
  b_count = 0;
  cycle = 0;
  second_on = 1'b0;
  countdown_on = 1'b0;
  countdown = 0;
  second_taken = 0;
  first_resp = 2'b11;
  second_resp = 2'b11;
  @(negedge clk);
  axil.awaddr = first_addr;
  axil.awprot = '0;
  axil.awvalid = 1'b1;
  axil.wdata = first_data;
  axil.wstrb = 4'hf;
  axil.wvalid = 1'b1;
  axil.bready = 1'b1;
  while (b_count < 2 && cycle < gap + 2000) begin
    // values held from the last rising edge, sampled at the next one
    aw_fire = axil.awvalid && axil.awready;
    w_fire = axil.wvalid && axil.wready;
    b_fire = axil.bvalid && axil.bready;
    if (b_fire) begin
      if (b_count == 0) first_resp = axil.bresp;
      else second_resp = axil.bresp;
      b_count++;
    end
    @(negedge clk);
    cycle++;
    if (aw_fire) begin
      axil.awvalid = 1'b0;
      aw_count++;
    end
    if (w_fire) begin
      axil.wvalid = 1'b0;
      w_count++;
    end
    if (second_on && aw_count == 2 && w_count == 2 && second_taken == 0) second_taken = cycle;
    if (!second_on && aw_count == 1 && w_count == 1 && !countdown_on) begin
      countdown_on = 1'b1;
      countdown = gap;
    end
    if (countdown_on && !second_on) begin
      if (countdown == 0) begin
        axil.awaddr = second_addr;
        axil.awvalid = 1'b1;
        axil.wdata = second_data;
        axil.wstrb = 4'hf;
        axil.wvalid = 1'b1;
        second_on = 1'b1;
      end else countdown--;
    end
  end
  axil.awvalid = 1'b0;
  axil.wvalid = 1'b0;
  axil.bready = 1'b0;
  if (b_count < 2) fail($sformatf("two writes to 0x%04h and 0x%04h not answered", first_addr, second_addr));
endtask

// ---------------------------------------------------------------- capture FIFO
// The acquisition document's rule: a word that reaches the engine in cycle
// c enters the two-word FIFO in cycle c + 2, the boxcar takes the head word
// when it is empty or on lane 7, never before the cycle after the word
// entered, and spends eight cycles on it, and a word that enters while the
// FIFO holds two words (counted before a take in that cycle) aborts the
// capture as too fast. Only differences of cycles matter, so the cycle in
// which a word left the ingest unit stands for c.
localparam int StressWordCycles = 8;

typedef struct {
  int              outcome;
  longint unsigned word;
  longint unsigned run_end;
  string           text;
} stress_prediction_t;

// Words first, first + 1, ... in the order they left the ingest unit, up to
// the first word that does not follow its predecessor
function automatic void stress_run_of(longint unsigned first, output longint unsigned words[$],
                                      output longint unsigned cycles[$], output longint unsigned after);
  int start = -1;
  words.delete();
  cycles.delete();
  after = 0;
  foreach (tb_top_probe_pkg::word_index[k])
    if (tb_top_probe_pkg::word_index[k] == first) begin
      start = k;
      break;
    end
  if (start < 0) return;
  for (int k = start; k < tb_top_probe_pkg::word_index.size(); k++) begin
    if (words.size() > 0 && tb_top_probe_pkg::word_index[k] != words[$] + 1) begin
      after = tb_top_probe_pkg::word_index[k];
      break;
    end
    words.push_back(tb_top_probe_pkg::word_index[k]);
    cycles.push_back(tb_top_probe_pkg::word_cycle[k]);
  end
endfunction

// First word that enters a full FIFO, or 0
function automatic longint unsigned stress_overflow(longint unsigned words[$], longint unsigned cycles[$]);
  longint unsigned take[$];
  foreach (words[k]) begin
    longint unsigned enter = cycles[k] + 2;
    longint unsigned at = enter + 1;
    int held = 0;
    for (int j = k > 4 ? k - 4 : 0; j < k; j++) if (take[j] >= enter) held++;
    if (held >= 2) return words[k];
    if (k > 0 && take[k-1] + StressWordCycles > at) at = take[k-1] + StressWordCycles;
    take.push_back(at);
  end
  return 0;
endfunction

// Outcome of a capture from word first (64 B) on, with last the snapshot's
// last word: complete, a gap or too fast, with the word that ends it
function automatic stress_prediction_t stress_predict(longint unsigned first, longint unsigned last);
  stress_prediction_t p;
  longint unsigned words[$];
  longint unsigned cycles[$];
  longint unsigned after, overflow;
  p.outcome = -1;
  p.word = 0;
  stress_run_of(first, words, cycles, after);
  p.run_end = words.size() > 0 ? words[$] : 0;

  // word 64 B lost: the first word past it cannot follow its predecessor
  if (words.size() == 0) begin
    foreach (tb_top_probe_pkg::word_index[k])
      if (tb_top_probe_pkg::word_index[k] > first) begin
        p.outcome = AcqOutcomeGap;
        p.word = tb_top_probe_pkg::word_index[k];
        break;
      end
    p.text = $sformatf("word %0d never left the ingest unit, next word %0d", first, p.word);
    return p;
  end

  overflow = stress_overflow(words, cycles);
  if (overflow != 0) begin
    p.outcome = AcqOutcomeTooFast;
    p.word = overflow;
  end else if (p.run_end >= last) p.outcome = AcqOutcomeComplete;
  else if (after != 0) begin
    p.outcome = AcqOutcomeGap;
    p.word = after;
  end
  p.text = $sformatf("words %0d to %0d in a run, next word %0d, FIFO full at word %0d", first, p.run_end, after,
                     overflow);
  return p;
endfunction

// The aborted capture's status, refused START and event against a prediction
task automatic stress_check_abort(stress_prediction_t p, int outcome, string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  mgb_record_t rec;
  longint unsigned word;
  note($sformatf("%s: outcome %0d; %s", what, outcome, p.text));
  if (p.outcome < 0) fail($sformatf("%s: the stimulus did not decide the outcome (%s)", what, p.text));
  else expect_true(outcome == p.outcome, $sformatf("%s: capture outcome %0d, the word stream gives %0d", what, outcome,
                                                   p.outcome));
  acq_read_status(status);
  expect_true(!status[AcqSnapshotValidBit], $sformatf("%s: SNAPSHOT_VALID set after an abort", what));
  acq_start(AxilSlvErr);
  core_cycles(2000);
  acq_drain_events();
  if (acq_events.size() == 0) begin
    fail($sformatf("%s: no capture-aborted event", what));
    return;
  end
  rec = strip(acq_events.pop_front());
  word = rec.beat3;
  expect_true(rec == acq_event(AcqEvCaptureAborted, word / 64, word),
              $sformatf("%s: capture-aborted event %s", what, show(rec)));
  if (p.outcome >= 0)
    expect_true(word == p.word, $sformatf("%s: event names word %0d, the word stream gives %0d", what, word, p.word));
  note($sformatf("%s: event names word %0d", what, word));
  acq_expect_no_event(what);
endtask

// A capture that the word stream ends on a gap
task automatic stress_expect_gap(longint unsigned block, int outcome, string what);
  /*verilator no_inline_task*/
  stress_prediction_t p = stress_predict(64 * block, 64 * block + 1024 * acq_decimation - 1);
  expect_true(p.outcome == AcqOutcomeGap, $sformatf("%s: the stall gave no gap that the capture FIFO takes (%s)", what,
                                                    p.text));
  stress_check_abort(p, outcome, what);
endtask

// ---------------------------------------------------------------- acq_capture_too_fast
// Words that come faster than the boxcar takes them: first a front end at
// four core cycles a word, with no word lost, then the burst in which the
// crossing releases its FIFO after a core-clock stall inside the snapshot.
// The first case runs fe_clk_i at twice clk_i, outside the interface's
// clock range, because inside it words come at least eight core cycles
// apart and no steady stream can outrun the boxcar.
task automatic test_acq_capture_too_fast();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block;
  stress_prediction_t p;
  int outcome;
  acq_bring_up(1'b1);
  acq_find_script();
  acq_place_sat(0, 7, 1500.0, 46.0, acq_next_block(0), 400.0);
  acq_bins = 3;
  acq_first_bin = 0;
  acq_program('{7});

  // fast words
  fe_half = AcqFastFeHalfNs / 4.0;
  block = acq_next_block(20);
  acq_arm(block);
  acq_collect = 1'b0;
  tb_top_probe_pkg::watch_words(64 * block - 8, 64 * block + 256);
  while (fe_samples() < 512 * (block + 6)) fe_cycles(256);
  fe_half = AcqFastFeHalfNs;
  acq_wait_capture(outcome);
  p = stress_predict(64 * block, 64 * block + 1024 * acq_decimation - 1);
  stress_check_abort(p, outcome, "words four cycles apart");

  // burst after a stall inside the snapshot
  block = acq_next_block(8);
  acq_arm(block);
  acq_collect = 1'b0;
  tb_top_probe_pkg::watch_words(64 * block - 8, 64 * block + 6500);
  seg_stall(8 * (64 * (block + 100) + 10) + 4, 8 * (64 * (block + 100) + 60) + 4);
  acq_wait_capture(outcome);
  p = stress_predict(64 * block, 64 * block + 1024 * acq_decimation - 1);
  stress_check_abort(p, outcome, "burst after a stall inside the snapshot");

  // the engine still captures and searches
  acq_run_search(acq_next_block(8), '{7}, want, "search after the too-fast captures");
  expect_true(acq_codes_matched == 1, "search after the too-fast captures did not match the model");
endtask

// ---------------------------------------------------------------- snapshot ring under faults
// Collects the snapshot with the tracking service running
task automatic stress_capture_under_load(output longint unsigned block);
  /*verilator no_inline_task*/
  bit [31:0] status;
  int unsigned rounds = 0;
  block = acq_next_block(6);
  acq_arm(block);
  do begin
    run_blocks(4);
    acq_pull_events();
    dump_pull_events();
    acq_read_status(status);
    rounds++;
  end while ((status[AcqArmedBit] || status[AcqCapturingBit]) && rounds < 400);
  expect_true(int'(status[10:8]) == AcqOutcomeComplete, $sformatf("capture under load ended with outcome %0d",
                                                                   status[10:8]));
  acq_wait_collect();
endtask

// D = 1 at the fast front end's 2.048 Msps, so a capture takes 16 blocks
task automatic stress_tracking_bring_up(int channels);
  /*verilator no_inline_task*/
  select_front_end(1'b1);
  add_ca_sats(channels);
  bring_up(1'b1);
  acq_find_script();
  acq_events.delete();
  acq_decimation = 1;
  acq_shift = 0;
  acq_rate = code_rate_of(CaChipRate, fs_model);
  start_channels(channels);
  run_blocks(6);
endtask

task automatic stress_ring3(bit [15:0] offset, output bit [31:0] value);
  /*verilator no_inline_task*/
  reg_read(ring_reg(DumpRing, offset), value);
endtask

// Tracking records after the service stopped, all matched and none dropped
task automatic stress_tracking_clean(string what);
  /*verilator no_inline_task*/
  bit [31:0] value;
  for (int r = 0; r < 3; r++) begin
    reg_read(ring_reg(r, RingDrops), value);
    expect_true(value == 0, $sformatf("%s: ring %0d DROPS %0d", what, r, value));
  end
  expect_counter(RegQueueDrops, "QUEUE_DROPS", 1'b0);
  note($sformatf("%s: tracking records matched dump %0d meas %0d event %0d", what, matched[0], matched[1],
                 matched[2]));
  expect_true(matched[0] > 0 && matched[1] > 0, $sformatf("%s: no tracking records matched", what));
endtask

localparam int StressWritten = 40;

// An error response on record 40 of a dump, with four channels tracking.
// Records already issued behind it are answered OKAY but count as not
// written. Then DUMP and START in back-to-back writes in both orders.
task automatic test_acq_dump_error();
  /*verilator no_inline_task*/
  longint unsigned block;
  byte unsigned formula[];
  byte unsigned image[];
  acq_result_t want[$];
  bit [31:0] first, sequence_before, drops_before, queue_before, value, status, irq_status;
  bit [1:0] first_resp, second_resp;
  int unsigned taken, bus_events_before;
  int events_before, missing;

  stress_tracking_bring_up(4);
  acq_watchdog(64'd8_000_000);
  stress_capture_under_load(block);
  dump_formula(formula);
  dump_ring_setup(200);

  // The service process reads and clears IRQ_STATUS and shares the host
  // pins, so it rests while the dump checks and the raw writes run.
  final_sync(sync_lag);

  // error response on the slot of record 40
  stress_ring3(RingWriteIndex, first);
  stress_ring3(RingSequence, sequence_before);
  stress_ring3(RingDrops, drops_before);
  reg_read(RegQueueDrops, queue_before);
  mem.error_on_range(dump_slot_addr((first + StressWritten) % dump_ring_size),
                     dump_slot_addr((first + StressWritten) % dump_ring_size) + 40'd63, AxiSlvErr);
  dump_poison_ring();
  reg_write(RegIrqStatus, 32'h1 << IrqRingHalted);
  events_before = dump_events.size();
  bus_events_before = dump_mon_events.size();
  reg_write(AcqCaptureCtrl, AcqCaptureDump);
  dump_wait_end(events_before, "dump with an error response", status);
  dump_check_event(block, StressWritten, DumpRecords - StressWritten, "dump with an error response");
  expect_true(dump_mon_events.size() == bus_events_before + 1, "dump with an error response: no event burst");
  expect_true(dump_mon_owed_max <= DumpCredit, $sformatf("%0d ring-3 bursts outstanding", dump_mon_owed_max));
  stress_ring3(RingCtrl, value);
  expect_true(!value[RingEnableBit] && value[RingHaltedBit], $sformatf("ring 3 CTRL %0h after the error", value));
  stress_ring3(RingWriteIndex, value);
  expect_true(value == (first + StressWritten) % dump_ring_size, $sformatf("ring 3 WRITE_INDEX %0d, expected %0d", value,
                                                                     (first + StressWritten) % dump_ring_size));
  stress_ring3(RingSequence, value);
  expect_true(value == sequence_before + DumpRecords, $sformatf("ring 3 SEQUENCE %0d, expected %0d", value,
                                                                sequence_before + DumpRecords));
  // one failed record, the rest dropped, issued or not
  stress_ring3(RingDrops, value);
  expect_true(value == drops_before + DumpRecords - StressWritten - 1,
              $sformatf("ring 3 DROPS %0d, expected %0d", value, drops_before + DumpRecords - StressWritten - 1));
  reg_read(RegQueueDrops, value);
  expect_true(value == queue_before, $sformatf("QUEUE_DROPS went from %0d to %0d", queue_before, value));
  reg_read(RegIrqStatus, irq_status);
  expect_true(irq_status[IrqRingHalted] && irq_status[IrqRecordDropBit],
              $sformatf("IRQ_STATUS %08h, RING_HALTED and RECORD_DROP expected", irq_status));
  dump_read_image(first, StressWritten, image, missing);
  expect_true(missing == 0, $sformatf("%0d beats of written records missing", missing));
  void'(dump_compare(image, formula, 64 * StressWritten, "records before the error"));
  dump_write_total = dump_mon_b;

  // restart the ring, which begins again at WRITE_INDEX with sequence 0
  mem.clear_errors();
  stress_ring3(RingWriteIndex, value);
  reg_write(ring_reg(DumpRing, RingReadIndex), value);
  reg_write(ring_reg(DumpRing, RingCtrl), 32'h1);
  stress_ring3(RingCtrl, value);
  expect_true(value[RingEnableBit] && !value[RingHaltedBit], $sformatf("ring 3 CTRL %0h after the restart", value));
  stress_ring3(RingSequence, value);
  expect_true(value == 0, $sformatf("ring 3 SEQUENCE %0d after the restart", value));
  dump_run(block, formula, DumpRecords, "dump after the ring restart", image);

  // DUMP, then START offered in the next cycle
  acq_first_bin = -4096;
  acq_bins = 3;
  acq_program('{1});
  stress_ring3(RingWriteIndex, first);
  events_before = dump_events.size();
  stress_two_writes(AcqCaptureCtrl, AcqCaptureDump, AcqSearchCtrl, 32'h1, 0, first_resp, second_resp, taken);
  expect_true(first_resp == 2'b00 && second_resp == 2'b10,
              $sformatf("DUMP then START: responses %0d and %0d, expected OKAY and SLVERR", first_resp, second_resp));
  acq_read_status(status);
  expect_true(status[AcqDumpingBit] && !status[AcqBusyBit], $sformatf("status %08h after DUMP then START", status));
  dump_wait_end(events_before, "DUMP then START", status);
  expect_true(!status[AcqBusyBit], $sformatf("status %08h after the dump", status));
  dump_check_event(block, DumpRecords, 0, "DUMP then START");
  dump_read_image(first, DumpRecords, image, missing);
  expect_true(missing == 0, $sformatf("DUMP then START: %0d beats missing", missing));
  void'(dump_compare(image, formula, AcqPoints, "DUMP then START"));
  acq_pull_events();
  acq_expect_no_event("DUMP then START");
  stress_ring3(RingWriteIndex, value);
  reg_write(ring_reg(DumpRing, RingReadIndex), value);
  dump_write_total = dump_mon_b;

  // START, then DUMP offered in the next cycle
  stress_ring3(RingWriteIndex, first);
  stress_ring3(RingSequence, sequence_before);
  reg_write(RegIrqStatus, 32'h1 << AcqIrqBit);
  acq_done_cycle = 0;
  acq_start_cycle = core_cycle;
  stress_two_writes(AcqSearchCtrl, 32'h1, AcqCaptureCtrl, AcqCaptureDump, 0, first_resp, second_resp, taken);
  expect_true(first_resp == 2'b00 && second_resp == 2'b10,
              $sformatf("START then DUMP: responses %0d and %0d, expected OKAY and SLVERR", first_resp, second_resp));
  acq_read_status(status);
  expect_true(status[AcqBusyBit] && !status[AcqDumpingBit], $sformatf("status %08h after START then DUMP", status));
  acq_expected(want);
  acq_wait_search(status);
  run_blocks(2);
  final_sync(sync_lag);
  acq_check(want, 1, 1'b0, "START then DUMP");
  expect_true(acq_codes_matched == 1, "START then DUMP: search did not match the model");
  stress_ring3(RingWriteIndex, value);
  expect_true(value == first, "START then DUMP: ring 3 written");
  stress_ring3(RingSequence, value);
  expect_true(value == sequence_before, "START then DUMP: ring 3 offered records");
  dump_pull_events();
  expect_true(dump_events.size() == 0, "START then DUMP: a snapshot-dumped event");

  // tracking went on beside all of it
  run_blocks(6);
  acq_pull_events();
  dump_pull_events();
  finish_stream();
  stress_tracking_clean("dump faults");
endtask

// A front-end restart during a dump, which must run to its end, then a core
// reset during a dump after the tracking path was quiesced, which ends the
// dump with no event
task automatic test_acq_dump_resets();
  /*verilator no_inline_task*/
  longint unsigned block;
  byte unsigned formula[];
  byte unsigned image[];
  bit [31:0] first, value, status, lo;
  int events_before, missing;
  int unsigned tries, aw_at_reset, bus_events_at_reset, from;
  longint unsigned lost_before;

  stress_tracking_bring_up(4);
  acq_watchdog(64'd10_000_000);
  stress_capture_under_load(block);
  dump_formula(formula);
  dump_ring_setup(200);

  // front-end restart with the dump slowed down by the memory
  void'(mem.set_latency(400, 480));
  mem.aw_ready_percent = 30;
  stress_ring3(RingWriteIndex, first);
  dump_poison_ring();
  events_before = dump_events.size();
  u_fe_fast.reset_valid = 1'b1;
  reg_write(AcqCaptureCtrl, AcqCaptureDump);
  tries = 0;
  do begin
    core_cycles(100);
    stress_ring3(RingWriteIndex, value);
    tries++;
  end while ((value + dump_ring_size - first) % dump_ring_size < 16 && tries < 500);
  acq_read_status(status);
  expect_true(status[AcqDumpingBit], $sformatf("status %08h before the front-end reset", status));
  note($sformatf("front-end reset with %0d records of the dump written",
                 (value + dump_ring_size - first) % dump_ring_size));
  allow_lost(model_epoch, last_block_done, last_block_done + 20);
  from = seen_events.size();
  read_counter(RegBlocksLost, lost_before);
  fe_reset(300.0);
  dump_wait_end(events_before, "dump across a front-end restart", status);
  expect_true(status[AcqSnapshotValidBit], $sformatf("status %08h after the dump", status));
  dump_check_event(block, DumpRecords, 0, "dump across a front-end restart");
  dump_read_image(first, DumpRecords, image, missing);
  expect_true(missing == 0, $sformatf("dump across a front-end restart: %0d beats missing", missing));
  void'(dump_compare(image, formula, AcqPoints, "dump across a front-end restart"));
  stress_ring3(RingWriteIndex, value);
  reg_write(ring_reg(DumpRing, RingReadIndex), value);
  void'(mem.set_latency(1, 64));
  mem.aw_ready_percent = 100;
  run_time(30000.0);
  check_restart_losses(from, lost_before, "front-end reset during a dump");
  reg_read(RegChanErrorLo, lo);
  expect_true(lo[3:0] == 4'hf, $sformatf("CHAN_ERROR_LO %08h after the front-end reset", lo));
  reg_write(RegChanErrorLo, lo);
  for (int c = 0; c < 4; c++) model.clear_error(c);
  u_fe_fast.reset_valid = 1'b0;
  start_channels(4);
  run_blocks(12);

  // quiesce, check every tracking record so far, then reset in a dump
  reg_write(RegCtrl, 32'h1);
  tries = 0;
  do begin
    core_cycles(100);
    reg_read(RegStatus, status);
    tries++;
  end while (!status[StatusIdleBit] && tries < 1000);
  expect_true(status[StatusIdleBit], "STATUS.IDLE never set under STOP");
  acq_pull_events();
  dump_pull_events();
  final_sync(0);
  acq_pull_events();
  dump_pull_events();
  compare_all();
  report_leftovers();
  stress_tracking_clean("before the core reset");
  expect_true(restarts_stepped == 1, $sformatf("%0d restarts in the block stream, expected 1", restarts_stepped));

  mem.latency_bound = 2400;
  void'(mem.set_latency(2000, 2400));
  aw_at_reset = dump_mon_aw;
  reg_write(AcqCaptureCtrl, AcqCaptureDump);
  tries = 0;
  do begin
    core_cycles(200);
    tries++;
  end while (dump_mon_aw == aw_at_reset && tries < 200);
  core_cycles(3000);
  acq_read_status(status);
  expect_true(status[AcqDumpingBit], $sformatf("status %08h before the core reset", status));
  aw_at_reset = dump_mon_aw;
  bus_events_at_reset = dump_mon_events.size();
  rst_n = 1'b0;
  #(40.0);
  @(negedge clk);
  rst_n = 1'b1;

  // first access right after the reset
  acq_read_status(status);
  expect_true(!status[AcqDumpingBit] && !status[AcqSnapshotValidBit] && !status[AcqBusyBit],
              $sformatf("ACQ_STATUS %08h in the first access after the core reset", status));
  void'(mem.set_latency(1, 64));
  mem.latency_bound = 480;
  core_cycles(20000);
  stress_ring3(RingCtrl, value);
  expect_true(value == 0, $sformatf("ring 3 CTRL %0h after the core reset", value));
  stress_ring3(RingSequence, value);
  expect_true(value == 0, $sformatf("ring 3 SEQUENCE %0d after the core reset", value));
  expect_true(dump_mon_aw == aw_at_reset, $sformatf("%0d ring-3 bursts after the core reset", dump_mon_aw - aw_at_reset));
  expect_true(dump_mon_events.size() == bus_events_at_reset, "a snapshot-dumped event burst after the core reset");
  reg_write(AcqCaptureCtrl, AcqCaptureDump, AxilSlvErr);

  // a new run: channels, a capture and a whole dump
  restart_checker();
  dump_events.delete();
  acq_events.delete();
  init_engine();
  set_signal(0, ca_signal());
  start_stream();
  start_channels(4);
  run_blocks(4);
  stress_capture_under_load(block);
  dump_formula(formula);
  dump_ring_setup(200);
  final_sync(sync_lag);
  dump_write_total = dump_mon_b;
  dump_run(block, formula, DumpRecords, "dump after the core reset", image);
  run_blocks(6);
  acq_pull_events();
  dump_pull_events();
  finish_stream();
  stress_tracking_clean("after the core reset");
endtask

// ---------------------------------------------------------------- acq_dump_slow_axi
// Dump records that land, in order, each equal to one record of the image
function automatic int stress_match_records(int unsigned first, int written, byte unsigned formula[], string what);
  int next = 0;
  int unmatched = 0;
  for (int k = 0; k < written; k++) begin
    bit [39:0] addr = dump_slot_addr((first + k) % dump_ring_size);
    bit found = 1'b0;
    while (next < DumpRecords && !found) begin
      bit same = 1'b1;
      for (int beat = 0; beat < 8 && same; beat++) begin
        bit [63:0] word = mem.has_word(addr + 40'(8 * beat)) ? mem.read_word(addr + 40'(8 * beat)) : DumpPoison;
        for (int b = 0; b < 8; b++) if (word[8*b+:8] != formula[64 * next + 8 * beat + b]) same = 1'b0;
      end
      next++;
      found = same;
    end
    if (!found) unmatched++;
  end
  if (unmatched > 0) fail($sformatf("%s: %0d of %0d written records match no later record of the snapshot", what,
                                    unmatched, written));
  return unmatched;
endfunction

int unsigned stress_dumps;
int unsigned stress_dump_written;
int unsigned stress_dump_dropped;
bit stress_driver_stop;
bit stress_driver_done;
real stress_dump_start[$];
real stress_dump_end[$];

// Dumps back to back; records may be dropped when the record queue is full,
// and every dump must account for all 128
task automatic stress_dump_driver(longint unsigned block, byte unsigned formula[]);
  /*verilator no_inline_task*/
  bit [31:0] status, first, value, drops_before, drops_after, sequence_before;
  mgb_record_t rec;
  while (!stress_driver_stop) begin
    int events_before = dump_events.size();
    int written, not_written;
    string what = $sformatf("dump %0d at 10 %% ready", stress_dumps);
    stress_ring3(RingWriteIndex, first);
    stress_ring3(RingDrops, drops_before);
    stress_ring3(RingSequence, sequence_before);
    stress_dump_start.push_back($realtime);
    reg_write(AcqCaptureCtrl, AcqCaptureDump);
    dump_wait_end(events_before, what, status);
    stress_dump_end.push_back($realtime);
    if (dump_events.size() <= events_before) begin
      fail($sformatf("%s: no snapshot-dumped event", what));
      break;
    end
    rec = strip(dump_events.pop_back());
    written = int'(rec.beat3[7:0]);
    not_written = int'(rec.beat3[15:8]);
    expect_true(rec == dump_event(block, written, not_written) && written + not_written == DumpRecords,
                $sformatf("%s: snapshot-dumped event %s", what, show(rec)));
    stress_ring3(RingWriteIndex, value);
    expect_true(value == (first + written) % dump_ring_size, $sformatf("%s: WRITE_INDEX %0d after %0d written", what,
                                                                       value, written));
    stress_ring3(RingDrops, drops_after);
    expect_true(drops_after - drops_before == not_written, $sformatf("%s: DROPS rose by %0d, %0d not written", what,
                                                                     drops_after - drops_before, not_written));
    stress_ring3(RingSequence, value);
    expect_true(value - sequence_before == DumpRecords, $sformatf("%s: %0d records offered", what,
                                                                  value - sequence_before));
    void'(stress_match_records(first, written, formula, what));
    stress_ring3(RingWriteIndex, value);
    reg_write(ring_reg(DumpRing, RingReadIndex), value);
    stress_dumps++;
    stress_dump_written += written;
    stress_dump_dropped += not_written;
  end
  stress_driver_done = 1'b1;
endtask

localparam int StressEpochBlocks = 4;

// 64 channels dump and latch in one block, measurements every fourth block,
// snapshot dumps back to back on the lowest-priority port, and the memory
// takes an AW or a W beat in one cycle of ten. Every record of rings 0 to 2
// is in memory, bit-exact, or counted in DROPS, and every epoch's 64
// measurement records reach memory within 50 us of the epoch sample.
task automatic test_acq_dump_slow_axi();
  /*verilator no_inline_task*/
  longint unsigned done_first, block, epoch_sample, first_epoch_block, last_epoch_block;
  byte unsigned formula[];
  bit [31:0] start_sequence[NumRings];
  bit [31:0] end_sequence[NumRings];
  bit [31:0] ring_drops[NumRings];
  bit [31:0] queue_drops, status;
  int unsigned epochs = 0, late = 0, short_epochs = 0;
  real worst = 0.0;
  longint unsigned worst_block = 0;
  int unsigned after_blocks = 30 * long_factor;
  int unsigned pulled;

  select_front_end(1'b0);
  add_ca_sats(8);
  acq_watchdog(64'd20_000_000 * long_factor);
  bring_up(1'b0);
  acq_find_script();
  acq_events.delete();
  allow_sequence_gaps = 1'b1;
  acq_decimation = 1;
  acq_shift = 0;
  for (int r = 0; r < 3; r++) reg_read(ring_reg(r, RingSequence), start_sequence[r]);

  // a short snapshot first, D = 1
  stress_capture_under_load(block);
  dump_formula(formula);
  dump_ring_setup(130);

  read_block_index(done_first);
  commit_all_one_block(64, done_first + 40, 10);
  wait_channels_enabled(64);
  mem.aw_ready_percent = 10;
  mem.w_ready_percent = 10;
  sync_lag = 8;

  // the second code epoch of every channel falls in one block (see
  // record_latency), and the measurements start on its first sample
  epoch_sample = (512 * (done_first + 40) + 40040 + 260) & ~longint'(511);
  first_epoch_block = epoch_sample / 512;
  set_epochs(1'b1, epoch_sample, 512 * StressEpochBlocks);
  dump_next_mark = first_epoch_block;
  dump_mark_blocks = 1'b1;
  fork
    stress_dump_driver(block, formula);
  join_none
  while (fe_samples() <= epoch_sample) fe_cycles(16);
  run_blocks(after_blocks);
  stress_driver_stop = 1'b1;
  while (!stress_driver_done) run_blocks(1);
  last_epoch_block = dump_next_mark > 8 ? dump_next_mark - 8 : 0;
  acq_pull_events();
  dump_pull_events();
  finish_stream();
  dump_mark_blocks = 1'b0;

  // every offered record is in memory or counted as dropped
  reg_read(RegQueueDrops, queue_drops);
  for (int r = 0; r < 3; r++) begin
    int unsigned offered, trailing;
    reg_read(ring_reg(r, RingSequence), end_sequence[r]);
    reg_read(ring_reg(r, RingDrops), ring_drops[r]);
    offered = end_sequence[r] - start_sequence[r];
    trailing = end_sequence[r] - rings[r].next_sequence[31:0];
    note($sformatf("ring %0d: %0d offered, %0d in memory, %0d dropped (%0d gaps, %0d at the end)", r, offered,
                   rings[r].records, ring_drops[r], rings[r].gaps, trailing));
    expect_true(offered == rings[r].records + ring_drops[r],
                $sformatf("ring %0d: %0d records offered, %0d in memory and %0d dropped", r, offered, rings[r].records,
                          ring_drops[r]));
    expect_true(rings[r].gaps + trailing == ring_drops[r],
                $sformatf("ring %0d: DROPS %0d but %0d sequence numbers missing", r, ring_drops[r],
                          rings[r].gaps + trailing));
    // the event ring also holds the snapshot-dumped events
    pulled = r == 2 ? stress_dumps + dump_events.size() + acq_events.size() : 0;
    expect_true(matched[r] + pulled == rings[r].records,
                $sformatf("ring %0d: %0d of %0d records in memory match the model, %0d acquisition events", r,
                          matched[r], rings[r].records, pulled));
  end

  // measurement latency of every epoch
  for (longint unsigned b = first_epoch_block; b <= last_epoch_block; b += StressEpochBlocks) begin
    int records = 0;
    real latency;
    foreach (seen_meas[k]) if (seen_meas[k].beat1 == 512 * b) records++;
    if (!dump_block_time.exists(b) || !meas_landed.exists(512 * b)) begin
      fail($sformatf("block %0d: epoch time or measurement B time unknown", b));
      continue;
    end
    epochs++;
    latency = meas_landed[512 * b] - dump_block_time[b];
    if (records != 64) short_epochs++;
    if (latency > worst) begin
      worst = latency;
      worst_block = b;
    end
    if (latency >= 50000.0) late++;
    if (b == first_epoch_block) begin
      bit overlapped = 1'b0;
      foreach (stress_dump_start[d])
        if (d < stress_dump_end.size() && stress_dump_start[d] < meas_landed[512 * b] &&
            stress_dump_end[d] > dump_block_time[b])
          overlapped = 1'b1;
      note($sformatf("block %0d, where all 64 channels dump and latch: %0d measurement records, the last %0.2f us after the epoch%s",
                     b, records, latency / 1000.0, overlapped ? ", during a snapshot dump" : ""));
      expect_true(overlapped, "no snapshot dump ran while the records of the heavy block were written");
    end
  end
  note($sformatf("%0d dumps: %0d snapshot records written, %0d not written; QUEUE_DROPS %0d", stress_dumps,
                 stress_dump_written, stress_dump_dropped, queue_drops));
  note($sformatf("%0d epochs, worst measurement latency %0.2f us at block %0d (heavy block %0d), %0d epochs short of 64 records, %0d late",
                 epochs, worst / 1000.0, worst_block, first_epoch_block, short_epochs, late));
  expect_true(epochs >= 5, $sformatf("only %0d epochs checked", epochs));
  expect_true(short_epochs == 0, $sformatf("%0d epochs lost measurement records", short_epochs));
  expect_true(late == 0, $sformatf("%0d epochs with a measurement record later than 50 us, worst %0.2f us", late,
                                   worst / 1000.0));
  expect_true(stress_dumps >= 2, $sformatf("only %0d dumps ran", stress_dumps));
  expect_true(end_sequence[0] - start_sequence[0] >= 64, "fewer than 64 dumps offered");
endtask

// ---------------------------------------------------------------- acq_noise_lags
// Binomial tail P(X >= k) for n trials of probability p
function automatic real stress_tail(int n, real p, int k);
  real term = $pow(1.0 - p, n);
  real below = 0.0;
  for (int j = 0; j < k; j++) begin
    below += term;
    term = term * real'(n - j) / real'(j + 1) * p / (1.0 - p);
  end
  return 1.0 - below;
endfunction

// Smallest count whose tail is at most alpha
function automatic int stress_limit(int n, real p, real alpha);
  for (int k = 0; k <= n; k++) if (stress_tail(n, p, k) <= alpha) return k;
  return n + 1;
endfunction

// Noise alone on all 32 C/A codes. Each code's first peak, its largest
// cell, must fall on a lag drawn uniformly from 0 to 2,047: a
// chi-square over equal lag bins (false-alarm rate 0.1 %) and the count of
// first peaks at lags 0 to 3
// against a binomial tail of 0.5 %. With several snapshots each code's own
// count at lags 0 to 3 is held to a tail of 0.5 % over all 32 codes. CI
// searches one snapshot over three bins; +acq_snapshots and +acq_noise_bins
// make the long run.
localparam int StressNearLags = 4;

task automatic test_acq_noise_lags();
  /*verilator no_inline_task*/
  int snapshots = 1;
  int bin_count = 3;
  int prns[$];
  int lags[$];
  int near_by_prn[32];
  int near = 0, near_limit, prn_limit, cells_bins, total;
  real p_near = real'(StressNearLags) / 2048.0;
  real chi = 0.0, chi_limit, expected;
  int histogram[8];
  void'($value$plusargs("acq_snapshots=%d", snapshots));
  void'($value$plusargs("acq_noise_bins=%d", bin_count));
  for (int k = 0; k < 32; k++) prns.push_back(k + 1);
  for (int k = 0; k < 32; k++) near_by_prn[k] = 0;
  acq_bring_up(1'b1);
  acq_find_script();
  acq_watchdog(64'(snapshots) * (64'd700_000 + 64'd280_000 * 64'(bin_count)));
  acq_bins = bin_count;
  acq_first_bin = -(bin_count / 2) * 4096;
  for (int s = 0; s < snapshots; s++) begin
    acq_result_t want[$];
    acq_codes_matched = 0;
    acq_run_search(acq_next_block(8), prns, want, $sformatf("noise snapshot %0d", s));
    expect_true(acq_codes_matched == 32, $sformatf("noise snapshot %0d: %0d of 32 codes matched the model", s,
                                                   acq_codes_matched));
    for (int k = 0; k < 32; k++) begin
      acq_result_t got;
      bit last;
      acq_read_result(k, got, last);
      if (got.count == 0) begin
        fail($sformatf("noise snapshot %0d: PRN %0d has no peak", s, prns[k]));
        continue;
      end
      lags.push_back(int'(got.lag[0]));
      if (got.lag[0] < StressNearLags) begin
        near++;
        near_by_prn[k]++;
        note($sformatf("noise snapshot %0d: PRN %0d has its first peak at lag %0d, %0.2f x floor", s, prns[k],
                       got.lag[0], real'(got.value[0]) / real'(got.noise)));
      end
    end
  end
  total = lags.size();

  // chi-square over 4 lag bins up to 63 cells and 8 bins from 64 on
  cells_bins = total >= 64 ? 8 : 4;
  chi_limit = cells_bins == 8 ? 24.32 : 16.27;
  foreach (histogram[b]) histogram[b] = 0;
  foreach (lags[k]) histogram[lags[k] * cells_bins / 2048]++;
  expected = real'(total) / real'(cells_bins);
  for (int b = 0; b < cells_bins; b++) chi += (real'(histogram[b]) - expected) * (real'(histogram[b]) - expected) / expected;
  near_limit = stress_limit(total, p_near, 0.005);
  note($sformatf("%0d first peaks over %0d lag bins: chi-square %0.2f, limit %0.2f; %0d at lags 0 to 3, %0.3f expected, limit %0d",
                 total, cells_bins, chi, chi_limit, near, real'(total) * p_near, near_limit));
  expect_true(total == 32 * snapshots, $sformatf("%0d first peaks of %0d", total, 32 * snapshots));
  expect_true(chi < chi_limit, $sformatf("first peaks not uniform over lags: chi-square %0.2f, limit %0.2f", chi,
                                         chi_limit));
  expect_true(near < near_limit, $sformatf("%0d first peaks at lags 0 to 3, limit %0d", near, near_limit));
  if (snapshots >= 2) begin
    prn_limit = 0;
    for (int k = 1; k <= snapshots; k++)
      if (32.0 * stress_tail(snapshots, p_near, k) <= 0.005) begin
        prn_limit = k;
        break;
      end
    for (int k = 0; k < 32; k++)
      expect_true(prn_limit == 0 || near_by_prn[k] < prn_limit,
                  $sformatf("PRN %0d: %0d of %0d first peaks at lags 0 to 3, limit %0d", prns[k], near_by_prn[k],
                            snapshots, prn_limit));
    note($sformatf("per code limit %0d of %0d snapshots at lags 0 to 3", prn_limit, snapshots));
  end
endtask

// ---------------------------------------------------------------- acq_segment_start_race
// A signal-table LENGTH write just before a segment START, and after it.
// The START is checked against the table as it stood two cycles before it
// reached the engine, and the search runs on the length that the check
// saw, so a tight write may or may not count, but the search must use one
// length throughout. A START that passed with a length that would have been
// refused must search with the other one, and a write after the START must
// not reach the search. The AXI4-Lite port takes one write at a time, so
// the START is taken at least a few cycles after the LENGTH write, and the
// sweep shows how close it comes.
localparam int RaceBase = 100;
localparam int RaceSignal = 1;
localparam int RaceLength = 4092;
localparam int RaceShort = 4000;
localparam int RaceInvalid = 2000;
localparam int RaceGaps = 5;

// a write in the search's second replica slice
localparam int RaceLateGap = 3000;

typedef struct {
  int          old_length;
  int          new_length;
  int          window;
  bit          after;
  acq_result_t want_old;
  acq_result_t want_new;
  bit          old_valid;
  bit          new_valid;
} race_case_t;

function automatic bit race_valid(int length, int window);
  return length >= 2048 && window < length;
endfunction

// Model result of the segment search with this length and window
task automatic race_model(int length, int window, output acq_result_t want);
  /*verilator no_inline_task*/
  acq_result_t results[$];
  seg_codes = '{seg_memory_code(RaceSignal, RaceBase, length)};
  seg_window_index = 24'(window);
  seg_window_frac = 32'h1234_5678;
  seg_segments = 1;
  acq_bins = 1;
  seg_expected(results);
  if (results.size() > 0) want = results[0];
  else fail($sformatf("no model result for %0d chips from chip %0d", length, window));
endtask

task automatic race_trial(race_case_t c, int gap, string what);
  /*verilator no_inline_task*/
  bit [1:0] first_resp, second_resp;
  bit [31:0] status;
  int unsigned taken;
  bit accepted;
  acq_result_t got;
  acq_result_t expected[$];
  bit last;
  set_signal(RaceSignal, seg_memory_signal(c.old_length));
  reg_write(SegWindowIndex, 32'(c.window));
  reg_write(SegWindowFrac, 32'h1234_5678);
  core_cycles(8);
  reg_write(RegIrqStatus, 32'h1 << AcqIrqBit);
  acq_done_cycle = 0;
  acq_start_cycle = core_cycle;
  if (c.after)
    stress_two_writes(AcqSearchCtrl, 32'h1, signal_reg(RaceSignal, SigLength), 32'(c.new_length), gap, second_resp,
                      first_resp, taken);
  else
    stress_two_writes(signal_reg(RaceSignal, SigLength), 32'(c.new_length), AcqSearchCtrl, 32'h1, gap, first_resp,
                      second_resp, taken);
  expect_true(first_resp == 2'b00, $sformatf("%s: LENGTH write answered %0d", what, first_resp));
  accepted = second_resp == 2'b00;
  expect_true(second_resp == 2'b00 || second_resp == 2'b10, $sformatf("%s: START answered %0d", what, second_resp));
  if (c.after) expect_true(accepted == c.old_valid, $sformatf("%s: START answered %0d before the write", what,
                                                             second_resp));
  else if (accepted) expect_true(c.old_valid || c.new_valid, $sformatf("%s: START taken with neither length valid",
                                                                      what));
  else expect_true(!c.old_valid || !c.new_valid, $sformatf("%s: START refused with both lengths valid", what));
  if (!accepted) begin
    acq_read_status(status);
    expect_true(!status[AcqBusyBit], $sformatf("%s: refused START left BUSY set", what));
    note($sformatf("%s: START refused, the second write taken %0d cycles after the first", what, taken));
    return;
  end
  acq_wait_search(status);
  expect_true(status[AcqDoneBit] && int'(status[21:16]) == 1, $sformatf("%s: status %08h", what, status));
  acq_read_result(0, got, last);
  if (c.old_valid && acq_same(got, c.want_old)) begin
    note($sformatf("%s: START taken (writes %0d cycles apart), search with %0d chips (the length before the write)",
                   what, taken, c.old_length));
    expected.push_back(c.want_old);
    acq_check(expected, 1, 1'b0, what);
  end else if (c.new_valid && acq_same(got, c.want_new)) begin
    note($sformatf("%s: START taken (writes %0d cycles apart), search with %0d chips (the length after the write)",
                   what, taken, c.new_length));
    expect_true(!c.after, $sformatf("%s: the search used a length written after its START", what));
    expected.push_back(c.want_new);
    acq_check(expected, 1, 1'b0, what);
  end else begin
    fail($sformatf("%s: the search matches neither length\n  engine %s\n  %0d chips %s\n  %0d chips %s", what,
                   acq_show(got), c.old_length, c.old_valid ? acq_show(c.want_old) : "refused", c.new_length,
                   c.new_valid ? acq_show(c.want_new) : "refused"));
    core_cycles(2000);
    acq_drain_events();
    acq_events.delete();
  end
endtask

task automatic test_acq_segment_start_race();
  /*verilator no_inline_task*/
  longint unsigned block;
  race_case_t cases[$];
  race_case_t c;
  acq_result_t model_4092_3950, model_4000_3950, model_4092_4050;
  acq_bring_up(1'b1);
  acq_find_script();
  acq_watchdog(64'd6_000_000);
  seg_memory.delete();
  seg_random_code(0, RaceBase, RaceLength);
  set_signal(RaceSignal, seg_memory_signal(RaceLength));
  block = acq_next_block(8);
  seg_place_sat(0, 45.0, 0.0, block, 700.3, 0.35, RaceLength);
  acq_decimation = 20;
  acq_shift = 2;
  acq_first_bin = 0;
  acq_rate = code_rate_of(truth_at(0, 512 * block).code_rate, 40.96e6);
  acq_capture(block);
  seg_codes = '{seg_memory_code(RaceSignal, RaceBase, RaceLength)};
  seg_window_index = 3950;
  seg_window_frac = 32'h1234_5678;
  seg_program(1, 1);
  race_model(RaceLength, 3950, model_4092_3950);
  race_model(RaceShort, 3950, model_4000_3950);
  race_model(RaceLength, 4050, model_4092_4050);
  expect_true(!acq_same(model_4092_3950, model_4000_3950), "the two lengths give the same model result");

  // shortened to an invalid length, lengthened from one, shortened with both valid
  c = '{RaceLength, RaceInvalid, 3950, 1'b0, model_4092_3950, model_4092_3950, 1'b1, 1'b0};
  cases.push_back(c);
  c = '{RaceInvalid, RaceLength, 3950, 1'b0, model_4092_3950, model_4092_3950, 1'b0, 1'b1};
  cases.push_back(c);
  c = '{RaceLength, RaceShort, 3950, 1'b0, model_4092_3950, model_4000_3950, 1'b1, 1'b1};
  cases.push_back(c);
  c = '{RaceLength, RaceShort, 4050, 1'b0, model_4092_4050, model_4092_4050, 1'b1, 1'b0};
  cases.push_back(c);
  foreach (cases[k]) begin
    cases[k].old_valid = race_valid(cases[k].old_length, cases[k].window);
    cases[k].new_valid = race_valid(cases[k].new_length, cases[k].window);
    for (int gap = 0; gap < RaceGaps; gap++)
      race_trial(cases[k], gap, $sformatf("LENGTH %0d to %0d, window %0d, START %0d cycles after", cases[k].old_length,
                                          cases[k].new_length, cases[k].window, gap));
    cases[k].after = 1'b1;
    race_trial(cases[k], 0, $sformatf("START, then LENGTH %0d to %0d, window %0d", cases[k].old_length,
                                      cases[k].new_length, cases[k].window));
    race_trial(cases[k], RaceLateGap, $sformatf("START, then LENGTH %0d to %0d in the second slice, window %0d",
                                                cases[k].old_length, cases[k].new_length, cases[k].window));
  end
endtask
