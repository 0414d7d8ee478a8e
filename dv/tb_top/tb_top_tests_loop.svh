// Tests with hardware loops: latency, pull-in, corner cases, bit sync and jitter

// ---------------------------------------------------------------- profiles
// Words computed as the loop engine specification's section "Profiles"
// tells software to, for the sample rate of the test
typedef bit [31:0] profile_words_t[ProfileWords];

localparam int ProfilePullIn = 0;
localparam int ProfileTrack = 1;
localparam int ProfileJitter = 2;
localparam int ProfileFour = 3;
localparam int ProfileHalf = 4;
localparam int ProfileFive = 5;
localparam int ProfileThird = 6;
localparam int ProfileWide = 7;

typedef struct {
  real integration;  // s
  real pll_hz;
  bit  third;
  real fll_hz;
  real dll_hz;
  bit  dll_second;
  int  bit_period;
  int  sync_threshold;
  int  cn0_window;
  bit  fll_wide;
  bit  fll_gate;
  int  fll_window;
  bit  cn0_extend;
} loop_design_t;

// Largest shift whose mantissa stays below 1024, zero for no gain
function automatic bit [15:0] gain_field(real value);
  if (value <= 0.0) return '0;
  for (int s = 63; s >= 0; s--) begin
    real m = value * (2.0 ** (s - 8));
    longint unsigned rounded = longint'($floor(m + 0.5));
    if (m + 0.5 < 1024.0) return {6'(s), 10'(rounded)};
  end
  return {6'd0, 10'd1023};
endfunction

// The window bias B[v] of the loop engine specification, 1/256 dB
function automatic int window_bias(int v);
  int table_b[12] = '{0, 2183, 730, 315, 148, 72, 35, 17, 9, 4, 2, 1};
  return table_b[v < 0 ? 0 : (v > 11 ? 11 : v)];
endfunction

// v = w + e of a window of integrations of length periods
function automatic int window_log2(int w, int periods, bit extend);
  int e = 0;
  while (extend && e < 3 && (2 ** (e + 1)) * periods <= 8) e++;
  return w + e;
endfunction

// C/N0 estimate of a window of noise alone, whole dB-Hz rounded up
function automatic int cn0_floor(loop_design_t d);
  int periods = $rtoi(d.integration * 1.0e3 + 0.5);
  if (periods < 1) periods = 1;
  return $rtoi($ceil(1.24 - 10.0 * $log10(d.integration) -
                     window_bias(window_log2(d.cn0_window, periods, d.cn0_extend)) / 256.0));
endfunction

// The FLL gain field, whose shift must be at least the FLL window (loop
// engine specification, "Discriminators"). At the low sample rate a gain
// of 40 Hz per cycle needs a shift of 1, so the gain is lowered to the
// largest one whose shift reaches the window. The pull-in profiles then run
// a 3.9 Hz FLL there instead of 10 Hz.
function automatic bit [15:0] fll_field(real value, int window);
  bit [15:0] f = gain_field(value);
  if (value > 0.0 && int'(f[15:10]) < window) f = {6'(window), 10'd1023};
  return f;
endfunction

function automatic profile_words_t loop_profile(loop_design_t d);
  profile_words_t w;
  real carrier = 4294967296.0 / fs_model;
  real code = 17179869184.0 / fs_model;
  real spacing = 0.5;
  real wn, k1, k2, k3, c1, c2, ratio;
  int as;
  longint unsigned am;
  int t_offset;
  if (d.third) begin
    wn = d.pll_hz / 0.7845;
    k1 = 2.4 * wn;
    k2 = 1.1 * d.integration * wn * wn;
    k3 = d.integration * d.integration * wn * wn * wn;
  end else begin
    wn = d.pll_hz / 0.53;
    k1 = 1.414 * wn;
    k2 = d.integration * wn * wn;
    k3 = 0.0;
  end
  if (d.dll_second) begin
    wn = d.dll_hz / 0.53;
    c1 = 1.414 * wn * (1.0 - spacing / 2.0);
    c2 = d.integration * wn * wn * (1.0 - spacing / 2.0);
  end else begin
    c1 = 4.0 * d.dll_hz * (1.0 - spacing / 2.0);
    c2 = 0.0;
  end
  ratio = CaChipRate / 1575.42e6;
  as = 8;
  while (as < 63 && ratio * (2.0 ** (16 + as + 1)) + 0.5 < 16777216.0) as++;
  am = longint'($floor(ratio * (2.0 ** (16 + as)) + 0.5));
  t_offset = $rtoi(-10.0 * $log10(d.integration) * 256.0 + 0.5);
  foreach (w[k]) w[k] = '0;
  w[0] = {gain_field(k2 * carrier), gain_field(k1 * carrier)};
  w[1] = {fll_field(4.0 * d.fll_hz * carrier, d.fll_window), gain_field(k3 * carrier)};
  w[2] = {gain_field(c2 * code), gain_field(c1 * code)};
  w[3] = {2'd0, 6'(as), 24'(am)};
  // no tap shift, lock filter shift 4, lock fraction 38/64
  w[4] = {2'd0, d.cn0_extend, 3'(d.fll_window), d.fll_gate, d.fll_wide, 6'd38, 3'd4, 3'(d.cn0_window), 4'(d.sync_threshold),
          5'(d.bit_period), 3'd0};
  // On noise alone the uncorrected envelope ratio is 1.24 dB (the Rayleigh
  // envelope), and the correction near the noise only lowers it. Code lock
  // is cleared 2 dB above that level plus -10 log10 T and set 5 dB above
  // it, 36 dB-Hz at 1 ms, where the specification asks for 32 or more.
  w[5] = {4'd0, 4'd3, 8'(cn0_floor(d) + 5), 16'(t_offset)};
  return w;
endfunction

function automatic loop_design_t loop_design(real integration, real pll_hz, real fll_hz, real dll_hz);
  loop_design_t d;
  d.integration = integration;
  d.pll_hz = pll_hz;
  d.third = 1'b0;
  d.fll_hz = fll_hz;
  d.dll_hz = dll_hz;
  d.dll_second = 1'b0;
  d.bit_period = 20;
  d.sync_threshold = 8;
  d.cn0_window = 5;
  d.fll_wide = 1'b0;
  d.fll_gate = 1'b0;
  d.fll_window = 0;
  d.cn0_extend = 1'b0;
  return d;
endfunction

// The pull-in setting of the specification's example: the whole-cycle angle
// on a window of 8 pairs, gated off in PLL lock
function automatic loop_design_t pull_in_design(loop_design_t d);
  d.fll_wide = 1'b1;
  d.fll_gate = 1'b1;
  d.fll_window = 3;
  return d;
endfunction

// The slots used by the tests. The short integration of the 255-chip code
// has no data bits, so bit sync is off there.
task automatic write_loop_profiles();
  /*verilator no_inline_task*/
  loop_design_t d;
  write_profile(ProfilePullIn, loop_profile(pull_in_design(loop_design(1.0e-3, 15.0, 10.0, 2.0))));
  write_profile(ProfileTrack, loop_profile(loop_design(1.0e-3, 15.0, 0.0, 1.0)));
  write_profile(ProfileJitter, loop_profile(loop_design(1.0e-3, 15.0, 0.0, 1.0)));
  d = loop_design(4.0e-3, 10.0, 0.0, 0.5);
  write_profile(ProfileFour, loop_profile(d));
  d = loop_design(2.0 * 255.0 / CaChipRate, 15.0, 0.0, 1.0);
  d.bit_period = 0;
  write_profile(ProfileHalf, loop_profile(d));
  d = loop_design(5.0e-3, 10.0, 0.0, 0.5);
  write_profile(ProfileFive, loop_profile(d));
  d = loop_design(1.0e-3, 18.0, 5.0, 2.0);
  d.third = 1'b1;
  d.dll_second = 1'b1;
  write_profile(ProfileThird, loop_profile(d));
  write_profile(ProfileWide, loop_profile(pull_in_design(loop_design(1.0e-3, 15.0, 10.0, 2.0))));
  if (fs_model == FullRateHz) check_worked_example();
endtask

// The specification's worked example for 40.96 Msps, against the words this
// testbench computes
function automatic void check_worked_example();
  profile_words_t w = loop_profile(loop_design(1.0e-3, 15.0, 0.0, 1.0));
  bit [31:0] want[5] = '{32'h2EA0160D, 32'h00000000, 32'h00001E75, 32'h12AA392F, 32'h009A58A0};
  for (int k = 0; k < 5; k++)
    if (w[k] != want[k]) fail($sformatf("profile word %0d computed as %08h, the worked example gives %08h", k, w[k],
                                        want[k]));
  w = loop_profile(loop_design(1.0e-3, 15.0, 10.0, 1.0));
  if (w[1] != 32'h160C0000) fail($sformatf("pull-in profile word 1 computed as %08h, the example gives 160C0000", w[1]));
  w = loop_profile(pull_in_design(loop_design(1.0e-3, 15.0, 10.0, 1.0)));
  if (w[4] != 32'h0F9A58A0) fail($sformatf("pull-in profile word 4 computed as %08h, the example gives 0F9A58A0", w[4]));
endfunction

task automatic write_profile(int p, profile_words_t words);
  /*verilator no_inline_task*/
  mgb_loop_profile_t value;
  for (int k = 0; k < ProfileWords; k++) begin
    reg_write(RegProfileBase + 16'(p) * ProfileStride + 16'(4 * k), words[k]);
    value.word[k] = words[k];
  end
  model.set_profile(p, value);
endtask

// ---------------------------------------------------------------- loop-mode changes
// A change applies at the channel's next visit. The engine reports the block
// in a loop-mode event, and the model takes the change just before it steps
// that block.
typedef struct {
  int          channel;
  bit          hw;
  int unsigned epoch;
} mode_req_t;

mode_req_t   mode_reqs[$];
bit          loop_mode_posted[longint unsigned];
int unsigned mode_changes_posted;

task automatic set_loop_mode(int channel, bit hw, mgb_axil_resp_e expected = AxilOkay);
  /*verilator no_inline_task*/
  reg_write(RegLoopMode, {23'd0, hw, 2'd0, 6'(channel)}, expected);
  if (expected == AxilOkay) mode_reqs.push_back('{channel, hw, stream_epoch_now()});
endtask

// Called by the block stream before the model steps a block
function automatic void post_loop_modes(longint unsigned block);
  foreach (seen_events[k]) begin
    mgb_record_t ev = seen_events[k];
    int c = int'(ev.header.channel);
    int found = -1;
    if (ev.beat2[7:0] != EvLoopMode || ev.beat1 != block || ev.header.flags[EventFlagFrontEnd]) continue;
    if (loop_mode_posted.exists(block_key(c, block))) continue;
    loop_mode_posted[block_key(c, block)] = 1'b1;
    foreach (mode_reqs[r]) if (found < 0 && mode_reqs[r].channel == c) found = r;
    if (found < 0) begin
      fail($sformatf("loop-mode event of channel %0d at block %0d with no request", c, block));
      continue;
    end
    if (mode_reqs[found].hw != ev.beat3[0])
      fail($sformatf("loop-mode event of channel %0d reports mode %0d, requested %0d", c, ev.beat3[0],
                     mode_reqs[found].hw));
    model.loop_mode_at(c, mode_reqs[found].hw, block);
    mode_changes_posted++;
    mode_reqs.delete(found);
  end
endfunction

// Called by the block stream before the model steps a restart marker of
// stream epoch epoch. A change written in that epoch that no block of it
// applied was still pending at the marker, so the model takes it for the
// next block and its restart step reports the cancel.
function automatic void post_restart_loop_modes(int unsigned epoch, longint unsigned next_block);
  mode_req_t keep[$];
  foreach (mode_reqs[r]) begin
    if (mode_reqs[r].epoch > epoch) begin
      keep.push_back(mode_reqs[r]);
      continue;
    end
    model.loop_mode_at(mode_reqs[r].channel, mode_reqs[r].hw, next_block);
    mode_changes_posted++;
  end
  mode_reqs = keep;
endfunction

// ---------------------------------------------------------------- commits with hardware loops
// Tap 1 early and tap 3 late a quarter chip from the prompt, so the
// early-late spacing is half a chip. The early tap reads ahead on the code.
function automatic mgb_chan_cfg_t hw_cfg(int prn, int periods, int profile, bit hw = 1'b1);
  mgb_chan_cfg_t cfg;
  cfg = make_cfg(0, periods, 32'h3ff, 32'(mgb_fe_ca_g2_init(prn)));
  cfg.tap_offset[0] = 10'sd128;
  cfg.tap_offset[1] = 10'sd64;
  cfg.tap_offset[2] = 10'sd0;
  cfg.tap_offset[3] = -10'sd64;
  cfg.tap_offset[4] = -10'sd128;
  cfg.loop_profile = 3'(profile);
  cfg.loop_mode = hw;
  return cfg;
endfunction

// A C/A channel on satellite sat with deliberate frequency and code errors
task automatic commit_hw(int channel, int sat, int prn, longint unsigned target, real freq_error,
                         real code_error, int periods = 1, int profile = ProfileTrack, bit hw = 1'b1,
                         real phase_error = 0.1);
  /*verilator no_inline_task*/
  mgb_commit_req_t req;
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(channel);
  req.start = 1'b1;
  req.target = 55'(target);
  req.cfg = hw_cfg(prn, periods, profile, hw);
  req.track = track_for(sat, target, freq_error, code_error, phase_error);
  req.track.int_count = 8'(periods);
  model.fill_lfsr(req);
  wait_commit_room();
  commit_channel(req);
endtask

// A C/A channel whose code epoch falls on epoch_sample
task automatic commit_hw_epoch(int channel, int prn, longint unsigned target, longint unsigned epoch_sample,
                               real doppler, int periods = 1, int profile = ProfileTrack);
  /*verilator no_inline_task*/
  mgb_commit_req_t req;
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(channel);
  req.start = 1'b1;
  req.target = 55'(target);
  req.cfg = hw_cfg(prn, periods, profile);
  req.track.code_rate = code_rate_of(CaChipRate * (1.0 + doppler / 1575.42e6), fs_model);
  req.track.carrier_rate = carrier_rate_of(doppler, fs_model);
  req.track.carrier_phase = {32'h0000_0005, 32'(channel * 32'h0713_5579)};
  req.track.int_count = 8'(periods);
  req.track.period_index = 16'(channel * 37);
  place_epoch(req.track, target, epoch_sample, 1023);
  model.fill_lfsr(req);
  wait_commit_room();
  commit_channel(req);
endtask

// ---------------------------------------------------------------- command and sample monitors
// Every command that reaches the correlator, with its time
typedef struct {
  mgb_loop_cmd_t   cmd;
  real             at;
  longint unsigned cycle;
} cmd_seen_t;

cmd_seen_t   cmds_seen[$];
bit          cmd_watch;

always @(posedge clk) begin
  if (rst_n && cmd_watch && u_dut.u_correlator.loop_cmd_valid_i)
    cmds_seen.push_back('{u_dut.u_correlator.loop_cmd_i, $realtime, core_cycle});
end

// Dump items leaving the correlator, for a mode change with a dump in flight
int dump_item_channel = -1;
event dump_item_seen;

always @(posedge clk) begin
  if (rst_n && u_dut.u_correlator.item_valid_o && u_dut.u_correlator.item_ready_i &&
      u_dut.u_correlator.item_o.kind == LoopItemRecord && u_dut.u_correlator.item_o.rec.ring == RingDump) begin
    dump_item_channel = int'(u_dut.u_correlator.item_o.rec.record.header.channel);
    ->dump_item_seen;
  end
end

// The time at which a given sample is taken at fe_clk_i
longint unsigned stamp_sample = '1;
real             stamp_time;
bit              stamp_done;
real             fe_edge_time;

always @(posedge fe_clk) fe_edge_time = $realtime;

always @(negedge fe_clk) begin
  if (!stamp_done && stamp_sample != '1 && fe_samples() > stamp_sample) begin
    stamp_time = fe_edge_time;
    stamp_done = 1'b1;
  end
end

task automatic stamp_at(longint unsigned sample);
  /*verilator no_inline_task*/
  stamp_done = 1'b0;
  stamp_sample = sample;
endtask

// ---------------------------------------------------------------- loop status in records
// Measurement record beat 6 (loop engine specification, "Record fields")
function automatic bit status_pll_lock(mgb_record_t meas);
  return meas.beat6[16];
endfunction

function automatic bit status_code_lock(mgb_record_t meas);
  return meas.beat6[17];
endfunction

function automatic bit status_bit_sync(mgb_record_t meas);
  return meas.beat6[18];
endfunction

function automatic bit status_data_bit(mgb_record_t meas);
  return meas.beat6[19];
endfunction

function automatic bit status_data_valid(mgb_record_t meas);
  return meas.beat6[20];
endfunction

function automatic int status_bit_count(mgb_record_t meas);
  return int'(meas.beat6[31:24]);
endfunction

function automatic int status_bit_position(mgb_record_t meas);
  return int'(meas.beat6[36:32]);
endfunction

function automatic int status_bit_edge(mgb_record_t meas);
  return int'(meas.beat6[44:40]);
endfunction

function automatic real status_cn0(mgb_record_t meas);
  return real'(meas.beat6[15:0]) / 256.0;
endfunction

// ---------------------------------------------------------------- satellites and lock
int hw_prns[8] = '{3, 8, 11, 16, 20, 24, 28, 32};

// Satellites with data bits and, if asked, a Doppler drift of alternating sign
task automatic add_hw_sats(int count, real cn0, real drift = 0.0, bit data_on = 1'b1);
  /*verilator no_inline_task*/
  for (int k = 0; k < count; k++)
    add_ca_sat(k, hw_prns[k % 8], -2900.0 + 771.0 * k, cn0, 41.3 + 123.9 * k, drift * ((k % 2) ? -1.0 : 1.0),
               data_on);
endtask

task automatic hw_bring_up(bit fast);
  /*verilator no_inline_task*/
  void'($value$plusargs("loop_trace=%d", loop_trace));
  model.set_option(OptLoopEngine, 1);
  // A stale loop command is reported only with has_command set (the
  // specification, "Commands from the loop engine"), which normal operation
  // never makes. The model's option would also report the rate-less command
  // of a commit's truncated dump.
  model.set_option(OptLoopStaleEvent, 0);
  bring_up(fast);
  write_loop_profiles();
endtask

// Measurements of watched channels are checked against the front-end truth
// from lock_from_sample on, and kept for the status checks
mgb_record_t meas_kept[$];
mgb_record_t dumps_kept[$];

function automatic void watch_lock(int channel, int sat);
  meas_channel_sat[channel] = sat;
endfunction

function automatic void clear_lock_watch();
  foreach (meas_channel_sat[c]) meas_channel_sat[c] = -1;
  meas_checked = 0;
  worst_phase = 0.0;
  worst_code = 0.0;
  lock_from_sample = '1;
endfunction

// +loop_trace=C prints every measurement of channel C against the truth
int loop_trace = -1;

function automatic void trace_meas(mgb_record_t rec);
  int c = int'(rec.header.channel);
  truth_t t;
  real e, ce, rate_hz;
  if (c != loop_trace || meas_channel_sat[c] < 0) return;
  t = truth_at(meas_channel_sat[c], rec.beat1);
  e = t.carrier_phase - real'(rec.beat2[31:0]) / 4294967296.0;
  e = e - 0.5 * $floor(2.0 * e + 0.5);
  ce = t.code_phase - (real'(rec.beat4[55:32]) + real'(rec.beat4[31:0]) / 4294967296.0);
  if (ce > 511.5) ce -= 1023.0;
  if (ce < -511.5) ce += 1023.0;
  rate_hz = real'($signed(rec.beat3[31:0])) / 4294967296.0 * fs_model;
  $display("TRACE ch=%0d n=%0d dfreq=%0.2f phase=%0.3f code=%0.4f cn0=%0.2f pll=%0d code_lock=%0d sync=%0d fll=%0d",
           c, rec.beat1, rate_hz - t.doppler, e, ce, status_cn0(rec), status_pll_lock(rec), status_code_lock(rec),
           status_bit_sync(rec), rec.beat6[21]);
endfunction

function automatic void take_loop_records();
  while (seen_meas.size() > 0) begin
    mgb_record_t rec = seen_meas.pop_front();
    meas_kept.push_back(rec);
    trace_meas(rec);
    check_lock(rec);
  end
  while (seen_dumps.size() > 0) dumps_kept.push_back(seen_dumps.pop_front());
endfunction

task automatic run_checked(longint unsigned blocks);
  /*verilator no_inline_task*/
  longint unsigned stop = last_block_done + blocks;
  while (last_block_done < stop) begin
    run_blocks(1);
    take_loop_records();
  end
endtask

task automatic finish_checked();
  /*verilator no_inline_task*/
  finish_stream();
  take_loop_records();
endtask

// ---------------------------------------------------------------- C/N0 against the truth
// The specification bounds the estimate for windows of 32 updates or more
localparam int Cn0Window = 5;

// Bias and spread of one window with cn0_window = 5, from the loop engine
// specification's section "C/N0 estimate", by integration (1, 2, 4, 5, 10
// and 20 periods) and C/N0 (30 to 50 dB-Hz in 5 dB steps), for windows of
// N-period integrations and for the edge search's one-period windows (row
// 0 unused there)
real cn0_spec_bias[6][5] = '{'{-0.18, 0.01, 0.02, -0.01, 0.01}, '{-0.04, 0.01, -0.01, 0.02, 0.02},
                             '{-0.05, 0.03, 0.02, 0.01, -0.01}, '{-0.02, 0.03, -0.02, -0.01, 0.02},
                             '{0.01, 0.03, -0.02, -0.01, 0.02}, '{0.01, 0.01, 0.02, 0.00, -0.01}};
real cn0_spec_spread[6][5] = '{'{1.94, 0.58, 0.44, 0.41, 0.39}, '{1.05, 0.64, 0.59, 0.57, 0.54},
                               '{1.05, 0.85, 0.82, 0.79, 0.78}, '{1.43, 1.19, 1.12, 1.12, 1.14},
                               '{1.26, 1.19, 1.12, 1.13, 1.11}, '{1.21, 1.15, 1.12, 1.14, 1.13}};
real cn0_search_bias[6][5] = '{'{-0.18, 0.01, 0.02, -0.01, 0.01}, '{-0.21, 0.01, -0.00, -0.00, 0.02},
                               '{-0.14, -0.03, -0.01, -0.02, 0.01}, '{-0.10, 0.03, 0.01, 0.00, 0.01},
                               '{0.07, 0.04, 0.01, 0.02, 0.02}, '{0.29, 0.13, 0.07, 0.02, 0.03}};
real cn0_search_spread[6][5] = '{'{1.94, 0.58, 0.44, 0.41, 0.39}, '{2.25, 0.57, 0.43, 0.41, 0.38},
                                 '{1.79, 0.57, 0.43, 0.40, 0.39}, '{2.04, 0.58, 0.44, 0.40, 0.38},
                                 '{1.34, 0.57, 0.44, 0.40, 0.39}, '{1.62, 0.56, 0.44, 0.40, 0.38}};

// The C/N0 of the prompt is the signal's less the correlator's losses. The
// dithered carrier table loses 0.39 dB against an exact replica at an evenly
// sweeping phase (the specification, "Carrier NCO"), and the 4-bit samples
// of a 6-level noise keep a gain of 0.988 against an rms of 5.962, 0.050 dB
// (by integration over the Gaussian noise). The other satellites add their
// power to the noise, and the code offset of the prompt takes 1 - |tau| off
// the amplitude.
localparam real CarrierTableLoss = 0.39;
localparam real QuantizationLoss = 0.050;

// The front-end model's noise, per component, which no top-level test changes
localparam real FrontEndNoiseSigma = 6.0;

// The status check averages this many of a channel's last C/N0 windows
localparam int StatusWindows = 4;

// Satellites a test has switched off, left out of the other satellites' noise
bit sat_removed[int];

function automatic void set_sat_enable(int sat, bit on);
  void'(mgb_fe_sat_enable(fe_handle, sat, on));
  sat_removed[sat] = !on;
endfunction

// C/N0 of a satellite in the front-end model, from its amplitude
function automatic real front_end_cn0(int sat);
  real amplitude = mgb_fe_sat_amplitude(fe_handle, sat);
  return 10.0 * $log10(amplitude * amplitude * fs_model / (2.0 * FrontEndNoiseSigma * FrontEndNoiseSigma));
endfunction

// The prompt's C/N0 of a satellite, for a given loss from the code offset
function automatic real prompt_cn0_of(int sat, real offset_loss);
  real others = 0.0;
  for (int s = 0; s < 16; s++)
    if (s != sat && mgb_fe_code_length(fe_handle, s) > 0 && !(sat_removed.exists(s) && sat_removed[s]))
      others += 10.0 ** (front_end_cn0(s) / 10.0);
  return front_end_cn0(sat) - CarrierTableLoss - QuantizationLoss - 10.0 * $log10(1.0 + others / fs_model) +
         offset_loss;
endfunction

// Mean error of the last StatusWindows C/N0 windows of a channel against
// the prompt's C/N0, within the specification's bias bound plus three
// times the root of the windows' summed squared spreads over K. A window
// at 0 counts in the mean, where the specification's bound leaves it out.
// A window closes where the reported value changes, and it is an
// edge-search window (one-period integrations) when the channel integrates
// more than one period and has not reported bit sync there. The code offset is taken
// over the integrations of each window. The integration length comes from
// the spacing of the channel's last dumps. The tables hold windows of
// 2^(5 + e) updates (cn0_window 5 with cn0_extend set), and the profiles
// here leave cn0_extend clear, so a spread is scaled by
// sqrt(2^(5 + e - w)).
function automatic void check_cn0_status(int c, int sat, int window = Cn0Window);
  int closes[$];
  int mine[$];
  longint unsigned dump_last = 0, dump_before = 0;
  real last_value = 0.0, mean = 0.0, loss = 0.0, squares = 0.0, truth, limit, bias, bound;
  real spreads[$];
  bit searches[$];
  real length = real'(mgb_fe_code_length(fe_handle, sat));
  int periods, row, column, n = 0, searched = 0;
  foreach (meas_kept[k]) begin
    if (int'(meas_kept[k].header.channel) != c) continue;
    mine.push_back(k);
    if (status_cn0(meas_kept[k]) != last_value) closes.push_back(mine.size() - 1);
    last_value = status_cn0(meas_kept[k]);
  end
  foreach (dumps_kept[k])
    if (int'(dumps_kept[k].header.channel) == c && dumps_kept[k].header.flags == 0) begin
      dump_before = dump_last;
      dump_last = dumps_kept[k].beat1;
    end
  if (closes.size() < StatusWindows || dump_before == 0) begin
    fail($sformatf("channel %0d: %0d C/N0 windows closed, the status check needs %0d", c, closes.size(),
                   StatusWindows));
    return;
  end
  periods = $rtoi(real'(dump_last - dump_before) / fs_model * 1.0e3 + 0.5);
  row = cn0_row(periods);
  for (int k = closes.size() - StatusWindows; k < closes.size(); k++) begin
    mgb_record_t close_record = meas_kept[mine[closes[k]]];
    bit search = periods > 1 && !status_bit_sync(close_record);
    int span_periods = search ? 1 : periods;
    longint unsigned span = longint'(real'(2 ** window) * span_periods * 1.0e-3 * fs_model);
    mean += status_cn0(close_record);
    searches.push_back(search);
    searched += search;
    foreach (mine[j]) begin
      mgb_record_t m = meas_kept[mine[j]];
      truth_t t;
      real tau;
      if (m.beat1 > close_record.beat1 || m.beat1 + span < close_record.beat1) continue;
      t = truth_at(sat, m.beat1);
      tau = t.code_phase - (real'(m.beat4[55:32]) + real'(m.beat4[31:0]) / 4294967296.0);
      tau = tau - length * $floor(tau / length + 0.5);
      loss += 20.0 * $log10(1.0 - fabs(tau));
      n++;
    end
  end
  mean /= StatusWindows;
  if (n == 0) begin
    fail($sformatf("channel %0d: no measurement inside its last C/N0 windows", c));
    return;
  end
  truth = prompt_cn0_of(sat, loss / n);
  column = cn0_column(truth);
  foreach (searches[k]) begin
    real spread = (searches[k] ? cn0_search_spread[row][column] : cn0_spec_spread[row][column]) *
                  $sqrt(2.0 ** (window_log2(5, searches[k] ? 1 : periods, 1'b1) - window));
    squares += spread * spread;
  end
  bias = mean - truth;
  bound = (truth < 32.5 ? 0.6 : 0.3);
  limit = bound + 3.0 * $sqrt(squares) / real'(StatusWindows);
  $display("CN0_STATUS channel=%0d sat=%0d prompt=%0.2f periods=%0d window=%0d windows=%0d searched=%0d mean=%0.2f error=%0.2f bound=%0.2f",
           c, sat, truth, periods, 2 ** window, StatusWindows, searched, mean, bias, limit);
  if (fabs(bias) > limit)
    fail($sformatf("channel %0d: mean C/N0 %0.2f dB-Hz over its last %0d windows, the prompt has %0.2f, error %0.2f dB past %0.2f dB",
                   c, mean, StatusWindows, truth, bias, limit));
endfunction

// The last measurement of every watched channel reports PLL and code lock,
// and its C/N0 windows pass the status check
function automatic void check_final_status(int window = Cn0Window);
  mgb_record_t last[int];
  foreach (meas_kept[k]) last[int'(meas_kept[k].header.channel)] = meas_kept[k];
  for (int c = 0; c < MaxChannels; c++) begin
    if (meas_channel_sat[c] < 0) continue;
    if (!last.exists(c)) begin
      fail($sformatf("channel %0d: no measurement", c));
      continue;
    end
    expect_true(status_pll_lock(last[c]), $sformatf("channel %0d: PLL lock not reported at the end", c));
    expect_true(status_code_lock(last[c]), $sformatf("channel %0d: code lock not reported at the end", c));
    check_cn0_status(c, meas_channel_sat[c], window);
  end
endfunction

// ---------------------------------------------------------------- loop_latency_64
// All 64 channels dump at sample 0 of one block at 40.96 Msps, the worst
// place for the epoch. Each command must reach the correlator within 35 us
// of that sample arriving at fe_clk_i, and its rates must be the ones in
// force in the next block, which the measurement at that block's sample 0
// shows.
task automatic test_loop_latency_64();
  /*verilator no_inline_task*/
  longint unsigned done_first, done, epoch_block;
  real latency[MaxChannels];
  bit got[MaxChannels];
  mgb_loop_cmd_t first_cmd[MaxChannels];
  real worst = 0.0;
  int worst_channel = -1;
  int meas_found = 0;
  string line;
  select_front_end(1'b0);
  add_ca_sats(8);
  hw_bring_up(1'b0);
  read_block_index(done_first);
  epoch_block = done_first + 170;
  for (int c = 0; c < 64; c++) begin
    wait_commit_room();
    read_block_index(done);
    commit_hw_epoch(c, 1 + c % 32, done + 8, 512 * epoch_block, -3000.0 + 97.0 * c, 1, c % 2);
  end
  read_block_index(done);
  if (done + 8 + 81 > epoch_block)
    fail($sformatf("commits done at block %0d, too late for the epoch block %0d", done, epoch_block));
  wait_channels_enabled(64);
  set_epochs(1'b1, 512 * (epoch_block + 1), 40960 * 16);
  stamp_at(512 * epoch_block);
  cmd_watch = 1'b1;
  while (!stamp_done) run_blocks(1);
  run_blocks(6);
  cmd_watch = 1'b0;
  foreach (cmds_seen[k]) begin
    int c = int'(cmds_seen[k].cmd.channel);
    if (got[c] || cmds_seen[k].at < stamp_time) continue;
    got[c] = 1'b1;
    first_cmd[c] = cmds_seen[k].cmd;
    latency[c] = (cmds_seen[k].at - stamp_time) / 1000.0;
    if (latency[c] > worst) begin
      worst = latency[c];
      worst_channel = c;
    end
  end
  line = "LOOP_LATENCY_US";
  for (int c = 0; c < 64; c++) begin
    if (!got[c]) fail($sformatf("channel %0d: no command after its dump at block %0d", c, epoch_block));
    else begin
      expect_true(first_cmd[c].has_command, $sformatf("channel %0d: the command after a valid dump has no rates", c));
      if (latency[c] > 35.0)
        fail($sformatf("channel %0d: command %0.2f us after the epoch sample, over 35 us", c, latency[c]));
    end
    line = {line, $sformatf(" ch%0d=%0.3f", c, got[c] ? latency[c] : -1.0)};
  end
  $display("LOOP_LATENCY_US worst=%0.3f channel=%0d", worst, worst_channel);
  $display("%s", line);
  finish_stream();
  // rates in force in the block after the dump
  foreach (seen_meas[k]) begin
    mgb_record_t rec = seen_meas[k];
    int c = int'(rec.header.channel);
    if (rec.beat1 != 512 * (epoch_block + 1) || !got[c]) continue;
    meas_found++;
    if (rec.beat3[31:0] != first_cmd[c].carrier_rate || rec.beat3[63:32] != first_cmd[c].code_rate)
      fail($sformatf("channel %0d: block %0d runs at carrier %08h code %08h, the command after its dump gave %08h %08h",
                     c, epoch_block + 1, rec.beat3[31:0], rec.beat3[63:32], first_cmd[c].carrier_rate,
                     first_cmd[c].code_rate));
  end
  expect_true(meas_found == 64, $sformatf("%0d measurements in the block after the dumps, expected 64", meas_found));
  expect_true(matched[0] >= 64, "too few dumps");
endtask

// ---------------------------------------------------------------- meas_latency_hw
// 64 hardware-loop channels latch on a block's sample 0 and dump in the same
// block, with a 1 us write round trip and random backpressure. The last
// measurement record's B response must come within 50 us of the epoch sample.
task automatic test_meas_latency_hw();
  /*verilator no_inline_task*/
  longint unsigned done_first, done, epoch_sample;
  real last_b = 0.0;
  int unsigned found = 0;
  select_front_end(1'b0);
  add_ca_sats(8);
  hw_bring_up(1'b0);
  read_block_index(done_first);
  epoch_sample = 512 * (done_first + 170);
  for (int c = 0; c < 64; c++) begin
    wait_commit_room();
    read_block_index(done);
    commit_hw_epoch(c, 1 + c % 32, done + 8, epoch_sample + 114 + 3 * c, -3000.0 + 97.0 * c, 1, c % 2);
  end
  read_block_index(done);
  if (done + 8 + 81 > done_first + 170)
    fail($sformatf("commits done at block %0d, too late for the dump block %0d", done, done_first + 170));
  wait_channels_enabled(64);
  void'(mem.set_latency(480, 480));
  mem.aw_ready_percent = 60;
  mem.w_ready_percent = 60;
  sync_lag = 8;
  set_epochs(1'b1, epoch_sample, 40960 * 8);
  stamp_at(epoch_sample);
  while (!stamp_done) run_blocks(1);
  run_blocks(30);
  finish_stream();
  foreach (seen_meas[k]) if (seen_meas[k].beat1 == epoch_sample) found++;
  if (meas_landed.exists(epoch_sample)) last_b = meas_landed[epoch_sample];
  $display("MEAS_LATENCY_US last_b=%0.3f records=%0d", (last_b - stamp_time) / 1000.0, found);
  expect_true(found == 64, $sformatf("%0d measurement records at the epoch, expected 64", found));
  expect_true(last_b > stamp_time, "no B response time for the epoch's measurement records");
  expect_true(last_b - stamp_time < 50000.0, "measurement records reach memory later than 50 us after the epoch");
  expect_true(mem.worst_latency >= 480, "memory never ran at its worst latency");
  expect_true(matched[0] >= 64, "too few dumps");
endtask

// ---------------------------------------------------------------- pull_in
// Acquisition-grade starts on satellites with Doppler drift and a receiver
// clock 0.8 ppm fast, pulled in by the FLL-assisted profile. Every channel
// must lock. Four blocks make a millisecond at the low rate.
task automatic run_pull_in(real ferr[6], real cerr[6], int profile = ProfilePullIn);
  /*verilator no_inline_task*/
  longint unsigned done, target;
  select_front_end(1'b1);
  mgb_fe_set_clock(u_fe_fast.handle, 0.8);
  add_hw_sats(6, 45.0, 4.0);
  void'(mgb_fe_sat_dynamics(fe_handle, 2, -1200.0, 2.0, 0.5, -1));
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  for (int k = 0; k < 6; k++) begin
    commit_hw(3 * k + 1, k, hw_prns[k], target, ferr[k], cerr[k], 1, profile);
    watch_lock(3 * k + 1, k);
  end
  set_epochs(1'b1, 512 * (target + 4) + 203, 2048);
  // the specification bounds the second-order pull-in at 1 s
  lock_from_sample = 512 * (target + 4400);
  watchdog_fe = 64'd6_000_000;
  watchdog_core = 64'd18_000_000;
  run_checked(test_blocks(6400));
  finish_checked();
  check_final_status();
  note($sformatf("pull-in: %0d measurements checked, worst phase %0.3f cycles, worst code %0.3f chips",
                 meas_checked, worst_phase, worst_code));
  expect_true(meas_checked > 6 * 100, "too few measurements checked for lock");
endtask

// Errors up to 230 Hz and 0.4 chip
task automatic test_pull_in();
  /*verilator no_inline_task*/
  real ferr[6] = '{210.0, -230.0, 180.0, -200.0, 150.0, -120.0};
  real cerr[6] = '{0.4, -0.4, 0.3, -0.35, -0.4, 0.25};
  run_pull_in(ferr, cerr);
endtask

// 240 Hz either way, the worst residual of the acquisition grid's 500 Hz
// bins. The folded cross-dot turns over at 250 Hz for 1 ms integrations,
// which the pull-in profile's whole-cycle angle avoids.
task automatic test_pull_in_edge();
  /*verilator no_inline_task*/
  real ferr[6] = '{240.0, -240.0, 240.0, -240.0, 240.0, -240.0};
  real cerr[6] = '{0.4, -0.4, 0.3, -0.35, -0.4, 0.25};
  run_pull_in(ferr, cerr, ProfilePullIn);
endtask

// ---------------------------------------------------------------- hw_epoch_edge
// Near zero Doppler a C/A period is four blocks at the low rate, so a tracked
// satellite keeps its code epoch on one block offset: the last sample, the
// first, and between lanes. Measurement epochs land there too. A Doppler of
// 10 Hz moves the epoch by about 0.01 sample a second.
task automatic test_hw_epoch_edge();
  /*verilator no_inline_task*/
  longint unsigned done, target;
  int offsets[4] = '{511, 0, 8 * 17 + 5, 8 * 40 + 3};
  select_front_end(1'b1);
  for (int k = 0; k < 4; k++) begin
    // the code crosses its period a fifth of a sample before the epoch
    // sample, and each satellite is a block later than the one before
    add_ca_sat(k, hw_prns[k], 10.0, 45.0, 1023.0 * (1.0 - (offsets[k] - 0.2) / 2048.0) + 255.75 * k, 0.0);
  end
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  // channels 2 and 3 run the third-order PLL with a second-order DLL
  for (int k = 0; k < 4; k++) begin
    commit_hw(k, k, hw_prns[k], target, 3.0, 0.05, 1, k < 2 ? ProfileTrack : ProfileThird);
    watch_lock(k, k);
  end
  set_epochs(1'b1, 512 * (target + 8) + 511, 2048 * 3 + 512 + 0);
  lock_from_sample = 512 * (target + 800);
  run_checked(test_blocks(1000));
  finish_checked();
  count_edge_dumps(offsets);
  check_final_status();
endtask

function automatic void count_edge_dumps(int offsets[4]);
  int hits[4];
  foreach (dumps_kept[k]) begin
    int c = int'(dumps_kept[k].header.channel);
    if (c < 4 && int'(dumps_kept[k].beat1 % 512) == offsets[c]) hits[c]++;
  end
  for (int c = 0; c < 4; c++) begin
    note($sformatf("channel %0d: %0d dumps at block offset %0d", c, hits[c], offsets[c]));
    expect_true(hits[c] > 50, $sformatf("channel %0d: too few dumps at block offset %0d", c, offsets[c]));
  end
endfunction

// ---------------------------------------------------------------- hw_rate_epoch
// A 255-chip code at the C/A chip rate has an epoch nearly every block, so
// the rates from a dump apply in a block that holds a code epoch. With two
// periods an integration lasts about two blocks. A measurement epoch sits in
// every block as well.
task automatic test_hw_rate_epoch();
  /*verilator no_inline_task*/
  longint unsigned done, target;
  mgb_signal_t s;
  int with_epoch = 0;
  select_front_end(1'b1);
  for (int k = 0; k < 3; k++) begin
    void'(mgb_fe_sat_lfsr(fe_handle, k, 8, 32'hb8, 32'(1 + 17 * k), 0, 0, 0, 0, 0, 255));
    void'(mgb_fe_sat_signal(fe_handle, k, 50.0, CaChipRate, 10.0 + 70.0 * k, 0.2 * k, 0, 1 << 30));
    void'(mgb_fe_sat_dynamics(fe_handle, k, 600.0 - 500.0 * k, 1.0, 0.0, -1));
  end
  hw_bring_up(1'b1);
  s = '0;
  s.code_length = 255;
  s.lfsr1_length = 8;
  s.lfsr1_taps = 32'hb8;
  set_signal(1, s);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  for (int k = 0; k < 3; k++) begin
    mgb_commit_req_t req;
    truth_t t = truth_at(k, 512 * target);
    req = '0;
    req.op = CommitAdd;
    req.channel = 6'(2 * k);
    req.start = 1'b1;
    req.target = 55'(target);
    req.cfg = hw_cfg(1, 2, ProfileHalf);
    req.cfg.signal = 3'd1;
    req.cfg.lfsr1_init = 32'(1 + 17 * k);
    req.cfg.lfsr2_init = '0;
    req.track.code_index = 24'($rtoi($floor(t.code_phase)));
    req.track.code_frac = 32'(longint'((t.code_phase - $floor(t.code_phase)) * 4294967296.0));
    req.track.code_rate = code_rate_of(t.code_rate, fs_model);
    req.track.carrier_rate = carrier_rate_of(t.doppler + 3.0, fs_model);
    req.track.carrier_phase = 64'(longint'(frac_of(t.carrier_phase + 0.05) * 4294967296.0));
    req.track.int_count = 8'd2;
    model.fill_lfsr(req);
    wait_commit_room();
    commit_channel(req);
  end
  set_epochs(1'b1, 512 * (target + 4) + 77, 512);
  run_checked(test_blocks(600));
  finish_checked();
  // dumps whose next block holds a code epoch of the same channel
  foreach (dumps_kept[k]) begin
    longint unsigned next_epoch = dumps_kept[k].beat1 + 510;
    if (next_epoch / 512 == dumps_kept[k].beat1 / 512 + 1) with_epoch++;
  end
  note($sformatf("%0d dumps, %0d with a code epoch in the block their rates apply in", dumps_kept.size(), with_epoch));
  expect_true(with_epoch > 50, "too few rate updates in a block with a code epoch");
  expect_true(matched[1] > 300, "too few measurements");
endtask

// ---------------------------------------------------------------- hw_handover
// A locked hardware-loop channel is handed to another PRN at another Doppler
// by a commit and must lock on it (R2). Until its first dump after the commit
// the channel reports the state of a loop-init, which holds nothing of the old
// track. A channel started right after reset has no earlier loop state either.
task automatic test_hw_handover();
  /*verilator no_inline_task*/
  longint unsigned done, target, handover;
  int init_seen = 0;
  select_front_end(1'b1);
  add_hw_sats(4, 46.0, 1.5);
  void'(mgb_fe_sat_dynamics(fe_handle, 0, 3000.0, 1.0, 0.0, -1));
  void'(mgb_fe_sat_dynamics(fe_handle, 3, -4000.0, -1.0, 0.0, -1));
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  commit_hw(7, 0, hw_prns[0], target, 4.0, 0.1, 1, ProfileTrack);
  commit_hw(8, 1, hw_prns[1], target, 200.0, 0.3, 1, ProfilePullIn);
  watch_lock(7, 0);
  watch_lock(8, 1);
  set_epochs(1'b1, 512 * (target + 4) + 5, 2048);
  lock_from_sample = 512 * (target + 1000);
  run_checked(test_blocks(1200));
  // hand channel 7 over to satellite 3 with an acquisition-grade estimate
  read_block_index(done);
  handover = done + 6;
  meas_channel_sat[7] = -1;
  commit_hw(7, 3, hw_prns[3], handover, -150.0, 0.3, 1, ProfilePullIn);
  run_checked(8);
  watch_lock(7, 3);
  lock_from_sample = 512 * (handover + 1200);
  run_checked(test_blocks(1500));
  finish_checked();
  // a channel's first boundary after a commit makes no dump, so the
  // measurements up to its first dump show the loop-init state
  foreach (meas_kept[k]) begin
    mgb_record_t rec = meas_kept[k];
    if (rec.header.channel != 7 || rec.beat1 < 512 * handover || rec.beat1 >= 512 * (handover + 4)) continue;
    init_seen++;
    if (rec.beat6 != 0) fail($sformatf("channel 7 loop status %016h right after the handover, expected the cleared state",
                                       rec.beat6));
  end
  expect_true(init_seen > 0, "no measurement of channel 7 right after the handover");
  check_final_status();
endtask

// ---------------------------------------------------------------- hw_fe_overflow
// The crossing overflows twice during FLL pull-in, so blocks are lost and
// dumps come out invalid. The short path must keep the FLL from using a
// stale reference, and every channel must still lock (R5).
task automatic test_hw_fe_overflow();
  /*verilator no_inline_task*/
  longint unsigned done, target, first, last;
  select_front_end(1'b1);
  add_hw_sats(4, 45.0, 2.0);
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  for (int k = 0; k < 4; k++) begin
    commit_hw(k, k, hw_prns[k], target, (k % 2) ? -200.0 : 200.0, 0.2, 1, ProfilePullIn);
    watch_lock(k, k);
  end
  set_epochs(1'b1, 512 * (target + 4) + 17, 2048);
  for (int n = 0; n < 2; n++) begin
    run_checked(24 + 40 * n);
    first = fe_samples();
    core_gate = 1'b1;
    fe_cycles(700 + 900 * n);
    core_gate = 1'b0;
    last = fe_samples();
    allow_lost(model_epoch, first / 512 - 1, last / 512 + 8);
  end
  lock_from_sample = 512 * (target + 1400);
  run_checked(test_blocks(1800));
  finish_checked();
  expect_counter(RegFifoDrops, "FIFO_DROPS", 1'b1);
  expect_true(blocks_lost > 0, "no block lost in the overflows");
  check_invalid_dumps();
  check_final_status();
endtask

function automatic void check_invalid_dumps();
  int invalid = 0;
  foreach (dumps_kept[k]) if (dumps_kept[k].header.flags[DumpFlagInvalid]) invalid++;
  note($sformatf("%0d invalid dumps through the short path", invalid));
  expect_true(invalid >= 4, "too few invalid dumps");
endfunction

// ---------------------------------------------------------------- hw_data_bit
// Integrations of four and five code periods whose boundaries sit one and two
// periods after the bit edges, so a data bit flips inside some of them until
// the realignment. The loops must hold lock, bit sync must be declared with a
// realigning command, no bit edge may fall inside an integration after it,
// and the data bits must match the transmitted ones.
task automatic commit_off_edge(int channel, int sat, int periods, int offset, int profile,
                               longint unsigned target);
  /*verilator no_inline_task*/
  mgb_commit_req_t req;
  truth_t t = truth_at(sat, 512 * target);
  longint unsigned next_epoch = longint'($ceil(t.chips / 1023.0));
  int count = 1;
  // the boundary epoch m satisfies m mod periods == offset
  while (((next_epoch + count - 1) % periods) != offset) count++;
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(channel);
  req.start = 1'b1;
  req.target = 55'(target);
  req.cfg = hw_cfg(hw_prns[sat], periods, profile);
  req.track = track_for(sat, target, 2.0, 0.05, 0.05);
  req.track.int_count = 8'(count);
  model.fill_lfsr(req);
  wait_commit_room();
  commit_channel(req);
endtask

task automatic test_hw_data_bit();
  /*verilator no_inline_task*/
  longint unsigned done, target;
  int straddles = 0;
  int aligns[int];
  select_front_end(1'b1);
  add_hw_sats(2, 50.0, 0.5);
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  commit_off_edge(0, 0, 4, 1, ProfileFour, target);
  commit_off_edge(1, 1, 5, 2, ProfileFive, target);
  watch_lock(0, 0);
  watch_lock(1, 1);
  set_epochs(1'b1, 512 * (target + 4) + 300, 2048);
  lock_from_sample = 512 * (target + 2400);
  cmd_watch = 1'b1;
  run_checked(test_blocks(4000));
  cmd_watch = 1'b0;
  finish_checked();
  // The edge search runs one-period integrations (int_count 1), and the
  // declaring dump is one of them, one period after the edge, so its
  // realigning count is ((19 - 1) mod N) + 1 (loop engine specification,
  // "Realignment").
  foreach (cmds_seen[k]) begin
    int c = int'(cmds_seen[k].cmd.channel);
    if (!cmds_seen[k].cmd.align || c > 1) continue;
    aligns[c] = int'(cmds_seen[k].cmd.int_count);
  end
  foreach (dumps_kept[k]) begin
    mgb_record_t rec = dumps_kept[k];
    int c = int'(rec.header.channel);
    int periods = c == 0 ? 4 : 5;
    if (rec.header.flags != 0 || rec.beat1 < 512 * target + periods * 2048) continue;
    if (truth_at(c, rec.beat1 - periods * 2046).data != truth_at(c, rec.beat1 - 2).data) straddles++;
  end
  note($sformatf("%0d dumps hold a data-bit transition", straddles));
  expect_true(straddles > 0, "no integration held a data-bit transition before the realignment");
  for (int c = 0; c < 2; c++) begin
    int periods = c == 0 ? 4 : 5;
    if (!aligns.exists(c)) fail($sformatf("channel %0d: no realigning command", c));
    else if (aligns[c] != (18 % periods) + 1)
      fail($sformatf("channel %0d: last realigning command has int_count %0d, expected %0d", c, aligns[c],
                     (18 % periods) + 1));
    check_data_bits(c, c, 1'b0);
    check_edges_on_boundaries(c, c, periods);
  end
  check_final_status();
endtask

// ---------------------------------------------------------------- hw_mode_switch
// A channel tracks by host commands while its satellite drifts away from the
// committed rates, then moves to hardware loops with a dump in flight and
// must keep lock from its current rates. Later it goes back to software
// loops with a dump in flight, whose command still applies at the visit of
// the change. Refusals of the loop-mode register are checked on the way.
task automatic test_hw_mode_switch();
  /*verilator no_inline_task*/
  longint unsigned done, target, now;
  bit [31:0] status;
  int c = 2;
  select_front_end(1'b1);
  add_hw_sats(2, 47.0, 0.0);
  void'(mgb_fe_sat_dynamics(fe_handle, 0, -1500.0, 20.0, 0.0, -1));
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  commit_hw(c, 0, hw_prns[0], target, 2.0, 0.02, 1, ProfileTrack, 1'b0, 0.03);
  commit_hw(5, 1, hw_prns[1], target, 3.0, 0.05, 1, ProfileTrack);
  loops[c].active = 1'b1;
  loops[c].sat = 0;
  loops[c].freq = truth_at(0, 512 * target).doppler + 2.0;
  loops[c].freq_int = loops[c].freq;
  watch_lock(c, 0);
  watch_lock(5, 1);
  set_epochs(1'b1, 512 * (target + 4) + 301, 2048);
  set_loop_mode(9, 1'b1, AxilSlvErr);
  lock_from_sample = 512 * (target + 640);
  // software loops for 400 ms, the Doppler moves 8 Hz
  while (last_block_done < target + 1600) begin
    run_blocks(1);
    sw_loop_update(c);
    take_loop_records();
  end
  loops[c].active = 1'b0;
  do begin
    run_blocks(1);
    take_loop_records();
    read_block_index(now);
  end while (loops[c].pending_target > now);
  issue_command(5, carrier_rate_of(0.0, fs_model), code_rate_of(CaChipRate, fs_model), now + 3, 1'b0,
                AxilSlvErr);
  // to hardware loops with a dump of the channel in the loop engine
  switch_in_flight(c, 1'b1);
  set_loop_mode(c, 1'b1, AxilSlvErr);
  run_checked(8);
  reg_read(RegChanStatusBase + 16'(4 * c), status);
  expect_true(status[ChanStatusHwLoopBit], "CHAN_STATUS.HW_LOOP low after the change to hardware loops");
  run_checked(test_blocks(1200));
  // and back, again with a dump in flight
  switch_in_flight(c, 1'b0);
  run_checked(8);
  reg_read(RegChanStatusBase + 16'(4 * c), status);
  expect_true(!status[ChanStatusHwLoopBit], "CHAN_STATUS.HW_LOOP high after the change to software loops");
  meas_channel_sat[c] = -1;
  run_checked(40);
  finish_checked();
  expect_true(mode_changes_posted == 2, $sformatf("%0d loop-mode changes reached the model, expected 2",
                                                  mode_changes_posted));
  check_mode_events(c);
  check_rate_after_switch(c, 0);
endtask

// The first hardware-loop measurement runs near the satellite's Doppler, not
// at the committed rate
function automatic void check_rate_after_switch(int c, int sat);
  longint unsigned from = '1;
  foreach (seen_events[k])
    if (int'(seen_events[k].header.channel) == c && seen_events[k].beat2[7:0] == EvLoopMode &&
        seen_events[k].beat3[0] && from == '1)
      from = 512 * seen_events[k].beat1;
  foreach (meas_kept[k]) begin
    mgb_record_t rec = meas_kept[k];
    real rate_hz, truth_hz;
    if (int'(rec.header.channel) != c || rec.beat1 < from) continue;
    rate_hz = real'($signed(rec.beat3[31:0])) / 4294967296.0 * fs_model;
    truth_hz = truth_at(sat, rec.beat1).doppler;
    note($sformatf("channel %0d: first hardware-loop measurement at %0.2f Hz, satellite at %0.2f Hz", c, rate_hz,
                   truth_hz));
    expect_true(fabs(rate_hz - truth_hz) < 3.0, "the change to hardware loops did not start from the current rates");
    return;
  end
  fail($sformatf("channel %0d: no measurement after the change to hardware loops", c));
endfunction

// Writes LOOP_MODE as soon as a dump of the channel leaves the correlator
task automatic switch_in_flight(int c, bit hw);
  /*verilator no_inline_task*/
  int unsigned tries = 0;
  do begin
    @(dump_item_seen);
    tries++;
  end while (dump_item_channel != c && tries < 100000);
  if (dump_item_channel != c) fail($sformatf("no dump of channel %0d seen", c));
  set_loop_mode(c, hw);
endtask

// The host loop of the software-loop tests for one channel, with tap 1 as
// early (ahead on the code) as the loop engine reads it
task automatic sw_loop_update(int c);
  /*verilator no_inline_task*/
  longint unsigned done;
  while (seen_dumps.size() > 0) begin
    mgb_record_t rec = seen_dumps.pop_front();
    real i_p, q_p, e_mag, l_mag, phase_error, code_error, w0;
    dumps_kept.push_back(rec);
    if (int'(rec.header.channel) != c || rec.header.flags != 0 || !loops[c].active) continue;
    i_p = acc_of(rec.beat4[31:0]);
    q_p = acc_of(rec.beat4[63:32]);
    e_mag = $sqrt(acc_of(rec.beat3[31:0]) ** 2 + acc_of(rec.beat3[63:32]) ** 2);
    l_mag = $sqrt(acc_of(rec.beat5[31:0]) ** 2 + acc_of(rec.beat5[63:32]) ** 2);
    phase_error = (i_p == 0.0) ? 0.0 : $atan(q_p / i_p) / (2.0 * 3.14159265358979);
    code_error = (e_mag + l_mag) > 0 ? 0.75 * (e_mag - l_mag) / (e_mag + l_mag) : 0.0;
    w0 = pll_bandwidth / 0.53;
    loops[c].freq_int += w0 * w0 * 1.0e-3 * phase_error;
    loops[c].freq = loops[c].freq_int + 1.414 * w0 * phase_error;
    loops[c].code_rate = CaChipRate * (1.0 + loops[c].freq / 1575.42e6) + 4.0 * dll_bandwidth * code_error;
    loops[c].want = 1'b1;
  end
  read_block_index(done);
  if (!loops[c].active || !loops[c].want || loops[c].pending_target > done) return;
  loops[c].pending_target = done + 3;
  loops[c].want = 1'b0;
  issue_command(c, carrier_rate_of(loops[c].freq, fs_model), code_rate_of(loops[c].code_rate, fs_model), done + 3);
endtask

function automatic void check_mode_events(int c);
  int changes = 0;
  int stale = 0;
  foreach (seen_events[k]) begin
    if (int'(seen_events[k].header.channel) != c) continue;
    if (seen_events[k].beat2[7:0] == EvLoopMode) changes++;
    if (seen_events[k].beat2[7:0] == EvCommandStale) stale++;
  end
  note($sformatf("channel %0d: %0d loop-mode events, %0d stale commands", c, changes, stale));
  expect_true(changes == 2, "loop-mode events missing");
endfunction

// ---------------------------------------------------------------- bit_sync
// Bit sync and data bits against the front-end truth, with one code period
// per integration. After sync the bit position of every dump is the edge
// exactly when the dump's boundary is a true bit edge, and the data bits
// equal the transmitted ones or all their complements (the Costas
// ambiguity).
task automatic test_bit_sync();
  /*verilator no_inline_task*/
  longint unsigned done, target;
  select_front_end(1'b1);
  add_hw_sats(3, 45.0, 1.0);
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  for (int k = 0; k < 3; k++) begin
    commit_hw(k + 10, k, hw_prns[k], target, 4.0 - 4.0 * k, 0.1, 1, ProfileTrack);
    watch_lock(k + 10, k);
  end
  set_epochs(1'b1, 512 * (target + 4) + 129, 2048);
  lock_from_sample = 512 * (target + 800);
  run_checked(test_blocks(4000));
  finish_checked();
  for (int k = 0; k < 3; k++) check_data_bits(k + 10, k, 1'b1);
  check_final_status();
endtask

// Walks the measurements of a channel with the boundary of the dump each one
// reports on, the latest in its block or before
function automatic void check_data_bits(int c, int sat, bit check_edge);
  longint unsigned bounds[$];
  int di = 0;
  int last_count = -1;
  int agree = 0, disagree = 0, invalid = 0, edges = 0, edge_errors = 0;
  bit synced = 1'b0;
  foreach (dumps_kept[k]) if (int'(dumps_kept[k].header.channel) == c) bounds.push_back(dumps_kept[k].beat1);
  foreach (meas_kept[k]) begin
    mgb_record_t m = meas_kept[k];
    longint unsigned d;
    if (int'(m.header.channel) != c || bounds.size() == 0) continue;
    while (di + 1 < bounds.size() && bounds[di + 1] / 512 <= m.beat1 / 512) di++;
    if (bounds[di] / 512 > m.beat1 / 512) continue;
    d = bounds[di];
    if (!status_bit_sync(m)) begin
      if (synced) fail($sformatf("channel %0d lost bit sync at sample %0d", c, m.beat1));
      last_count = status_bit_count(m);
      continue;
    end
    synced = 1'b1;
    if (check_edge) begin
      bit at_edge = status_bit_position(m) == status_bit_edge(m);
      edges += at_edge;
      if (at_edge != bit_edge_at(sat, d)) begin
        edge_errors++;
        if (edge_errors <= 5)
          fail($sformatf("channel %0d: boundary at sample %0d with bit position %0d and edge %0d, truth %s a bit edge",
                         c, d, status_bit_position(m), status_bit_edge(m), bit_edge_at(sat, d) ? "has" : "has no"));
      end
    end
    if (last_count >= 0 && status_bit_count(m) != last_count) begin
      // the bit that closed at this boundary, judged at its middle
      truth_t t = truth_at(sat, d - 10 * 2048);
      if (status_bit_count(m) != ((last_count + 1) % 256))
        fail($sformatf("channel %0d: bit count jumps from %0d to %0d", c, last_count, status_bit_count(m)));
      if (!status_data_valid(m)) invalid++;
      else if (status_data_bit(m) == t.data) agree++;
      else disagree++;
    end
    last_count = status_bit_count(m);
  end
  note($sformatf("channel %0d: %0d data bits, %0d agree with the truth, %0d complemented, %0d marked bad, %0d edges",
                 c, agree + disagree + invalid, agree, disagree, invalid, edges));
  expect_true(synced, $sformatf("channel %0d: no bit sync", c));
  expect_true(agree + disagree >= 20, $sformatf("channel %0d: too few data bits", c));
  expect_true(agree == 0 || disagree == 0, $sformatf("channel %0d: data bits wrong", c));
  if (check_edge) expect_true(edges >= 20, $sformatf("channel %0d: too few bit edges seen", c));
endfunction

// A bit edge lies within a sample of the replica's boundary, which the DLL
// holds to a small fraction of a chip
function automatic bit bit_edge_at(int sat, longint unsigned n);
  truth_t previous = truth_at(sat, n - 2);
  truth_t here = truth_at(sat, n + 1);
  return $floor(here.chips / CaChipsPerBit) != $floor(previous.chips / CaChipsPerBit);
endfunction

// ---------------------------------------------------------------- loss_of_lock
// The signal of a locked channel is removed. Its lock flags must drop and
// its C/N0 report must fall, while the other channel keeps lock.
task automatic test_loss_of_lock();
  /*verilator no_inline_task*/
  longint unsigned done, target, removed;
  bit pll_after = 1'b1, code_after = 1'b1;
  real cn0_after = 99.0;
  select_front_end(1'b1);
  add_hw_sats(2, 45.0, 0.0);
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  commit_hw(4, 0, hw_prns[0], target, 4.0, 0.1, 1, ProfileTrack);
  commit_hw(6, 1, hw_prns[1], target, -4.0, 0.1, 1, ProfileTrack);
  watch_lock(4, 0);
  watch_lock(6, 1);
  set_epochs(1'b1, 512 * (target + 4) + 64, 2048);
  lock_from_sample = 512 * (target + 800);
  run_checked(test_blocks(1200));
  set_sat_enable(0, 1'b0);
  read_block_index(removed);
  meas_channel_sat[4] = -1;
  run_checked(test_blocks(1600));
  finish_checked();
  foreach (meas_kept[k]) begin
    mgb_record_t rec = meas_kept[k];
    if (rec.header.channel != 4 || rec.beat1 < 512 * (removed + 1200)) continue;
    pll_after &= status_pll_lock(rec);
    code_after &= status_code_lock(rec);
    if (status_cn0(rec) < cn0_after) cn0_after = status_cn0(rec);
  end
  note($sformatf("signal removed at block %0d: lowest C/N0 report after 300 ms %0.2f dB-Hz", removed, cn0_after));
  expect_true(!pll_after, "PLL lock still reported 300 ms after the signal was removed");
  expect_true(!code_after, "code lock still reported 300 ms after the signal was removed");
  expect_true(cn0_after < 35.0, "C/N0 report did not fall after the signal was removed");
  meas_channel_sat[4] = -1;
  check_final_status();
endtask

// ---------------------------------------------------------------- jitter
// PLL phase jitter of a 15 Hz loop and DLL code jitter of a 1 Hz loop with
// half-chip spacing at 45 dB-Hz, against thermal-noise theory (Kaplan and
// Hegarty, Understanding GPS: Principles and Applications, 2nd edition,
// section 5.6, PLL thermal noise and the noncoherent early-late DLL):
//   PLL: sigma^2 = Bn / (C/N0) * (1 + 1 / (2 T C/N0))               rad^2
//   DLL: sigma^2 = Bn D / (2 C/N0) * (1 + 2 / (T C/N0 (2 - D)))     chips^2
// Data bits are off so that only thermal noise remains. Errors are taken at
// every millisecond from the measurement records against the front-end
// truth, each channel's mean removed. The statistical error of an estimate
// comes from the spread of its batch variances.
real jitter_phase[MaxChannels][$];
real jitter_code[MaxChannels][$];
longint unsigned jitter_from = '1;

function automatic void take_jitter_records();
  while (seen_meas.size() > 0) begin
    mgb_record_t rec = seen_meas.pop_front();
    int c = int'(rec.header.channel);
    int sat = meas_channel_sat[c];
    truth_t t;
    real e, ce;
    meas_kept.push_back(rec);
    check_lock(rec);
    if (sat < 0 || rec.beat1 < jitter_from) continue;
    t = truth_at(sat, rec.beat1);
    e = t.carrier_phase - real'(rec.beat2[31:0]) / 4294967296.0;
    e = e - 0.5 * $floor(2.0 * e + 0.5);
    ce = t.code_phase - (real'(rec.beat4[55:32]) + real'(rec.beat4[31:0]) / 4294967296.0);
    if (ce > 511.5) ce -= 1023.0;
    if (ce < -511.5) ce += 1023.0;
    jitter_phase[c].push_back(2.0 * 3.14159265358979 * e);
    jitter_code[c].push_back(ce);
  end
  while (seen_dumps.size() > 0) dumps_kept.push_back(seen_dumps.pop_front());
endfunction

// Pooled variance about each channel's mean, and the relative standard error
// of the standard deviation from batch variances, over the channels from
// first to last
function automatic void jitter_estimate(bit code, int batch, output real sigma, output real rel_error,
                                        output int samples, input int first = 0, input int last = MaxChannels - 1);
  real vars[$];
  real total = 0.0, spread = 0.0, mean_var;
  samples = 0;
  for (int c = first; c <= last; c++) begin
    int n = code ? jitter_code[c].size() : jitter_phase[c].size();
    real mean = 0.0;
    if (n < batch) continue;
    for (int k = 0; k < n; k++) mean += code ? jitter_code[c][k] : jitter_phase[c][k];
    mean /= n;
    for (int b = 0; b + batch <= n; b += batch) begin
      real v = 0.0;
      for (int k = b; k < b + batch; k++) begin
        real x = (code ? jitter_code[c][k] : jitter_phase[c][k]) - mean;
        v += x * x;
      end
      vars.push_back(v / batch);
      samples += batch;
    end
  end
  if (vars.size() < 2) begin
    sigma = 0.0;
    rel_error = 1.0;
    return;
  end
  foreach (vars[k]) total += vars[k];
  mean_var = total / vars.size();
  foreach (vars[k]) spread += (vars[k] - mean_var) ** 2;
  spread = $sqrt(spread / (vars.size() - 1));
  sigma = $sqrt(mean_var);
  rel_error = 0.5 * spread / $sqrt(real'(vars.size())) / mean_var;
endfunction

// Near zero carrier offset the PLL's phase moves slowly through the carrier
// table. Those runs put every satellite within a few tens of hertz of the
// others, where the C/A cross-correlation turns too slowly to average out
// and sits inside the PLL's band, which is not thermal noise. Their code
// phases are therefore placed where every pair of these PRNs has the
// cross-correlation of -1 over 1023 chips for lags within two chips of the
// pair's offset, which check_clean_code_phases confirms.
real jitter_clean_phases[8] = '{41.3, 755.3, 863.3, 812.3, 55.3, 702.3, 261.3, 132.3};

function automatic void check_clean_code_phases(int channels);
  bit chips[8][1023];
  for (int k = 0; k < channels; k++)
    for (int n = 0; n < 1023; n++) chips[k][n] = mgb_fe_code_bit(fe_handle, k, n) != 0;
  for (int a = 0; a < channels; a++)
    for (int b = a + 1; b < channels; b++) begin
      int lag = $rtoi($floor(jitter_clean_phases[b] - jitter_clean_phases[a] + 0.5));
      for (int d = -2; d <= 2; d++) begin
        int sum = 0;
        for (int n = 0; n < 1023; n++) sum += (chips[a][n] ^ chips[b][(n + lag + d + 2046) % 1023]) ? -1 : 1;
        if (sum != -1) fail($sformatf("satellites %0d and %0d: cross-correlation %0d at lag %0d", a, b, sum, lag + d));
      end
    end
endfunction

// With at_offset set, satellite k sits at the carrier offset offsets[k] and
// at its code phase above instead of the test's Dopplers.
task automatic run_jitter(int channels, longint unsigned settle_blocks, longint unsigned blocks, bit check_pll,
                          bit check_dll, int pll_batch, int dll_batch, bit at_offset = 1'b0,
                          real offsets[8] = '{8{0.0}});
  /*verilator no_inline_task*/
  longint unsigned done, target;
  real cn0 = 45.0;
  real c = 10.0 ** (cn0 / 10.0);
  real t_int = 1.0e-3;
  real pll_theory = $sqrt(15.0 / c * (1.0 + 1.0 / (2.0 * t_int * c)));
  real dll_theory = $sqrt(1.0 * 0.5 / (2.0 * c) * (1.0 + 2.0 / (t_int * c * (2.0 - 0.5))));
  real pll_sigma, pll_error, dll_sigma, dll_error;
  int pll_n, dll_n, unlocked = 0, measured = 0;
  real dopplers[8] = '{-3500.0, -2700.0, -1900.0, 1600.0, 2400.0, 3200.0, -3100.0, 2000.0};
  select_front_end(1'b1);
  // Dopplers of 1.5 kHz or more slide the code across the sample grid
  // quickly, so the sampled correlation averages to the triangle
  for (int k = 0; k < channels; k++)
    if (at_offset) add_ca_sat(k, hw_prns[k], offsets[k], cn0, jitter_clean_phases[k], 0.0, 1'b0);
    else add_ca_sat(k, hw_prns[k], dopplers[k], cn0, 41.3 + 123.9 * k, 0.0, 1'b0);
  if (at_offset) check_clean_code_phases(channels);
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  for (int k = 0; k < channels; k++) begin
    commit_hw(k, k, hw_prns[k], target, 3.0, 0.03, 1, ProfileJitter, 1'b1, 0.02);
    watch_lock(k, k);
  end
  set_epochs(1'b1, 512 * (target + 4) + 211, 2048);
  lock_from_sample = 512 * (target + 400);
  jitter_from = 512 * (target + settle_blocks);
  while (last_block_done < target + settle_blocks + blocks) begin
    run_blocks(4);
    take_jitter_records();
  end
  finish_stream();
  take_jitter_records();
  jitter_estimate(1'b0, pll_batch, pll_sigma, pll_error, pll_n);
  jitter_estimate(1'b1, dll_batch, dll_sigma, dll_error, dll_n);
  $display("JITTER pll_rad=%0.5f theory_rad=%0.5f ratio=%0.3f stat_error=%0.3f samples=%0d", pll_sigma,
           pll_theory, pll_sigma / pll_theory, pll_error, pll_n);
  $display("JITTER dll_chips=%0.6f theory_chips=%0.6f ratio=%0.3f stat_error=%0.3f samples=%0d", dll_sigma,
           dll_theory, dll_sigma / dll_theory, dll_error, dll_n);

  // each channel alone, with its mean phase error and PLL lock
  for (int k = 0; k < channels; k++) begin
    real sigma, error, mean = 0.0;
    int n, clear = 0;
    jitter_estimate(1'b0, pll_batch, sigma, error, n, k, k);
    foreach (jitter_phase[k][j]) mean += jitter_phase[k][j];
    if (jitter_phase[k].size() > 0) mean /= jitter_phase[k].size();
    foreach (meas_kept[j])
      if (int'(meas_kept[j].header.channel) == k && meas_kept[j].beat1 >= jitter_from) begin
        measured++;
        clear += !status_pll_lock(meas_kept[j]);
      end
    unlocked += clear;
    $display("JITTER_CHANNEL channel=%0d hz=%0.0f pll_ratio=%0.3f stat_error=%0.3f mean_rad=%0.3f without_lock=%0d",
             k, at_offset ? offsets[k] : dopplers[k], sigma / pll_theory, error, mean, clear);
  end
  $display("JITTER measurements=%0d without_pll_lock=%0d", measured, unlocked);
  check_final_status();
  expect_true(meas_checked > channels * 100, "too few measurements checked for lock");
  if (check_pll) begin
    expect_true(pll_error < 0.07, $sformatf("PLL jitter estimate has a statistical error of %0.3f", pll_error));
    expect_true(fabs(pll_sigma / pll_theory - 1.0) <= 0.2, "PLL phase jitter more than 20% from theory");
  end
  if (check_dll) begin
    expect_true(dll_error < 0.07, $sformatf("DLL jitter estimate has a statistical error of %0.3f", dll_error));
    expect_true(fabs(dll_sigma / dll_theory - 1.0) <= 0.2, "DLL code jitter more than 20% from theory");
  end
endtask

// Lock and bit-exactness only, about 0.5 s of signal. The figures it prints
// come from far too few samples to mean anything.
task automatic test_jitter_short();
  /*verilator no_inline_task*/
  run_jitter(4, 1200, test_blocks(800), 1'b0, 1'b0, 50, 100);
endtask

// 2 s to settle and 8 s measured on eight channels (make jitter)
task automatic test_jitter();
  /*verilator no_inline_task*/
  watchdog_core = 64'd200_000_000;
  watchdog_fe = 64'd100_000_000;
  run_jitter(8, 8000, test_blocks(32000), 1'b1, 1'b1, 250, 2000);
endtask

// jitter_offset_<p|m><hertz>: the run of the test jitter with all eight
// satellites at one carrier offset, such as jitter_offset_m12 at -12 Hz or
// jitter_offset_p8000.3 at +8000.3 Hz (make jitter). The DLL is reported but
// not checked, because near zero Doppler its error wanders slowly and 8 s
// leave too large a statistical error.
function automatic bit parse_jitter_offset(string name, output real offset_hz);
  string digits;
  int points;
  if (name == "jitter_offset_0") begin
    offset_hz = 0.0;
    return 1'b1;
  end
  if (name.len() < 16 || name.substr(0, 13) != "jitter_offset_") return 1'b0;
  if (name[14] != "p" && name[14] != "m") return 1'b0;
  digits = name.substr(15, name.len() - 1);
  points = 0;
  foreach (digits[k]) begin
    if (digits[k] == ".") begin
      if (k == 0 || k == digits.len() - 1) return 1'b0;
      points++;
    end else if (digits[k] < "0" || digits[k] > "9") begin
      return 1'b0;
    end
  end
  if (points > 1) return 1'b0;
  offset_hz = digits.atoreal() * (name[14] == "m" ? -1.0 : 1.0);
  return 1'b1;
endfunction

task automatic test_jitter_offset(real offset_hz);
  /*verilator no_inline_task*/
  real offsets[8];
  foreach (offsets[k]) offsets[k] = offset_hz;
  watchdog_core = 64'd200_000_000;
  watchdog_fe = 64'd100_000_000;
  run_jitter(8, 8000, test_blocks(32000), 1'b1, 1'b0, 250, 2000, 1'b1, offsets);
endtask

// PLL jitter at carrier offsets of 0, +3, -3, +12 and -12 Hz for CI, 0.3 s
// to settle and 1.2 s measured, pooled over the eight channels
task automatic test_jitter_low_short();
  /*verilator no_inline_task*/
  watchdog_for_ms(1500.0);
  run_jitter(8, 1200, test_blocks(4800), 1'b1, 1'b0, 250, 2000, 1'b1,
             '{0.0, 3.0, -3.0, 12.0, -12.0, 0.0, 3.0, -3.0});
endtask

// ---------------------------------------------------------------- dispatch
function automatic bit is_loop_test(string name);
  case (name)
    "loop_latency_64", "meas_latency_hw", "pull_in", "hw_epoch_edge", "hw_rate_epoch", "hw_handover",
    "hw_fe_overflow", "hw_data_bit", "hw_mode_switch", "bit_sync", "loss_of_lock", "jitter_short", "pull_in_edge",
    "jitter", "jitter_low_short":
    return 1'b1;
    default: begin
      real offset_hz;
      return parse_jitter_offset(name, offset_hz);
    end
  endcase
endfunction

task automatic run_loop_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "loop_latency_64": test_loop_latency_64();
    "meas_latency_hw": test_meas_latency_hw();
    "pull_in": test_pull_in();
    "pull_in_edge": test_pull_in_edge();
    "hw_epoch_edge": test_hw_epoch_edge();
    "hw_rate_epoch": test_hw_rate_epoch();
    "hw_handover": test_hw_handover();
    "hw_fe_overflow": test_hw_fe_overflow();
    "hw_data_bit": test_hw_data_bit();
    "hw_mode_switch": test_hw_mode_switch();
    "bit_sync": test_bit_sync();
    "loss_of_lock": test_loss_of_lock();
    "jitter_short": test_jitter_short();
    "jitter": test_jitter();
    "jitter_low_short": test_jitter_low_short();
    default: begin
      real offset_hz;
      if (parse_jitter_offset(name, offset_hz)) test_jitter_offset(offset_hz);
      else fail($sformatf("unknown loop test %s", name));
    end
  endcase
endtask
