// Acquisition engine tests

// ---------------------------------------------------------------- registers and events
localparam bit [15:0] AcqCaptureBlockLo = 16'h0B00;
localparam bit [15:0] AcqCaptureBlockHi = 16'h0B04;
localparam bit [15:0] AcqCaptureCfg = 16'h0B08;
localparam bit [15:0] AcqCaptureCtrl = 16'h0B0C;
localparam bit [15:0] AcqStatusReg = 16'h0B10;
localparam bit [15:0] AcqSnapshotIndexLo = 16'h0B14;
localparam bit [15:0] AcqSnapshotIndexHi = 16'h0B18;
localparam bit [15:0] AcqFirstBin = 16'h0B20;
localparam bit [15:0] AcqBinStep = 16'h0B24;
localparam bit [15:0] AcqSearchCfg = 16'h0B28;
localparam bit [15:0] AcqCodeRate = 16'h0B2C;
localparam bit [15:0] AcqSearchCtrl = 16'h0B38;
localparam bit [15:0] AcqSearchCycles = 16'h0B3C;
localparam bit [15:0] AcqCodeSelect = 16'h0B40;
localparam bit [15:0] AcqCodeSignal = 16'h0B44;
localparam bit [15:0] AcqCodeLfsr1Init = 16'h0B48;
localparam bit [15:0] AcqCodeLfsr2Init = 16'h0B4C;
localparam bit [15:0] AcqCodeMemBase = 16'h0B50;
localparam bit [15:0] AcqResultSelect = 16'h0B60;
localparam bit [15:0] AcqResultInfo = 16'h0B64;
localparam bit [15:0] AcqResultNoise = 16'h0B68;
localparam bit [15:0] AcqResultPeakValue = 16'h0B70;
localparam bit [15:0] AcqResultPeakCell = 16'h0B74;

localparam int AcqArmedBit = 0;
localparam int AcqCapturingBit = 1;
localparam int AcqSnapshotValidBit = 2;
localparam int AcqBusyBit = 3;
localparam int AcqDoneBit = 4;
localparam int AcqAbortedBit = 5;

localparam int AcqOutcomeNone = 0;
localparam int AcqOutcomeComplete = 1;
localparam int AcqOutcomeGap = 2;
localparam int AcqOutcomeLate = 3;
localparam int AcqOutcomeCancelled = 4;
localparam int AcqOutcomeTooFast = 6;

localparam int AcqEvResult = 12;
localparam int AcqEvSearchEnded = 13;
localparam int AcqEvCaptureAborted = 14;
localparam int AcqEvCaptureLate = 15;
localparam int AcqEvCaptureCancelled = 16;

localparam int AcqPoints = 8192;
localparam int AcqIrqBit = 8;
localparam real AcqFastFeHalfNs = 2.0833;
// About 476 MHz. A half period equal to the core clock's would put the
// edges of both clocks at the same instants for the whole run.
localparam real AcqRunUpFeHalfNs = 1.05;
localparam real AcqBudgetCycles = 30.0e-3 * 480.0e6;

// ---------------------------------------------------------------- settings
typedef struct {
  int unsigned count;
  bit overflow;
  longint unsigned noise;
  longint unsigned value[4];
  int unsigned lag[4];
  int unsigned bin[4];
} acq_result_t;

int unsigned acq_decimation = 20;
int unsigned acq_shift = 2;
int acq_first_bin = -81920;
int unsigned acq_bin_step = 4096;
int unsigned acq_bins = 41;
bit [31:0] acq_rate = 32'd107_269_325;
int acq_prns[$];
longint unsigned acq_block;
int unsigned acq_runs;

function automatic real acq_bin_hz(int word);
  return real'(word) * 2.048e6 / 16777216.0;
endfunction

function automatic void acq_watchdog(longint unsigned cycles);
  if (watchdog_core < core_cycle + cycles) watchdog_core = core_cycle + cycles;
  if (watchdog_fe < fe_cycle + 16 * cycles) watchdog_fe = fe_cycle + 16 * cycles;
endfunction

// ---------------------------------------------------------------- snapshot samples
// Every sample from 512 B on that the front end presented to the engine,
// packed as I in bits 7:4 and Q in bits 3:0
bit acq_collect;
longint unsigned acq_first_sample;
longint unsigned acq_sample_count;
byte unsigned acq_samples[$];
longint unsigned acq_capture_end_cycle;

always @(negedge fe_clk) begin
  if (acq_collect) begin
    longint count;
    int s;
    count = mgb_fe_count(fe_handle);
    while (acq_samples.size() < acq_sample_count &&
           longint'(acq_first_sample) + longint'(acq_samples.size()) < count) begin
      s = mgb_fe_get_sample(fe_handle, longint'(acq_first_sample) + longint'(acq_samples.size()));
      if (s < 0) begin
        fail($sformatf("snapshot sample %0d missing from the front-end record",
                       acq_first_sample + acq_samples.size()));
        acq_collect = 1'b0;
        break;
      end
      acq_samples.push_back(8'(s));
    end
    if (acq_samples.size() == acq_sample_count) begin
      acq_collect = 1'b0;
      acq_capture_end_cycle = core_cycle;
    end
  end
end

// The rising edge of the acquisition interrupt marks the end of a search
longint unsigned acq_done_cycle;
bit acq_irq_last;

always @(posedge clk) begin
  if (irq[1] && !acq_irq_last && acq_done_cycle == 0) acq_done_cycle = core_cycle;
  acq_irq_last = irq[1];
end

// ---------------------------------------------------------------- event records
mgb_record_t acq_events[$];

// Takes the engine's acquisition events out of the event stream, which the
// tracking model does not produce
function automatic void acq_pull_events();
  mgb_record_t keep[$];
  foreach (dut_records[2][k]) begin
    int code = int'(dut_records[2][k].beat2[7:0]);
    if (code >= AcqEvResult && code <= AcqEvCaptureCancelled) acq_events.push_back(dut_records[2][k]);
    else keep.push_back(dut_records[2][k]);
  end
  dut_records[2] = keep;
endfunction

task automatic acq_drain_events();
  /*verilator no_inline_task*/
  drain_ring(2);
  acq_pull_events();
endtask

function automatic mgb_record_t acq_event(int code, longint unsigned block, bit [63:0] detail);
  mgb_record_t rec;
  rec = '0;
  rec.header.rec_type = mgb_rec_type_e'(3);
  rec.beat1 = block;
  rec.beat2 = 64'(code);
  rec.beat3 = detail;
  return rec;
endfunction

function automatic void acq_expect_event(mgb_record_t want, string what);
  mgb_record_t got;
  if (acq_events.size() == 0) begin
    fail($sformatf("%s: no event record, expected %s", what, show(want)));
    return;
  end
  got = strip(acq_events.pop_front());
  if (got != want) fail($sformatf("%s: event record differs\n  engine %s\n  expect %s", what, show(got), show(want)));
endfunction

function automatic void acq_expect_no_event(string what);
  if (acq_events.size() != 0) begin
    fail($sformatf("%s: %0d unexpected acquisition events, first %s", what, acq_events.size(),
                   show(strip(acq_events[0]))));
    acq_events.delete();
  end
endfunction

// ---------------------------------------------------------------- bring-up
// Without enabled channels the front end may run faster than real time. The
// fast clock gives a word every 16 core cycles, twice the capture's minimum.
task automatic acq_bring_up(bit fast);
  /*verilator no_inline_task*/
  select_front_end(1'b0);
  if (fast) fe_half = AcqFastFeHalfNs;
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
  acq_events.delete();
  acq_watchdog(64'd6_000_000);
endtask

// A C/A satellite whose code phase at sample 512 * block is phase chips
task automatic acq_place_sat(int sat, int prn, real doppler, real cn0, longint unsigned block, real phase,
                             real carrier = 0.3);
  /*verilator no_inline_task*/
  truth_t t;
  real start;
  void'(mgb_fe_sat_ca(fe_handle, sat, prn));
  void'(mgb_fe_sat_signal(fe_handle, sat, cn0, CaChipRate, 0.0, carrier, 1, CaChipsPerBit));
  void'(mgb_fe_sat_dynamics(fe_handle, sat, doppler, 0.0, 0.0, -1));
  t = truth_at(sat, 512 * block);
  start = phase - t.code_phase;
  start = start - 1023.0 * $floor(start / 1023.0);
  void'(mgb_fe_sat_signal(fe_handle, sat, cn0, CaChipRate, start, carrier, 1, CaChipsPerBit));
  t = truth_at(sat, 512 * block);
  if (fabs(t.code_phase - phase) > 1.0e-6 && fabs(fabs(t.code_phase - phase) - 1023.0) > 1.0e-6)
    fail($sformatf("satellite %0d placed at %0.6f chips, wanted %0.6f", sat, t.code_phase, phase));
endtask

function automatic longint unsigned acq_next_block(int unsigned ahead);
  return fe_samples() / 512 + ahead;
endfunction

// ---------------------------------------------------------------- capture
task automatic acq_arm(longint unsigned block, mgb_axil_resp_e expected = AxilOkay);
  /*verilator no_inline_task*/
  acq_block = block;
  reg_write(AcqCaptureBlockLo, block[31:0]);
  reg_write(AcqCaptureBlockHi, 32'(block[54:32]));
  reg_write(AcqCaptureCfg, {21'd0, 3'(acq_shift), 3'd0, 5'(acq_decimation)});
  acq_samples.delete();
  acq_first_sample = 512 * block;
  acq_sample_count = AcqPoints * acq_decimation;
  acq_capture_end_cycle = 0;
  acq_collect = expected == AxilOkay;
  reg_write(AcqCaptureCtrl, 32'h1, expected);
  note($sformatf("capture armed for block %0d, front end at sample %0d", block, fe_samples()));
endtask

task automatic acq_wait_collect();
  /*verilator no_inline_task*/
  int unsigned tries = 0;
  while (acq_collect && tries < 10000) begin
    core_cycles(100);
    tries++;
  end
  if (acq_collect) begin
    fail($sformatf("snapshot samples still missing, %0d of %0d taken", acq_samples.size(), acq_sample_count));
    acq_collect = 1'b0;
  end
endtask

task automatic acq_read_status(output bit [31:0] status);
  /*verilator no_inline_task*/
  reg_read(AcqStatusReg, status);
endtask

// Waits until no capture is armed or running and returns the outcome
task automatic acq_wait_capture(output int outcome);
  /*verilator no_inline_task*/
  bit [31:0] status;
  int unsigned tries = 0;
  do begin
    core_cycles(2000);
    acq_read_status(status);
    tries++;
  end while ((status[AcqArmedBit] || status[AcqCapturingBit]) && tries < 1500);
  if (status[AcqArmedBit] || status[AcqCapturingBit]) fail($sformatf("capture never ended, status %08h", status));
  outcome = int'(status[10:8]);
  note($sformatf("capture ended with outcome %0d, status %08h", outcome, status));
endtask

task automatic acq_capture(longint unsigned block);
  /*verilator no_inline_task*/
  int outcome;
  bit [31:0] lo, hi, status;
  acq_arm(block);
  acq_wait_capture(outcome);
  acq_read_status(status);
  expect_true(outcome == AcqOutcomeComplete, $sformatf("capture outcome %0d, expected complete", outcome));
  expect_true(status[AcqSnapshotValidBit], "SNAPSHOT_VALID low after a complete capture");
  reg_read(AcqSnapshotIndexLo, lo);
  reg_read(AcqSnapshotIndexHi, hi);
  expect_true({hi, lo} == 512 * block, $sformatf("SNAPSHOT_INDEX %0d, expected %0d", {hi, lo}, 512 * block));
  acq_wait_collect();
  expect_true(acq_samples.size() == acq_sample_count,
              $sformatf("%0d snapshot samples collected, expected %0d", acq_samples.size(), acq_sample_count));
endtask

// ---------------------------------------------------------------- search
task automatic acq_program(int prns[$]);
  /*verilator no_inline_task*/
  acq_prns = prns;
  foreach (prns[k]) begin
    reg_write(AcqCodeSelect, 32'(k));
    reg_write(AcqCodeSignal, 32'd0);
    reg_write(AcqCodeLfsr1Init, 32'h3ff);
    reg_write(AcqCodeLfsr2Init, 32'(mgb_fe_ca_g2_init(prns[k])));
    reg_write(AcqCodeMemBase, 32'd0);
  end
  reg_write(AcqFirstBin, 32'(acq_first_bin) & 32'h00ff_ffff);
  reg_write(AcqBinStep, acq_bin_step);
  reg_write(AcqSearchCfg, {18'd0, 6'(prns.size()), 1'b0, 7'(acq_bins)});
  reg_write(AcqCodeRate, acq_rate);
endtask

longint unsigned acq_start_cycle;

task automatic acq_start(mgb_axil_resp_e expected = AxilOkay);
  /*verilator no_inline_task*/
  reg_write(RegIrqStatus, 32'h1 << AcqIrqBit);
  acq_done_cycle = 0;
  acq_start_cycle = core_cycle;
  reg_write(AcqSearchCtrl, 32'h1, expected);
  if (expected == AxilOkay) note($sformatf("search of %0d codes and %0d bins started", acq_prns.size(), acq_bins));
endtask

task automatic acq_wait_search(output bit [31:0] status);
  /*verilator no_inline_task*/
  int unsigned tries = 0;
  do begin
    core_cycles(5000);
    acq_read_status(status);
    tries++;
  end while (status[AcqBusyBit] && tries < 20000);
  if (status[AcqBusyBit]) fail("search still busy");
  note($sformatf("search ended after %0d core cycles, status %08h", core_cycle - acq_start_cycle, status));
endtask

// ---------------------------------------------------------------- expected results
string acq_script;
string acq_dir = "/tmp";

task automatic acq_find_script();
  /*verilator no_inline_task*/
  string candidates[3] = '{"dv/acq/acq_expect.py", "../acq/acq_expect.py", "../../dv/acq/acq_expect.py"};
  void'($value$plusargs("acq_dir=%s", acq_dir));
  if ($value$plusargs("acq_script=%s", acq_script)) return;
  foreach (candidates[k]) begin
    if ($system($sformatf("test -f %s", candidates[k])) == 0) begin
      acq_script = candidates[k];
      return;
    end
  end
  fail("dv/acq/acq_expect.py not found; give +acq_script=PATH");
endtask

// Writes the snapshot samples and the search settings, runs the NumPy model
// on them and reads one result per code
task automatic acq_expected(output acq_result_t want[$]);
  /*verilator no_inline_task*/
  string base, case_path, result_path;
  int fd, status, seed;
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
  foreach (acq_prns[k])
    $fdisplay(fd, "code %0d 10 0x204 0x3ff 0 10 0x3a6 %0d 0 1023", k, mgb_fe_ca_g2_init(acq_prns[k]));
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
  for (int k = 0; k < acq_prns.size(); k++) begin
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

// ---------------------------------------------------------------- result checks
task automatic acq_read_result(int code, output acq_result_t r, output bit last);
  /*verilator no_inline_task*/
  bit [31:0] info, value, cell_word;
  reg_write(AcqResultSelect, 32'(code));
  reg_read(AcqResultInfo, info);
  r.count = info[2:0];
  r.overflow = info[8];
  last = info[16];
  reg_read(AcqResultNoise, value);
  r.noise = value;
  for (int p = 0; p < 4; p++) begin
    reg_read(AcqResultPeakValue + 16'(8 * p), value);
    reg_read(AcqResultPeakCell + 16'(8 * p), cell_word);
    r.value[p] = value;
    r.lag[p] = cell_word[15:0];
    r.bin[p] = cell_word[21:16];
    if (cell_word[31:22] != 0)
      fail($sformatf("code %0d peak %0d: reserved bits of the cell set (%08h)", code, p, cell_word));
  end
endtask

function automatic string acq_show(acq_result_t r);
  string text = $sformatf("count %0d overflow %0d floor %0d peaks", r.count, r.overflow, r.noise);
  for (int p = 0; p < 4; p++) text = {text, $sformatf(" (%0d lag %0d bin %0d)", r.value[p], r.lag[p], r.bin[p])};
  return text;
endfunction

function automatic bit acq_same(acq_result_t a, acq_result_t b);
  if (a.count != b.count || a.overflow != b.overflow || a.noise != b.noise) return 1'b0;
  for (int p = 0; p < 4; p++)
    if (a.value[p] != b.value[p] || a.lag[p] != b.lag[p] || a.bin[p] != b.bin[p]) return 1'b0;
  return 1'b1;
endfunction

function automatic mgb_record_t acq_result_event(int code, acq_result_t r);
  mgb_record_t rec;
  rec = acq_event(AcqEvResult, acq_block, {r.noise[31:0], 15'd0, r.overflow, 5'd0, 3'(r.count), 3'd0, 5'(code)});
  rec.beat4 = {10'd0, 6'(r.bin[0]), 16'(r.lag[0]), r.value[0][31:0]};
  rec.beat5 = {10'd0, 6'(r.bin[1]), 16'(r.lag[1]), r.value[1][31:0]};
  rec.beat6 = {10'd0, 6'(r.bin[2]), 16'(r.lag[2]), r.value[2][31:0]};
  rec.beat7 = {10'd0, 6'(r.bin[3]), 16'(r.lag[3]), r.value[3][31:0]};
  return rec;
endfunction

int unsigned acq_codes_matched;

// Compares the result registers of codes 0 to finished - 1 with the model,
// then the result events and the search-ended event
task automatic acq_check(acq_result_t want[$], int finished, bit aborted, string what);
  /*verilator no_inline_task*/
  bit [31:0] cycles;
  mgb_record_t ended;
  for (int k = 0; k < acq_prns.size(); k++) begin
    acq_result_t got;
    bit last;
    acq_read_result(k, got, last);
    if (k >= finished) begin
      expect_true(!last, $sformatf("%s: code %0d not finished but RESULT_INFO[16] set", what, k));
      continue;
    end
    expect_true(last, $sformatf("%s: code %0d finished but RESULT_INFO[16] clear", what, k));
    if (k >= want.size()) continue;
    if (!acq_same(got, want[k]))
      fail($sformatf("%s: code %0d (PRN %0d) result differs from the model\n  engine %s\n  model  %s", what, k,
                     acq_prns[k], acq_show(got), acq_show(want[k])));
    else acq_codes_matched++;
  end
  reg_read(AcqSearchCycles, cycles);
  core_cycles(2000);
  acq_drain_events();
  for (int k = 0; k < finished && k < want.size(); k++)
    acq_expect_event(acq_result_event(k, want[k]), $sformatf("%s: result event of code %0d", what, k));
  ended = acq_event(AcqEvSearchEnded, acq_block, {55'd0, aborted, 2'd0, 6'(finished)});
  ended.beat4 = 64'(cycles);
  acq_expect_event(ended, $sformatf("%s: search-ended event", what));
  acq_expect_no_event(what);
endtask

// Top peak within one lag and one bin of the truth at the snapshot start
function automatic bit acq_found(int sat, acq_result_t r, output string text);
  truth_t t = truth_at(sat, 512 * acq_block);
  real points_per_chip = 40.96e6 / (real'(acq_decimation) * t.code_rate);
  real lag = -t.code_phase * points_per_chip;
  int true_lag, true_bin, distance;
  lag = lag - 2048.0 * $floor(lag / 2048.0);
  true_lag = $rtoi(lag + 0.5) % 2048;
  true_bin = $rtoi($floor((t.doppler - acq_bin_hz(acq_first_bin)) / acq_bin_hz(acq_bin_step) + 0.5));
  distance = int'(r.lag[0]) - true_lag;
  if (distance < 0) distance = -distance;
  if (distance > 1024) distance = 2048 - distance;
  text = $sformatf("truth lag %0.2f bin %0d (%0.1f Hz), top peak lag %0d bin %0d, %0.2f x floor", lag, true_bin,
                   t.doppler, r.lag[0], r.bin[0], r.noise == 0 ? 0.0 : real'(r.value[0]) / real'(r.noise));
  return r.count > 0 && distance <= 1 && (int'(r.bin[0]) - true_bin <= 1) && (true_bin - int'(r.bin[0]) <= 1);
endfunction

// Capture, search and compare everything with the model
task automatic acq_run_search(longint unsigned block, int prns[$], output acq_result_t want[$], input string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  acq_capture(block);
  acq_program(prns);
  acq_start();
  acq_expected(want);
  acq_wait_search(status);
  expect_true(status[AcqDoneBit] && !status[AcqAbortedBit],
              $sformatf("%s: status %08h after the search", what, status));
  expect_true(int'(status[21:16]) == prns.size(), $sformatf("%s: %0d codes finished, expected %0d", what,
                                                            status[21:16], prns.size()));
  acq_check(want, prns.size(), 1'b0, what);
endtask

// ---------------------------------------------------------------- tests
// Three satellites, four codes and seven bins, every field against the model
task automatic test_acq_search_small();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block;
  string text;
  int sats[3] = '{0, 1, 2};
  acq_bring_up(1'b1);
  acq_find_script();
  block = acq_next_block(8);
  acq_place_sat(0, 3, 1010.0, 44.0, block, 311.7, 0.15);
  acq_place_sat(1, 11, -730.0, 42.0, block, 905.2, 0.62);
  acq_place_sat(2, 24, 240.0, 46.0, block, 12.4, 0.81);
  acq_first_bin = -12288;
  acq_bins = 7;
  acq_run_search(block, '{3, 11, 24, 31}, want, "small search");
  for (int k = 0; k < 3; k++) begin
    acq_result_t got;
    bit last;
    acq_read_result(k, got, last);
    if (!acq_found(sats[k], got, text)) fail($sformatf("PRN %0d not found: %s", acq_prns[k], text));
    else note($sformatf("PRN %0d found: %s", acq_prns[k], text));
  end
  expect_true(acq_codes_matched == 4, $sformatf("%0d of 4 codes matched the model", acq_codes_matched));
endtask

// Standard search from the end of the capture: four codes in CI, all 32
// with +acq_codes=32. The CI run holds the share of the 30 ms that its codes
// take of the full search.
task automatic test_acq_cycles();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block, search_cycles, total;
  bit [31:0] status, register_cycles;
  int codes = 4;
  int prns[$];
  real budget;
  void'($value$plusargs("acq_codes=%d", codes));
  acq_bring_up(1'b0);
  acq_find_script();
  acq_watchdog(64'd20_000_000);
  block = acq_next_block(6);
  acq_place_sat(0, 5, -6230.0, 45.0, block, 101.3);
  acq_place_sat(1, 2, 3480.0, 43.0, block, 777.9);
  acq_place_sat(2, 19, 9120.0, 44.0, block, 530.0);
  for (int k = 0; k < codes; k++) prns.push_back(k + 1);
  acq_capture(block);
  acq_program(prns);
  acq_start();
  acq_expected(want);
  acq_wait_search(status);
  reg_read(AcqSearchCycles, register_cycles);
  expect_true(acq_done_cycle != 0, "no rising edge of irq_o[1] at the end of the search");
  search_cycles = acq_done_cycle - acq_start_cycle;
  total = acq_done_cycle - acq_capture_end_cycle;
  budget = AcqBudgetCycles * real'(codes) / 32.0;
  note({$sformatf("%0d codes, 41 bins: %0d core cycles from the last snapshot sample to irq_o[1] ", codes, total),
        $sformatf("(%0.3f ms at 480 MHz), SEARCH_CYCLES %0d, limit %0.0f", real'(total) / 480.0e3,
                  register_cycles, budget)});
  expect_true(real'(total) <= budget, $sformatf("search took %0d cycles from the capture, over %0.0f", total, budget));
  expect_true(register_cycles <= search_cycles && register_cycles + 64 >= search_cycles,
              $sformatf("SEARCH_CYCLES %0d against %0d cycles from START to irq_o[1]", register_cycles, search_cycles));
  acq_check(want, codes, 1'b0, "standard search");
  expect_true(acq_codes_matched == codes, $sformatf("%0d of %0d codes matched the model", acq_codes_matched, codes));
endtask

// A capture across dropped words aborts on the gap, reports the first word
// after it and leaves no snapshot to search. A late arm and a cancel are refused or end
// quietly, and a new capture then works.
task automatic test_acq_capture_lost();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block, late_block, word;
  bit [31:0] status;
  int outcome;
  mgb_record_t rec;
  acq_bring_up(1'b1);
  acq_find_script();
  acq_place_sat(0, 7, 1500.0, 46.0, acq_next_block(0), 400.0);
  acq_bins = 3;
  acq_first_bin = 0;
  acq_program('{7});

  // no snapshot yet
  acq_start(AxilSlvErr);

  // Core clock stopped from word 64 B - 2 on. The crossing releases the
  // words it held in a burst that ends near word 64 B, which the capture
  // FIFO holds, so the first word after the gap ends the capture as a gap.
  // The burst of a stall further inside the snapshot ends it as too fast,
  // which acq_capture_too_fast drives.
  block = acq_next_block(8);
  acq_arm(block);
  acq_collect = 1'b0;
  tb_top_probe_pkg::watch_words(64 * block - 16, 64 * block + 400);
  seg_stall(8 * (64 * block - 2) + 4, 8 * (64 * block + 40) + 4);
  acq_wait_capture(outcome);
  stress_expect_gap(block, outcome, "gap after the snapshot start");

  // armed after its first word passed
  late_block = acq_next_block(0) - 2;
  acq_arm(late_block);
  acq_collect = 1'b0;
  acq_wait_capture(outcome);
  expect_true(outcome == AcqOutcomeLate, $sformatf("late capture outcome %0d, expected %0d", outcome, AcqOutcomeLate));
  core_cycles(2000);
  acq_drain_events();
  if (acq_events.size() == 0) fail("no capture-refused event");
  else begin
    rec = strip(acq_events.pop_front());
    word = rec.beat3;
    expect_true(int'(rec.beat2[7:0]) == AcqEvCaptureLate && rec.beat1 == late_block,
                $sformatf("late capture event %s", show(rec)));
    expect_true(word > 64 * late_block && word <= fe_samples() / 8,
                $sformatf("late capture reports word %0d, first word of the snapshot %0d", word, 64 * late_block));
  end
  acq_start(AxilSlvErr);

  // cancelled while armed, without an event
  block = acq_next_block(40);
  acq_arm(block);
  reg_write(AcqCaptureCtrl, 32'h2);
  acq_collect = 1'b0;
  acq_read_status(status);
  expect_true(!status[AcqArmedBit] && !status[AcqCapturingBit] && int'(status[10:8]) == AcqOutcomeCancelled,
              $sformatf("status %08h after CANCEL", status));
  core_cycles(2000);
  acq_drain_events();
  acq_expect_no_event("cancelled capture");
  acq_start(AxilSlvErr);

  // a new capture completes and is searched
  acq_run_search(acq_next_block(8), '{7}, want, "search after the aborted capture");
  expect_true(acq_codes_matched == 1, "search after the aborted capture did not match the model");
endtask

// Refused starts and arms: no snapshot, out-of-range settings, while a
// capture is armed and while a search runs. The running search must not
// notice them.
task automatic test_acq_busy();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block;
  bit [31:0] status;
  int outcome;
  acq_bring_up(1'b1);
  acq_find_script();
  block = acq_next_block(8);
  acq_place_sat(0, 14, -2600.0, 45.0, block, 640.0);
  acq_first_bin = -81920;
  acq_bins = 41;
  acq_program('{14, 20});
  acq_start(AxilSlvErr);
  reg_write(AcqCaptureCfg, 32'h0000_0200);
  reg_write(AcqCaptureCtrl, 32'h1, AxilSlvErr);
  acq_read_status(status);
  expect_true(!status[AcqArmedBit], "a capture with D zero was armed");

  // START while the capture is armed
  acq_arm(block);
  acq_start(AxilSlvErr);
  acq_wait_capture(outcome);
  expect_true(outcome == AcqOutcomeComplete, $sformatf("capture outcome %0d", outcome));
  acq_wait_collect();

  // settings out of range
  reg_write(AcqSearchCfg, {18'd0, 6'd2, 1'b0, 7'd0});
  acq_start(AxilSlvErr);
  reg_write(AcqSearchCfg, {18'd0, 6'd2, 1'b0, 7'd65});
  acq_start(AxilSlvErr);
  reg_write(AcqSearchCfg, {18'd0, 6'd0, 1'b0, 7'd41});
  acq_start(AxilSlvErr);
  reg_write(AcqSearchCfg, {18'd0, 6'd33, 1'b0, 7'd41});
  acq_start(AxilSlvErr);
  reg_write(AcqSearchCfg, {15'd0, 1'b1, 2'd0, 6'd2, 1'b0, 7'd41});
  acq_start(AxilSlvErr);
  reg_write(AcqSearchCfg, {18'd0, 6'd2, 1'b0, 7'd41});
  reg_write(AcqCodeRate, 32'd0);
  acq_start(AxilSlvErr);
  acq_read_status(status);
  expect_true(!status[AcqBusyBit], "a refused START left the engine busy");
  reg_write(AcqCodeRate, acq_rate);

  // START and ARM while busy
  acq_start();
  acq_expected(want);
  core_cycles(20000);
  reg_write(AcqSearchCtrl, 32'h1, AxilSlvErr);
  reg_write(AcqCaptureCtrl, 32'h1, AxilSlvErr);
  acq_read_status(status);
  expect_true(status[AcqBusyBit] && !status[AcqArmedBit], $sformatf("status %08h after refused START and ARM", status));
  acq_wait_search(status);
  expect_true(status[AcqDoneBit] && int'(status[21:16]) == 2, $sformatf("status %08h after the search", status));
  acq_check(want, 2, 1'b0, "search with refused requests");
  expect_true(acq_codes_matched == 2, "search with refused requests did not match the model");
endtask

// ABORT after the first code: the finished code keeps its result and
// event, the others are not marked, and a new search runs whole
task automatic test_acq_abort();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block;
  bit [31:0] status;
  int finished;
  acq_bring_up(1'b1);
  acq_find_script();
  block = acq_next_block(8);
  acq_place_sat(0, 21, 4100.0, 45.0, block, 222.0);
  acq_place_sat(1, 6, -3300.0, 45.0, block, 901.0);
  acq_first_bin = -81920;
  acq_bins = 41;
  acq_capture(block);
  acq_program('{21, 6, 9});
  acq_start();
  acq_expected(want);
  do begin
    core_cycles(5000);
    acq_read_status(status);
  end while (status[AcqBusyBit] && status[21:16] == 0);
  // ABORT wins over a START in the same write; +acq_abort_alone writes ABORT only
  reg_write(AcqSearchCtrl, $test$plusargs("acq_abort_alone") ? 32'h2 : 32'h3);
  note($sformatf("ABORT written with %0d codes finished", status[21:16]));
  finished = int'(status[21:16]);
  // The interface document bounds the end of an aborted search at 6,400
  // cycles after the ABORT's response, plus any wait on the record writer,
  // which this test does not stall
  core_cycles(6400);
  acq_read_status(status);
  expect_true(!status[AcqBusyBit] && status[AcqAbortedBit] && !status[AcqDoneBit],
              $sformatf("status %08h after ABORT", status));
  expect_true(int'(status[21:16]) == finished || int'(status[21:16]) == finished + 1,
              $sformatf("%0d codes finished at ABORT, status then shows %0d", finished, status[21:16]));
  finished = int'(status[21:16]);
  expect_true(finished < 3, "ABORT came after the last code");
  expect_true(acq_done_cycle != 0, "no rising edge of irq_o[1] with the search-ended event of an abort");
  acq_check(want, finished, 1'b1, "aborted search");
  reg_write(AcqSearchCtrl, 32'h2);
  acq_start();
  acq_wait_search(status);
  expect_true(status[AcqDoneBit] && !status[AcqAbortedBit] && int'(status[21:16]) == 3,
              $sformatf("status %08h after the search that followed the abort", status));
  acq_check(want, 3, 1'b0, "search after the abort");
  expect_true(acq_codes_matched == finished + 3, "searches around the abort did not match the model");
endtask

// Noise alone: results bit-exact, and no peak far above the floor
task automatic test_acq_no_signal();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  acq_bring_up(1'b1);
  acq_find_script();
  acq_first_bin = -81920;
  acq_bins = 41;
  acq_run_search(acq_next_block(8), '{8, 29}, want, "noise only");
  foreach (want[k]) begin
    acq_result_t got;
    bit last;
    acq_read_result(k, got, last);
    expect_true(got.count == 4, $sformatf("code %0d: %0d peaks in noise", k, got.count));
    note($sformatf("code %0d: largest peak %0.2f x floor", k, real'(got.value[0]) / real'(got.noise)));
    expect_true(real'(got.value[0]) < 6.0 * real'(got.noise),
                $sformatf("code %0d: a peak of %0.2f x floor with no signal", k,
                          real'(got.value[0]) / real'(got.noise)));
  end
  expect_true(acq_codes_matched == 2, "noise-only search did not match the model");
endtask

// Satellites in the first and last bins of the standard search and just
// inside them
task automatic test_acq_doppler_edges();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block;
  string text;
  real dopplers[4] = '{-10000.0, 10000.0, -9790.0, 9770.0};
  int prns[4] = '{12, 26, 1, 17};
  acq_bring_up(1'b1);
  acq_find_script();
  block = acq_next_block(8);
  for (int k = 0; k < 4; k++) acq_place_sat(k, prns[k], dopplers[k], 46.0, block, 150.0 + 211.0 * k, 0.2 * k);
  acq_first_bin = -81920;
  acq_bins = 41;
  acq_run_search(block, '{12, 26, 1, 17}, want, "Doppler edges");
  for (int k = 0; k < 4; k++) begin
    acq_result_t got;
    bit last;
    acq_read_result(k, got, last);
    if (!acq_found(k, got, text)) fail($sformatf("PRN %0d at %0.0f Hz not found: %s", prns[k], dopplers[k], text));
    else note($sformatf("PRN %0d at %0.0f Hz found: %s", prns[k], dopplers[k], text));
  end
  expect_true(acq_codes_matched == 4, "Doppler-edge search did not match the model");
endtask

// Code epochs on point 0, on point 2,047 and halfway between them, where
// the cluster straddles the wrap and only one cell of it may be reported
task automatic test_acq_phase_edges();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block;
  string text;
  real cpp = 20.0 * 1.023e6 / 40.96e6;
  int prns[3] = '{4, 15, 27};
  real phases[3];
  phases[0] = 0.0;
  phases[1] = cpp;
  phases[2] = 0.5 * cpp;
  acq_bring_up(1'b1);
  acq_find_script();
  block = acq_next_block(8);
  for (int k = 0; k < 3; k++) acq_place_sat(k, prns[k], 500.0 * (k - 1), 48.0, block, phases[k], 0.1 + 0.3 * k);
  acq_first_bin = -12288;
  acq_bins = 7;
  acq_run_search(block, '{4, 15, 27}, want, "code phase edges");
  for (int k = 0; k < 3; k++) begin
    acq_result_t got;
    bit last;
    acq_read_result(k, got, last);
    if (!acq_found(k, got, text)) fail($sformatf("PRN %0d not found: %s", prns[k], text));
    else note($sformatf("PRN %0d found: %s", prns[k], text));
    for (int a = 0; a < int'(got.count); a++)
      for (int b = a + 1; b < int'(got.count); b++) begin
        int dl = int'(got.lag[a]) - int'(got.lag[b]);
        int db = int'(got.bin[a]) - int'(got.bin[b]);
        if (dl < 0) dl = -dl;
        if (dl > 1024) dl = 2048 - dl;
        if (dl <= 1 && db <= 1 && db >= -1)
          fail($sformatf("PRN %0d: peaks %0d and %0d are neighbours (lags %0d, %0d)", prns[k], a, b, got.lag[a],
                         got.lag[b]));
      end
  end
  expect_true(acq_codes_matched == 3, "code-phase-edge search did not match the model");
endtask

// ---------------------------------------------------------------- detection trials
function automatic longint unsigned acq_mix(longint unsigned x);
  x = x + 64'h9e37_79b9_7f4a_7c15;
  x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
  x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
  return x ^ (x >> 31);
endfunction

function automatic real acq_uniform(longint unsigned seed, int trial, int draw);
  longint unsigned x = acq_mix(acq_mix(seed * 1000003 + longint'(trial)) + longint'(draw));
  return real'(x >> 11) / 9007199254740992.0;
endfunction

// Seeded trials at 40 dB-Hz with the standard 41 bins and four blocks. Each
// trial searches its true code and two others to save time. The first
// trial and the count come from +acq_first and +acq_trials. A trial takes
// about 0.7 M samples, so a run of 20 stays below sample 2^24.
task automatic test_acq_detect();
  /*verilator no_inline_task*/
  int trials = 3;
  int first = 0;
  int seed = 1;
  int hits = 0;
  int needed;
  string misses[$];
  void'($value$plusargs("acq_trials=%d", trials));
  void'($value$plusargs("acq_first=%d", first));
  void'($value$plusargs("acq_seed=%d", seed));
  acq_bring_up(1'b1);
  acq_find_script();
  acq_watchdog(64'd2_500_000 * longint'(trials) + 64'd1_000_000);
  acq_first_bin = -81920;
  acq_bins = 41;
  for (int trial = first; trial < first + trials; trial++) begin
    acq_result_t want[$];
    acq_result_t got;
    bit last;
    string text;
    int prn = 1 + $rtoi(acq_uniform(seed, trial, 0) * 32.0);
    real doppler = -10000.0 + 20000.0 * acq_uniform(seed, trial, 1);
    real phase = 20460.0 * acq_uniform(seed, trial, 2);
    real carrier = acq_uniform(seed, trial, 3);
    int prns[$];
    longint unsigned block = acq_next_block(8);
    prns.push_back(prn);
    for (int draw = 4; prns.size() < 3; draw++) begin
      int other = 1 + $rtoi(acq_uniform(seed, trial, draw) * 32.0);
      bit used = 1'b0;
      foreach (prns[k]) if (prns[k] == other) used = 1'b1;
      if (!used) prns.push_back(other);
    end
    void'(mgb_fe_sat_ca(fe_handle, 0, prn));
    void'(mgb_fe_sat_signal(fe_handle, 0, 40.0, CaChipRate, phase, carrier, 1, CaChipsPerBit));
    void'(mgb_fe_sat_dynamics(fe_handle, 0, doppler, 0.0, 0.0, -1));
    acq_codes_matched = 0;
    acq_run_search(block, prns, want, $sformatf("trial %0d", trial));
    expect_true(acq_codes_matched == 3, $sformatf("trial %0d: %0d of 3 codes matched the model", trial,
                                                   acq_codes_matched));
    acq_read_result(0, got, last);
    if (acq_found(0, got, text)) hits++;
    else begin
      misses.push_back($sformatf("trial %0d: PRN %0d, Doppler %0.1f Hz, %s", trial, prn, doppler, text));
      note($sformatf("miss in %s", misses[$]));
    end
  end
  // The 95-of-100 rule applies to the whole seeded set, which make acq runs
  // and counts; a short run checks each trial against the model and only
  // reports its detections.
  needed = trials >= 100 ? (95 * trials + 99) / 100 : 0;
  void'($value$plusargs("acq_needed=%d", needed));
  note($sformatf("detection at 40 dB-Hz: %0d of %0d trials (trials %0d to %0d, seed %0d), at least %0d needed",
                 hits, trials, first, first + trials - 1, seed, needed));
  foreach (misses[k]) note($sformatf("miss %0d: %s", k, misses[k]));
  expect_true(hits >= needed, $sformatf("detected in %0d of %0d trials, fewer than %0d", hits, trials, needed));
endtask

// ---------------------------------------------------------------- throughput
// 64 channels at 40.96 Msps with every record checked, while a capture and a
// search run. CI searches two codes; +long searches all 32, which keeps the
// search running for more than 20 ms of signal.
task automatic test_acq_throughput();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned done, block;
  bit [31:0] status;
  int codes = long_factor > 1 ? 32 : 2;
  int prns[$];
  int unsigned rounds = 0;
  longint unsigned search_blocks = 0;
  void'($value$plusargs("acq_codes=%d", codes));
  for (int k = 0; k < codes; k++) prns.push_back(1 + (k * 5) % 32);
  select_front_end(1'b0);
  add_ca_sats(8);
  acq_watchdog(64'd12_000_000 + 64'd2_100_000 * longint'(codes));
  bring_up(1'b0);
  acq_find_script();
  read_block_index(done);
  commit_all_one_block(64, done + 40, 10);
  wait_channels_enabled(64);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 400, 512 * 20);
  run_blocks(4);
  acq_first_bin = -81920;
  acq_bins = 41;
  block = acq_next_block(6);
  acq_arm(block);
  do begin
    run_blocks(8);
    acq_pull_events();
    compare_all();
    acq_read_status(status);
  end while (status[AcqArmedBit] || status[AcqCapturingBit]);
  expect_true(int'(status[10:8]) == AcqOutcomeComplete, $sformatf("capture under load ended with outcome %0d",
                                                                   status[10:8]));
  acq_wait_collect();
  acq_program(prns);
  acq_start();
  read_block_index(done);
  acq_expected(want);
  do begin
    run_blocks(8);
    acq_pull_events();
    compare_all();
    acq_read_status(status);
    rounds++;
  end while (status[AcqBusyBit] && rounds < 2000);
  search_blocks = last_block_done - done;
  expect_true(!status[AcqBusyBit] && status[AcqDoneBit], $sformatf("status %08h after the search under load", status));
  run_blocks(4);
  // the service process must not drain the event ring beside the check
  final_sync(sync_lag);
  acq_check(want, codes, 1'b0, "search under load");
  acq_pull_events();
  compare_all();
  finish_stream();
  expect_counter(RegBlocksLost, "BLOCKS_LOST", 1'b0);
  expect_counter(RegFifoDrops, "FIFO_DROPS", 1'b0);
  expect_counter(RegSlotBusy, "SLOT_BUSY", 1'b0);
  expect_true(blocks_lost == 0, "blocks lost at full load with acquisition running");
  note({$sformatf("64 channels with capture and a %0d-code search: %0d blocks (%0.1f ms of signal) ", codes,
                  search_blocks, real'(search_blocks) * 0.0125), "during the search, no block lost"});
  expect_true(acq_codes_matched == codes, "search under load did not match the model");
  expect_true(matched[0] >= 64, "too few dumps at full load");
endtask

// Blocks lost to busy ring slots while STOP holds the correlator inside the
// capture window. The crossing still delivers every word and the word index
// has no gap, so the capture must complete, and its snapshot must hold
// exactly the samples fed to the engine.
task automatic test_acq_capture_busy();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block, word;
  bit [31:0] status, slot_busy, lo, hi;
  int outcome;
  mgb_record_t rec;
  acq_bring_up(1'b1);
  acq_find_script();
  block = acq_next_block(8);
  acq_place_sat(0, 9, -2100.0, 46.0, block, 612.0);
  acq_first_bin = -20480;
  acq_bins = 3;
  acq_program('{9});
  acq_arm(block);
  while (fe_samples() < 512 * (block + 50)) @(posedge fe_clk);
  reg_write(RegCtrl, 32'h1);
  while (fe_samples() < 512 * (block + 62)) @(posedge fe_clk);
  reg_write(RegCtrl, 32'h0);
  acq_wait_capture(outcome);
  acq_read_status(status);
  reg_read(RegSlotBusy, slot_busy);
  note($sformatf("%0d blocks lost to busy slots inside the capture, outcome %0d, status %08h", slot_busy, outcome,
                 status));
  expect_true(slot_busy >= 4, $sformatf("SLOT_BUSY %0d, the STOP lost too few blocks", slot_busy));
  expect_true(outcome == AcqOutcomeComplete && status[AcqSnapshotValidBit],
              $sformatf("capture across busy slots ended with outcome %0d, status %08h, expected complete (1) and SNAPSHOT_VALID",
                        outcome, status));
  if (outcome == AcqOutcomeComplete) begin
    reg_read(AcqSnapshotIndexLo, lo);
    reg_read(AcqSnapshotIndexHi, hi);
    expect_true({hi, lo} == 512 * block, $sformatf("SNAPSHOT_INDEX %0d, expected %0d", {hi, lo}, 512 * block));
    acq_wait_collect();
    expect_true(acq_samples.size() == acq_sample_count, "snapshot samples missing");
    acq_start();
    acq_expected(want);
    acq_wait_search(status);
    expect_true(status[AcqDoneBit] && !status[AcqAbortedBit] && int'(status[21:16]) == 1,
                $sformatf("status %08h after the search across busy slots", status));
    acq_check(want, 1, 1'b0, "search across busy slots");
    expect_true(acq_codes_matched == 1, "search across busy slots did not match the model");
  end else begin
    // the word that ended the capture, for the failure report
    acq_collect = 1'b0;
    core_cycles(2000);
    acq_drain_events();
    if (acq_events.size() != 0) begin
      rec = strip(acq_events.pop_front());
      word = rec.beat3;
      note($sformatf("capture across busy slots ended by event %s, word %0d (block %0d, %0d blocks after B)",
                     show(rec), word, word / 64, word / 64 - block));
    end
    acq_expect_no_event("capture across busy slots");
  end
endtask

// Capture and search past sample 2^24 (block 32,768), about 0.4 s after a
// front-end reset at 40.96 Msps. No channel is enabled, so up to there
// fe_clk_i runs just below clk_i, the fastest that the interface allows,
// with a sample at every edge, and then slows down for the capture.
task automatic test_acq_index_wide();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block;
  acq_bring_up(1'b1);
  acq_find_script();
  acq_watchdog(64'd40_000_000);
  fe_half = AcqRunUpFeHalfNs;
  while (fe_samples() < 64'd16_777_216 + 64'd2048) fe_cycles(4096);
  fe_half = AcqFastFeHalfNs;
  fe_cycles(1024);
  block = acq_next_block(8);
  note($sformatf("front end at sample %0d", fe_samples()));
  acq_place_sat(0, 22, 3100.0, 46.0, block, 77.0);
  acq_first_bin = 20480;
  acq_bins = 3;
  acq_run_search(block, '{22}, want, "capture past sample 2^24");
  expect_true(acq_codes_matched == 1, "search past sample 2^24 did not match the model");
endtask

// A capture armed after a front-end reset, on the restarted sample index
task automatic test_acq_fe_restart();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block;
  acq_bring_up(1'b1);
  acq_find_script();
  fe_cycles(20000);
  fe_reset();
  while (fe_samples() < 1024) fe_cycles(64);
  block = acq_next_block(8);
  acq_place_sat(0, 13, -600.0, 46.0, block, 505.0);
  acq_first_bin = -8192;
  acq_bins = 3;
  acq_run_search(block, '{13}, want, "capture after a front-end reset");
  expect_true(acq_codes_matched == 1, "search after a front-end reset did not match the model");
endtask
