// Segment search, memory codes and capture timing tests

localparam bit [15:0] SegWindowIndex = 16'h0B30;
localparam bit [15:0] SegWindowFrac = 16'h0B34;
localparam int SegSearchCfgSegmentBit = 16;
localparam int SegLags = 1025;
localparam int SegMaxSegments = 63;
localparam int SegFrameCycles = 2048;
localparam int SegCodeMemRegisters = 4096;
localparam int SegRegistersPerWord = 8;
localparam int SegPointsPerWord = 8;
localparam int SegMinWordSpacing = 8;
localparam longint unsigned SegDrainCycles = 4200;
localparam real SegTwoTo32 = 4294967296.0;

// The acquisition document allows "a few cycles between frames" on top of
// the streaming time. We take a few as at most 16 cycles per frame.
localparam int SegFrameGapCycles = 16;

// ---------------------------------------------------------------- code table of a search
typedef struct {
  bit memory;
  int signal;
  int prn;
  int base;
  int length;
} seg_code_t;

seg_code_t seg_codes[$];
bit [31:0] seg_memory[int];
int unsigned seg_segments;
bit [23:0] seg_window_index;
bit [31:0] seg_window_frac;

function automatic seg_code_t seg_lfsr(int prn);
  seg_code_t c;
  c = '{memory: 1'b0, signal: 0, prn: prn, base: 0, length: 1023};
  return c;
endfunction

function automatic seg_code_t seg_memory_code(int signal, int base, int length);
  seg_code_t c;
  c = '{memory: 1'b1, signal: signal, prn: 0, base: base, length: length};
  return c;
endfunction

function automatic bit [31:0] seg_search_cfg(int bin_count, int codes, bit segment, int segments);
  return (32'(segments) << 24) | (32'(segment) << SegSearchCfgSegmentBit) | (32'(codes) << 8) | 32'(bin_count);
endfunction

// ---------------------------------------------------------------- code memory and plant codes
task automatic seg_memory_write(int register_word, bit [31:0] bits);
  /*verilator no_inline_task*/
  int word = register_word % SegCodeMemRegisters;
  code_mem_write(word, bits);
  seg_memory[word] = bits;
endtask

function automatic mgb_signal_t seg_memory_signal(int length);
  mgb_signal_t s;
  s = '0;
  s.mem_code = 1'b1;
  s.code_length = length;
  return s;
endfunction

// A random memory code at base, also given to satellite sat of the plant
// when sat is not negative
task automatic seg_random_code(int sat, int base, int length);
  /*verilator no_inline_task*/
  if (sat >= 0) void'(mgb_fe_sat_memory(fe_handle, sat, length));
  for (int w = 0; 32 * w < length; w++) begin
    bit [31:0] bits = $urandom();
    seg_memory_write(SegRegistersPerWord * base + w, bits);
    if (sat >= 0) void'(mgb_fe_sat_memory_word(fe_handle, sat, w, bits));
  end
endtask

// The plant's own chips of satellite sat, loaded into the code memory
task automatic seg_copy_code(int sat, int base);
  /*verilator no_inline_task*/
  int length = mgb_fe_code_length(fe_handle, sat);
  for (int w = 0; 32 * w < length; w++) begin
    bit [31:0] bits = '0;
    for (int b = 0; b < 32 && 32 * w + b < length; b++) bits[b] = 1'(mgb_fe_code_bit(fe_handle, sat, 32 * w + b));
    seg_memory_write(SegRegistersPerWord * base + w, bits);
  end
endtask

// A satellite whose code phase at sample 512 * block is phase chips, data off
task automatic seg_place_sat(int sat, real cn0, real doppler, longint unsigned block, real phase, real carrier,
                             int length);
  /*verilator no_inline_task*/
  truth_t t;
  real start;
  void'(mgb_fe_sat_signal(fe_handle, sat, cn0, CaChipRate, 0.0, carrier, 0, CaChipsPerBit));
  void'(mgb_fe_sat_dynamics(fe_handle, sat, doppler, 0.0, 0.0, -1));
  t = truth_at(sat, 512 * block);
  start = phase - t.code_phase;
  start = start - real'(length) * $floor(start / real'(length));
  void'(mgb_fe_sat_signal(fe_handle, sat, cn0, CaChipRate, start, carrier, 0, CaChipsPerBit));
  t = truth_at(sat, 512 * block);
  if (fabs(t.code_phase - phase) > 1.0e-6 && fabs(fabs(t.code_phase - phase) - real'(length)) > 1.0e-6)
    fail($sformatf("satellite %0d placed at %0.6f chips, wanted %0.6f", sat, t.code_phase, phase));
endtask

// ---------------------------------------------------------------- programming
task automatic seg_program(int bin_count, int segments);
  /*verilator no_inline_task*/
  acq_prns.delete();
  foreach (seg_codes[k]) begin
    acq_prns.push_back(seg_codes[k].prn);
    reg_write(AcqCodeSelect, 32'(k));
    reg_write(AcqCodeSignal, 32'(seg_codes[k].signal));
    reg_write(AcqCodeLfsr1Init, 32'h3ff);
    reg_write(AcqCodeLfsr2Init, seg_codes[k].memory ? 32'h0 : 32'(mgb_fe_ca_g2_init(seg_codes[k].prn)));
    reg_write(AcqCodeMemBase, 32'(seg_codes[k].base));
  end
  acq_bins = bin_count;
  seg_segments = segments;
  reg_write(AcqFirstBin, 32'(acq_first_bin) & 32'h00ff_ffff);
  reg_write(AcqBinStep, acq_bin_step);
  reg_write(AcqSearchCfg, seg_search_cfg(bin_count, seg_codes.size(), segments != 0, segments));
  reg_write(AcqCodeRate, acq_rate);
  reg_write(SegWindowIndex, 32'(seg_window_index));
  reg_write(SegWindowFrac, seg_window_frac);
endtask

// ---------------------------------------------------------------- expected results
// The case adds the code-memory registers, memory codes and segment settings
// to what acq_expected writes
task automatic seg_expected(output acq_result_t want[$]);
  /*verilator no_inline_task*/
  string base, case_path, result_path;
  int fd, status, seed, lines;
  want.delete();
  if (acq_script.len() == 0) acq_find_script();
  if (acq_script.len() == 0) return;
  if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
  base = $sformatf("%s/mgb_acq_%s_%0d_%0d", acq_dir, test_name, seed, acq_runs++);
  case_path = {base, ".case"};
  result_path = {base, ".result"};
  fd = $fopen(case_path, "w");
  if (fd == 0) begin
    fail($sformatf("cannot write %s", case_path));
    return;
  end
  $fdisplay(fd, "decimation %0d", acq_decimation);
  $fdisplay(fd, "shift %0d", acq_shift);
  $fdisplay(fd, "first_bin %0d", int'(32'(acq_first_bin) & 32'h00ff_ffff));
  $fdisplay(fd, "bin_step %0d", acq_bin_step);
  $fdisplay(fd, "bins %0d", acq_bins);
  $fdisplay(fd, "rate %0d", acq_rate);
  if (seg_segments != 0) begin
    $fdisplay(fd, "segments %0d", seg_segments);
    $fdisplay(fd, "window_index %0d", seg_window_index);
    $fdisplay(fd, "window_frac %0d", seg_window_frac);
  end
  foreach (seg_codes[k]) begin
    if (seg_codes[k].memory) $fdisplay(fd, "memory_code %0d %0d %0d", k, seg_codes[k].base, seg_codes[k].length);
    else $fdisplay(fd, "code %0d 10 0x204 0x3ff 0 10 0x3a6 %0d 0 1023", k, mgb_fe_ca_g2_init(seg_codes[k].prn));
  end
  foreach (seg_memory[w]) $fdisplay(fd, "memory %0d 0x%08h", w, seg_memory[w]);
  $fdisplay(fd, "samples");
  foreach (acq_samples[k]) begin
    $fwrite(fd, "%02h", acq_samples[k]);
    if (k % 32 == 31) $fwrite(fd, "\n");
  end
  $fclose(fd);
  status = $system($sformatf("python3 %s %s %s", acq_script, case_path, result_path));
  if (status != 0) begin
    fail($sformatf("acquisition model failed on %s (status %0d)", case_path, status));
    return;
  end
  fd = $fopen(result_path, "r");
  if (fd == 0) begin
    fail($sformatf("no model result %s", result_path));
    return;
  end
  lines = seg_segments != 0 ? 1 : seg_codes.size();
  for (int k = 0; k < lines; k++) begin
    acq_result_t r;
    int index, overflow, fields;
    fields = $fscanf(fd, "%d %d %d %d", index, r.count, overflow, r.noise);
    for (int p = 0; p < 4; p++) fields += $fscanf(fd, "%d %d %d", r.value[p], r.lag[p], r.bin[p]);
    if (fields != 16 || index != k) begin
      fail($sformatf("model result line %0d of %s unreadable", k, result_path));
      break;
    end
    r.overflow = overflow != 0;
    want.push_back(r);
  end
  $fclose(fd);
  if (!$test$plusargs("acq_keep")) void'($system($sformatf("rm -f %s %s", case_path, result_path)));
endtask

// ---------------------------------------------------------------- search and timing
// Runs the programmed search, compares it with the model and checks
// SEARCH_CYCLES against the streaming time of its frame pairs (a standard
// search streams one replica frame per code instead)
task automatic seg_search(int frames, int replica_frames, string what, output acq_result_t want[$],
                          output longint unsigned cycles);
  /*verilator no_inline_task*/
  bit [31:0] status, register_cycles;
  longint unsigned stream, limit, measured;
  int codes = seg_segments != 0 ? 1 : seg_codes.size();
  acq_codes_matched = 0;
  acq_start();
  seg_expected(want);
  acq_wait_search(status);
  expect_true(status[AcqDoneBit] && !status[AcqAbortedBit] && int'(status[21:16]) == codes,
              $sformatf("%s: status %08h after the search", what, status));
  reg_read(AcqSearchCycles, register_cycles);
  cycles = register_cycles;
  expect_true(acq_done_cycle != 0, $sformatf("%s: no rising edge of irq_o[1]", what));
  measured = acq_done_cycle - acq_start_cycle;
  expect_true(register_cycles <= measured && register_cycles + 64 >= measured,
              $sformatf("%s: SEARCH_CYCLES %0d against %0d cycles from START to irq_o[1]", what, register_cycles,
                        measured));
  stream = longint'(frames + replica_frames) * SegFrameCycles;
  limit = stream + longint'(frames + replica_frames) * SegFrameGapCycles + SegDrainCycles;
  note($sformatf("%s: SEARCH_CYCLES %0d, streaming %0d, %0.1f cycles a frame above it, limit %0d", what,
                 register_cycles, stream, real'(longint'(register_cycles) - longint'(stream)) /
                 real'(frames + replica_frames), limit));
  expect_true(register_cycles >= stream && register_cycles <= limit,
              $sformatf("%s: SEARCH_CYCLES %0d outside %0d to %0d", what, register_cycles, stream, limit));
  acq_check(want, codes, 1'b0, what);
  expect_true(acq_codes_matched == codes, $sformatf("%s: %0d of %0d codes matched the model", what,
                                                    acq_codes_matched, codes));
endtask

// ---------------------------------------------------------------- hypotheses
function automatic real seg_step_chips();
  longint unsigned step = (longint'(acq_decimation) * longint'(acq_rate)) & 64'hffff_ffff;
  return real'(step) / SegTwoTo32;
endfunction

// Window start that puts the truth of satellite sat at hypothesis h
function automatic void seg_window_for(int sat, int length, real h);
  truth_t t = truth_at(sat, 512 * acq_block);
  real q = t.code_phase - h * seg_step_chips();
  real whole;
  longint unsigned frac;
  q = q - real'(length) * $floor(q / real'(length));
  whole = $floor(q);
  frac = longint'((q - whole) * SegTwoTo32 + 0.5);
  if (frac > 64'hffff_ffff) frac = 64'hffff_ffff;
  seg_window_index = 24'($rtoi(whole));
  seg_window_frac = frac[31:0];
endfunction

// Hypothesis of the truth, the first one at or above zero
function automatic real seg_true_h(int sat, int length);
  truth_t t = truth_at(sat, 512 * acq_block);
  real q = real'(seg_window_index) + real'(seg_window_frac) / SegTwoTo32;
  real d = t.code_phase - q;
  d = d - real'(length) * $floor(d / real'(length));
  return d / seg_step_chips();
endfunction

function automatic int seg_true_bin(int sat);
  truth_t t = truth_at(sat, 512 * acq_block);
  return $rtoi($floor((t.doppler - acq_bin_hz(acq_first_bin)) / acq_bin_hz(acq_bin_step) + 0.5));
endfunction

// The top peak within one hypothesis and one bin of the truth, allowing for
// windows longer than the code, which hold the truth once a period
function automatic bit seg_found(int sat, int length, acq_result_t r, output string text);
  real h = seg_true_h(sat, length);
  real period = real'(length) / seg_step_chips();
  real distance = real'(r.lag[0]) - h;
  int true_bin = seg_true_bin(sat);
  distance = distance - period * $floor(distance / period + 0.5);
  text = $sformatf("truth h %0.2f bin %0d, top peak h %0d bin %0d, %0.2f x floor", h, true_bin, r.lag[0], r.bin[0],
                   r.noise == 0 ? 0.0 : real'(r.value[0]) / real'(r.noise));
  return r.count > 0 && fabs(distance) <= 1.0 && int'(r.bin[0]) - true_bin <= 1 && true_bin - int'(r.bin[0]) <= 1;
endfunction

// No two reported peaks may be neighbours (hypotheses differ by one across
// segment boundaries too, with no wrap at the window ends)
function automatic void seg_no_neighbours(acq_result_t r, string what);
  for (int a = 0; a < int'(r.count); a++)
    for (int b = a + 1; b < int'(r.count); b++) begin
      int dh = int'(r.lag[a]) - int'(r.lag[b]);
      int db = int'(r.bin[a]) - int'(r.bin[b]);
      if (dh <= 1 && dh >= -1 && db <= 1 && db >= -1)
        fail($sformatf("%s: peaks %0d and %0d are neighbours (h %0d, %0d)", what, a, b, r.lag[a], r.lag[b]));
    end
endfunction

// ---------------------------------------------------------------- acq_segment
localparam int SegCodeLength = 10230;
localparam int SegCodeBase = 100;

task automatic seg_expect_refused(string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  acq_start(AxilSlvErr);
  acq_read_status(status);
  expect_true(!status[AcqBusyBit], $sformatf("START refused (%s) but BUSY is set, status %08h", what, status));
endtask

// An accepted segment START, aborted before its first result
task automatic seg_accept_and_abort(int signal, int window_index, int segments, string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  acq_result_t none[$];
  reg_write(AcqCodeSelect, 32'd0);
  reg_write(AcqCodeSignal, 32'(signal));
  reg_write(SegWindowIndex, 32'(window_index));
  reg_write(AcqSearchCfg, seg_search_cfg(5, 1, 1'b1, segments));
  acq_start();
  note($sformatf("segment START taken: %s", what));
  acq_read_status(status);
  expect_true(status[AcqBusyBit], $sformatf("%s: segment START not taken, status %08h", what, status));
  reg_write(AcqSearchCtrl, 32'h2);
  acq_wait_search(status);
  expect_true(status[AcqAbortedBit] && !status[AcqDoneBit] && status[21:16] == 0,
              $sformatf("%s: status %08h after ABORT", what, status));
  acq_check(none, 0, 1'b1, $sformatf("%s, aborted", what));
endtask

// Every START rule of a segment search, each broken alone on a valid snapshot
task automatic seg_start_rules();
  /*verilator no_inline_task*/
  mgb_signal_t s;
  seg_codes = '{seg_memory_code(1, SegCodeBase, SegCodeLength)};
  seg_window_index = 0;
  seg_window_frac = 0;
  acq_first_bin = 0;
  seg_program(5, 1);

  reg_write(AcqSearchCfg, seg_search_cfg(5, 2, 1'b1, 1));
  seg_expect_refused("two codes");
  reg_write(AcqSearchCfg, seg_search_cfg(5, 1, 1'b1, 0));
  seg_expect_refused("no segments");
  reg_write(AcqSearchCfg, seg_search_cfg(0, 1, 1'b1, 1));
  seg_expect_refused("no bins");
  reg_write(AcqSearchCfg, seg_search_cfg(65, 1, 1'b1, 1));
  seg_expect_refused("65 bins");
  reg_write(AcqSearchCfg, seg_search_cfg(5, 1, 1'b1, 1));
  reg_write(AcqCodeRate, 32'd0);
  seg_expect_refused("zero rate");
  reg_write(AcqCodeRate, acq_rate);

  // signal table entry of code 0
  reg_write(AcqCodeSelect, 32'd0);
  reg_write(AcqCodeSignal, 32'd0);
  seg_expect_refused("C/A code from the registers");
  reg_write(AcqCodeSignal, 32'd3);
  seg_expect_refused("10,230-chip LFSR code");
  reg_write(AcqCodeSignal, 32'd2);
  seg_expect_refused("2,047-chip memory code");

  // window start against the code length
  reg_write(AcqCodeSignal, 32'd1);
  reg_write(SegWindowIndex, SegCodeLength);
  seg_expect_refused("window at the code length");
  reg_write(SegWindowIndex, 32'h00ff_ffff);
  seg_expect_refused("window at the largest chip index");
  reg_write(SegWindowIndex, SegCodeLength - 1);

  // entry 1 turned into an LFSR code after the code table was set
  s = ca_signal();
  s.code_length = SegCodeLength;
  set_signal(1, s);
  core_cycles(4);
  seg_expect_refused("entry made an LFSR code after the code table");
  set_signal(1, seg_memory_signal(SegCodeLength));
  core_cycles(4);

  // the limits themselves are taken, from the mildest case on
  seg_accept_and_abort(1, SegCodeLength - 1, 1, "last chip of the 10,230-chip code");
  seg_accept_and_abort(1, SegCodeLength - 1, SegMaxSegments, "last chip and 63 segments");
  seg_accept_and_abort(4, 0, 1, "2,048-chip code");
  seg_accept_and_abort(4, 2047, SegMaxSegments, "last chip of the 2,048-chip code and 63 segments");
endtask

// One segment search with the truth at hypothesis h
task automatic seg_case(int segments, int bin_count, int first_bin, real h, string what);
  /*verilator no_inline_task*/
  acq_result_t want[$];
  acq_result_t got;
  longint unsigned cycles;
  string text;
  bit last;
  acq_first_bin = first_bin;
  seg_window_for(0, SegCodeLength, h);
  seg_codes = '{seg_memory_code(1, SegCodeBase, SegCodeLength)};
  seg_program(bin_count, segments);
  note($sformatf("%s: G %0d, %0d bins, window at chip %0d + %0d / 2^32, truth at h %0.2f", what, segments, bin_count,
                 seg_window_index, seg_window_frac, seg_true_h(0, SegCodeLength)));
  seg_search(segments * bin_count * 4, segments * bin_count * 4, what, want, cycles);
  acq_read_result(0, got, last);
  if (!seg_found(0, SegCodeLength, got, text)) fail($sformatf("%s: satellite not found: %s", what, text));
  else note($sformatf("%s: found, %s", what, text));
  seg_no_neighbours(got, what);
endtask

// A 10,230-chip memory code at 43 dB-Hz in the code memory and the plant,
// the other signal entries that the START rules need, and one capture
task automatic seg_segment_capture();
  /*verilator no_inline_task*/
  mgb_signal_t s;
  longint unsigned block;
  acq_bring_up(1'b1);
  acq_find_script();
  acq_watchdog(64'd8_000_000);
  seg_memory.delete();
  seg_random_code(0, SegCodeBase, SegCodeLength);
  set_signal(1, seg_memory_signal(SegCodeLength));
  set_signal(2, seg_memory_signal(2047));
  s = '0;
  s.code_length = SegCodeLength;
  s.lfsr1_length = 13;
  s.lfsr1_taps = 32'h0d81;
  s.lfsr1_reload = 24'd8190;
  s.lfsr2_length = 13;
  s.lfsr2_taps = 32'h1b2c;
  set_signal(3, s);
  set_signal(4, seg_memory_signal(2048));

  block = acq_next_block(8);
  seg_place_sat(0, 43.0, 1050.0, block, 120.7, 0.35, SegCodeLength);
  acq_decimation = 20;
  acq_shift = 2;
  acq_rate = code_rate_of(truth_at(0, 512 * block).code_rate, 40.96e6);
  acq_capture(block);
endtask

// Segment searches of 1, 2, 3 and 63 segments with the truth in the first,
// a middle and the last segment, on a segment boundary and in windows that
// wrap the code, then the START rules
task automatic test_acq_segment();
  /*verilator no_inline_task*/
  seg_segment_capture();

  // 41 bins of 500 Hz, against the document's 671,744 cycles a segment
  seg_case(1, 41, -81920, 612.4, "one segment, 41 bins");
  seg_case(2, 5, 0, 1825.7, "two segments, truth in the last");
  seg_case(3, 5, 0, 1525.2, "three segments, truth in the middle");
  seg_case(3, 5, 0, 20.6, "three segments, truth in the first");
  seg_case(2, 5, 0, 1024.5, "truth on the segment boundary");
  seg_case(SegMaxSegments, 1, 8192, 64000.3, "63 segments, one bin");
  seg_start_rules();
endtask

// The START rules on a fresh snapshot, before any search has run
task automatic test_acq_segment_rules();
  /*verilator no_inline_task*/
  seg_segment_capture();
  seg_start_rules();
endtask

// ---------------------------------------------------------------- acq_memory_codes
// A standard search over LFSR and memory codes: PRN 5 both from the LFSRs
// and from a copy in the code memory that wraps at its end, a random
// 1,023-chip memory code, PRN 9, and two absent codes (a 511-chip memory
// code, which needs five words a frame, and PRN 17)
task automatic test_acq_memory_codes();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  acq_result_t got[6];
  longint unsigned block, cycles;
  string text;
  int present[3] = '{0, 2, 3};
  int sats[3] = '{0, 1, 2};
  acq_bring_up(1'b1);
  acq_find_script();
  seg_memory.delete();
  block = acq_next_block(10);
  acq_place_sat(0, 5, 1200.0, 44.0, block, 300.2, 0.15);
  seg_random_code(1, 7, 1023);
  seg_place_sat(1, 44.0, -1800.0, block, 700.9, 0.55, 1023);
  acq_place_sat(2, 9, 600.0, 43.0, block, 55.5, 0.8);
  seg_copy_code(0, 511);
  seg_random_code(-1, 30, 511);
  set_signal(1, seg_memory_signal(1023));
  set_signal(2, seg_memory_signal(511));
  acq_decimation = 20;
  acq_shift = 2;
  acq_rate = 32'd107_269_325;
  acq_first_bin = -20480;
  acq_capture(block);
  seg_codes = '{seg_lfsr(5), seg_memory_code(1, 511, 1023), seg_memory_code(1, 7, 1023), seg_lfsr(9),
                seg_memory_code(2, 30, 511), seg_lfsr(17)};
  seg_window_index = 0;
  seg_window_frac = 0;
  seg_program(9, 0);
  seg_search(6 * 9 * 4, 6, "memory and LFSR codes", want, cycles);
  for (int k = 0; k < 6; k++) begin
    bit last;
    acq_read_result(k, got[k], last);
  end
  expect_true(acq_same(got[0], got[1]),
              $sformatf("PRN 5 from the LFSRs and from the code memory differ\n  LFSR   %s\n  memory %s",
                        acq_show(got[0]), acq_show(got[1])));
  for (int k = 0; k < 3; k++) begin
    if (!acq_found(sats[k], got[present[k]], text)) fail($sformatf("code %0d not found: %s", present[k], text));
    else note($sformatf("code %0d found: %s", present[k], text));
  end
  if (!acq_found(0, got[1], text)) fail($sformatf("PRN 5 from the code memory not found: %s", text));
endtask

// ---------------------------------------------------------------- capture timing
// Every capture below uses D = 1 and k = 0, so the snapshot is a copy of
// 8,192 samples, and a C/A satellite at 70 dB-Hz with its code epoch 400
// points into the snapshot. A search of one code and one bin must then
// match the model on the samples from 512 B on, and its peak must lie
// within two points of the epoch. A snapshot that starts a word (eight
// points) early or late fails both checks. At D = 1 the correlation peak is
// 80 points wide, and 70 dB-Hz keeps the noise from moving its top by more
// than about one point.
localparam real SegEdgePhase = 1013.0;
localparam int SegEdgePrn = 3;
localparam real SegEdgeCn0 = 70.0;
localparam real SegEdgeLagTolerance = 2.0;

realtime seg_aw_time;
realtime seg_w_time;

always @(posedge clk) begin
  if (axil.awvalid && axil.awready) seg_aw_time = $realtime;
  if (axil.wvalid && axil.wready) seg_w_time = $realtime;
end

function automatic int seg_cycles(realtime from, realtime to);
  real cycles = (to - from) / (2.0 * core_half);
  return cycles < 0.0 ? -$rtoi(-cycles + 0.5) : $rtoi(cycles + 0.5);
endfunction

task automatic seg_edge_setup();
  /*verilator no_inline_task*/
  acq_bring_up(1'b1);
  acq_find_script();
  acq_decimation = 1;
  acq_shift = 0;
  acq_rate = 32'd107_269_325;
  acq_first_bin = 0;
  seg_memory.delete();
  seg_codes = '{seg_lfsr(SegEdgePrn)};
  seg_window_index = 0;
  seg_window_frac = 0;
endtask

// Block B of the next capture, with the satellite placed for it
task automatic seg_edge_block(output longint unsigned block, input int unsigned ahead);
  /*verilator no_inline_task*/
  block = acq_next_block(ahead);
  acq_place_sat(0, SegEdgePrn, 0.0, SegEdgeCn0, block, SegEdgePhase, 0.2);
endtask

// Capture settings without the ARM itself
task automatic seg_prepare_arm(longint unsigned block);
  /*verilator no_inline_task*/
  acq_block = block;
  reg_write(AcqCaptureBlockLo, block[31:0]);
  reg_write(AcqCaptureBlockHi, 32'(block[54:32]));
  reg_write(AcqCaptureCfg, {21'd0, 3'(acq_shift), 3'd0, 5'(acq_decimation)});
  acq_samples.delete();
  acq_first_sample = 512 * block;
  acq_sample_count = AcqPoints * acq_decimation;
  acq_capture_end_cycle = 0;
  acq_collect = 1'b1;
endtask

// A complete capture of block: the snapshot index, then a search of one code
// and one bin against the model, with the peak at the epoch's point
task automatic seg_check_snapshot(longint unsigned block, string what);
  /*verilator no_inline_task*/
  acq_result_t want[$];
  acq_result_t got;
  longint unsigned cycles;
  bit [31:0] lo, hi, status;
  bit last;
  real lag;
  acq_read_status(status);
  expect_true(status[AcqSnapshotValidBit], $sformatf("%s: SNAPSHOT_VALID low after a complete capture", what));
  reg_read(AcqSnapshotIndexLo, lo);
  reg_read(AcqSnapshotIndexHi, hi);
  expect_true({hi, lo} == 512 * block, $sformatf("%s: SNAPSHOT_INDEX %0d, expected %0d", what, {hi, lo},
                                                 512 * block));
  acq_wait_collect();
  seg_program(1, 0);
  seg_search(4, 1, what, want, cycles);
  acq_read_result(0, got, last);
  lag = (1023.0 - SegEdgePhase) * 40.96e6 / truth_at(0, 512 * block).code_rate;
  expect_true(got.count > 0 && fabs(real'(got.lag[0]) - lag) <= SegEdgeLagTolerance && got.bin[0] == 0,
              $sformatf("%s: top peak at lag %0d bin %0d, the code epoch is at point %0.2f", what, got.lag[0],
                        got.bin[0], lag));
endtask

typedef struct {
  int offset;
  int outcome;
  longint unsigned block;
  longint unsigned detail;
} seg_arm_trial_t;

// One capture armed wait_cycles after word 64 B - 8 is complete at the
// front-end port. Gives the ARM's time against the cycle that word 64 B left
// the ingest unit, and that cycle against the reference.
task automatic seg_arm_trial(int wait_cycles, output seg_arm_trial_t trial, output int lead);
  /*verilator no_inline_task*/
  longint unsigned block;
  realtime reference, arm_time, word_time;
  mgb_record_t rec;
  trial.offset = 0;
  trial.detail = 0;
  lead = -1;
  seg_edge_block(block, 3);
  trial.block = block;
  seg_prepare_arm(block);
  tb_top_probe_pkg::watch_words(64 * block - 8, 64 * block + 16);
  while (fe_samples() < 512 * block - 8 * SegPointsPerWord) @(posedge clk);
  reference = $realtime;
  core_cycles(wait_cycles < 0 ? 0 : wait_cycles);
  reg_write(AcqCaptureCtrl, 32'h1);
  arm_time = seg_aw_time > seg_w_time ? seg_aw_time : seg_w_time;
  acq_wait_capture(trial.outcome);
  word_time = tb_top_probe_pkg::time_of(64 * block);
  if (word_time < 0.0) begin
    fail($sformatf("word %0d of block %0d never left the ingest unit", 64 * block, block));
    trial.outcome = -1;
    acq_collect = 1'b0;
    return;
  end
  trial.offset = seg_cycles(word_time, arm_time);
  lead = seg_cycles(reference, word_time);
  note($sformatf("ARM %0d cycles after word %0d left the ingest unit: outcome %0d", trial.offset, 64 * block,
                 trial.outcome));
  if (trial.outcome == AcqOutcomeComplete) begin
    seg_check_snapshot(block, $sformatf("ARM at %0d cycles", trial.offset));
    return;
  end
  acq_collect = 1'b0;
  expect_true(trial.outcome == AcqOutcomeLate, $sformatf("ARM at %0d cycles: outcome %0d, expected %0d or %0d",
                                                        trial.offset, trial.outcome, AcqOutcomeComplete,
                                                        AcqOutcomeLate));
  core_cycles(2000);
  acq_drain_events();
  if (acq_events.size() == 0) fail($sformatf("ARM at %0d cycles: no capture-refused event", trial.offset));
  else begin
    rec = strip(acq_events.pop_front());
    trial.detail = rec.beat3;
    expect_true(rec == acq_event(AcqEvCaptureLate, block, rec.beat3),
                $sformatf("ARM at %0d cycles: late capture event %s", trial.offset, show(rec)));
    expect_true(trial.detail > 64 * block && tb_top_probe_pkg::time_of(trial.detail) >= 0.0,
                $sformatf("ARM at %0d cycles: late capture names word %0d, snapshot starts at word %0d",
                          trial.offset, trial.detail, 64 * block));
  end
  acq_expect_no_event($sformatf("ARM at %0d cycles", trial.offset));
endtask

// ARM writes swept over the arrival of word 64 B. The time of an ARM is
// its write's last handshake at the AXI4-Lite port, and the arrival is the
// cycle that word 64 B leaves the ingest unit. Each capture must be
// complete with the right snapshot or refused as late, and ordered by the
// ARM's time the outcomes switch once. The first late one names word
// 64 B + 1, because that is the first word past 64 B.
task automatic test_acq_capture_arm_edge();
  /*verilator no_inline_task*/
  seg_arm_trial_t trials[$];
  seg_arm_trial_t trial;
  int first_offset = -24;
  int last_offset = 12;
  int lead, measured;
  int last_complete = -1000;
  int first_late = 1000;
  longint unsigned first_late_detail = 0;
  longint unsigned first_late_block = 0;
  void'($value$plusargs("seg_arm_first=%d", first_offset));
  void'($value$plusargs("seg_arm_last=%d", last_offset));
  seg_edge_setup();
  acq_watchdog(64'd200_000 * longint'(last_offset - first_offset + 8));

  // an early ARM measures the lead from the reference to the arrival
  seg_arm_trial(8, trial, lead);
  trials.push_back(trial);
  expect_true(lead > 0, "no lead measured from the first capture");
  for (int target = first_offset; target <= last_offset && lead > 0; target++) begin
    seg_arm_trial(lead + target, trial, measured);
    if (trial.outcome >= 0) trials.push_back(trial);
  end

  // one switch from complete to late, by the time of the ARM
  foreach (trials[k]) begin
    if (trials[k].outcome == AcqOutcomeComplete && trials[k].offset > last_complete) last_complete = trials[k].offset;
    if (trials[k].outcome == AcqOutcomeLate && trials[k].offset < first_late) begin
      first_late = trials[k].offset;
      first_late_detail = trials[k].detail;
      first_late_block = trials[k].block;
    end
  end
  note($sformatf("%0d ARM times: last complete capture at %0d cycles, first late one at %0d", trials.size(),
                 last_complete, first_late));
  expect_true(last_complete > -1000 && first_late < 1000, "the sweep did not reach both outcomes");
  expect_true(last_complete < first_late,
              $sformatf("outcomes switch more than once: complete at %0d cycles, late at %0d", last_complete,
                        first_late));
  if (first_late - last_complete != 1)
    note($sformatf("no ARM landed between %0d and %0d cycles", last_complete, first_late));
  if (first_late < 1000 && first_late - last_complete == 1)
    expect_true(first_late_detail == 64 * first_late_block + 1,
                $sformatf("the earliest late ARM names word %0d, expected %0d", first_late_detail,
                          64 * first_late_block + 1));
  foreach (trials[j])
    foreach (trials[k])
      if (trials[j].outcome == AcqOutcomeLate && trials[k].outcome == AcqOutcomeLate &&
          trials[j].offset < trials[k].offset &&
          trials[j].detail - 64 * trials[j].block > trials[k].detail - 64 * trials[k].block)
        fail($sformatf("a later ARM (%0d cycles) names an earlier word than one at %0d cycles", trials[k].offset,
                       trials[j].offset));
endtask

// ---------------------------------------------------------------- gaps around the snapshot
// Stops the core clock from sample stop to sample restart of the front end,
// so the crossing drops the words that find its FIFO full
task automatic seg_stall(longint unsigned stop, longint unsigned restart);
  /*verilator no_inline_task*/
  while (fe_samples() < stop) @(posedge fe_clk);
  core_gate = 1'b1;
  while (fe_samples() < restart) @(posedge fe_clk);
  core_gate = 1'b0;
endtask

// Words of first..last that never left the ingest unit
function automatic string seg_missing(longint unsigned first, longint unsigned last,
                                      output longint unsigned missing[$]);
  string text = "";
  missing.delete();
  for (longint unsigned w = first; w <= last; w++)
    if (tb_top_probe_pkg::time_of(w) < 0.0) begin
      missing.push_back(w);
      text = {text, $sformatf(" %0d", w)};
    end
  return text;
endfunction

// First word of first..last after word that left the ingest unit
function automatic longint unsigned seg_next_delivered(longint unsigned word, longint unsigned last);
  for (longint unsigned w = word + 1; w <= last; w++) if (tb_top_probe_pkg::time_of(w) >= 0.0) return w;
  return 0;
endfunction

// A capture that must abort: its outcome, event, the invalid snapshot and
// the refused START
task automatic seg_expect_abort(longint unsigned block, string what, output int outcome,
                                output longint unsigned word);
  /*verilator no_inline_task*/
  bit [31:0] status;
  mgb_record_t rec;
  acq_wait_capture(outcome);
  acq_collect = 1'b0;
  acq_read_status(status);
  expect_true(!status[AcqSnapshotValidBit], $sformatf("%s: SNAPSHOT_VALID set after an abort", what));
  seg_program(1, 0);
  acq_start(AxilSlvErr);
  core_cycles(2000);
  acq_drain_events();
  word = 0;
  if (acq_events.size() == 0) fail($sformatf("%s: no capture-aborted event", what));
  else begin
    rec = strip(acq_events.pop_front());
    word = rec.beat3;
    expect_true(rec == acq_event(AcqEvCaptureAborted, word / 64, word),
                $sformatf("%s: capture-aborted event %s", what, show(rec)));
  end
  acq_expect_no_event(what);
endtask

// Words lost through the front end just before word 64 B, so that the
// capture starts on the first word after the gap, which must complete
// with the snapshot from 512 B exactly. Several restart times are tried
// until the probe shows a gap that ends at word 64 B - 1. Then a gap over
// word 64 B itself, which the first later word reports, and a gap inside
// the snapshot.
task automatic test_acq_capture_gap_start();
  /*verilator no_inline_task*/
  longint unsigned block, word, after, missing[$];
  int outcome;
  int hits = 0;
  int attempts[6] = '{1, 3, 5, 6, 2, 4};
  string text;
  seg_edge_setup();
  acq_watchdog(64'd3_000_000);

  // gap over word 64 B: the first word past it is not next to the one
  // before, so the capture aborts on it. The ingest unit passes no word of
  // the block where a gap ends, so that word is 64 B + 64 here.
  seg_edge_block(block, 4);
  acq_arm(block);
  tb_top_probe_pkg::watch_words(64 * block - 16, 64 * block + 160);
  seg_stall(8 * (64 * block - 5) + 4, 8 * (64 * block + 2) + 4);
  seg_expect_abort(block, "gap over word 64 B", outcome, word);
  text = seg_missing(64 * block - 16, 64 * block + 16, missing);
  after = seg_next_delivered(64 * block, 64 * block + 160);
  note($sformatf("gap over word %0d: words%s lost, first word after it %0d, outcome %0d, event names word %0d",
                 64 * block, text, after, outcome, word));
  expect_true(missing.size() > 0 && missing[0] <= 64 * block,
              $sformatf("the stall lost words%s, not word %0d", text, 64 * block));
  expect_true(outcome == AcqOutcomeGap, $sformatf("gap over word 64 B: outcome %0d, expected %0d", outcome,
                                                  AcqOutcomeGap));
  expect_true(after != 0 && word == after, $sformatf("gap over word 64 B: event names word %0d, the first word after it is %0d",
                                                     word, after));

  // gap inside the snapshot: a gap or words that came too fast, each
  // reported with the word that ended the capture
  seg_edge_block(block, 4);
  acq_arm(block);
  tb_top_probe_pkg::watch_words(64 * block + 280, 64 * block + 480);
  seg_stall(8 * (64 * block + 300) + 4, 8 * (64 * block + 310) + 4);
  seg_expect_abort(block, "gap inside the snapshot", outcome, word);
  text = seg_missing(64 * block + 280, 64 * block + 340, missing);
  after = missing.size() > 0 ? seg_next_delivered(missing[0], 64 * block + 480) : 0;
  note($sformatf("gap inside the snapshot: words%s lost, first word after it %0d, outcome %0d, event names word %0d",
                 text, after, outcome, word));
  expect_true(missing.size() > 0, "the stall inside the snapshot lost no word");
  if (outcome == AcqOutcomeGap && missing.size() > 0)
    expect_true(word == after, $sformatf("gap inside the snapshot: event names word %0d, the first word after it is %0d",
                                         word, after));
  else if (outcome == AcqOutcomeTooFast && missing.size() > 0) begin
    realtime arrival = tb_top_probe_pkg::time_of(word);
    realtime previous = tb_top_probe_pkg::time_of(word - 1);
    expect_true(word > 64 * block && word < missing[0] && arrival >= 0.0 && previous >= 0.0 &&
                seg_cycles(previous, arrival) < SegMinWordSpacing,
                $sformatf("capture ended as too fast on word %0d, which did not follow its predecessor closely", word));
  end else fail($sformatf("gap inside the snapshot: outcome %0d, expected %0d or %0d", outcome, AcqOutcomeGap,
                          AcqOutcomeTooFast));

  // gaps that end just before word 64 B
  foreach (attempts[k]) begin
    bit [31:0] status;
    longint unsigned last_missing;
    seg_edge_block(block, 4);
    acq_arm(block);
    tb_top_probe_pkg::watch_words(64 * block - 16, 64 * block + 16);
    seg_stall(8 * (64 * block - 8) + 4, 8 * (64 * block - 1) + attempts[k]);
    acq_wait_capture(outcome);
    text = seg_missing(64 * block - 16, 64 * block + 16, missing);
    last_missing = missing.size() > 0 ? missing[$] : 0;
    note($sformatf("restart at sample %0d of word %0d: words%s lost, outcome %0d", attempts[k], 64 * block - 1,
                   text, outcome));
    expect_true(missing.size() > 0 && last_missing < 64 * block,
                $sformatf("the stall before word %0d lost words%s", 64 * block, text));
    if (missing.size() > 0 && last_missing == 64 * block - 1) hits++;
    expect_true(outcome == AcqOutcomeComplete, $sformatf("gap before word 64 B: outcome %0d, expected %0d", outcome,
                                                          AcqOutcomeComplete));
    if (outcome == AcqOutcomeComplete) seg_check_snapshot(block, $sformatf("gap ending at word %0d", last_missing));
    else acq_collect = 1'b0;
    core_cycles(2000);
    acq_drain_events();
    acq_expect_no_event("gap before word 64 B");
    if (hits >= 2) break;
  end
  note($sformatf("%0d captures started on the word right after a gap", hits));
  expect_true(hits > 0, "no stall ended its gap exactly at word 64 B - 1");
endtask
