// Hardware-loop sweeps: C/N0 estimate, realignment, pull-in and recovery

// ---------------------------------------------------------------- sweep profiles
// Each integration length gets its own loop design, with the PLL kept below
// a Bn T of 0.06. Static cases run the second-order PLL, dynamic ones the
// third-order PLL, which follows a Doppler ramp without a phase offset.
function automatic loop_design_t sweep_design(int periods, bit dynamic);
  loop_design_t d;
  real pll_hz;
  case (periods)
    1: pll_hz = 15.0;
    2: pll_hz = 12.0;
    4, 5: pll_hz = 10.0;
    10: pll_hz = 6.0;
    default: pll_hz = 3.0;
  endcase
  d = loop_design(periods * 1.0e-3, pll_hz, 0.0, periods <= 2 ? 1.0 : 0.5);
  d.third = dynamic;
  d.cn0_window = Cn0Window;
  d.cn0_extend = 1'b1;
  return d;
endfunction

// The cycle watchdog for a run of the given length at the low sample rate,
// with room for bring-up and the final drain. The core clock runs at twice
// the front-end clock there.
function automatic void watchdog_for_ms(real ms);
  watchdog_fe = longint'(ms * 2048.0 * 1.3) + 64'd1_000_000;
  watchdog_core = 3 * watchdog_fe;
endfunction

// ---------------------------------------------------------------- C/N0 cases
typedef struct {
  real cn0;
  int  periods;
  bit  dynamic;
} cn0_case_t;

// Estimates of one channel, one per closed window, after the loops settle,
// and the code offset of its prompt against the truth over the same time
typedef struct {
  int  channel;
  int  sat;
  cn0_case_t sweep;
  real estimates[$];
  bit  searched[$];   // window of the edge search
  real offset_loss;   // mean of 20 log10(1 - |tau|), dB
  real offset_rms;    // rms code offset, chips
} cn0_result_t;

cn0_result_t cn0_results[$];

// Dopplers of 1.5 kHz or more, so the code slides across the sample grid
real sweep_dopplers[8] = '{-3500.0, 2700.0, -1900.0, 1600.0, -2400.0, 3200.0, -3100.0, 2000.0};

// A commit whose first boundary falls on a code epoch m with
// m mod periods == offset. The bit edges of the front-end model fall on
// epochs that are multiples of 20, so offset 0 puts every bit edge on a
// boundary.
task automatic commit_offset(int channel, int sat, int prn, int periods, int offset, int profile,
                             longint unsigned target, real freq_error = 1.0, real code_error = 0.03,
                             real phase_error = 0.02);
  /*verilator no_inline_task*/
  mgb_commit_req_t req;
  truth_t t = truth_at(sat, 512 * target);
  longint unsigned next_epoch = longint'($ceil(t.chips / 1023.0));
  int count = 1;
  while (((next_epoch + count - 1) % periods) != offset) count++;
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(channel);
  req.start = 1'b1;
  req.target = 55'(target);
  req.cfg = hw_cfg(prn, periods, profile);
  req.track = track_for(sat, target, freq_error, code_error, phase_error);
  req.track.int_count = 8'(count);
  model.fill_lfsr(req);
  wait_commit_room();
  commit_channel(req);
endtask

// Estimates change only when a window closes. Two windows in a row can give
// the same value, which then counts once; the count is reported.
function automatic void take_cn0_estimates(longint unsigned from_sample);
  foreach (cn0_results[r]) begin
    real last = -1.0;
    real loss = 0.0, square = 0.0;
    int n = 0;
    cn0_results[r].estimates.delete();
    cn0_results[r].searched.delete();
    foreach (meas_kept[k]) begin
      mgb_record_t m = meas_kept[k];
      real v, tau;
      truth_t t;
      if (int'(m.header.channel) != cn0_results[r].channel) continue;
      v = status_cn0(m);
      if (m.beat1 >= from_sample && v != last) begin
        cn0_results[r].estimates.push_back(v);
        cn0_results[r].searched.push_back(cn0_results[r].sweep.periods > 1 && !status_bit_sync(m));
      end
      last = v;
      if (m.beat1 < from_sample) continue;
      t = truth_at(cn0_results[r].sat, m.beat1);
      tau = t.code_phase - (real'(m.beat4[55:32]) + real'(m.beat4[31:0]) / 4294967296.0);
      if (tau > 511.5) tau -= 1023.0;
      if (tau < -511.5) tau += 1023.0;
      loss += 20.0 * $log10(1.0 - fabs(tau));
      square += tau * tau;
      n++;
    end
    cn0_results[r].offset_loss = n > 0 ? loss / n : 0.0;
    cn0_results[r].offset_rms = n > 0 ? $sqrt(square / n) : 0.0;
  end
endfunction

// Runs a set of cases, one channel each, on separate satellites
task automatic run_cn0_cases(cn0_case_t cases[$], int windows, int unsigned seed_offset = 0);
  /*verilator no_inline_task*/
  longint unsigned done, target, settle, span = 0;
  int slots[int];
  int next_slot = 0;
  select_front_end(1'b1);
  foreach (cases[k]) begin
    real drift = cases[k].dynamic ? ((k % 2) ? -6.0 : 6.0) : 0.0;
    add_ca_sat(k, hw_prns[k], sweep_dopplers[(k + seed_offset) % 8], cases[k].cn0, 41.3 + 123.9 * k + 20460.0,
               drift, 1'b1);
  end
  hw_bring_up(1'b1);
  foreach (cases[k]) begin
    int key = cases[k].periods * 2 + cases[k].dynamic;
    if (!slots.exists(key)) begin
      if (next_slot == 8) fail("more loop designs than profile slots");
      slots[key] = next_slot;
      write_profile(next_slot, loop_profile(sweep_design(cases[k].periods, cases[k].dynamic)));
      next_slot++;
    end
  end
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  // The commits start within a hertz and a few hundredths of a chip, so
  // 200 ms settle every loop; the first window counted closes after that.
  // Windows hold regular updates only, so for N > 1 they start once the
  // edge search has ended, about half a second after the PLL lock.
  settle = 200;
  foreach (cases[k]) begin
    longint unsigned window = longint'(cases[k].periods) << window_log2(Cn0Window, cases[k].periods, 1'b1);
    commit_offset(k, k, hw_prns[k], cases[k].periods, 0, slots[cases[k].periods * 2 + cases[k].dynamic], target);
    if (window * (windows + 1) > span) span = window * (windows + 1);
    begin
      cn0_result_t res;
      res.channel = k;
      res.sat = k;
      res.sweep = cases[k];
      cn0_results.push_back(res);
    end
    watch_lock(k, k);
  end
  // At 30 dB-Hz and 1 ms the Costas error has a spread near 0.025 cycle, so
  // the lock check allows 0.15 cycle.
  phase_limit = 0.15;
  lock_from_sample = 512 * (target + 4 * settle);
  set_epochs(1'b1, 512 * (target + 4) + 117, 4096);
  // four blocks to the millisecond
  watchdog_for_ms(real'(settle + 600 + span));
  run_checked(4 * (settle + 600 + span) + 16);
  finish_checked();
  take_cn0_estimates(512 * (target + 4 * settle));
  check_cn0_results(windows);
endtask

function automatic real prompt_cn0(cn0_result_t res);
  return prompt_cn0_of(res.sat, res.offset_loss);
endfunction

function automatic int cn0_row(int periods);
  case (periods)
    1: return 0;
    2: return 1;
    4: return 2;
    5: return 3;
    10: return 4;
    default: return 5;
  endcase
endfunction

function automatic int cn0_column(real cn0);
  int k = $rtoi((cn0 - 30.0) / 5.0 + 0.5);
  return k < 0 ? 0 : (k > 4 ? 4 : k);
endfunction

// The loop engine specification's bound and single-window range, with the
// windows' spreads combined as the root of their summed squares over K.
// The mean counts a window at 0, which the bound leaves out, so such a
// window fails the case. An edge-search window takes the search table. A
// case must close the windows it asked for.
function automatic void check_cn0_results(int windows);
  foreach (cn0_results[r]) begin
    cn0_result_t res = cn0_results[r];
    int n = res.estimates.size();
    int row = cn0_row(res.sweep.periods);
    int column = cn0_column(res.sweep.cn0);
    real truth = prompt_cn0(res);
    real mean = 0.0, spread = 0.0, squares = 0.0, limit;
    int searched = 0;
    foreach (res.estimates[k]) begin
      real s = res.searched[k] ? cn0_search_spread[row][column] : cn0_spec_spread[row][column];
      mean += res.estimates[k] - truth;
      squares += s * s;
      searched += res.searched[k];
    end
    if (n > 0) mean /= n;
    foreach (res.estimates[k]) spread += (res.estimates[k] - truth - mean) ** 2;
    if (n > 1) spread = $sqrt(spread / (n - 1));
    limit = (res.sweep.cn0 < 32.5 ? 0.6 : 0.3) + 3.0 * $sqrt(squares) / real'(n > 0 ? n : 1);
    $display("CN0 channel=%0d cn0=%0.1f prompt=%0.2f periods=%0d dynamic=%0d windows=%0d searched=%0d bias=%0.2f spread=%0.2f bound=%0.2f code_rms=%0.4f",
             res.channel, res.sweep.cn0, truth, res.sweep.periods, res.sweep.dynamic, n, searched, mean, spread,
             limit, res.offset_rms);
    if (n < windows) begin
      fail($sformatf("channel %0d: %0d C/N0 windows closed, %0d asked for (%0.1f dB-Hz, %0d periods, %s)",
                     res.channel, n, windows, res.sweep.cn0, res.sweep.periods,
                     res.sweep.dynamic ? "dynamic" : "static"));
      if (n == 0) continue;
    end
    if (fabs(mean) > limit)
      fail($sformatf("channel %0d: mean C/N0 error %0.2f dB over %0d windows, bound %0.2f (%0.1f dB-Hz, %0d periods, %s)",
                     res.channel, mean, n, limit, res.sweep.cn0, res.sweep.periods,
                     res.sweep.dynamic ? "dynamic" : "static"));
    foreach (res.estimates[k]) begin
      real b = res.searched[k] ? cn0_search_bias[row][column] : cn0_spec_bias[row][column];
      real s = res.searched[k] ? cn0_search_spread[row][column] : cn0_spec_spread[row][column];
      if (res.sweep.cn0 < 32.5 && res.estimates[k] == 0.0) continue;
      if (res.estimates[k] - truth - b < (res.sweep.cn0 < 32.5 ? -6.5 : -4.5) * s || res.estimates[k] - truth - b > 5.0 * s)
        fail($sformatf("channel %0d: C/N0 window %0d reads %0.2f dB-Hz for a prompt at %0.2f (%0d periods, %s)",
                       res.channel, k, res.estimates[k], truth, res.sweep.periods,
                       res.sweep.dynamic ? "dynamic" : "static"));
    end
  end
endfunction

// ---------------------------------------------------------------- realignment
// Every starting class of the boundaries against the bit edges: with N
// periods per integration the first boundary sits 0 to N - 1 periods after
// an edge. Bit sync must realign each channel so that from the block of the
// realigning command on, the bit edges are boundaries, and the data bits
// must equal the transmitted ones.
task automatic run_realign(int periods, int profile, real cn0);
  /*verilator no_inline_task*/
  longint unsigned done, target;
  int aligns[int];
  longint unsigned align_at[int];
  select_front_end(1'b1);
  for (int k = 0; k < periods; k++)
    add_ca_sat(k, hw_prns[k], sweep_dopplers[k], cn0, 41.3 + 123.9 * k + 20460.0, 0.0, 1'b1);
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  for (int k = 0; k < periods; k++) begin
    commit_offset(k, k, hw_prns[k], periods, k, profile, target, 2.0, 0.05, 0.05);
    watch_lock(k, k);
  end
  set_epochs(1'b1, 512 * (target + 4) + 300, 2048);
  lock_from_sample = 512 * (target + 2400);
  watchdog_for_ms(1700.0);
  cmd_watch = 1'b1;
  run_checked(test_blocks(6000));
  cmd_watch = 1'b0;
  finish_checked();
  foreach (cmds_seen[k]) begin
    int c = int'(cmds_seen[k].cmd.channel);
    if (!cmds_seen[k].cmd.align || c >= periods) continue;
    aligns[c] = aligns.exists(c) ? aligns[c] + 1 : 1;
    if (!align_at.exists(c)) align_at[c] = cmds_seen[k].cycle;
    if (cmds_seen[k].cmd.int_count < 1 || int'(cmds_seen[k].cmd.int_count) > periods)
      fail($sformatf("channel %0d: realigning command with int_count %0d for %0d periods", c,
                     cmds_seen[k].cmd.int_count, periods));
  end
  for (int c = 0; c < periods; c++) begin
    expect_true(aligns.exists(c), $sformatf("channel %0d (offset %0d): no realigning command", c, c));
    check_data_bits(c, c, 1'b1);
    check_edges_on_boundaries(c, c, periods);
  end
  check_final_status();
endtask

// From bit sync on, every true bit edge between two dumps of the channel is
// one of its boundaries
function automatic void check_edges_on_boundaries(int c, int sat, int periods);
  longint unsigned synced_at = '1;
  longint unsigned previous = '1;
  int on_edge = 0, missed = 0;
  foreach (meas_kept[k])
    if (int'(meas_kept[k].header.channel) == c && status_bit_sync(meas_kept[k]) && synced_at == '1)
      synced_at = meas_kept[k].beat1;
  if (synced_at == '1) return;
  foreach (dumps_kept[k]) begin
    mgb_record_t rec = dumps_kept[k];
    longint unsigned here = rec.beat1;
    if (int'(rec.header.channel) != c || rec.header.flags != 0) continue;
    // allow the realignment one bit period to take effect
    if (previous != '1 && previous > synced_at + 20 * 2048) begin
      // bits are counted on the unwrapped code phase
      truth_t first = truth_at(sat, previous + 1);
      truth_t last = truth_at(sat, here - 2);
      if ($floor(first.chips / CaChipsPerBit) != $floor(last.chips / CaChipsPerBit)) begin
        missed++;
        if (missed <= 3)
          fail($sformatf("channel %0d: bit edge inside the integration from sample %0d to %0d", c, previous, here));
      end
      if (bit_edge_at(sat, here)) on_edge++;
    end
    previous = here;
  end
  note($sformatf("channel %0d: %0d boundaries on bit edges after sync, %0d edges inside integrations", c, on_edge,
                 missed));
  expect_true(on_edge >= 10, $sformatf("channel %0d: too few boundaries on bit edges after sync", c));
endfunction

task automatic test_realign_four();
  /*verilator no_inline_task*/
  run_realign(4, ProfileFour, 45.0);
endtask

task automatic test_realign_five();
  /*verilator no_inline_task*/
  run_realign(5, ProfileFive, 45.0);
endtask

// ---------------------------------------------------------------- C/N0 tests
// A short mix for CI: every C/N0 and integration length up to 10 periods,
// static and dynamic Doppler alternating, at least one window each
task automatic test_cn0_short();
  /*verilator no_inline_task*/
  cn0_case_t cases[$];
  cases.push_back('{30.0, 2, 1'b1});
  cases.push_back('{35.0, 10, 1'b0});
  cases.push_back('{40.0, 5, 1'b1});
  cases.push_back('{45.0, 4, 1'b0});
  cases.push_back('{50.0, 1, 1'b1});
  run_cn0_cases(cases, 1);
endtask

// The full sweep, one integration length and one kind of Doppler per run
// (cn0_sweep_<periods> static, cn0_sweep_<periods>d dynamic), every C/N0
// from 30 to 50 dB-Hz, 8 windows each unless +cn0_windows=N
task automatic test_cn0_sweep(int periods, bit dynamic);
  /*verilator no_inline_task*/
  cn0_case_t cases[$];
  int windows = 8;
  void'($value$plusargs("cn0_windows=%d", windows));
  for (int k = 0; k < 5; k++) cases.push_back('{30.0 + 5.0 * k, periods, dynamic});
  run_cn0_cases(cases, windows, periods);
endtask

// cn0_sweep_<periods>[d]
function automatic bit parse_cn0_sweep(string name, output int periods, output bit dynamic);
  string rest;
  if (name.len() < 11 || name.substr(0, 9) != "cn0_sweep_") return 1'b0;
  rest = name.substr(10, name.len() - 1);
  dynamic = rest[rest.len() - 1] == "d";
  if (dynamic) rest = rest.substr(0, rest.len() - 2);
  periods = rest.atoi();
  return periods inside {1, 2, 4, 5, 10, 20};
endfunction

// Tests of this file whose names carry their parameters
task automatic run_sweep_test(string name, output bit found);
  /*verilator no_inline_task*/
  int periods;
  bit dynamic;
  bit third;
  real cerr;
  found = 1'b1;
  if (parse_cn0_sweep(name, periods, dynamic)) test_cn0_sweep(periods, dynamic);
  else if (parse_pull_sweep(name, third, cerr)) test_pull_in_sweep(third, cerr);
  else found = 1'b0;
endtask

// ---------------------------------------------------------------- lock_recovery
// Three locked channels at 40 dB-Hz with data bits. The signal of the first
// disappears for 100 ms and that of the second for 400 ms, the third stays.
// While a signal is gone its PLL and code lock must drop. Once it is back,
// the channel must report PLL and code lock again, track the truth from
// 500 ms after the return, keep bit sync and decode the data bits, which may
// come back complemented (the Costas ambiguity).
task automatic test_lock_recovery();
  /*verilator no_inline_task*/
  longint unsigned done, target, gone, back[2];
  int outage[2] = '{100, 400};
  select_front_end(1'b1);
  for (int k = 0; k < 3; k++)
    add_ca_sat(k, hw_prns[k], sweep_dopplers[k], 40.0, 41.3 + 123.9 * k + 20460.0, 0.5 - 0.5 * k, 1'b1);
  hw_bring_up(1'b1);
  clear_lock_watch();
  read_block_index(done);
  target = done + 6;
  for (int k = 0; k < 3; k++) begin
    commit_offset(k, k, hw_prns[k], 1, 0, ProfileTrack, target, 3.0, 0.05, 0.05);
    watch_lock(k, k);
  end
  set_epochs(1'b1, 512 * (target + 4) + 61, 2048);
  watchdog_for_ms(2600.0);
  lock_from_sample = 512 * (target + 1200);
  run_checked(test_blocks(3600));
  read_block_index(gone);
  for (int k = 0; k < 2; k++) begin
    set_sat_enable(k, 1'b0);
    meas_channel_sat[k] = -1;
  end
  run_checked(4 * outage[0]);
  set_sat_enable(0, 1'b1);
  read_block_index(back[0]);
  run_checked(4 * (outage[1] - outage[0]));
  set_sat_enable(1, 1'b1);
  read_block_index(back[1]);
  run_checked(4 * 500);
  for (int k = 0; k < 2; k++) meas_channel_sat[k] = k;
  lock_from_sample = 512 * (back[1] + 2000);
  run_checked(test_blocks(2400));
  finish_checked();
  for (int k = 0; k < 2; k++) check_outage(k, 512 * gone, 512 * back[k]);
  for (int k = 0; k < 3; k++) begin
    check_bits_between(k, k, 0, 512 * gone);
    check_bits_between(k, k, 512 * (back[k < 2 ? k : 1] + 2000), '1);
  end
  check_final_status();
endtask

// Lock flags and C/N0 of a channel while its signal was gone, and the first
// reports of PLL and code lock after it returned
function automatic void check_outage(int c, longint unsigned gone, longint unsigned back);
  bit pll_dropped = 1'b0, code_dropped = 1'b0, pll_back = 1'b0, code_back = 1'b0;
  real lowest = 99.0;
  longint unsigned pll_at = '1, code_at = '1;
  foreach (meas_kept[k]) begin
    mgb_record_t m = meas_kept[k];
    if (int'(m.header.channel) != c || m.beat1 < gone) continue;
    if (m.beat1 < back) begin
      pll_dropped |= !status_pll_lock(m);
      code_dropped |= !status_code_lock(m);
      if (status_cn0(m) < lowest) lowest = status_cn0(m);
    end else begin
      if (!pll_back && status_pll_lock(m)) begin
        pll_back = 1'b1;
        pll_at = m.beat1;
      end
      if (!code_back && status_code_lock(m)) begin
        code_back = 1'b1;
        code_at = m.beat1;
      end
    end
  end
  note($sformatf("channel %0d: out for %0d ms, lowest C/N0 %0.2f dB-Hz, PLL lock back after %0.1f ms, code lock after %0.1f ms",
                 c, (back - gone) / 2048, lowest, pll_back ? real'(pll_at - back) / 2048.0 : -1.0,
                 code_back ? real'(code_at - back) / 2048.0 : -1.0));
  expect_true(pll_dropped, $sformatf("channel %0d: PLL lock never dropped while the signal was gone", c));
  expect_true(code_dropped, $sformatf("channel %0d: code lock never dropped while the signal was gone", c));
  expect_true(pll_back, $sformatf("channel %0d: no PLL lock after the signal returned", c));
  expect_true(code_back, $sformatf("channel %0d: no code lock after the signal returned", c));
endfunction

// Data bits completed by boundaries between two samples: every bit valid
// after the first, all equal to the truth or all complemented
function automatic void check_bits_between(int c, int sat, longint unsigned from, longint unsigned upto);
  longint unsigned bounds[$];
  int di = 0;
  int last_count = -1;
  int agree = 0, disagree = 0, invalid = 0;
  foreach (dumps_kept[k])
    if (int'(dumps_kept[k].header.channel) == c && dumps_kept[k].header.flags == 0)
      bounds.push_back(dumps_kept[k].beat1);
  foreach (meas_kept[k]) begin
    mgb_record_t m = meas_kept[k];
    if (int'(m.header.channel) != c || bounds.size() == 0 || m.beat1 < from || m.beat1 >= upto) continue;
    while (di + 1 < bounds.size() && bounds[di + 1] / 512 <= m.beat1 / 512) di++;
    if (bounds[di] / 512 > m.beat1 / 512) continue;
    if (!status_bit_sync(m)) begin
      last_count = -1;
      continue;
    end
    if (last_count >= 0 && status_bit_count(m) != last_count) begin
      truth_t t = truth_at(sat, bounds[di] - 10 * 2048);
      if (!status_data_valid(m)) invalid++;
      else if (status_data_bit(m) == t.data) agree++;
      else disagree++;
    end
    last_count = status_bit_count(m);
  end
  note($sformatf("channel %0d, samples %0d on: %0d data bits, %0d agree, %0d complemented, %0d marked bad", c, from,
                 agree + disagree + invalid, agree, disagree, invalid));
  expect_true(agree + disagree >= 20, $sformatf("channel %0d: too few data bits from sample %0d", c, from));
  expect_true(agree == 0 || disagree == 0, $sformatf("channel %0d: data bits wrong from sample %0d", c, from));
  expect_true(invalid <= 1, $sformatf("channel %0d: %0d data bits marked bad from sample %0d", c, invalid, from));
endfunction

// ---------------------------------------------------------------- pull-in sweep
// Starts at 40 dB-Hz with data bits on the pull-in profile of the
// specification's example (second order) or its third-order variant. A
// channel must reach a PLL lock that holds for 100 ms within the
// specification's bound (1 s for the second-order PLL, 2.5 s for the third
// order). Software then moves it to the tracking profile by a commit from
// its latest measurement, and it must keep tracking, hold the lock flag
// and report bit sync with the right data bits.
typedef struct {
  real ferr;
  real cerr;
  bit  third;
} pull_case_t;

localparam int ProfilePullThird = 7;
localparam int ProfileTrackThird = 6;

// The lock flag must be set again within this time of the switch to the
// tracking profile (loop engine specification, "Pull-in from an acquisition
// estimate"), in blocks of 0.25 ms at 2.048 Msps
localparam int RelockBlocks = 4 * 250;

// Channel state of the sweep, indexed by channel
longint unsigned pull_start;
longint unsigned pull_lock_from[MaxChannels];
longint unsigned pull_lock_at[MaxChannels];
longint unsigned pull_switch_block[MaxChannels];
bit              pull_switched[MaxChannels];

// A commit that continues a channel from one of its measurements with
// another profile, the phases carried forward. The code rate is taken from
// the carrier rate, as the aiding would give it. The measured code rate
// holds the DLL's last correction, noise included, which would stay in the
// new loop's code integrator.
task automatic commit_from_meas(mgb_record_t m, int prn, int profile, longint unsigned target);
  /*verilator no_inline_task*/
  mgb_commit_req_t req;
  longint unsigned span = 64'd1023 << 32;
  longint unsigned distance = 512 * target - m.beat1;
  longint signed carrier_rate = longint'($signed(m.beat3[31:0]));
  real doppler = real'(carrier_rate) / 4294967296.0 * fs_model;
  logic [31:0] aided = code_rate_of(CaChipRate * (1.0 + doppler / 1575.42e6), fs_model);
  longint unsigned code_rate = longint'(aided);
  longint unsigned position = (longint'(m.beat4[55:32]) << 32) | longint'(m.beat4[31:0]);
  req = '0;
  req.op = CommitAdd;
  req.channel = m.header.channel;
  req.start = 1'b1;
  req.target = 55'(target);
  req.cfg = hw_cfg(prn, 1, profile);
  req.track.carrier_rate = m.beat3[31:0];
  req.track.code_rate = aided;
  req.track.carrier_phase = m.beat2 + 64'(carrier_rate * longint'(distance));
  position = (position + (code_rate * distance) % span) % span;
  req.track.code_index = 24'(position >> 32);
  req.track.code_frac = position[31:0];
  req.track.int_count = 8'd1;
  req.track.period_index = m.beat5[15:0];
  model.fill_lfsr(req);
  wait_commit_room();
  commit_channel(req);
endtask

task automatic run_pull_sweep(pull_case_t cases[$], real cn0 = 40.0);
  /*verilator no_inline_task*/
  longint unsigned done, target, stop;
  int next_meas = 0;
  loop_design_t d;
  select_front_end(1'b1);
  foreach (cases[k])
    add_ca_sat(k, hw_prns[k], sweep_dopplers[k], cn0, 41.3 + 123.9 * k + 20460.0, (k % 2) ? -2.0 : 2.0, 1'b1);
  hw_bring_up(1'b1);
  d = loop_design(1.0e-3, 18.0, 10.0, 2.0);
  d.third = 1'b1;
  d.dll_second = 1'b1;
  write_profile(ProfilePullThird, loop_profile(pull_in_design(d)));
  d.fll_hz = 0.0;
  write_profile(ProfileTrackThird, loop_profile(d));
  clear_lock_watch();
  lock_from_sample = 0;
  read_block_index(done);
  target = done + 6;
  pull_start = 512 * target;
  foreach (cases[k]) begin
    commit_hw(k, k, hw_prns[k], target, cases[k].ferr, cases[k].cerr, 1,
              cases[k].third ? ProfilePullThird : ProfilePullIn, 1'b1, 0.3 - 0.1 * k);
    pull_lock_from[k] = '1;
    pull_lock_at[k] = '1;
    pull_switched[k] = 1'b0;
  end
  set_epochs(1'b1, 512 * (target + 4) + 93, 2048);
  watchdog_for_ms(3900.0);
  // up to the bound of the third-order PLL, the switch and 1.2 s of tracking
  stop = target + 4 * (2600 + 1300);
  while (last_block_done < stop) begin
    bit all_done;
    run_checked(4);
    all_done = 1'b1;
    for (; next_meas < meas_kept.size(); next_meas++) begin
      mgb_record_t m = meas_kept[next_meas];
      int c = int'(m.header.channel);
      if (c >= cases.size() || pull_switched[c] || m.beat1 < pull_start) continue;
      if (!status_pll_lock(m)) pull_lock_from[c] = '1;
      else if (pull_lock_from[c] == '1) pull_lock_from[c] = m.beat1;
      if (pull_lock_from[c] != '1 && m.beat1 - pull_lock_from[c] >= 100 * 2048) begin
        read_block_index(done);
        pull_lock_at[c] = pull_lock_from[c];
        pull_switch_block[c] = done + 6;
        commit_from_meas(m, hw_prns[c], cases[c].third ? ProfileTrackThird : ProfileTrack, done + 6);
        pull_switched[c] = 1'b1;
      end
    end
    // the lock checks of a switched channel start 250 ms after its switch
    foreach (cases[k]) begin
      if (pull_switched[k] && meas_channel_sat[k] < 0 && last_block_done > pull_switch_block[k] + RelockBlocks)
        watch_lock(k, k);
      if (pull_switched[k] ? last_block_done < pull_switch_block[k] + 4 * 1300 :
                             last_block_done < target + 4 * (pull_bound_ms(cases[k]) + 150))
        all_done = 1'b0;
    end
    if (all_done) break;
  end
  finish_checked();
  foreach (cases[k]) check_pull_case(k, cases[k]);
endtask

function automatic int pull_bound_ms(pull_case_t sweep);
  return sweep.third ? 2500 : 1000;
endfunction

// After the switch the loop-init clears the lock flag, and the lock filter
// starts again from zero, so the flag can drop while it settles. The
// channel must report PLL lock again within 250 ms and hold it on every
// measurement from 250 ms on, where its phase is checked against the truth.
function automatic void check_pull_case(int c, pull_case_t sweep);
  bit held = 1'b1;
  mgb_record_t last;
  bit have_last = 1'b0;
  longint unsigned relock_at = '1;
  longint unsigned dropped_at = '1;
  longint unsigned clear_last = '1;
  int clear_count = 0;
  real lock_ms = pull_lock_at[c] == '1 ? -1.0 : real'(pull_lock_at[c] - pull_start) / 2048.0;
  real relock_ms, dropped_ms;
  if (pull_switched[c])
    foreach (meas_kept[k]) begin
      mgb_record_t m = meas_kept[k];
      if (int'(m.header.channel) != c || m.beat1 < 512 * pull_switch_block[c]) continue;
      if (relock_at == '1 && status_pll_lock(m)) relock_at = m.beat1;
      if (!status_pll_lock(m)) begin
        clear_count++;
        clear_last = m.beat1;
      end
      if (m.beat1 < 512 * (pull_switch_block[c] + RelockBlocks)) continue;
      if (dropped_at == '1 && !status_pll_lock(m)) dropped_at = m.beat1;
      held &= status_pll_lock(m);
      last = m;
      have_last = 1'b1;
    end
  relock_ms = relock_at == '1 ? -1.0 : real'(relock_at - 512 * pull_switch_block[c]) / 2048.0;
  dropped_ms = dropped_at == '1 ? -1.0 : real'(dropped_at - 512 * pull_switch_block[c]) / 2048.0;
  $display("PULL channel=%0d order=%0d freq_error=%0.1f code_error=%0.2f lock_ms=%0.1f bound_ms=%0d relock_ms=%0.1f held=%0d unlocked_after_switch=%0d last_unlocked_ms=%0.1f first_unlocked_after_250_ms=%0.1f",
           c, sweep.third ? 3 : 2, sweep.ferr, sweep.cerr, lock_ms, pull_bound_ms(sweep), relock_ms, held, clear_count,
           clear_last == '1 ? -1.0 : real'(clear_last - 512 * pull_switch_block[c]) / 2048.0, dropped_ms);
  if (!pull_switched[c]) begin
    fail($sformatf("channel %0d: no PLL lock lasting 100 ms (%0.0f Hz, %0.2f chip, order %0d)", c, sweep.ferr,
                   sweep.cerr, sweep.third ? 3 : 2));
    return;
  end
  if (lock_ms > pull_bound_ms(sweep))
    fail($sformatf("channel %0d: PLL lock after %0.1f ms, the bound is %0d ms (%0.0f Hz, %0.2f chip, order %0d)", c,
                   lock_ms, pull_bound_ms(sweep), sweep.ferr, sweep.cerr, sweep.third ? 3 : 2));
  expect_true(have_last, $sformatf("channel %0d: no measurement 250 ms after its switch", c));
  expect_true(relock_at != '1 && relock_at < 512 * (pull_switch_block[c] + RelockBlocks),
              $sformatf("channel %0d: PLL lock reported %0.1f ms after the switch, past 250 ms", c, relock_ms));
  expect_true(held, $sformatf("channel %0d: PLL lock clear %0.1f ms after the switch to the tracking profile", c,
                              dropped_ms));
  expect_true(have_last && status_bit_sync(last), $sformatf("channel %0d: no bit sync on the tracking profile", c));
  check_bits_between(c, c, 512 * (pull_switch_block[c] + RelockBlocks), '1);
endfunction

// Short set for CI: both PLL orders from both edges of the half bin and of
// the half chip
task automatic test_pull_in_sweep_short();
  /*verilator no_inline_task*/
  pull_case_t cases[$];
  cases.push_back('{250.0, 0.5, 1'b0});
  cases.push_back('{-250.0, -0.5, 1'b0});
  cases.push_back('{250.0, -0.5, 1'b1});
  cases.push_back('{-250.0, 0.5, 1'b1});
  run_pull_sweep(cases);
  check_final_status();
endtask

// pull_in_sweep_<order><code>: every frequency start of -250, -125, 0, +125
// and +250 Hz with one PLL order (2 or 3) and one code start (n -0.5 chip,
// z 0, p +0.5 chip)
function automatic bit parse_pull_sweep(string name, output bit third, output real cerr);
  if (name.len() != 16 || name.substr(0, 13) != "pull_in_sweep_") return 1'b0;
  if (name[14] != "2" && name[14] != "3") return 1'b0;
  third = name[14] == "3";
  case (name[15])
    "n": cerr = -0.5;
    "z": cerr = 0.0;
    "p": cerr = 0.5;
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

task automatic test_pull_in_sweep(bit third, real cerr);
  /*verilator no_inline_task*/
  pull_case_t cases[$];
  for (int k = 0; k < 5; k++) cases.push_back('{-250.0 + 125.0 * k, cerr, third});
  run_pull_sweep(cases);
  check_final_status();
endtask
