// Snapshot dump tests

// ---------------------------------------------------------------- registers and events
localparam int DumpRing = 3;
localparam bit [31:0] AcqCaptureArm = 32'h1;
localparam bit [31:0] AcqCaptureCancel = 32'h2;
localparam bit [31:0] AcqCaptureDump = 32'h4;
localparam int AcqDumpingBit = 6;
localparam int AcqEvSnapshotDumped = 17;
localparam int DumpRecords = 128;
localparam int DumpCredit = 8;
localparam int IrqSnapshotRingBit = 3;
localparam int IrqRecordDropBit = 28;
localparam bit [39:0] DumpRingBase = RingMemBase + 40'h30_0000;
localparam bit [39:0] DumpRingSpan = 40'(64 * 65536);
localparam bit [63:0] DumpPoison = 64'h5a5a_c3c3_5a5a_c3c3;

// ---------------------------------------------------------------- snapshot ring on the bus
// Watches the record port: ring-3 bursts without their B response, and for
// every event-17 burst the number of ring-3 B responses seen before its AW.
// Bursts answer in order on one ID, and W data follows AW order.
bit [39:0] dump_mon_b_addr[$];
bit [39:0] dump_mon_w_addr[$];
int unsigned dump_mon_w_count[$];
int unsigned dump_mon_b;
int unsigned dump_mon_aw;
int unsigned dump_mon_owed;
int unsigned dump_mon_owed_max;
int unsigned dump_mon_errors;
int unsigned dump_mon_beat;
bit [63:0] dump_mon_beat0;
bit [63:0] dump_mon_beat2;
int unsigned dump_mon_events[$];
longint unsigned dump_mon_event_cycle[$];
bit [39:0] dump_mon_addr;
int unsigned dump_mon_count;

function automatic bit dump_in_ring(bit [39:0] addr);
  return addr >= DumpRingBase && addr < DumpRingBase + DumpRingSpan;
endfunction

function automatic bit dump_in_event_ring(bit [39:0] addr);
  return rings[2].size != 0 && addr >= rings[2].base && addr < rings[2].base + 40'(64 * rings[2].size);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    dump_mon_b_addr.delete();
    dump_mon_w_addr.delete();
    dump_mon_w_count.delete();
    dump_mon_owed = 0;
    dump_mon_beat = 0;
  end else begin
    if (axi.awvalid && axi.awready) begin
      dump_mon_b_addr.push_back(axi.awaddr);
      dump_mon_w_addr.push_back(axi.awaddr);
      dump_mon_w_count.push_back(dump_mon_b);
      if (dump_in_ring(axi.awaddr)) begin
        dump_mon_aw++;
        dump_mon_owed++;
        if (dump_mon_owed > dump_mon_owed_max) dump_mon_owed_max = dump_mon_owed;
      end
    end
    if (axi.wvalid && axi.wready) begin
      if (dump_mon_beat == 0) dump_mon_beat0 = axi.wdata;
      if (dump_mon_beat == 2) dump_mon_beat2 = axi.wdata;
      dump_mon_beat = axi.wlast ? 0 : dump_mon_beat + 1;
      if (axi.wlast && dump_mon_w_addr.size() > 0) begin
        dump_mon_addr = dump_mon_w_addr.pop_front();
        dump_mon_count = dump_mon_w_count.pop_front();
        if (dump_in_event_ring(dump_mon_addr) && dump_mon_beat0[7:0] == 8'd3 &&
            dump_mon_beat2[7:0] == 8'(AcqEvSnapshotDumped)) begin
          dump_mon_events.push_back(dump_mon_count);
          dump_mon_event_cycle.push_back(core_cycle);
        end
      end
    end
    if (axi.bvalid && axi.bready && dump_mon_b_addr.size() > 0) begin
      dump_mon_addr = dump_mon_b_addr.pop_front();
      if (dump_in_ring(dump_mon_addr)) begin
        dump_mon_owed--;
        if (axi.bresp == 2'b00) dump_mon_b++;
        else dump_mon_errors++;
      end
    end
  end
end

// ---------------------------------------------------------------- snapshot ring in software
int unsigned dump_ring_size;
int unsigned dump_write_total;
mgb_record_t dump_events[$];

// Ring 3 at its own base, READ_INDEX at WRITE_INDEX, enabled. The generic
// ring service never reads it, because its records carry no header.
task automatic dump_ring_setup(int unsigned size);
  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_write(ring_reg(DumpRing, RingCtrl), 32'h0);
  reg_write(ring_reg(DumpRing, RingBaseLo), DumpRingBase[31:0]);
  reg_write(ring_reg(DumpRing, RingBaseHi), 32'(DumpRingBase[39:32]));
  reg_write(ring_reg(DumpRing, RingSize), size);
  reg_read(ring_reg(DumpRing, RingWriteIndex), value);
  reg_write(ring_reg(DumpRing, RingReadIndex), value[15:0] < size ? value[15:0] : 0);
  reg_write(ring_reg(DumpRing, RingCtrl), 32'h1);
  reg_read(ring_reg(DumpRing, RingWriteIndex), value);
  expect_true(value[15:0] < size, $sformatf("ring 3 WRITE_INDEX %0d after enabling with SIZE %0d", value[15:0], size));
  reg_write(ring_reg(DumpRing, RingReadIndex), value[15:0]);
  dump_ring_size = size;
  rings[DumpRing].enabled = 1'b0;
  rings[DumpRing].size = 0;
endtask

function automatic bit [39:0] dump_slot_addr(int unsigned slot);
  return DumpRingBase + 40'(64 * slot);
endfunction

function automatic void dump_poison_ring();
  for (int unsigned slot = 0; slot < dump_ring_size; slot++)
    for (int beat = 0; beat < 8; beat++) mem.write_word(dump_slot_addr(slot) + 40'(8 * beat), DumpPoison);
endfunction

// Takes the snapshot-dumped events out of the event stream, which the
// tracking model does not produce
function automatic void dump_pull_events();
  mgb_record_t keep[$];
  foreach (dut_records[2][k]) begin
    if (int'(dut_records[2][k].beat2[7:0]) == AcqEvSnapshotDumped) dump_events.push_back(dut_records[2][k]);
    else keep.push_back(dut_records[2][k]);
  end
  dut_records[2] = keep;
endfunction

// ---------------------------------------------------------------- expected image
// The capture formula of the acquisition document on the collected samples:
// point m holds I in bits 7:4 and Q in bits 3:0
function automatic void dump_formula(output byte unsigned points[]);
  int sum_i, sum_q, code_i, code_q, decimation, index;
  byte unsigned s;
  points = new[AcqPoints];
  decimation = int'(acq_decimation);
  for (int m = 0; m < AcqPoints; m++) begin
    sum_i = 0;
    sum_q = 0;
    for (int k = 0; k < decimation; k++) begin
      index = m * decimation + k;
      s = acq_samples[index];
      sum_i += 2 * int'($signed(s[7:4])) + 1;
      sum_q += 2 * int'($signed(s[3:0])) + 1;
    end
    code_i = sum_i >>> (acq_shift + 1);
    code_q = sum_q >>> (acq_shift + 1);
    if (code_i > 7) code_i = 7;
    if (code_i < -8) code_i = -8;
    if (code_q > 7) code_q = 7;
    if (code_q < -8) code_q = -8;
    points[m] = {4'(code_i), 4'(code_q)};
  end
endfunction

// Record j of a dump from WRITE_INDEX first holds points 64 j to 64 j + 63,
// point 64 j + o at byte o of the record
function automatic void dump_read_image(int unsigned first, int records, output byte unsigned points[],
                                        output int missing);
  bit [39:0] addr;
  bit [63:0] word;
  points = new[AcqPoints];
  missing = 0;
  for (int j = 0; j < records; j++) begin
    addr = dump_slot_addr((first + j) % dump_ring_size);
    for (int beat = 0; beat < 8; beat++) begin
      word = DumpPoison;
      if (mem.has_word(addr + 40'(8 * beat))) word = mem.read_word(addr + 40'(8 * beat));
      else missing++;
      for (int b = 0; b < 8; b++) points[64 * j + 8 * beat + b] = word[8*b+:8];
    end
  end
endfunction

function automatic int dump_compare(byte unsigned got[], byte unsigned want[], int count, string what);
  int wrong = 0;
  for (int m = 0; m < count; m++) begin
    if (got[m] != want[m]) begin
      if (wrong < 8)
        fail($sformatf("%s: point %0d (record %0d, byte %0d) is %02h, expected %02h", what, m,
                       m / 64, m % 64, got[m], want[m]));
      wrong++;
    end
  end
  if (wrong > 8) fail($sformatf("%s: %0d of %0d points differ in all", what, wrong, count));
  return wrong;
endfunction

// ---------------------------------------------------------------- one dump
// Waits until DUMPING falls and the event ring holds the dump's event
task automatic dump_wait_end(int events_before, string what, output bit [31:0] status);
  /*verilator no_inline_task*/
  int unsigned tries = 0;
  do begin
    core_cycles(300);
    acq_read_status(status);
    tries++;
  end while (status[AcqDumpingBit] && tries < 3000);
  expect_true(!status[AcqDumpingBit], $sformatf("%s: DUMPING still set, status %08h", what, status));
  tries = 0;
  while (dump_events.size() <= events_before && tries < 200) begin
    if (!service_on) drain_ring(2);
    dump_pull_events();
    if (dump_events.size() > events_before) break;
    core_cycles(200);
    tries++;
  end
endtask

// Expected event 17: snapshot start block, written and not written counts
function automatic mgb_record_t dump_event(longint unsigned block, int written, int not_written);
  return acq_event(AcqEvSnapshotDumped, block, {48'd0, 8'(not_written), 8'(written)});
endfunction

task automatic dump_check_event(longint unsigned block, int written, int not_written, string what);
  /*verilator no_inline_task*/
  mgb_record_t got, want;
  want = dump_event(block, written, not_written);
  if (dump_events.size() == 0) begin
    fail($sformatf("%s: no snapshot-dumped event, expected %s", what, show(want)));
    return;
  end
  got = strip(dump_events.pop_front());
  if (got != want) fail($sformatf("%s: snapshot-dumped event differs\n  engine %s\n  expect %s", what, show(got),
                                  show(want)));
  if (dump_events.size() != 0) begin
    fail($sformatf("%s: %0d more snapshot-dumped events, first %s", what, dump_events.size(),
                   show(strip(dump_events[0]))));
    dump_events.delete();
  end
endtask

// The bus order of the last event 17 against the ring-3 B responses
function automatic void dump_check_order(int unsigned events_before, int written, string what);
  if (dump_mon_events.size() != events_before + 1) begin
    fail($sformatf("%s: %0d snapshot-dumped event bursts on the bus, expected %0d", what, dump_mon_events.size(),
                   events_before + 1));
    return;
  end
  dump_write_total += written;
  expect_true(dump_mon_events[$] == dump_write_total,
              $sformatf("%s: the event's AW came after %0d ring-3 B responses, expected all %0d of the dumps so far",
                        what, dump_mon_events[$], dump_write_total));
  expect_true(dump_mon_owed_max <= DumpCredit, $sformatf("%s: %0d ring-3 bursts outstanding at once, at most %0d",
                                                         what, dump_mon_owed_max, DumpCredit));
endfunction

// One DUMP of a valid snapshot into ring 3 with every register, interrupt,
// event and the image checked. The first records of the dump are written
// and the rest dropped (ring disabled or full).
task automatic dump_run(longint unsigned block, byte unsigned formula[], int written, string what,
                        output byte unsigned image[]);
  /*verilator no_inline_task*/
  bit [31:0] status, status_after, first, sequence_before, drops_before, value, irq_status, queue_before, queue_after;
  int events_before = dump_events.size();
  int unsigned bus_events_before = dump_mon_events.size();
  int missing;
  reg_read(ring_reg(DumpRing, RingWriteIndex), first);
  reg_read(ring_reg(DumpRing, RingSequence), sequence_before);
  reg_read(ring_reg(DumpRing, RingDrops), drops_before);
  reg_read(RegQueueDrops, queue_before);
  dump_poison_ring();
  reg_write(RegIrqStatus, 32'hffff_ffff);
  reg_write(AcqCaptureCtrl, AcqCaptureDump);
  acq_read_status(status);
  expect_true(status[AcqDumpingBit] && status[AcqSnapshotValidBit],
              $sformatf("%s: status %08h after DUMP, expected DUMPING and SNAPSHOT_VALID", what, status));
  dump_wait_end(events_before, what, status_after);
  expect_true(status_after[AcqSnapshotValidBit] && status_after[5:0] == status[5:0] &&
              status_after[31:7] == status[31:7],
              $sformatf("%s: status %08h after the dump, %08h during it", what, status_after, status));

  // Ring registers
  reg_read(ring_reg(DumpRing, RingWriteIndex), value);
  expect_true(value == (first + written) % dump_ring_size,
              $sformatf("%s: WRITE_INDEX %0d, expected %0d (from %0d, %0d written)", what, value,
                        (first + written) % dump_ring_size, first, written));
  reg_read(ring_reg(DumpRing, RingSequence), value);
  expect_true(value == sequence_before + DumpRecords,
              $sformatf("%s: SEQUENCE %0d, expected %0d", what, value, sequence_before + DumpRecords));
  reg_read(ring_reg(DumpRing, RingDrops), value);
  expect_true(value == drops_before + (DumpRecords - written),
              $sformatf("%s: DROPS %0d, expected %0d", what, value, drops_before + (DumpRecords - written)));
  reg_read(RegQueueDrops, queue_after);
  expect_true(queue_after == queue_before, $sformatf("%s: QUEUE_DROPS went from %0d to %0d", what, queue_before,
                                                     queue_after));

  // Interrupts: bit 3 only when WRITE_INDEX advanced, RECORD_DROP for drops
  reg_read(RegIrqStatus, irq_status);
  expect_true(irq_status[IrqSnapshotRingBit] == (written > 0),
              $sformatf("%s: IRQ_STATUS %08h, SNAPSHOT_RING expected %0d", what, irq_status, written > 0));
  expect_true(irq_status[IrqRecordDropBit] == (written < DumpRecords),
              $sformatf("%s: IRQ_STATUS %08h, RECORD_DROP expected %0d", what, irq_status, written < DumpRecords));
  if (written > 0) expect_true(irq[0], $sformatf("%s: irq_o[0] low with SNAPSHOT_RING set and enabled", what));
  reg_write(RegIrqStatus, 32'hffff_ffff);
  reg_read(RegIrqStatus, irq_status);
  expect_true(!irq_status[IrqSnapshotRingBit], $sformatf("%s: SNAPSHOT_RING not cleared by W1C (%08h)", what,
                                                         irq_status));

  // Event, order on the bus, image
  dump_check_event(block, written, DumpRecords - written, what);
  dump_check_order(bus_events_before, written, what);
  dump_read_image(first, written, image, missing);
  expect_true(missing == 0, $sformatf("%s: %0d beats of written records never reached memory", what, missing));
  if (dump_compare(image, formula, 64 * written, what) == 0 && written > 0)
    note($sformatf("%s: %0d records from WRITE_INDEX %0d, %0d points as expected", what, written,
                   first, 64 * written));
  for (int j = written; j < int'(dump_ring_size); j++) begin
    bit [39:0] addr;
    bit clean;
    addr = dump_slot_addr((first + j) % dump_ring_size);
    clean = 1'b1;
    for (int beat = 0; beat < 8; beat++)
      if (!mem.has_word(addr + 40'(8 * beat)) || mem.read_word(addr + 40'(8 * beat)) != DumpPoison) clean = 1'b0;
    if (!clean) begin
      fail($sformatf("%s: ring-3 slot %0d written, outside the %0d records of the dump", what,
                     (first + j) % dump_ring_size, written));
      break;
    end
  end

  // software takes the records
  reg_read(ring_reg(DumpRing, RingWriteIndex), value);
  reg_write(ring_reg(DumpRing, RingReadIndex), value);
endtask

// A refused write: SLVERR, and no dump, no ring-3 traffic and no change of
// the status bits in keep
task automatic dump_refused(bit [31:0] data, bit [31:0] keep, string what);
  /*verilator no_inline_task*/
  bit [31:0] status, status_after, write_index, sequence_before, drops, value;
  int unsigned aw_before = dump_mon_aw;
  int events_before = dump_events.size();
  int unsigned bus_events_before = dump_mon_events.size();
  acq_read_status(status);
  reg_read(ring_reg(DumpRing, RingWriteIndex), write_index);
  reg_read(ring_reg(DumpRing, RingSequence), sequence_before);
  reg_read(ring_reg(DumpRing, RingDrops), drops);
  reg_write(AcqCaptureCtrl, data, AxilSlvErr);
  acq_read_status(status_after);
  expect_true(!status_after[AcqDumpingBit] && (status_after & keep) == (status & keep),
              $sformatf("%s: status %08h after the refused write, %08h before", what, status_after, status));
  core_cycles(3000);
  reg_read(ring_reg(DumpRing, RingWriteIndex), value);
  expect_true(value == write_index, $sformatf("%s: WRITE_INDEX moved from %0d to %0d", what, write_index, value));
  reg_read(ring_reg(DumpRing, RingSequence), value);
  expect_true(value == sequence_before, $sformatf("%s: SEQUENCE moved from %0d to %0d", what, sequence_before, value));
  reg_read(ring_reg(DumpRing, RingDrops), value);
  expect_true(value == drops, $sformatf("%s: DROPS moved from %0d to %0d", what, drops, value));
  expect_true(dump_mon_aw == aw_before, $sformatf("%s: %0d ring-3 bursts after a refused DUMP", what,
                                                  dump_mon_aw - aw_before));
  drain_ring(2);
  dump_pull_events();
  expect_true(dump_events.size() == events_before && dump_mon_events.size() == bus_events_before,
              $sformatf("%s: a snapshot-dumped event after a refused DUMP", what));
  acq_pull_events();
endtask

// ---------------------------------------------------------------- model on the dumped points
// Writes the dumped points and the search settings and runs the NumPy model
// on the points, not on the front-end samples
task automatic dump_expected(byte unsigned points[], output acq_result_t want[$]);
  /*verilator no_inline_task*/
  string base, case_path, result_path;
  int fd, status, seed;
  want.delete();
  if (acq_script.len() == 0) acq_find_script();
  if (acq_script.len() == 0) return;
  if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
  base = $sformatf("%s/mgb_dump_%s_%0d_%0d", acq_dir, test_name, seed, acq_runs++);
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
  $fdisplay(fd, "points");
  foreach (points[k]) begin
    $fwrite(fd, "%02h", points[k]);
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

// ---------------------------------------------------------------- tests
// Capture, two dumps (the second wraps the ring), then a search whose
// results the NumPy model checks from the dumped points
task automatic test_acq_dump_image();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  longint unsigned block;
  byte unsigned formula[];
  byte unsigned image[];
  bit [31:0] status;
  string text;
  acq_bring_up(1'b1);
  acq_find_script();
  block = acq_next_block(8);
  acq_place_sat(0, 7, 1520.0, 45.0, block, 402.6, 0.4);
  acq_place_sat(1, 20, -3330.0, 44.0, block, 951.1, 0.7);
  acq_capture(block);
  dump_formula(formula);
  dump_ring_setup(200);
  dump_run(block, formula, DumpRecords, "first dump", image);
  dump_run(block, formula, DumpRecords, "dump across the ring's end", image);

  acq_first_bin = -28672;
  acq_bins = 15;
  acq_program('{7, 20, 5});
  acq_start();
  dump_expected(image, want);
  acq_wait_search(status);
  expect_true(status[AcqDoneBit] && !status[AcqAbortedBit] && int'(status[21:16]) == 3,
              $sformatf("status %08h after the search of the dumped snapshot", status));
  acq_check(want, 3, 1'b0, "search checked from the dumped points");
  for (int k = 0; k < 2; k++) begin
    acq_result_t got;
    bit last;
    acq_read_result(k, got, last);
    if (!acq_found(k, got, text)) fail($sformatf("PRN %0d not found: %s", acq_prns[k], text));
    else note($sformatf("PRN %0d found: %s", acq_prns[k], text));
  end
  expect_true(acq_codes_matched == 3, $sformatf("%0d of 3 codes matched the model of the dumped points",
                                                acq_codes_matched));
endtask

// Every refusal of DUMP, ARM and START around a dump, CANCEL with DUMP, a
// disabled ring 3 and a ring 3 that fills
task automatic test_acq_dump_refused();
  /*verilator no_inline_task*/
  acq_result_t want[$];
  acq_result_t result_before, result_after;
  longint unsigned block, later;
  byte unsigned formula[];
  byte unsigned image[];
  bit [31:0] status, value;
  bit last_before, last_after;
  int unsigned tries;
  int events_before, outcome;
  acq_bring_up(1'b1);
  acq_find_script();
  dump_ring_setup(200);

  acq_read_status(status);
  expect_true(!status[AcqSnapshotValidBit], $sformatf("status %08h after reset", status));
  dump_refused(AcqCaptureDump, 32'hffff_ffff, "DUMP without a snapshot");

  block = acq_next_block(12);
  acq_place_sat(0, 14, 700.0, 46.0, block, 222.0);
  acq_arm(block);
  acq_read_status(status);
  expect_true(status[AcqArmedBit], $sformatf("status %08h after ARM", status));
  dump_refused(AcqCaptureDump, 32'h0000_003f, "DUMP while armed");
  tries = 0;
  do begin
    core_cycles(200);
    acq_read_status(status);
    tries++;
  end while (!status[AcqCapturingBit] && tries < 1000);
  expect_true(status[AcqCapturingBit], "the capture never started");
  dump_refused(AcqCaptureDump, 32'h0000_003f, "DUMP while capturing");
  acq_wait_capture(outcome);
  expect_true(outcome == AcqOutcomeComplete, $sformatf("capture outcome %0d", outcome));
  acq_wait_collect();
  dump_formula(formula);

  // search busy
  acq_first_bin = -4096;
  acq_bins = 3;
  acq_program('{14});
  acq_start();
  dump_refused(AcqCaptureDump, 32'h0000_003f, "DUMP while a search is busy");
  acq_expected(want);
  acq_wait_search(status);
  acq_check(want, 1, 1'b0, "search beside a refused DUMP");
  acq_read_result(0, result_before, last_before);

  // a running dump, slowed down by the memory, refuses DUMP, ARM and START
  void'(mem.set_latency(400, 480));
  mem.aw_ready_percent = 30;
  events_before = dump_events.size();
  reg_read(ring_reg(DumpRing, RingWriteIndex), value);
  dump_poison_ring();
  begin
    bit [31:0] first;
    int unsigned bus_events_before;
    int missing;
    first = value;
    bus_events_before = dump_mon_events.size();
    reg_write(AcqCaptureCtrl, AcqCaptureDump);
    reg_write(AcqCaptureCtrl, AcqCaptureDump, AxilSlvErr);
    later = acq_next_block(60);
    reg_write(AcqCaptureBlockLo, later[31:0]);
    reg_write(AcqCaptureBlockHi, 32'(later[54:32]));
    reg_write(AcqCaptureCtrl, AcqCaptureArm, AxilSlvErr);
    reg_write(AcqSearchCtrl, 32'h1, AxilSlvErr);
    acq_read_status(status);
    expect_true(status[AcqDumpingBit] && status[AcqSnapshotValidBit] && !status[AcqArmedBit] &&
                !status[AcqBusyBit] && int'(status[10:8]) == AcqOutcomeComplete,
                $sformatf("status %08h after DUMP, ARM and START during a dump", status));
    dump_wait_end(events_before, "dump with refused writes", status);
    expect_true(status[AcqSnapshotValidBit] && !status[AcqArmedBit] && !status[AcqBusyBit] &&
                int'(status[10:8]) == AcqOutcomeComplete, $sformatf("status %08h after that dump", status));
    dump_check_event(block, DumpRecords, 0, "dump with refused writes");
    dump_check_order(bus_events_before, DumpRecords, "dump with refused writes");
    dump_read_image(first, DumpRecords, image, missing);
    expect_true(missing == 0, $sformatf("dump with refused writes: %0d beats missing", missing));
    void'(dump_compare(image, formula, AcqPoints, "dump with refused writes"));
    reg_read(ring_reg(DumpRing, RingWriteIndex), value);
    reg_write(ring_reg(DumpRing, RingReadIndex), value);
  end
  void'(mem.set_latency(1, 64));
  mem.aw_ready_percent = 100;
  acq_read_result(0, result_after, last_after);
  expect_true(acq_same(result_before, result_after) && last_after == last_before,
              "the refused START during the dump changed the result registers");
  acq_drain_events();
  acq_expect_no_event("refused ARM and START during a dump");

  // CANCEL wins over DUMP in the same write
  begin
    bit [31:0] write_index, sequence_before;
    int unsigned aw_before = dump_mon_aw;
    reg_read(ring_reg(DumpRing, RingWriteIndex), write_index);
    reg_read(ring_reg(DumpRing, RingSequence), sequence_before);
    events_before = dump_events.size();
    reg_write(AcqCaptureCtrl, AcqCaptureCancel | AcqCaptureDump);
    acq_read_status(status);
    expect_true(!status[AcqDumpingBit] && status[AcqSnapshotValidBit],
                $sformatf("status %08h after CANCEL with DUMP", status));
    core_cycles(4000);
    reg_read(ring_reg(DumpRing, RingWriteIndex), value);
    expect_true(value == write_index, "CANCEL with DUMP: WRITE_INDEX moved");
    reg_read(ring_reg(DumpRing, RingSequence), value);
    expect_true(value == sequence_before, "CANCEL with DUMP: SEQUENCE moved");
    expect_true(dump_mon_aw == aw_before, "CANCEL with DUMP: ring-3 bursts on the bus");
    drain_ring(2);
    dump_pull_events();
    expect_true(dump_events.size() == events_before, "CANCEL with DUMP: a snapshot-dumped event");
    acq_pull_events();
    acq_expect_no_event("CANCEL with DUMP");
  end

  // ARM and DUMP in one write start neither
  dump_refused(AcqCaptureArm | AcqCaptureDump, 32'hffff_ffff, "ARM with DUMP");

  // ring 3 disabled: every record dropped
  reg_write(ring_reg(DumpRing, RingCtrl), 32'h0);
  reg_write(ring_reg(DumpRing, RingDrops), 32'h0);
  dump_run(block, formula, 0, "dump into a disabled ring", image);

  // ring of 65 records with READ_INDEX held: 64 written, 64 dropped
  dump_ring_setup(65);
  reg_write(ring_reg(DumpRing, RingDrops), 32'h0);
  dump_run(block, formula, 64, "dump into a ring of 65", image);

  // a new ARM clears SNAPSHOT_VALID, so DUMP is refused again
  later = acq_next_block(40);
  acq_arm(later);
  reg_write(AcqCaptureCtrl, AcqCaptureCancel);
  acq_collect = 1'b0;
  acq_read_status(status);
  expect_true(!status[AcqSnapshotValidBit] && !status[AcqArmedBit],
              $sformatf("status %08h after ARM and CANCEL", status));
  dump_refused(AcqCaptureDump, 32'hffff_ffff, "DUMP after a cancelled capture");
endtask

// ---------------------------------------------------------------- full load
// Sample time of each block's first sample at the front-end port
bit dump_mark_blocks;
real dump_block_time[longint unsigned];
longint unsigned dump_next_mark;
longint unsigned dump_mark_count;

always @(negedge fe_clk) begin
  if (dump_mark_blocks) begin
    dump_mark_count = fe_samples();
    while (512 * dump_next_mark < dump_mark_count) begin
      dump_block_time[dump_next_mark] = $realtime;
      dump_next_mark++;
    end
  end
end

// Dumps back to back while the caller runs the tracking path
bit dump_driver_stop;
bit dump_driver_done;
int unsigned dump_driver_count;
real dump_start_time[$];
real dump_end_time[$];

longint unsigned dump_load_block;
byte unsigned dump_load_formula[];

task automatic dump_driver();
  /*verilator no_inline_task*/
  bit [31:0] status, first, value;
  byte unsigned image[];
  int missing;
  while (!dump_driver_stop) begin
    int events_before;
    int unsigned bus_events_before;
    string what;
    events_before = dump_events.size();
    bus_events_before = dump_mon_events.size();
    what = $sformatf("dump %0d under load", dump_driver_count);
    reg_read(ring_reg(DumpRing, RingWriteIndex), first);
    dump_poison_ring();
    dump_start_time.push_back($realtime);
    reg_write(AcqCaptureCtrl, AcqCaptureDump);
    dump_wait_end(events_before, what, status);
    dump_end_time.push_back($realtime);
    dump_check_event(dump_load_block, DumpRecords, 0, what);
    dump_check_order(bus_events_before, DumpRecords, what);
    dump_read_image(first, DumpRecords, image, missing);
    expect_true(missing == 0, $sformatf("%s: %0d beats missing", what, missing));
    void'(dump_compare(image, dump_load_formula, AcqPoints, what));
    reg_read(ring_reg(DumpRing, RingWriteIndex), value);
    expect_true(value == (first + DumpRecords) % dump_ring_size, $sformatf("%s: WRITE_INDEX %0d", what, value));
    reg_write(ring_reg(DumpRing, RingReadIndex), value);
    dump_driver_count++;
  end
  dump_driver_done = 1'b1;
endtask

// 64 channels at 40.96 Msps, measurement records in every block, and dumps
// back to back: no tracking record lost, every block's measurements in memory
// within 50 us of its epoch, every image right, event 17 after each dump's
// last record
task automatic test_acq_dump_load();
  /*verilator no_inline_task*/
  longint unsigned done_first, done, block, first_epoch, last_epoch;
  bit [31:0] status, value;
  real worst = 0.0;
  longint unsigned worst_block;
  int unsigned epochs_checked = 0, epochs_overlapped = 0, heavy_overlapped = 0, heavy_blocks = 0;
  int dumps_in_block[longint unsigned];

  select_front_end(1'b0);
  add_ca_sats(8);
  acq_watchdog(64'd16_000_000);
  bring_up(1'b0);
  read_block_index(done_first);
  commit_all_one_block(64, done_first + 40, 10);
  wait_channels_enabled(64);

  // measurement epoch on the first sample of every block
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4), 512);
  block = acq_next_block(6);
  acq_arm(block);
  do begin
    run_blocks(8);
    acq_pull_events();
    dump_pull_events();
    compare_all();
    acq_read_status(status);
  end while (status[AcqArmedBit] || status[AcqCapturingBit]);
  expect_true(int'(status[10:8]) == AcqOutcomeComplete, $sformatf("capture under load ended with outcome %0d",
                                                                   status[10:8]));
  acq_wait_collect();
  dump_formula(dump_load_formula);
  dump_load_block = block;
  dump_ring_setup(130);

  // slow memory from here on, as in the record latency test
  void'(mem.set_latency(480, 480));
  mem.aw_ready_percent = 60;
  mem.w_ready_percent = 60;
  sync_lag = 8;
  run_blocks(2);
  read_block_index(done);
  first_epoch = done + 4;
  dump_next_mark = first_epoch;
  dump_mark_blocks = 1'b1;
  while (fe_samples() < 512 * first_epoch) fe_cycles(16);
  fork
    dump_driver();
  join_none
  // more than one code period, so a block with 64 dumps falls inside
  run_blocks(96);
  dump_driver_stop = 1'b1;
  while (!dump_driver_done) run_blocks(1);
  last_epoch = dump_next_mark - 8;
  run_blocks(4);
  dump_pull_events();
  acq_pull_events();
  finish_stream();
  dump_mark_blocks = 1'b0;

  // no tracking record lost
  expect_counter(RegQueueDrops, "QUEUE_DROPS", 1'b0);
  for (int r = 0; r < 3; r++) begin
    reg_read(ring_reg(r, RingDrops), value);
    expect_true(value == 0, $sformatf("ring %0d: DROPS %0d with a dump running", r, value));
  end
  expect_counter(RegBlocksLost, "BLOCKS_LOST", 1'b0);

  // measurement latency per block, and the blocks that met a dump
  foreach (seen_dumps[k]) begin
    longint unsigned b;
    b = seen_dumps[k].beat1 / 512;
    if (!dumps_in_block.exists(b)) dumps_in_block[b] = 0;
    dumps_in_block[b]++;
  end
  for (longint unsigned b = first_epoch; b <= last_epoch; b++) begin
    longint unsigned sample;
    real latency;
    int records;
    bit overlapped;
    sample = 512 * b;
    records = 0;
    overlapped = 1'b0;
    foreach (seen_meas[k]) if (seen_meas[k].beat1 == sample) records++;
    if (!dump_block_time.exists(b) || !meas_landed.exists(sample)) begin
      fail($sformatf("block %0d: epoch time or measurement B time unknown", b));
      continue;
    end
    latency = meas_landed[sample] - dump_block_time[b];
    epochs_checked++;
    if (records != 64) fail($sformatf("block %0d: %0d measurement records at the epoch, expected 64", b, records));
    if (latency > worst) begin
      worst = latency;
      worst_block = b;
    end
    if (latency >= 50000.0)
      fail($sformatf("block %0d: last measurement B %0.2f us after the epoch, over 50 us", b, latency / 1000.0));
    foreach (dump_start_time[d])
      if (d < dump_end_time.size() && dump_start_time[d] < meas_landed[sample] &&
          dump_end_time[d] > dump_block_time[b])
        overlapped = 1'b1;
    if (overlapped) epochs_overlapped++;
    if (dumps_in_block.exists(b) && dumps_in_block[b] >= 32) begin
      heavy_blocks++;
      if (overlapped) heavy_overlapped++;
      note($sformatf("block %0d: %0d dumps and 64 measurements, last measurement B %0.2f us after the epoch%s", b,
                     dumps_in_block[b], latency / 1000.0, overlapped ? ", during a snapshot dump" : ""));
    end
  end
  note($sformatf("%0d dumps under load; %0d epochs checked, %0d of them during a dump; worst %0.2f us at block %0d",
                 dump_driver_count, epochs_checked, epochs_overlapped, worst / 1000.0, worst_block));
  note($sformatf("at most %0d ring-3 bursts outstanding", dump_mon_owed_max));
  expect_true(dump_driver_count >= 10, $sformatf("only %0d dumps ran", dump_driver_count));
  expect_true(heavy_overlapped > 0, $sformatf("none of %0d blocks with 64 dumps met a snapshot dump", heavy_blocks));
  expect_true(epochs_overlapped * 2 >= epochs_checked, "fewer than half the epochs met a snapshot dump");
  expect_true(dump_mon_errors == 0, "error responses on ring 3");
endtask
