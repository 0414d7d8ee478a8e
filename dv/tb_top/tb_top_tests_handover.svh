// Handover from acquisition results to channels in hardware loops

localparam bit [15:0] HandoverWindowIndex = 16'h0B30;
localparam bit [15:0] HandoverWindowFrac = 16'h0B34;
localparam real HandoverL1Hz = 1575.42e6;

// Slot 5 carries the 4 ms profile of the long memory code here, because no
// handover test integrates five C/A periods
localparam int ProfileLongCode = ProfileFive;

// The long memory code: a 4,092-chip code at word 40 of the code memory,
// searched over two segments and three bins
localparam int HandoverLength = 4092;
localparam int HandoverMemBase = 40;
localparam int HandoverSegments = 2;
localparam int HandoverBins = 3;

// A noise cell is the sum of four squared magnitudes, so cell / floor follows
// Gamma(4, 1/4) and P(cell > 6 floor) = e^-24 (1 + 24 + 24^2/2 + 24^3/6), about
// 1e-7 per cell or 1 % over the 83,968 cells of a 41-bin search.
localparam real HandoverPeakThreshold = 6.0;

// Lock bounds of the test plan's hardware-loop tests (0.1 cycle, 0.15 chip,
// C/N0 within 3 dB). The frequency bound follows from the PLL gain: in lock
// the NCO rate is the integrator plus K1 = 1.414 Bn / 0.53 Hz per cycle times
// the phase error, so 0.1 cycle allows K1 / 10 Hz, and we add 1 Hz for the
// integrator.
localparam real HandoverPhaseLimit = 0.1;
localparam real HandoverCodeLimit = 0.15;
localparam real HandoverCn0Limit = 3.0;

// The Costas discriminator of one prompt has a noise of
// 1 / sqrt(2 C/N0 T) rad, 0.02 cycle at 45 dB-Hz and 1 ms
localparam real HandoverCostasLimit = 0.05;

typedef struct {
  int              sat;
  int              prn;
  int              channel;
  int              code_length;
  real             pll_hz;
  longint unsigned first_target;
  real             freq_error;
  real             code_error;
} handover_chan_t;

handover_chan_t handover_chans[$];

// ---------------------------------------------------------------- plant
// Code phase `phase` chips at sample 512 * block, with data bits every
// chips_per_bit chips when data_on is set
task automatic handover_place(int sat, int length, real doppler, real cn0, longint unsigned block, real phase,
                              real carrier, bit data_on, int chips_per_bit);
  /*verilator no_inline_task*/
  truth_t t;
  real start;
  void'(mgb_fe_sat_signal(fe_handle, sat, cn0, CaChipRate, 0.0, carrier, data_on, chips_per_bit));
  void'(mgb_fe_sat_dynamics(fe_handle, sat, doppler, 0.0, 0.0, -1));
  t = truth_at(sat, 512 * block);
  start = phase - t.code_phase;
  start = start - length * $floor(start / length);
  void'(mgb_fe_sat_signal(fe_handle, sat, cn0, CaChipRate, start, carrier, data_on, chips_per_bit));
  t = truth_at(sat, 512 * block);
  if (fabs(t.code_phase - phase) > 1.0e-6 && fabs(fabs(t.code_phase - phase) - length) > 1.0e-6)
    fail($sformatf("satellite %0d placed at %0.6f chips, wanted %0.6f", sat, t.code_phase, phase));
endtask

// ---------------------------------------------------------------- software side
function automatic real handover_wrap(real chips, int length);
  return chips - length * $floor(chips / length + 0.5);
endfunction

function automatic bit [63:0] handover_span(int length);
  return 64'(length) << 32;
endfunction

// Carrier and code rates that software derives from a Doppler estimate
function automatic bit [31:0] handover_carrier_rate(real doppler);
  return carrier_rate_of(doppler, fs_model);
endfunction

function automatic bit [31:0] handover_code_rate(real doppler);
  return code_rate_of(CaChipRate * (1.0 + doppler / HandoverL1Hz), fs_model);
endfunction

function automatic mgb_chan_cfg_t handover_cfg(int signal, int prn, int mem_base, int profile);
  mgb_chan_cfg_t cfg;
  cfg = hw_cfg(prn, 1, profile);
  cfg.signal = 3'(signal);
  if (signal != 0) begin
    cfg.lfsr1_init = '0;
    cfg.lfsr2_init = '0;
  end
  cfg.mem_base = 9'(mem_base);
  return cfg;
endfunction

task automatic handover_commit(int channel, mgb_chan_cfg_t cfg, longint unsigned target, bit [63:0] position,
                               bit [31:0] code_rate, bit [31:0] carrier_rate, bit [63:0] carrier_phase);
  /*verilator no_inline_task*/
  mgb_commit_req_t req;
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(channel);
  req.start = 1'b1;
  req.target = 55'(target);
  req.cfg = cfg;
  req.track.code_index = 24'(position >> 32);
  req.track.code_frac = position[31:0];
  req.track.code_rate = code_rate;
  req.track.carrier_rate = carrier_rate;
  req.track.carrier_phase = carrier_phase;
  req.track.int_count = 8'd1;
  req.track.period_index = '0;
  model.fill_lfsr(req);
  wait_commit_room();
  commit_channel(req);
endtask

// A running channel moved to another profile by a commit, with its track
// extrapolated from its latest measurement to the target block
task automatic handover_recommit(handover_chan_t h, mgb_chan_cfg_t cfg);
  /*verilator no_inline_task*/
  mgb_record_t last;
  bit found = 1'b0;
  longint unsigned done, target, distance;
  bit [63:0] position, phase;
  bit [31:0] carrier_rate, code_rate;
  foreach (meas_kept[k])
    if (int'(meas_kept[k].header.channel) == h.channel) begin
      last = meas_kept[k];
      found = 1'b1;
    end
  if (!found) begin
    fail($sformatf("channel %0d: no measurement to move it to profile %0d from", h.channel, cfg.loop_profile));
    return;
  end
  read_block_index(done);
  target = done + 6;
  distance = 512 * target - last.beat1;
  carrier_rate = last.beat3[31:0];
  code_rate = last.beat3[63:32];
  phase = last.beat2 + distance * 64'(signed'(carrier_rate));
  position = ({8'd0, last.beat4[55:32], last.beat4[31:0]} + distance * 64'(code_rate)) % handover_span(h.code_length);
  handover_commit(h.channel, cfg, target, position, code_rate, carrier_rate, phase);
  note($sformatf("channel %0d moved to profile %0d at block %0d from its measurement at sample %0d", h.channel,
                 cfg.loop_profile, target, last.beat1));
endtask

// ---------------------------------------------------------------- lock judgement
function automatic void handover_errors(mgb_record_t rec, handover_chan_t h, output real phase, output real freq,
                                        output real code);
  truth_t t = truth_at(h.sat, rec.beat1);
  phase = t.carrier_phase - real'(rec.beat2[31:0]) / 4294967296.0;
  phase = phase - 0.5 * $floor(2.0 * phase + 0.5);
  freq = real'($signed(rec.beat3[31:0])) / 4294967296.0 * fs_model - t.doppler;
  code = handover_wrap(t.code_phase - (real'(rec.beat4[55:32]) + real'(rec.beat4[31:0]) / 4294967296.0),
                       h.code_length);
endfunction

// From the first commit's target on, the channel is locked from the first
// measurement after which every measurement shows the PLL lock flag and
// phase, frequency and code inside their bounds. That must happen within
// limit_ms, and the last measurement must also report code lock and a
// plausible C/N0.
function automatic void handover_judge(handover_chan_t h, real cn0, real limit_ms);
  real freq_limit = 1.414 * h.pll_hz / 0.53 * HandoverPhaseLimit + 1.0;
  longint unsigned start = 512 * h.first_target;
  longint unsigned limit_sample = start + longint'(limit_ms * 1.0e-3 * fs_model);
  longint unsigned locked_at = '1;
  real worst_phase = 0.0, worst_freq = 0.0, worst_code = 0.0, costas_sum = 0.0;
  int window = 0, costas_count = 0;
  mgb_record_t last;
  bit have_last = 1'b0;
  real lock_ms, costas_rms;
  foreach (meas_kept[k]) begin
    mgb_record_t rec = meas_kept[k];
    real phase, freq, code;
    bit ok;
    if (int'(rec.header.channel) != h.channel || rec.beat1 < start) continue;
    handover_errors(rec, h, phase, freq, code);
    ok = status_pll_lock(rec) && fabs(phase) <= HandoverPhaseLimit && fabs(freq) <= freq_limit &&
        fabs(code) <= HandoverCodeLimit;
    if (!ok) locked_at = '1;
    else if (locked_at == '1) locked_at = rec.beat1;
    if (rec.beat1 >= limit_sample) begin
      window++;
      if (fabs(phase) > worst_phase) worst_phase = fabs(phase);
      if (fabs(freq) > worst_freq) worst_freq = fabs(freq);
      if (fabs(code) > worst_code) worst_code = fabs(code);
    end
    last = rec;
    have_last = 1'b1;
  end
  foreach (dumps_kept[k]) begin
    mgb_record_t rec = dumps_kept[k];
    real costas;
    if (int'(rec.header.channel) != h.channel || rec.beat1 < limit_sample || rec.header.flags != 0) continue;
    costas = real'($signed(rec.beat7[31:16])) / 65536.0;
    costas_sum += costas * costas;
    costas_count++;
  end
  costas_rms = costas_count > 0 ? $sqrt(costas_sum / costas_count) : 1.0;
  lock_ms = locked_at == '1 ? -1.0 : real'(locked_at - start) / fs_model * 1.0e3;
  if (!have_last) begin
    fail($sformatf("channel %0d: no measurement after the handover", h.channel));
    return;
  end
  $display("%s%s", $sformatf("HANDOVER ch=%0d prn=%0d acq_freq_err_hz=%0.1f acq_code_err_chips=%0.3f lock_ms=%0.1f",
                               h.channel, h.prn, h.freq_error, h.code_error, lock_ms),
           $sformatf(" worst_freq_hz=%0.2f worst_phase_cycles=%0.3f worst_code_chips=%0.3f costas_rms_cycles=%0.4f cn0=%0.2f pll_lock=%0d code_lock=%0d",
                     worst_freq, worst_phase, worst_code, costas_rms, status_cn0(last), status_pll_lock(last),
                     status_code_lock(last)));
  if (locked_at == '1) fail($sformatf("channel %0d: not locked at the end of the run", h.channel));
  else if (lock_ms > limit_ms)
    fail($sformatf("channel %0d: locked %0.1f ms after the handover, later than %0.0f ms", h.channel, lock_ms,
                   limit_ms));
  expect_true(window >= 40, $sformatf("channel %0d: only %0d measurements after %0.0f ms", h.channel, window,
                                      limit_ms));
  expect_true(costas_count >= 20, $sformatf("channel %0d: only %0d valid dumps after %0.0f ms", h.channel,
                                            costas_count, limit_ms));
  expect_true(costas_rms <= HandoverCostasLimit, $sformatf("channel %0d: Costas error %0.4f cycle rms in the dumps",
                                                           h.channel, costas_rms));
  expect_true(status_code_lock(last), $sformatf("channel %0d: code lock not reported at the end", h.channel));
  if (fabs(status_cn0(last) - cn0) > HandoverCn0Limit)
    fail($sformatf("channel %0d: C/N0 reported %0.2f dB-Hz, the signal has %0.1f", h.channel, status_cn0(last), cn0));
endfunction

// ---------------------------------------------------------------- acq_handover
// At 2.048 Msps the capture takes every sample (D = 1) and k = 0 keeps the
// front-end codes, so the snapshot holds the 4-bit samples themselves.
task automatic handover_acq_settings();
  /*verilator no_inline_task*/
  acq_decimation = 1;
  acq_shift = 0;
  acq_rate = code_rate_of(CaChipRate, fs_model);
endtask

// Three C/A satellites off the bin centres and one absent PRN are searched
// over the standard 41 bins. Software takes each top peak, commits a
// channel on the whole-cycle FLL profile for the acquisition residual, and
// later moves it to the folded FLL profile that holds lock through data-bit
// changes, as the loop engine specification advises. Each channel must lock
// on the truth.
task automatic test_acq_handover();
  /*verilator no_inline_task*/
  int prns[$] = '{5, 13, 22, 30};
  real dopplers[3] = '{-6410.0, 2095.0, 8880.0};
  real phases[3] = '{137.4, 611.9, 902.3};
  real carriers[3] = '{0.17, 0.46, 0.75};
  int seed = 0;
  acq_result_t want[$];
  acq_result_t got[4];
  longint unsigned block, done, target;
  bit [31:0] status;
  bit last;
  real cn0 = 45.0;
  real bin_hz = acq_bin_hz(acq_bin_step);
  // FLL time constant 1 / (4 Bf) = 25 ms takes the 250 Hz worst residual to
  // 1 Hz in about 140 ms, and the DLL (2 Hz, 125 ms) brings half a lag
  // (0.25 chip) inside 0.15 chip in about 65 ms more
  real limit_ms = 300.0;
  longint unsigned stage_blocks, run_blocks_total;

  hw_bring_up(1'b1);
  stage_blocks = longint'(0.15 * fs_model / 512.0);
  run_blocks_total = longint'(0.4 * fs_model / 512.0);
  watchdog_core = core_cycle + 64'd9_000_000;
  watchdog_fe = fe_cycle + 64'd5_000_000;
  clear_lock_watch();
  handover_acq_settings();
  acq_find_script();
  acq_first_bin = -81920;
  acq_bins = 41;

  // +acq_seed=N above 0 moves the snapshot to other noise and draws the code
  // and carrier phases; seed 0 keeps the placement above
  void'($value$plusargs("acq_seed=%d", seed));
  block = acq_next_block(8 + 53 * seed);
  for (int k = 0; k < 3; k++) begin
    if (seed > 0) begin
      phases[k] = 1023.0 * acq_uniform(seed, 0, 2 * k);
      carriers[k] = acq_uniform(seed, 0, 2 * k + 1);
    end
    void'(mgb_fe_sat_ca(fe_handle, k, prns[k]));
    handover_place(k, 1023, dopplers[k], cn0, block, phases[k], carriers[k], 1'b1, CaChipsPerBit);
  end

  // search, checked bit for bit against the NumPy model
  acq_capture(block);
  acq_program(prns);
  acq_start();
  acq_expected(want);
  acq_wait_search(status);
  expect_true(status[AcqDoneBit] && !status[AcqAbortedBit] && int'(status[21:16]) == 4,
              $sformatf("status %08h after the search", status));
  acq_check(want, 4, 1'b0, "handover search");
  expect_true(acq_codes_matched == 4, $sformatf("%0d of 4 codes matched the model", acq_codes_matched));
  for (int k = 0; k < 4; k++) acq_read_result(k, got[k], last);

  // the absent PRN
  for (int p = 0; p < int'(got[3].count); p++)
    if (real'(got[3].value[p]) > HandoverPeakThreshold * real'(got[3].noise))
      fail($sformatf("absent PRN %0d: peak %0d at %0.2f x floor, threshold %0.1f", prns[3], p,
                     real'(got[3].value[p]) / real'(got[3].noise), HandoverPeakThreshold));
  note($sformatf("absent PRN %0d: largest peak %0.2f x floor (seed %0d), %s", prns[3],
                 got[3].noise == 0 ? 0.0 : real'(got[3].value[0]) / real'(got[3].noise), seed, acq_show(got[3])));

  // software: one commit per satellite from its top peak alone
  read_block_index(done);
  target = done + 6;
  for (int k = 0; k < 3; k++) begin
    handover_chan_t h;
    acq_result_t r = got[k];
    truth_t t = truth_at(k, 512 * block);
    real est_hz = acq_bin_hz(acq_first_bin + int'(r.bin[0]) * int'(acq_bin_step));
    bit [31:0] code_rate = handover_code_rate(est_hz);
    longint unsigned epoch = 512 * block + longint'(r.lag[0]) * acq_decimation;
    bit [63:0] position = (64'(512 * target - epoch) * 64'(code_rate)) % handover_span(1023);
    real est_snapshot = -real'(r.lag[0]) * real'(acq_decimation) * real'(code_rate) / 4294967296.0;
    real true_lag = -t.code_phase * fs_model / (real'(acq_decimation) * t.code_rate);
    int lag_distance, true_bin;
    true_lag = true_lag - 2048.0 * $floor(true_lag / 2048.0);
    lag_distance = int'(r.lag[0]) - $rtoi(true_lag + 0.5) % 2048;
    if (lag_distance < 0) lag_distance = -lag_distance;
    if (lag_distance > 1024) lag_distance = 2048 - lag_distance;
    true_bin = $rtoi($floor((t.doppler - acq_bin_hz(acq_first_bin)) / bin_hz + 0.5));
    h.sat = k;
    h.prn = prns[k];
    h.channel = 4 * k + 3;
    h.code_length = 1023;
    h.pll_hz = 15.0;
    h.first_target = target;
    h.freq_error = est_hz - t.doppler;
    h.code_error = handover_wrap(est_snapshot - t.code_phase, 1023);
    handover_chans.push_back(h);
    note({$sformatf("PRN %0d: top peak lag %0d bin %0d at %0.2f x floor, truth lag %0.2f bin %0d (%0.1f Hz), ",
                    prns[k], r.lag[0], r.bin[0], r.noise == 0 ? 0.0 : real'(r.value[0]) / real'(r.noise), true_lag,
                    true_bin, t.doppler),
          $sformatf("estimate off by %0.1f Hz and %0.3f chip", h.freq_error, h.code_error)});
    expect_true(r.count > 0 && real'(r.value[0]) > HandoverPeakThreshold * real'(r.noise),
                $sformatf("PRN %0d: top peak not above %0.1f x floor", prns[k], HandoverPeakThreshold));
    expect_true(lag_distance <= 1 && int'(r.bin[0]) - true_bin <= 1 && true_bin - int'(r.bin[0]) <= 1,
                $sformatf("PRN %0d: top peak more than one lag or one bin from the truth", prns[k]));
    handover_commit(h.channel, handover_cfg(0, prns[k], 0, ProfileWide), target, position, code_rate,
                    handover_carrier_rate(est_hz), '0);
  end
  set_epochs(1'b1, 512 * (target + 4) + 77, 2048);

  // pull-in on the whole-cycle FLL, then the folded FLL
  run_checked(stage_blocks);
  foreach (handover_chans[k])
    handover_recommit(handover_chans[k], handover_cfg(0, handover_chans[k].prn, 0, ProfilePullIn));
  if (last_block_done < target + run_blocks_total) run_checked(target + run_blocks_total - last_block_done);
  finish_checked();
  foreach (handover_chans[k]) handover_judge(handover_chans[k], cn0, limit_ms);
endtask

// ---------------------------------------------------------------- acq_handover_segment
// A 4,092-chip memory code (4 ms, no data bits) is found by a segment search
// inside an aided window and handed to a channel in hardware loops. The
// aiding gives the window start 301.37 chips before the true phase and the
// Doppler 12 Hz off, which the folded FLL of a 4 ms loop covers (a quarter
// cycle per integration is 62.5 Hz).
task automatic test_acq_handover_segment();
  /*verilator no_inline_task*/
  mgb_signal_t s;
  loop_design_t d;
  acq_result_t got;
  mgb_record_t ended;
  handover_chan_t h;
  longint unsigned block, done, target;
  bit [31:0] status, cycles;
  bit last;
  truth_t t;
  real cn0 = 45.0;
  real doppler = 1730.0;
  real aided_hz = doppler + 12.0;
  real window_offset = 301.37;
  real q_chips, true_h, step_chips;
  bit [31:0] code_rate, step;
  bit [63:0] q, position;
  int bin_word, h_distance;
  // FLL 5 Hz (50 ms) takes 12 Hz to 1 Hz in about 125 ms, the DLL (2 Hz,
  // 125 ms) takes half a hypothesis (0.25 chip) inside 0.15 chip in about
  // 65 ms, and the C/N0 window of eight updates adds 32 ms
  real limit_ms = 250.0;
  longint unsigned run_blocks_total;

  hw_bring_up(1'b1);
  run_blocks_total = longint'(0.4 * fs_model / 512.0);
  watchdog_core = core_cycle + 64'd6_000_000;
  watchdog_fe = fe_cycle + 64'd3_000_000;
  clear_lock_watch();
  handover_acq_settings();
  d = loop_design(4.0e-3, 10.0, 5.0, 2.0);
  d.bit_period = 0;
  d.cn0_window = 3;
  write_profile(ProfileLongCode, loop_profile(d));

  // the code, in the plant and in the code memory from its base word on
  void'(mgb_fe_sat_memory(fe_handle, 0, HandoverLength));
  for (int w = 0; w < (HandoverLength + 31) / 32; w++) begin
    bit [31:0] bits = 32'(acq_mix(64'h5e9_0000 + 64'(w)));
    code_mem_write(8 * HandoverMemBase + w, bits);
    void'(mgb_fe_sat_memory_word(fe_handle, 0, w, bits));
  end
  s = '0;
  s.mem_code = 1'b1;
  s.code_length = HandoverLength;
  set_signal(1, s);
  block = acq_next_block(8);
  handover_place(0, HandoverLength, doppler, cn0, block, 2873.6, 0.41, 1'b0, 1 << 30);

  // aiding: window and rate from the truth with deliberate errors
  t = truth_at(0, 512 * block);
  code_rate = handover_code_rate(aided_hz);
  step = code_rate * acq_decimation;
  step_chips = real'(step) / 4294967296.0;
  q_chips = t.code_phase - window_offset;
  q_chips = q_chips - HandoverLength * $floor(q_chips / HandoverLength);
  q = 64'($rtoi($floor(q_chips))) << 32 | 64'(longint'((q_chips - $floor(q_chips)) * 4294967296.0));
  true_h = window_offset / step_chips;
  bin_word = $rtoi(aided_hz / 2.048e6 * 16777216.0 + 0.5);

  acq_capture(block);
  reg_write(AcqCodeSelect, 32'd0);
  reg_write(AcqCodeSignal, 32'd1);
  reg_write(AcqCodeLfsr1Init, 32'd0);
  reg_write(AcqCodeLfsr2Init, 32'd0);
  reg_write(AcqCodeMemBase, 32'(HandoverMemBase));
  reg_write(AcqFirstBin, 32'(bin_word - 4096) & 32'h00ff_ffff);
  reg_write(AcqBinStep, 32'd4096);
  reg_write(AcqSearchCfg, {2'd0, 6'(HandoverSegments), 7'd0, 1'b1, 2'd0, 6'd1, 1'b0, 7'(HandoverBins)});
  reg_write(AcqCodeRate, code_rate);
  reg_write(HandoverWindowIndex, q[63:32]);
  reg_write(HandoverWindowFrac, q[31:0]);
  acq_prns.delete();
  acq_prns.push_back(0);
  acq_start();
  acq_wait_search(status);
  expect_true(status[AcqDoneBit] && !status[AcqAbortedBit] && int'(status[21:16]) == 1,
              $sformatf("status %08h after the segment search", status));

  // result registers, then the same result and the end in the event ring
  acq_read_result(0, got, last);
  expect_true(last, "segment search: RESULT_INFO[16] clear");
  expect_true(!got.overflow, "segment search: overflow reported");
  reg_read(AcqSearchCycles, cycles);
  core_cycles(2000);
  acq_drain_events();
  acq_expect_event(acq_result_event(0, got), "segment search: result event");
  ended = acq_event(AcqEvSearchEnded, acq_block, {55'd0, 1'b0, 2'd0, 6'd1});
  ended.beat4 = 64'(cycles);
  acq_expect_event(ended, "segment search: search-ended event");
  acq_expect_no_event("segment search");

  h_distance = int'(got.lag[0]) - $rtoi(true_h + 0.5);
  if (h_distance < 0) h_distance = -h_distance;
  note($sformatf("segment search: top peak h %0d bin %0d at %0.2f x floor, truth h %0.2f, %0d peaks", got.lag[0],
                 got.bin[0], got.noise == 0 ? 0.0 : real'(got.value[0]) / real'(got.noise), true_h, got.count));
  expect_true(got.count > 0 && real'(got.value[0]) > HandoverPeakThreshold * real'(got.noise),
              $sformatf("segment search: top peak not above %0.1f x floor", HandoverPeakThreshold));
  expect_true(h_distance <= 1, "segment search: top peak more than one hypothesis from the truth");
  expect_true(got.bin[0] < HandoverBins, $sformatf("segment search: top peak in bin %0d", got.bin[0]));

  // hypothesis h: phase Q + h D R at the snapshot start, then the aided rate
  read_block_index(done);
  target = done + 6;
  position = (q + 64'(got.lag[0]) * 64'(step)) % handover_span(HandoverLength);
  h.sat = 0;
  h.prn = 0;
  h.channel = 9;
  h.code_length = HandoverLength;
  h.pll_hz = 10.0;
  h.first_target = target;
  h.freq_error = aided_hz - t.doppler;
  h.code_error = handover_wrap(real'(position) / 4294967296.0 - t.code_phase, HandoverLength);
  position = (position + 64'(512 * (target - block)) * 64'(code_rate)) % handover_span(HandoverLength);
  handover_chans.push_back(h);
  handover_commit(h.channel, handover_cfg(1, 0, HandoverMemBase, ProfileLongCode), target, position, code_rate,
                  handover_carrier_rate(aided_hz), '0);
  set_epochs(1'b1, 512 * (target + 4) + 301, 2048);
  if (last_block_done < target + run_blocks_total) run_checked(target + run_blocks_total - last_block_done);
  finish_checked();
  handover_judge(h, cn0, limit_ms);
endtask
