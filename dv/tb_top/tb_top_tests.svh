// Tests, selected by +test=NAME

// ---------------------------------------------------------------- bring-up
real fs_model;

task automatic select_front_end(bit fast);
  /*verilator no_inline_task*/
  fast_fe = fast;
  fe_half = fast ? FastFeHalfNs : FullFeHalfNs;
  fe_handle = fast ? u_fe_fast.handle : u_fe_full.handle;
  fs_model = fast ? FastRateHz : FullRateHz;
  u_fe_full.enable = !fast;
  u_fe_fast.enable = fast;
endtask

task automatic bring_up(bit fast);
  /*verilator no_inline_task*/
  select_front_end(fast);
  rst_n = 1'b0;
  fe_rst_n = 1'b0;
  #(100.0);
  fe_rst_n = 1'b1;
  #(100.0);
  @(negedge clk);
  rst_n = 1'b1;
  core_cycles(20);
  init_engine();
  set_signal(0, ca_signal());
  start_stream();
endtask

// ---------------------------------------------------------------- satellites
function automatic void add_ca_sat(int sat, int prn, real doppler, real cn0, real code_phase,
                                   real rate_hz_s = 0.0, bit data_on = 1'b1);
  void'(mgb_fe_sat_ca(fe_handle, sat, prn));
  void'(mgb_fe_sat_signal(fe_handle, sat, cn0, CaChipRate, code_phase, 0.1 * sat, data_on,
                          CaChipsPerBit));
  void'(mgb_fe_sat_dynamics(fe_handle, sat, doppler, rate_hz_s, 0.0, -1));
endfunction

typedef struct {
  real code_phase;
  real chips;
  real carrier_phase;
  real doppler;
  real code_rate;
  int  data;
} truth_t;

function automatic truth_t truth_at(int sat, longint unsigned index);
  truth_t t;
  if (mgb_fe_truth(fe_handle, sat, longint'(index), t.code_phase, t.chips, t.carrier_phase, t.doppler,
                   t.code_rate, t.data) != 0)
    fail($sformatf("front-end truth unavailable for satellite %0d", sat));
  return t;
endfunction

function automatic real fabs(real x);
  return x < 0.0 ? -x : x;
endfunction

function automatic real frac_of(real x);
  return x - $floor(x);
endfunction

// Track of a satellite at sample 0 of a block, with deliberate errors
function automatic mgb_track_t track_for(int sat, longint unsigned block, real freq_error,
                                         real code_error, real phase_error, int code_length = 1023);
  mgb_track_t tr;
  truth_t t = truth_at(sat, 512 * block);
  real p = t.code_phase + code_error;
  real ph = frac_of(t.carrier_phase + phase_error);
  if (p < 0) p += code_length;
  if (p >= code_length) p -= code_length;
  tr = '0;
  tr.code_index = 24'($rtoi($floor(p)));
  tr.code_frac = 32'(longint'((p - $floor(p)) * 4294967296.0));
  tr.code_rate = code_rate_of(t.code_rate, fs_model);
  tr.carrier_rate = carrier_rate_of(t.doppler + freq_error, fs_model);
  tr.carrier_phase = 64'(longint'(ph * 4294967296.0));
  tr.int_count = 8'd1;
  tr.period_index = '0;
  return tr;
endfunction

task automatic commit_ca(int channel, int sat, int prn, longint unsigned target, real freq_error = 0.0,
                         real code_error = 0.0, real phase_error = 0.0, int periods = 1,
                         bit start = 1'b1, mgb_axil_resp_e expected = AxilOkay);
  /*verilator no_inline_task*/
  mgb_commit_req_t req;
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(channel);
  req.start = start;
  req.target = 55'(target);
  req.cfg = make_cfg(0, periods, 32'h3ff, 32'(mgb_fe_ca_g2_init(prn)));
  req.track = track_for(sat, target, freq_error, code_error, phase_error);
  req.track.int_count = 8'(periods);
  model.fill_lfsr(req);
  commit_channel(req, expected);
endtask

// ---------------------------------------------------------------- software loops
typedef struct {
  bit  active;
  int  sat;
  real freq;        // carrier estimate, Hz
  real freq_int;    // PLL integrator, Hz
  real code_rate;   // chips/s
  bit  want;
  longint unsigned pending_target;
  int  updates;
} loop_t;

loop_t loops[MaxChannels];
real pll_bandwidth = 15.0;
real dll_bandwidth = 2.0;
int unsigned dumps_used;

function automatic real acc_of(logic [31:0] v);
  return real'($signed(v));
endfunction

task automatic loop_update();
  /*verilator no_inline_task*/
  while (seen_dumps.size() > 0) begin
    mgb_record_t rec = seen_dumps.pop_front();
    int c = int'(rec.header.channel);
    real i_p, q_p, e_mag, l_mag, phase_error, code_error, w0, t_int, code_rate;
    if (!loops[c].active) continue;
    if (rec.header.flags != 0) continue;
    t_int = 1.0e-3;
    i_p = acc_of(rec.beat4[31:0]);
    q_p = acc_of(rec.beat4[63:32]);
    e_mag = $sqrt(acc_of(rec.beat3[31:0]) ** 2 + acc_of(rec.beat3[63:32]) ** 2);
    l_mag = $sqrt(acc_of(rec.beat5[31:0]) ** 2 + acc_of(rec.beat5[63:32]) ** 2);
    phase_error = (i_p == 0.0) ? 0.0 : $atan(q_p / i_p) / (2.0 * 3.14159265358979);
    code_error = (e_mag + l_mag) > 0 ? 0.5 * (l_mag - e_mag) / (e_mag + l_mag) : 0.0;
    w0 = pll_bandwidth / 0.53;
    loops[c].freq_int += w0 * w0 * t_int * phase_error;
    loops[c].freq = loops[c].freq_int + 1.414 * w0 * phase_error;
    code_rate = CaChipRate * (1.0 + loops[c].freq / 1575.42e6) + 4.0 * dll_bandwidth * code_error;
    loops[c].updates++;
    loops[c].code_rate = code_rate;
    loops[c].want = 1'b1;
    dumps_used++;
  end

  // One command per channel in flight, so a new one never races the visit
  // of the block that an older one targets.
  for (int c = 0; c < MaxChannels; c++) begin
    longint unsigned done;
    if (!loops[c].active || !loops[c].want) continue;
    read_block_index(done);
    if (loops[c].pending_target > done) continue;
    loops[c].pending_target = done + 3;
    loops[c].want = 1'b0;
    issue_command(c, carrier_rate_of(loops[c].freq, fs_model), code_rate_of(loops[c].code_rate, fs_model),
                  done + 3);
  end
endtask

task automatic issue_command_ahead(int channel, logic [31:0] carrier_rate, logic [31:0] code_rate,
                                   int unsigned ahead);
  /*verilator no_inline_task*/
  longint unsigned done;
  read_block_index(done);
  issue_command(channel, carrier_rate, code_rate, done + ahead);
endtask

// Phase and code errors of measurement records against the front-end truth
int unsigned meas_checked;
real worst_phase;
real worst_code;
longint unsigned lock_from_sample;
real phase_limit = 0.1;
real code_limit = 0.15;
int meas_channel_sat[MaxChannels];

function automatic void check_lock(mgb_record_t rec);
  int c = int'(rec.header.channel);
  int sat = meas_channel_sat[c];
  longint unsigned n = rec.beat1;
  truth_t t;
  real theta, e, p, ce;
  if (sat < 0 || n < lock_from_sample) return;
  t = truth_at(sat, n);
  theta = real'(rec.beat2[31:0]) / 4294967296.0;
  e = t.carrier_phase - theta;
  e = e - $floor(e + 0.5);
  e = e - 0.5 * $floor(2.0 * e + 0.5);
  p = real'(rec.beat4[55:32]) + real'(rec.beat4[31:0]) / 4294967296.0;
  ce = t.code_phase - p;
  if (ce > 511.5) ce -= 1023.0;
  if (ce < -511.5) ce += 1023.0;
  meas_checked++;
  if (fabs(e) > worst_phase) worst_phase = fabs(e);
  if (fabs(ce) > worst_code) worst_code = fabs(ce);
  if (fabs(e) > phase_limit)
    fail($sformatf("channel %0d carrier phase error %0.3f cycles at sample %0d", c, e, n));
  if (fabs(ce) > code_limit)
    fail($sformatf("channel %0d code phase error %0.3f chips at sample %0d", c, ce, n));
endfunction

task automatic check_lock_records();
  /*verilator no_inline_task*/
  while (seen_meas.size() > 0) check_lock(seen_meas.pop_front());
endtask

// ---------------------------------------------------------------- tests
task automatic test_track_sw_loops();
  /*verilator no_inline_task*/
  int prns[6] = '{3, 7, 12, 19, 25, 31};
  real dopplers[6] = '{-2650.0, 1210.0, 3340.0, -480.0, 95.0, -3905.0};
  longint unsigned target;
  longint unsigned blocks = test_blocks(700);
  select_front_end(1'b1);
  foreach (meas_channel_sat[c]) meas_channel_sat[c] = -1;
  for (int k = 0; k < 6; k++) add_ca_sat(k, prns[k], dopplers[k], 48.0, 97.3 + 151.7 * k, 0.8 * (k - 3));
  bring_up(1'b1);
  target = last_block_done + 6;
  for (int k = 0; k < 6; k++) begin
    int c = 5 * k + 2;
    commit_ca(c, k, prns[k], target, 2.0 - k, 0.025 * (k - 2), 0.03);
    loops[c].active = 1'b1;
    loops[c].sat = k;
    loops[c].freq = truth_at(k, 512 * target).doppler + 2.0 - k;
    loops[c].freq_int = loops[c].freq;
    meas_channel_sat[c] = k;
  end
  set_epochs(1'b1, 512 * (target + 4) + 301, 4096);
  lock_from_sample = 512 * (target + 160);
  while (last_block_done < target + blocks) begin
    run_blocks(1);
    loop_update();
    check_lock_records();
  end
  finish_stream();
  check_lock_records();
  note($sformatf("loop updates %0d, measurements checked %0d, worst phase %0.3f cycles, worst code %0.3f chips",
                 dumps_used, meas_checked, worst_phase, worst_code));
  expect_true(dumps_used > 100, "too few dumps reached the software loops");
  expect_true(meas_checked > 100, "too few measurements checked for lock");
endtask


// ---------------------------------------------------------------- commit helpers
task automatic wait_commit_room();
  /*verilator no_inline_task*/
  bit [31:0] used;
  int unsigned tries = 0;
  do begin
    reg_read(RegCommitStatus, used);
    if (used[7:0] < 8) break;
    core_cycles(200);
    tries++;
  end while (tries < 2000);
  if (used[7:0] >= 8) fail("commit entries never freed");
endtask

// Code phase at sample 0 of the target block that puts a code epoch exactly
// on the given absolute sample
function automatic void place_epoch(inout mgb_track_t tr, input longint unsigned target,
                                    longint unsigned epoch_sample, int unsigned length);
  longint unsigned distance = epoch_sample - 512 * target;
  bit [63:0] span = 64'(length) << 32;
  bit [63:0] travel;
  bit [63:0] position;
  travel = (64'(distance) * 64'(tr.code_rate)) % span;
  position = (span - travel + 64'(tr.code_rate / 2)) % span;
  tr.code_index = 24'(position >> 32);
  tr.code_frac = position[31:0];
endfunction

// C/A channel whose first code epoch falls on epoch_sample
task automatic commit_ca_epoch(int channel, int prn, longint unsigned target, longint unsigned epoch_sample,
                               real doppler, int periods = 1, bit start = 1'b1);
  /*verilator no_inline_task*/
  mgb_commit_req_t req;
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(channel);
  req.start = start;
  req.target = 55'(target);
  req.cfg = make_cfg(0, periods, 32'h3ff, 32'(mgb_fe_ca_g2_init(prn)));
  req.track.code_rate = code_rate_of(CaChipRate * (1.0 + doppler / 1575.42e6), fs_model);
  req.track.carrier_rate = carrier_rate_of(doppler, fs_model);
  req.track.carrier_phase = {32'h0000_0007, 32'(channel * 32'h0913_5577)};
  req.track.int_count = 8'(periods);
  req.track.period_index = 16'(channel * 100);
  place_epoch(req.track, target, epoch_sample, 1023);
  model.fill_lfsr(req);
  wait_commit_room();
  commit_channel(req);
endtask

// Every channel on one block: all code epochs within one block, the boundary
// of each channel on its own sample of block epoch_block
task automatic commit_all_one_block(int channels, longint unsigned epoch_block, int first_offset = 200);
  /*verilator no_inline_task*/
  int prns[8] = '{1, 4, 9, 13, 17, 22, 27, 30};
  for (int c = 0; c < channels; c++) begin
    longint unsigned done;
    wait_commit_room();
    read_block_index(done);
    commit_ca_epoch(c, prns[c % 8], done + 4, 512 * epoch_block + first_offset + 3 * c,
                    -3000.0 + 97.0 * c);
  end
endtask

task automatic wait_channels_enabled(int channels);
  /*verilator no_inline_task*/
  bit [31:0] lo, hi;
  int unsigned tries = 0;
  bit [63:0] want = channels >= 64 ? '1 : (64'd1 << channels) - 1;
  do begin
    run_blocks(1);
    reg_read(RegChanEnableLo, lo);
    reg_read(RegChanEnableHi, hi);
    tries++;
  end while (({hi, lo} & want) != want && tries < 200);
  expect_true(({hi, lo} & want) == want, $sformatf("channel enables %016h, expected %016h", {hi, lo}, want));
endtask

task automatic expect_counter(bit [15:0] addr, string name, bit nonzero);
  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(addr, value);
  if (nonzero) expect_true(value != 0, $sformatf("%s is zero", name));
  else expect_true(value == 0, $sformatf("%s is %0d", name, value));
endtask

task automatic add_ca_sats(int count, real cn0 = 45.0);
  /*verilator no_inline_task*/
  int prns[8] = '{1, 4, 9, 13, 17, 22, 27, 30};
  for (int k = 0; k < count; k++)
    add_ca_sat(k, prns[k % 8], -3100.0 + 830.0 * k, cn0, 13.0 + 117.0 * k, 0.0);
endtask

// ---------------------------------------------------------------- measurement epochs
// Every epoch's records carry the scheduled index, and every enabled channel
// gives exactly one record per epoch.
int unsigned epoch_records[longint unsigned];
bit [63:0]   epoch_channels[longint unsigned];

function automatic void count_epoch_records();
  while (seen_meas.size() > 0) begin
    mgb_record_t rec = seen_meas.pop_front();
    longint unsigned n = rec.beat1;
    if (!epoch_records.exists(n)) begin
      epoch_records[n] = 0;
      epoch_channels[n] = '0;
    end
    if (epoch_channels[n][rec.header.channel]) fail($sformatf("channel %0d measured twice at %0d", rec.header.channel, n));
    epoch_channels[n][rec.header.channel] = 1'b1;
    epoch_records[n]++;
  end
endfunction

task automatic test_latch_one_index();
  /*verilator no_inline_task*/
  longint unsigned done;
  longint unsigned start;
  int unsigned epochs = 0;
  int channels = 12;
  select_front_end(1'b1);
  add_ca_sats(6);
  bring_up(1'b1);
  read_block_index(done);
  commit_all_one_block(channels, done + 30, 11);
  wait_channels_enabled(channels);
  read_block_index(done);
  // Offsets 0, mid-group, last sample, then a period that walks across blocks
  start = 512 * (done + 6) + 0;
  set_epochs(1'b1, start, 512 * 3 + 7 * 8 + 3);
  run_blocks(100);
  set_epochs(1'b0, 0, 512);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 5) + 511, 1024);
  run_blocks(40);
  // An epoch already in the past is tagged late on the next block
  set_epochs(1'b0, 0, 512);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done - 3) + 100, 600);
  run_blocks(40);
  finish_stream();
  count_epoch_records();
  foreach (epoch_records[n]) begin
    epochs++;
    if (epoch_records[n] != channels)
      fail($sformatf("epoch at sample %0d has %0d records from channels %016h, expected %0d", n,
                     epoch_records[n], epoch_channels[n], channels));
  end
  note($sformatf("%0d epochs, each latched by all channels at one index", epochs));
  expect_true(epochs > 60, "too few measurement epochs");
endtask

// ---------------------------------------------------------------- conservation and NCO phases
// Closed-form carrier phase per channel: the phase at the commit block, then
// each rate from the block of its command-applied event on.
typedef struct {
  longint unsigned start;
  bit [31:0]       rate;
} rate_segment_t;

longint unsigned phase_anchor_sample[MaxChannels];
bit [63:0]       phase_anchor[MaxChannels];
rate_segment_t   rate_segments[MaxChannels][$];
bit [31:0]       command_rates[MaxChannels][$];
longint unsigned command_pending_target[MaxChannels];
int unsigned     phase_checked;

function automatic bit [63:0] phase_at(int c, longint unsigned n);
  bit [63:0] phase = phase_anchor[c];
  for (int k = 0; k < rate_segments[c].size(); k++) begin
    longint unsigned from = rate_segments[c][k].start;
    longint unsigned to = k + 1 < rate_segments[c].size() ? rate_segments[c][k + 1].start : n;
    if (to > n) to = n;
    if (to <= from) break;
    phase += 64'(to - from) * 64'(longint'($signed(rate_segments[c][k].rate)));
  end
  return phase;
endfunction

function automatic void check_phases();
  foreach (seen_events[k]) begin
    mgb_record_t ev = seen_events[k];
    int c = int'(ev.header.channel);
    if (ev.beat2[7:0] != EvCommandApplied) continue;
    if (command_rates[c].size() == 0) fail($sformatf("channel %0d command applied with none issued", c));
    else rate_segments[c].push_back('{512 * ev.beat1, command_rates[c].pop_front()});
  end
  while (seen_meas.size() > 0) begin
    mgb_record_t rec = seen_meas.pop_front();
    int ch = int'(rec.header.channel);
    if (rec.beat2 != phase_at(ch, rec.beat1))
      fail($sformatf("channel %0d phase %016h at %0d, uninterrupted accumulation gives %016h", ch, rec.beat2,
                     rec.beat1, phase_at(ch, rec.beat1)));
    phase_checked++;
  end
endfunction

task automatic test_conservation_long();
  /*verilator no_inline_task*/
  longint unsigned done;
  longint unsigned blocks = test_blocks(320);
  int channels = 12;
  bit [31:0] value;
  select_front_end(1'b0);
  add_ca_sats(8);
  bring_up(1'b0);
  read_block_index(done);
  for (int c = 0; c < channels; c++) begin
    mgb_commit_req_t req;
    longint unsigned target;
    wait_commit_room();
    read_block_index(done);
    target = done + 4;
    req = '0;
    req.op = CommitAdd;
    req.channel = 6'(c);
    req.start = 1'b1;
    req.target = 55'(target);
    req.cfg = make_cfg(0, 1 + c % 3, 32'h3ff, 32'(mgb_fe_ca_g2_init(1 + c)));
    req.track.code_rate = code_rate_of(CaChipRate * (1.0 + (-2500.0 + 400.0 * c) / 1575.42e6), fs_model);
    req.track.carrier_rate = carrier_rate_of(-2500.0 + 400.0 * c, fs_model);
    req.track.carrier_phase = {32'(c), 32'(c * 32'h1357_9bdf)};
    req.track.code_index = 24'(37 * c);
    req.track.code_frac = 32'(c * 32'h0101_0101);
    req.track.int_count = 8'd1;
    model.fill_lfsr(req);
    wait_commit_room();
    commit_channel(req);
    phase_anchor_sample[c] = 512 * target;
    phase_anchor[c] = req.track.carrier_phase;
    rate_segments[c].push_back('{512 * target, req.track.carrier_rate});
  end
  wait_channels_enabled(channels);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 77, 512 * 2 + 131);
  keep_seen = 1'b1;
  while (last_block_done < done + blocks) begin
    int c = $urandom_range(channels - 1);
    bit [31:0] rate = carrier_rate_of(-2500.0 + 400.0 * c + real'($urandom_range(200)) - 100.0, fs_model);
    longint unsigned now;
    run_blocks(2);
    // one command at a time per channel, targeted far enough ahead
    read_block_index(now);
    if (command_pending_target[c] <= now) begin
      command_rates[c].push_back(rate);
      command_pending_target[c] = now + 3;
      issue_command(c, rate, code_rate_of(CaChipRate, fs_model), now + 3);
    end
  end
  finish_stream();
  check_phases();
  expect_counter(RegFifoDrops, "FIFO_DROPS", 1'b0);
  expect_counter(RegBlocksLost, "BLOCKS_LOST", 1'b0);
  expect_counter(RegSlotBusy, "SLOT_BUSY", 1'b0);
  expect_true(blocks_lost == 0, "blocks lost in an undisturbed run");
  note($sformatf("%0d blocks conserved, %0d measurement phases equal closed-form accumulation", blocks_stepped,
                 phase_checked));
  expect_true(phase_checked > 100, "too few measurement phases checked");
endtask

// ---------------------------------------------------------------- full load
// Blocks arrive every 6,000 core cycles. After a short STOP the backlog is
// visited back to back, so the spacing of BLOCK_INDEX steps during the
// catch-up is the visit time of a full block.
task automatic measure_block_cycles(output longint unsigned worst, output longint unsigned best);
  /*verilator no_inline_task*/
  longint unsigned done, now;
  longint unsigned last_cycle;
  int unsigned steps = 0;
  worst = 0;
  best = '1;
  allow_lost(model_epoch, last_block_done, last_block_done + 12);
  reg_write(RegCtrl, 32'h1);
  wait_ns(2.5 * 512.0 * 2.0 * FullFeHalfNs);
  read_block_index(done);
  reg_write(RegCtrl, 32'h0);
  last_cycle = core_cycle;
  while (steps < 2) begin
    read_block_index(now);
    if (now != done) begin
      longint unsigned spacing = core_cycle - last_cycle;
      if (now == done + 1) begin
        if (spacing > worst) worst = spacing;
        if (spacing < best) best = spacing;
      end
      steps++;
      done = now;
      last_cycle = core_cycle;
    end
  end
endtask

task automatic test_full_load_64();
  /*verilator no_inline_task*/
  longint unsigned done;
  longint unsigned worst, best;
  longint unsigned blocks = test_blocks(180);
  select_front_end(1'b0);
  add_ca_sats(8);
  bring_up(1'b0);
  read_block_index(done);
  commit_all_one_block(64, done + 40, 10);
  wait_channels_enabled(64);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 400, 512 * 20);
  run_blocks(blocks);
  // no block lost under full load; the STOP of the measurement below may lose some
  final_sync(sync_lag);
  expect_counter(RegBlocksLost, "BLOCKS_LOST", 1'b0);
  expect_counter(RegFifoDrops, "FIFO_DROPS", 1'b0);
  expect_true(blocks_lost == 0, "blocks lost at full load");
  measure_block_cycles(worst, best);
  note($sformatf("64 channels: visit time of a full block %0d to %0d core cycles (budget 5200)", best, worst));
  expect_true(worst <= 5200, $sformatf("a block took %0d cycles, over the 5,200 budget", worst));
  run_blocks(20);
  finish_stream();
  expect_true(matched[0] >= 64, "too few dumps at full load");
endtask

// ---------------------------------------------------------------- record latency
task automatic test_record_latency();
  /*verilator no_inline_task*/
  longint unsigned done;
  longint unsigned epoch_sample;
  real epoch_time = 0.0;
  real last_b = 0.0;
  int unsigned found = 0;
  longint unsigned done_first;
  select_front_end(1'b0);
  add_ca_sats(8);
  bring_up(1'b0);
  read_block_index(done_first);
  commit_all_one_block(64, done_first + 40, 10);
  wait_channels_enabled(64);
  void'(mem.set_latency(480, 480));
  mem.aw_ready_percent = 60;
  mem.w_ready_percent = 60;
  sync_lag = 8;
  read_block_index(done);
  // the second code epoch of every channel falls in one block, at offsets
  // about 114 to 303; the measurement epoch sits on that block's first
  // sample, the worst position, so every record of the block counts
  epoch_sample = (512 * (done_first + 40) + 40040 + 260) & ~longint'(511);
  set_epochs(1'b1, epoch_sample, 40960 * 8);
  while (fe_samples() <= epoch_sample) fe_cycles(16);
  epoch_time = $realtime;
  run_blocks(30);
  finish_stream();
  foreach (seen_meas[k]) if (seen_meas[k].beat1 == epoch_sample) found++;
  if (meas_landed.exists(epoch_sample)) last_b = meas_landed[epoch_sample];
  note($sformatf("epoch at sample %0d: %0d measurement records, last B %0.2f us after the epoch sample",
                 epoch_sample, found, (last_b - epoch_time) / 1000.0));
  expect_true(found == 64, $sformatf("%0d measurement records at the epoch, expected 64", found));
  expect_true(last_b - epoch_time < 50000.0, "measurement records reach memory later than 50 us after the epoch");
  expect_true(mem.worst_latency >= 480, "memory never ran at its worst latency");
endtask
