// Tests that close cover points of the test plan

localparam int AcqOutcomeRestart = 5;
localparam int AcqCapturingPolls = 2000;

// ---------------------------------------------------------------- capture ended by a front-end restart
// A front-end restart cancels an armed or running capture. The outcome is 5,
// ARMED, CAPTURING and SNAPSHOT_VALID are low, and the engine writes a
// capture-cancelled event for B with the front-end flag and no detail.
task automatic acq_restart_expect(longint unsigned block, string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  bit [31:0] irq_status;
  mgb_record_t want;
  acq_read_status(status);
  expect_true(!status[AcqArmedBit] && !status[AcqCapturingBit] && !status[AcqSnapshotValidBit] &&
              int'(status[10:8]) == AcqOutcomeRestart,
              $sformatf("%s: status %08h, expected outcome %0d and no capture or snapshot", what, status,
                        AcqOutcomeRestart));
  reg_read(RegIrqStatus, irq_status);
  expect_true(irq_status[IrqFrontEndRestart] || irq_seen[IrqFrontEndRestart],
              $sformatf("%s: FE_RESTART interrupt status not set", what));
  core_cycles(2000);
  acq_drain_events();
  want = acq_event(AcqEvCaptureCancelled, block, 64'd0);
  want.header.flags = 8'h02;
  acq_expect_event(want, what);
  acq_expect_no_event(what);
  acq_start(AxilSlvErr);
endtask

task automatic acq_restart_front_end();
  /*verilator no_inline_task*/
  irq_seen[IrqFrontEndRestart] = 1'b0;
  reg_write(RegIrqStatus, 32'(1) << IrqFrontEndRestart);
  fe_reset();
  while (fe_samples() < 1024) fe_cycles(64);
endtask

task automatic test_acq_capture_restart();
  /*verilator no_inline_task*/
  longint unsigned block;
  bit [31:0] status;
  int unsigned polls;
  acq_bring_up(1'b1);
  acq_find_script();
  acq_bins = 3;
  acq_first_bin = 0;
  acq_program('{7});

  // armed, its start block still ahead
  block = acq_next_block(400);
  acq_arm(block);
  acq_collect = 1'b0;
  acq_read_status(status);
  expect_true(status[AcqArmedBit], $sformatf("status %08h after ARM", status));
  acq_restart_front_end();
  acq_restart_expect(block, "armed capture at a front-end restart");

  // running, about a quarter of the way in
  block = acq_next_block(8);
  acq_arm(block);
  acq_collect = 1'b0;
  polls = 0;
  do begin
    core_cycles(500);
    acq_read_status(status);
    polls++;
  end while (!status[AcqCapturingBit] && polls < AcqCapturingPolls);
  expect_true(status[AcqCapturingBit], $sformatf("capture not running, status %08h", status));
  core_cycles(80000);
  acq_read_status(status);
  expect_true(status[AcqCapturingBit], $sformatf("capture ended before the restart, status %08h", status));
  acq_restart_front_end();
  acq_restart_expect(block, "running capture at a front-end restart");

  // a capture on the restarted sample count completes
  acq_capture(acq_next_block(8));
  core_cycles(2000);
  acq_drain_events();
  acq_expect_no_event("capture after the restarts");
endtask

// ---------------------------------------------------------------- data-bit transition inside a coherent interval
// Two channels integrate 20 and 7 code periods while the satellites' data
// bits change every 20 periods on a code epoch. Seven periods do not divide
// twenty, so some of the short integrations hold a bit edge wherever the
// edges fall. Every dump must still match the model.
bit data_bit_inside;

cp_data_bit_inside : cover property (@(posedge clk) data_bit_inside);

task automatic test_data_bit_interval();
  /*verilator no_inline_task*/
  longint unsigned done;
  int periods[2] = '{20, 7};
  int straddled[2] = '{0, 0};
  int dumps[2] = '{0, 0};
  longint unsigned previous[2] = '{0, 0};
  data_bit_inside = 1'b0;
  select_front_end(1'b1);
  add_ca_sats(2, 55.0);
  bring_up(1'b1);
  read_block_index(done);
  commit_ca(0, 0, 1, done + 4, 0.0, 0.0, 0.0, periods[0]);
  commit_ca(1, 1, 4, done + 4, 0.0, 0.0, 0.0, periods[1]);
  wait_channels_enabled(2);
  run_blocks(test_blocks(600));
  finish_stream();

  // Consecutive dumps of a channel bound one integration
  foreach (seen_dumps[k]) begin
    mgb_record_t rec = seen_dumps[k];
    int c = int'(rec.header.channel);
    longint unsigned end_index = rec.beat1;
    if (c > 1) continue;
    if (previous[c] != 0 && end_index > previous[c] + 2) begin
      dumps[c]++;
      if (truth_at(c, previous[c] + 1).data != truth_at(c, end_index - 2).data) begin
        straddled[c]++;
        data_bit_inside = 1'b1;
        @(posedge clk);
        data_bit_inside = 1'b0;
      end
    end
    previous[c] = end_index;
  end
  for (int c = 0; c < 2; c++)
    note($sformatf("channel %0d: %0d of %0d integrations of %0d periods hold a data-bit transition", c,
                   straddled[c], dumps[c], periods[c]));
  expect_true(dumps[0] > 3 && dumps[1] > 3, "too few integrations to judge");
  expect_true(straddled[1] > 0, "no 7-period integration held a data-bit transition");
endtask

// ---------------------------------------------------------------- dispatch
task automatic run_cover_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "acq_capture_restart": test_acq_capture_restart();
    "data_bit_interval": test_data_bit_interval();
    default: fail($sformatf("unknown cover test %s", name));
  endcase
endtask
