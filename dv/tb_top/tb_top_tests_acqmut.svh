// Acquisition register rules

// ---------------------------------------------------------------- segment start
localparam bit [15:0] AcqWindowChip = 16'h0B30;
localparam bit [15:0] AcqWindowFraction = 16'h0B34;

// START with SEGMENT set on one code and one bin, with code table entry 0 on
// the given signal. An accepted search is aborted at once and must end with
// its search-ended event.
task automatic acq_segment_try(int codes, int segments, int signal, int unsigned window_chip,
                               mgb_axil_resp_e expected, string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  bit [31:0] cycles;
  mgb_record_t ended;
  int finished;
  reg_write(AcqCodeSelect, 32'd0);
  reg_write(AcqCodeSignal, 32'(signal));
  reg_write(AcqWindowChip, window_chip);
  reg_write(AcqWindowFraction, 32'h4000_0000);
  reg_write(AcqSearchCfg, {2'd0, 6'(segments), 7'd0, 1'b1, 2'd0, 6'(codes), 1'b0, 7'd1});
  reg_write(AcqSearchCtrl, 32'h1, expected);
  acq_read_status(status);
  if (expected != AxilOkay) begin
    expect_true(!status[AcqBusyBit], $sformatf("%s: status %08h after a refused START", what, status));
    return;
  end

  expect_true(status[AcqBusyBit], $sformatf("%s: status %08h after an accepted START", what, status));
  reg_write(AcqSearchCtrl, 32'h2);
  core_cycles(6400);
  acq_read_status(status);
  expect_true(!status[AcqBusyBit] && status[AcqAbortedBit] && !status[AcqDoneBit],
              $sformatf("%s: status %08h after ABORT", what, status));
  finished = int'(status[21:16]);
  expect_true(finished <= 1, $sformatf("%s: %0d codes finished", what, finished));
  reg_read(AcqSearchCycles, cycles);
  core_cycles(2000);
  acq_drain_events();
  if (finished == 1 && acq_events.size() != 0) void'(acq_events.pop_front());
  ended = acq_event(AcqEvSearchEnded, acq_block, {55'd0, 1'b1, 2'd0, 6'(finished)});
  ended.beat4 = 64'(cycles);
  acq_expect_event(ended, $sformatf("%s: search-ended event", what));
  acq_expect_no_event(what);
endtask

// Capture a snapshot and load three signals: a memory code of 4,092 chips,
// one of 2,047 chips and an LFSR code of 4,092 chips
task automatic acq_segment_setup();
  /*verilator no_inline_task*/
  mgb_signal_t memory_code;
  mgb_signal_t short_code;
  mgb_signal_t lfsr_code;
  acq_bring_up(1'b1);
  acq_capture(acq_next_block(8));

  memory_code = '0;
  memory_code.mem_code = 1'b1;
  memory_code.code_length = 4092;
  set_signal(1, memory_code);
  short_code = memory_code;
  short_code.code_length = 2047;
  set_signal(2, short_code);
  lfsr_code = ca_signal();
  lfsr_code.code_length = 4092;
  set_signal(3, lfsr_code);

  reg_write(AcqCodeSelect, 32'd0);
  reg_write(AcqCodeLfsr1Init, 32'd0);
  reg_write(AcqCodeLfsr2Init, 32'd0);
  reg_write(AcqCodeMemBase, 32'd0);
  reg_write(AcqFirstBin, 32'd0);
  reg_write(AcqBinStep, acq_bin_step);
  reg_write(AcqCodeRate, acq_rate);
endtask

// ---------------------------------------------------------------- tests
// Each START rule of a segment search just broken: one code, G from 1 to
// 63, code 0 on a memory code of at least 2,048 chips, the chip index of Q
// below its length
task automatic test_acq_segment_refused();
  /*verilator no_inline_task*/
  acq_segment_setup();
  acq_segment_try(1, 0, 1, 0, AxilSlvErr, "G zero");
  acq_segment_try(2, 1, 1, 0, AxilSlvErr, "two codes");
  acq_segment_try(0, 1, 1, 0, AxilSlvErr, "no code");
  acq_segment_try(1, 1, 2, 0, AxilSlvErr, "memory code of 2,047 chips");
  acq_segment_try(1, 1, 3, 0, AxilSlvErr, "LFSR code");
  acq_segment_try(1, 1, 1, 4092, AxilSlvErr, "Q at the code length");
  core_cycles(2000);
  acq_drain_events();
  acq_expect_no_event("refused segment STARTs");
endtask

// The same rules just kept. Each search is aborted at once except the
// last, which runs to its end.
task automatic test_acq_segment_accepted();
  /*verilator no_inline_task*/
  bit [31:0] status;
  bit [31:0] info;
  bit [31:0] cycles;
  mgb_record_t ended;
  acq_segment_setup();
  acq_segment_try(1, 1, 1, 0, AxilOkay, "one segment");
  acq_segment_try(1, 63, 1, 4091, AxilOkay, "63 segments from the last chip");
  acq_segment_try(1, 2, 1, 2047, AxilOkay, "two segments");

  reg_write(AcqSearchCfg, {2'd0, 6'd1, 7'd0, 1'b1, 2'd0, 6'd1, 1'b0, 7'd1});
  reg_write(AcqWindowChip, 32'd100);
  acq_start_cycle = core_cycle;
  reg_write(AcqSearchCtrl, 32'h1);
  note("segment search of one segment and one bin started");
  acq_wait_search(status);
  expect_true(status[AcqDoneBit] && !status[AcqAbortedBit] && int'(status[21:16]) == 1,
              $sformatf("status %08h after a whole segment search", status));
  reg_write(AcqResultSelect, 32'd0);
  reg_read(AcqResultInfo, info);
  expect_true(info[16], $sformatf("RESULT_INFO %08h after a whole segment search", info));
  reg_read(AcqSearchCycles, cycles);
  core_cycles(2000);
  acq_drain_events();
  expect_true(acq_events.size() == 2, $sformatf("%0d events after a whole segment search", acq_events.size()));
  if (acq_events.size() != 0) begin
    expect_true(int'(acq_events[0].beat2[7:0]) == AcqEvResult, "first event of a segment search is no result");
    void'(acq_events.pop_front());
  end
  ended = acq_event(AcqEvSearchEnded, acq_block, 64'd1);
  ended.beat4 = 64'(cycles);
  acq_expect_event(ended, "whole segment search: search-ended event");
  acq_expect_no_event("whole segment search");
endtask
