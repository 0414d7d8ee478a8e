// Capture tests: requantization shifts, STOP and busy ring slots

// ---------------------------------------------------------------- snapshot from the NumPy model
// The 8,192 points that the acquisition model captures from the samples of
// the snapshot, I code in bits 7:4
task automatic capture_model_points(output byte unsigned points[]);
  /*verilator no_inline_task*/
  string base, case_path, result_path, line;
  int fd, status, seed, rows;
  points = new[AcqPoints];
  if (acq_script.len() == 0) acq_find_script();
  if (acq_script.len() == 0) return;
  if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
  base = $sformatf("%s/mgb_capture_%s_%0d_%0d", acq_dir, test_name, seed, acq_runs++);
  case_path = {base, ".case"};
  result_path = {base, ".points"};
  fd = $fopen(case_path, "w");
  if (fd == 0) begin
    fail($sformatf("cannot write %s", case_path));
    return;
  end
  $fdisplay(fd, "decimation %0d", acq_decimation);
  $fdisplay(fd, "shift %0d", acq_shift);
  $fdisplay(fd, "samples");
  foreach (acq_samples[k]) begin
    $fwrite(fd, "%02h", acq_samples[k]);
    if (k % 32 == 31) $fwrite(fd, "\n");
  end
  $fclose(fd);
  status = $system($sformatf("python3 %s --snapshot %s %s", acq_script, case_path, result_path));
  if (status != 0) begin
    fail($sformatf("acquisition model failed on %s (status %0d)", case_path, status));
    return;
  end
  fd = $fopen(result_path, "r");
  if (fd == 0) begin
    fail($sformatf("no model snapshot %s", result_path));
    return;
  end
  rows = 0;
  while (rows < AcqPoints / 32 && $fgets(line, fd) > 0) begin
    if (line.len() < 64) break;
    for (int j = 0; j < 32; j++) points[32 * rows + j] = 8'(line.substr(2 * j, 2 * j + 1).atohex());
    rows++;
  end
  $fclose(fd);
  if (rows != AcqPoints / 32) fail($sformatf("model snapshot %s holds %0d lines, expected %0d", result_path, rows,
                                             AcqPoints / 32));
  if (!$test$plusargs("acq_keep")) void'($system($sformatf("rm -f %s %s", case_path, result_path)));
endtask

function automatic int points_differing(byte unsigned a[], byte unsigned b[]);
  int n = 0;
  for (int m = 0; m < AcqPoints; m++) if (a[m] != b[m]) n++;
  return n;
endfunction

// Distinct I codes among the points
function automatic int distinct_codes(byte unsigned points[]);
  bit seen[16];
  int n = 0;
  foreach (points[m]) seen[points[m][7:4]] = 1'b1;
  foreach (seen[c]) if (seen[c]) n++;
  return n;
endfunction

// ---------------------------------------------------------------- one capture and its dump
// Captures at decimation and shift, dumps the snapshot and compares every
// point with the model. With neighbours set, the samples must also give a
// different snapshot at the shifts on either side, so the case tells the
// shift from its neighbours.
task automatic capture_and_dump(int unsigned decimation, int unsigned shift, bit neighbours, string what,
                                output int wrong);
  /*verilator no_inline_task*/
  longint unsigned block;
  byte unsigned want[], image[], formula[];
  int unsigned saved;
  string text = $sformatf("%s, D = %0d, k = %0d", what, decimation, shift);
  wrong = 0;
  acq_decimation = decimation;
  acq_shift = shift;
  block = acq_next_block(4);
  acq_capture(block);
  capture_model_points(want);

  // The capture formula of the bench must agree with the model
  dump_formula(formula);
  expect_true(points_differing(formula, want) == 0, $sformatf("%s: the bench's capture formula differs from the model",
                                                              text));
  if (neighbours) begin
    saved = acq_shift;
    for (int alt = int'(shift) - 1; alt <= int'(shift) + 1; alt += 2) begin
      if (alt < 0 || alt > 7) continue;
      acq_shift = alt;
      dump_formula(formula);
      expect_true(points_differing(formula, want) > 0,
                  $sformatf("%s: the samples give the same snapshot at k = %0d, so the case cannot tell them apart",
                            text, alt));
    end
    acq_shift = saved;
  end

  dump_run(block, want, DumpRecords, text, image);
  wrong = points_differing(image, want);
  note($sformatf("%s: %0d distinct I codes, %0d of %0d points differ from the model", text, distinct_codes(want),
                 wrong, AcqPoints));
endtask

// ---------------------------------------------------------------- tests
// Every shift k from 0 to 7, first on random samples at D = 1, then on a
// strong tone in noise at a decimation that lets S / 2^k reach the clamp
// (31 at most), each captured, dumped and compared point by point
task automatic test_acq_capture_shifts();
  /*verilator no_inline_task*/
  int unsigned tone_decimation[8] = '{2, 3, 5, 9, 18, 31, 31, 31};
  int wrong;
  int failed_shifts = 0;
  acq_bring_up(1'b1);
  acq_find_script();
  acq_watchdog(64'd4_000_000);
  dump_ring_setup(200);

  // every sample drawn uniformly from the 256 code pairs
  mgb_fe_set_pattern(fe_handle, 1, 32'h5eed_0007);
  for (int k = 0; k < 8; k++) begin
    capture_and_dump(1, k, k < 3, "random samples", wrong);
    if (wrong != 0) failed_shifts++;
  end
  mgb_fe_set_pattern(fe_handle, 0, 0);

  // A constant code at 84 dB-Hz is a tone of about 21 levels at 3 kHz,
  // which sweeps S over nearly +-15 D within each snapshot.
  void'(mgb_fe_sat_memory(fe_handle, 0, 1023));
  void'(mgb_fe_sat_signal(fe_handle, 0, 84.0, CaChipRate, 0.0, 0.0, 0, CaChipsPerBit));
  void'(mgb_fe_sat_dynamics(fe_handle, 0, 3000.0, 0.0, 0.0, -1));
  for (int k = 0; k < 8; k++) begin
    capture_and_dump(tone_decimation[k], k, 1'b1, "tone in noise", wrong);
    if (wrong != 0) failed_shifts++;
  end
  note($sformatf("%0d of 16 captures differ from the model", failed_shifts));
endtask

// Dumps the snapshot of the last capture and compares it with the model
task automatic capture_dump_check(string what);
  /*verilator no_inline_task*/
  byte unsigned want[], image[];
  acq_wait_collect();
  expect_true(acq_samples.size() == acq_sample_count, $sformatf("%s: %0d snapshot samples collected, expected %0d",
                                                                what, acq_samples.size(), acq_sample_count));
  capture_model_points(want);
  dump_run(acq_block, want, DumpRecords, what, image);
  void'(points_differing(image, want));
endtask

task automatic wait_status_bit(int bit_index, bit value, int unsigned tries, output bit [31:0] status);
  /*verilator no_inline_task*/
  int unsigned n = 0;
  do begin
    reg_read(RegStatus, status);
    if (status[bit_index] == value) break;
    core_cycles(100);
    n++;
  end while (n < tries);
endtask

// A capture armed under STOP two blocks ahead at D = 1 must complete 16
// blocks after B, since the acquisition engine is not held, and IDLE must
// follow. Its snapshot is dumped under STOP and compared with the model.
task automatic test_acq_capture_stopped();
  /*verilator no_inline_task*/
  bit [31:0] status, acq_status, value;
  longint unsigned block, busy_before, busy_after;
  acq_bring_up(1'b1);
  acq_find_script();
  dump_ring_setup(200);
  fe_cycles(4096);

  reg_write(RegCtrl, 32'h1);
  wait_status_bit(StatusStoppedBit, 1'b1, 1000, status);
  expect_true(status[StatusStoppedBit], $sformatf("STATUS %08h, STOPPED not seen under STOP", status));
  read_counter(RegSlotBusy, busy_before);

  acq_decimation = 1;
  acq_shift = 0;
  block = acq_next_block(2);
  acq_arm(block);

  // The last word of the snapshot crosses within a few words of its last
  // sample, so 16 words later the capture is over.
  wait_samples(512 * (block + 16) + 128);
  acq_read_status(acq_status);
  read_counter(RegSlotBusy, busy_after);
  note($sformatf("16 blocks after B = %0d: ACQ_STATUS %08h, SLOT_BUSY grew by %0d", block, acq_status,
                 busy_after - busy_before));
  expect_true(busy_after > busy_before, "no block lost to a busy slot under STOP, the case is not reached");
  expect_true(!acq_status[AcqArmedBit] && !acq_status[AcqCapturingBit] && acq_status[AcqSnapshotValidBit] &&
              int'(acq_status[10:8]) == AcqOutcomeComplete,
              $sformatf("ACQ_STATUS %08h 16 blocks after B under STOP, expected a complete capture (outcome 1) and SNAPSHOT_VALID",
                        acq_status));
  if (acq_status[AcqArmedBit] || acq_status[AcqCapturingBit]) begin
    wait_samples(512 * (block + 40));
    acq_read_status(acq_status);
    note($sformatf("40 blocks after B under STOP: ACQ_STATUS %08h", acq_status));
  end

  wait_status_bit(StatusIdleBit, 1'b1, 200, status);
  note($sformatf("STATUS %08h after the capture under STOP", status));
  expect_true(status[StatusIdleBit] && status[StatusStoppedBit],
              $sformatf("STATUS %08h after the capture under STOP, expected IDLE and STOPPED", status));

  if (acq_status[AcqSnapshotValidBit]) begin
    capture_dump_check("capture under STOP");
    wait_status_bit(StatusIdleBit, 1'b1, 200, status);
    expect_true(status[StatusIdleBit], $sformatf("STATUS %08h after the dump under STOP, expected IDLE", status));
  end else acq_collect = 1'b0;

  reg_write(RegCtrl, 32'h0);
  core_cycles(3000);
  acq_drain_events();
  acq_expect_no_event("capture under STOP");
  reg_read(RegFifoDrops, value);
  expect_true(value == 0, $sformatf("FIFO_DROPS %0d, the word stream had a real gap", value));
endtask

// Blocks lost to busy ring slots without STOP, inside the clock range. Eight
// channels have a progress bound of 768 cycles, within the 1,024 core cycles
// of a block at the fast front end, so they keep up. A core-clock stall of
// 200 blocks then drops words, and every block skipped by the gap is lost
// and visited at once, so the correlator falls behind the stream and later
// blocks find their ring slot busy. A capture armed after the gap runs
// across those blocks on an unbroken word stream and must complete with
// every sample.
localparam int unsigned SlotBusyChannels = 8;
localparam int unsigned SlotBusyStallBlocks = 200;

task automatic test_acq_capture_slot_busy();
  /*verilator no_inline_task*/
  int prns[8] = '{1, 4, 9, 13, 17, 22, 27, 30};
  bit [31:0] status, lo, hi;
  longint unsigned done, block, stall_at, busy_before, busy_start, busy_end, busy_after;
  longint unsigned drops_before, drops_after, drops_end;
  int outcome;
  int unsigned tries = 0;
  acq_bring_up(1'b1);
  acq_find_script();
  dump_ring_setup(200);
  add_ca_sats(8);
  for (int c = 0; c < int'(SlotBusyChannels); c++) begin
    wait_commit_room();
    read_block_index(done);
    commit_ca(c, c % 8, prns[c % 8], done + 4);
  end
  do begin
    core_cycles(1000);
    reg_read(RegChanEnableLo, lo);
    reg_read(RegChanEnableHi, hi);
    tries++;
  end while ({hi, lo} != (64'd1 << SlotBusyChannels) - 1 && tries < 200);
  expect_true({hi, lo} == (64'd1 << SlotBusyChannels) - 1, $sformatf("channel enables %08h_%08h", hi, lo));

  // inside the bound nothing is lost
  read_counter(RegSlotBusy, busy_before);
  read_counter(RegFifoDrops, drops_before);
  fe_cycles(8 * 512);
  read_counter(RegSlotBusy, busy_start);
  note($sformatf("%0d channels: %0d blocks lost to busy slots in 8 blocks before the stall", SlotBusyChannels,
                 busy_start - busy_before));
  expect_true(busy_start == busy_before, "blocks lost to busy slots with the correlator inside its bound");

  // stall and backlog
  stall_at = fe_samples() + 256;
  seg_stall(stall_at, stall_at + 512 * SlotBusyStallBlocks);
  core_cycles(100);
  read_counter(RegSlotBusy, busy_before);
  reg_read(RegStatus, status);
  expect_true(!status[StatusStoppedBit], $sformatf("STATUS %08h, STOPPED without STOP", status));

  acq_decimation = 1;
  acq_shift = 0;
  block = acq_next_block(4);
  acq_arm(block);
  wait_samples(512 * block);
  read_counter(RegSlotBusy, busy_start);
  read_counter(RegFifoDrops, drops_after);
  wait_samples(512 * (block + 16));
  read_counter(RegSlotBusy, busy_end);
  acq_wait_capture(outcome);
  acq_read_status(status);
  note({$sformatf("core clock stopped for %0d blocks: SLOT_BUSY grew by %0d up to B = %0d and by %0d inside the ",
                  SlotBusyStallBlocks, busy_start - busy_before, block, busy_end - busy_start),
        $sformatf("snapshot, capture outcome %0d, status %08h", outcome, status)});
  expect_true(busy_end - busy_start >= 4, $sformatf("only %0d blocks of the snapshot lost to busy slots",
                                                    busy_end - busy_start));
  expect_true(outcome == AcqOutcomeComplete && status[AcqSnapshotValidBit],
              $sformatf("capture across busy slots ended with outcome %0d, status %08h, expected complete", outcome,
                        status));
  if (status[AcqSnapshotValidBit]) capture_dump_check("capture across busy slots");
  else acq_collect = 1'b0;
  acq_drain_events();
  acq_expect_no_event("capture across busy slots");

  // The drops of the stall are counted one per cycle from the word after
  // the gap, long before the end of the snapshot, and nothing is dropped
  // after them.
  read_counter(RegFifoDrops, drops_end);
  note($sformatf("FIFO_DROPS grew by %0d over the stall, %0d at B, %0d after the dump", drops_end - drops_before,
                 drops_after - drops_before, drops_end - drops_before));
  expect_true(drops_end > drops_before, "the stall dropped no word, so no gap made the backlog");
  expect_true(drops_end - drops_before <= 64 * SlotBusyStallBlocks + 8,
              $sformatf("FIFO_DROPS grew by %0d, more than the stall's %0d words", drops_end - drops_before,
                        64 * SlotBusyStallBlocks));

  // the correlator catches up
  tries = 0;
  do begin
    read_counter(RegSlotBusy, busy_start);
    fe_cycles(8 * 512);
    read_counter(RegSlotBusy, busy_after);
    tries++;
  end while (busy_after != busy_start && tries < 50);
  note($sformatf("SLOT_BUSY %0d in all, steady over 8 blocks after %0d tries", busy_after - busy_before, tries));
  expect_true(busy_after == busy_start, "the correlator never caught up after the backlog");
endtask
