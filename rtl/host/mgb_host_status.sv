// Event counters, time-mark capture and interrupt status of the host interface
module mgb_host_status (
    input  logic                                               clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                               clear_fifo_drops_i,
    input  logic                                               clear_blocks_lost_i,
    input  logic                                               clear_slot_busy_i,
    input  logic                                               clear_mark_overruns_i,
    input  logic                                               clear_queue_drops_i,
    input  logic               [                         31:0] irq_clear_i,
    input  logic               [                         31:0] irq_enable_i,
    input  logic                                               fifo_drop_i,
    input  logic                                               block_lost_i,
    input  logic                                               slot_busy_i,
    input  logic                                               queue_drop_i,
    input  logic                                               record_drop_i,
    input  logic                                               fe_restart_i,
    input  logic                                               chan_error_irq_i,
    input  logic                                               acq_done_i,
    input  logic               [        mgb_pkg::NumRings-1:0] ring_advance_i,
    input  logic               [        mgb_pkg::NumRings-1:0] ring_halt_i,
    input  logic                                               mark_valid_i,
    input  mgb_pkg::mgb_mark_t                                 mark_i,
    output logic               [                         31:0] fifo_drops_o,
    output logic               [                         31:0] blocks_lost_o,
    output logic               [                         31:0] slot_busy_o,
    output logic               [                         31:0] mark_overruns_o,
    output logic               [                         31:0] queue_drops_o,
    output logic               [                         31:0] mark_count_o,
    output logic               [mgb_pkg::SampleIndexWidth-1:0] mark_index_o,
    output logic               [                         31:0] irq_status_o,
    output logic               [                          3:0] irq_o
);

  import mgb_pkg::*;
  import mgb_host_pkg::*;

  // Counters
  mgb_host_counter u_fifo_drops (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_fifo_drops_i),
      .amount_i(fifo_drop_i),
      .count_o (fifo_drops_o)
  );

  mgb_host_counter u_blocks_lost (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_blocks_lost_i),
      .amount_i(block_lost_i),
      .count_o (blocks_lost_o)
  );

  mgb_host_counter u_slot_busy (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_slot_busy_i),
      .amount_i(slot_busy_i),
      .count_o (slot_busy_o)
  );

  mgb_host_counter #(
      .AmountWidth($bits(mark_i.overruns))
  ) u_mark_overruns (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_mark_overruns_i),
      .amount_i(mark_valid_i ? mark_i.overruns : '0),
      .count_o (mark_overruns_o)
  );

  mgb_host_counter u_queue_drops (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_queue_drops_i),
      .amount_i(queue_drop_i),
      .count_o (queue_drops_o)
  );

  mgb_host_counter u_mark_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (1'b0),
      .amount_i(mark_valid_i),
      .count_o (mark_count_o)
  );

  // Interrupt status
  logic [31:0] irq_set;
  logic [31:0] irq_status_q;
  logic [SampleIndexWidth-1:0] mark_index_q;
  logic [3:0] irq_q;

  always_comb begin
    irq_set                     = '0;
    irq_set[IrqDumpRing]        = ring_advance_i[RingDump];
    irq_set[IrqMeasRing]        = ring_advance_i[RingMeas];
    irq_set[IrqEventRing]       = ring_advance_i[RingEvent];
    irq_set[IrqSnapshotRing]    = ring_advance_i[RingSnapshot];
    irq_set[IrqAcqDone]         = acq_done_i;
    irq_set[IrqTimeMark]        = mark_valid_i;
    irq_set[IrqFifoDrop]        = fifo_drop_i;
    irq_set[IrqSlotBusy]        = slot_busy_i;
    irq_set[IrqChannelError]    = chan_error_irq_i;
    irq_set[IrqRingHalted]      = |ring_halt_i;
    irq_set[IrqRecordDrop]      = record_drop_i || queue_drop_i;
    irq_set[IrqFrontEndRestart] = fe_restart_i;
    irq_set[IrqMarkOverrun]     = mark_valid_i && mark_i.overruns != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= '0;
      mark_index_q <= '0;
    end else begin
      // A new event wins over a clear in the same cycle
      irq_status_q <= ((irq_status_q & ~irq_clear_i) | irq_set) & IrqUsedMask;
      irq_q[0]     <= |(irq_status_q & irq_enable_i & IrqRecordMask);
      irq_q[1]     <= |(irq_status_q & irq_enable_i & IrqAcqMask);
      irq_q[2]     <= |(irq_status_q & irq_enable_i & IrqTimeMask);
      irq_q[3]     <= |(irq_status_q & irq_enable_i & IrqErrorMask);
      if (mark_valid_i) mark_index_q <= mark_i.index;
    end
  end

  assign irq_status_o = irq_status_q;
  assign mark_index_o = mark_index_q;
  assign irq_o        = irq_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) (irq_status_q & ~IrqUsedMask) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_set != '0 |=> (irq_status_q & $past(
      irq_set
  )) == $past(
      irq_set
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({irq_o, irq_status_q}));
`endif

endmodule
