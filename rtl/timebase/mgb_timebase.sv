// Sample counter, time marks, pulse output and measurement-epoch tags
//
// The front-end side counts accepted samples, captures the count at a
// synchronized time-mark edge and drives the pulse output from settings
// that arrive as a whole through a handshake crossing. The core side keeps
// the measurement-epoch schedule and tags every block event passing from
// the ingest to the correlator with the epoch it holds. Each side is reset
// only by its own domain's reset, and the crossings carry the other one.
module mgb_timebase #(
    parameter mgb_pkg::mgb_cfg_t Cfg = mgb_pkg::MgbDefaultCfg,
    parameter type mark_t = mgb_pkg::mgb_mark_t,
    parameter type pulse_cfg_t = mgb_pkg::mgb_pulse_cfg_t,
    parameter type epoch_cfg_t = mgb_pkg::mgb_epoch_cfg_t,
    parameter type block_t = mgb_pkg::mgb_block_t,
    parameter type block_tag_t = mgb_pkg::mgb_block_tag_t
) (
    // Core domain
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Front-end domain
    input  logic                                       fe_clk_i,
    input  logic                                       fe_rst_ni,
    input  logic                                       fe_valid_i,
    output logic       [mgb_pkg::SampleIndexWidth-1:0] fe_index_o,
    output logic                                       fe_accept_o,
    // Time mark and pulse pins
    input  logic                                       time_mark_i,
    output logic                                       pulse_o,
    // Captured marks
    output logic                                       mark_valid_o,
    output mark_t                                      mark_o,
    // Pulse settings
    input  logic                                       pulse_valid_i,
    output logic                                       pulse_ready_o,
    input  pulse_cfg_t                                 pulse_cfg_i,
    // Epoch schedule
    input  logic                                       epoch_load_i,
    input  epoch_cfg_t                                 epoch_cfg_i,
    input  logic                                       epoch_stop_i,
    output logic                                       epoch_enabled_o,
    output logic                                       epoch_cancelled_o,
    // Block events in and tagged blocks out
    input  logic                                       block_valid_i,
    output logic                                       block_ready_o,
    input  block_t                                     block_i,
    output logic                                       tag_valid_o,
    input  logic                                       tag_ready_i,
    output block_tag_t                                 tag_o
);
  import mgb_pkg::*;

  localparam int unsigned OverrunWidth = 8;
  localparam int unsigned PulseWidthBits = 32;
  localparam int unsigned EpochPeriodWidth = 32;
  localparam logic [OverrunWidth-1:0] OverrunMax = '1;

  logic unused_cfg;
  assign unused_cfg = ^Cfg;

  // Reset synchronizers
  logic fe_rst_n;
  logic rst_n;

  mgb_reset_sync u_fe_reset_sync (
      .clk_i (fe_clk_i),
      .rst_ni(fe_rst_ni),
      .rst_no(fe_rst_n)
  );

  mgb_reset_sync u_core_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Front-end domain

  // Count start
  // The release reaches us at the fourth edge, through the top-level
  // synchronizer and ours, and we accept no sample for SettleEdges more
  // edges. The crossing writer is released at the same edge and needs up
  // to 22 edges for the two round trips of its restart handshake when
  // fe_clk_i is as fast as clk_i, so word 0 always finds it running.
  localparam int unsigned SettleEdges = FirstSampleEdge - 5;
  localparam int unsigned SettleWidth = $clog2(SettleEdges + 1);
  localparam logic [SettleWidth-1:0] SettleDone = SettleWidth'(SettleEdges);

  logic [SettleWidth-1:0] settle_q;
  logic                   fe_counting;

  assign fe_counting = settle_q == SettleDone;

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      settle_q <= '0;
    end else if (!fe_counting) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Sample counter
  logic [SampleIndexWidth-1:0] fe_index_q;
  logic                        fe_accept;

  assign fe_accept = fe_valid_i && fe_counting;

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      fe_index_q <= '0;
    end else if (fe_accept) begin
      fe_index_q <= fe_index_q + 1'b1;
    end
  end

  assign fe_index_o  = fe_index_q;
  assign fe_accept_o = fe_accept;

  // Time-mark edge
  // The synchronizer and delay flop reset high, so a mark input that is
  // already high when the reset ends is not taken as an edge.
  logic mark_level;
  logic mark_delay_q;
  logic mark_edge;

  mgb_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b1)
  ) u_mark_sync (
      .clk_i (fe_clk_i),
      .rst_ni(fe_rst_n),
      .d_i   (time_mark_i),
      .q_o   (mark_level)
  );

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      mark_delay_q <= 1'b1;
    end else begin
      mark_delay_q <= mark_level;
    end
  end

  assign mark_edge = mark_level && !mark_delay_q;

  // Mark capture and overruns
  logic                     mark_src_ready;
  logic                     mark_send;
  logic  [OverrunWidth-1:0] mark_overruns_q;
  mark_t                    mark_capture;

  assign mark_send = mark_edge && mark_src_ready;
  assign mark_capture.index = fe_index_q;
  assign mark_capture.overruns = mark_overruns_q;

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      mark_overruns_q <= '0;
    end else if (mark_send) begin
      mark_overruns_q <= '0;
    end else if (mark_edge && mark_overruns_q != OverrunMax) begin
      mark_overruns_q <= mark_overruns_q + 1'b1;
    end
  end

  mgb_cdc_handshake #(
      .data_t(mark_t)
  ) u_mark_cdc (
      .src_clk_i  (fe_clk_i),
      .src_rst_ni (fe_rst_n),
      .src_valid_i(mark_send),
      .src_ready_o(mark_src_ready),
      .src_data_i (mark_capture),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_n),
      .dst_valid_o(mark_valid_o),
      .dst_data_o (mark_o)
  );

  // Pulse settings crossing
  logic       pulse_arrive;
  pulse_cfg_t pulse_arrive_cfg;

  mgb_cdc_handshake #(
      .data_t(pulse_cfg_t)
  ) u_pulse_cdc (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_n),
      .src_valid_i(pulse_valid_i),
      .src_ready_o(pulse_ready_o),
      .src_data_i (pulse_cfg_i),
      .dst_clk_i  (fe_clk_i),
      .dst_rst_ni (fe_rst_n),
      .dst_valid_o(pulse_arrive),
      .dst_data_o (pulse_arrive_cfg)
  );

  // Staged pulse settings
  // Arrived settings wait here and replace the active ones as a whole at
  // the next accepted sample, which is also evaluated with them.
  logic                        staged_q;
  logic                        staged_enable_q;
  logic [SampleIndexWidth-1:0] staged_rise_q;
  logic [SampleIndexWidth-1:0] staged_end_q;
  logic [  PulseWidthBits-1:0] staged_period_q;

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      staged_q        <= 1'b0;
      staged_enable_q <= 1'b0;
      staged_rise_q   <= '0;
      staged_end_q    <= '0;
      staged_period_q <= '0;
    end else if (pulse_arrive) begin
      staged_q        <= 1'b1;
      staged_enable_q <= pulse_arrive_cfg.enable;
      staged_rise_q   <= pulse_arrive_cfg.target;
      staged_end_q    <= pulse_arrive_cfg.target + SampleIndexWidth'(pulse_arrive_cfg.width);
      staged_period_q <= pulse_arrive_cfg.period;
    end else if (fe_accept) begin
      staged_q <= 1'b0;
    end
  end

  // Active pulse window
  logic                        pulse_enable_q;
  logic                        pulse_high_q;
  logic [SampleIndexWidth-1:0] pulse_rise_q;
  logic [SampleIndexWidth-1:0] pulse_end_q;
  logic [  PulseWidthBits-1:0] pulse_period_q;
  logic                        pulse_q;

  logic                        window_enable;
  logic                        window_high;
  logic [SampleIndexWidth-1:0] window_rise;
  logic [SampleIndexWidth-1:0] window_end;
  logic [  PulseWidthBits-1:0] window_period;
  logic                        window_opens;
  logic                        window_closes;
  logic                        window_passed;
  logic                        window_advance;

  assign window_enable = staged_q ? staged_enable_q : pulse_enable_q;
  assign window_high   = staged_q ? 1'b0 : pulse_high_q;
  assign window_rise   = staged_q ? staged_rise_q : pulse_rise_q;
  assign window_end    = staged_q ? staged_end_q : pulse_end_q;
  assign window_period = staged_q ? staged_period_q : pulse_period_q;

  // A window of zero width (end equal to rise) never opens and is skipped
  // like a target that has passed.
  assign window_opens = !window_high && fe_index_q == window_rise && window_rise != window_end;
  assign window_passed = !window_high && !window_opens && fe_index_q >= window_rise;
  assign window_closes = window_high && fe_index_q >= window_end;
  assign window_advance = window_enable && (window_closes || window_passed);

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      pulse_enable_q <= 1'b0;
      pulse_high_q   <= 1'b0;
      pulse_rise_q   <= '0;
      pulse_end_q    <= '0;
      pulse_period_q <= '0;
      pulse_q        <= 1'b0;
    end else if (fe_accept) begin
      pulse_enable_q <= window_enable;
      pulse_rise_q   <= window_rise;
      pulse_end_q    <= window_end;
      pulse_period_q <= window_period;
      pulse_high_q   <= window_enable && (window_opens || (window_high && !window_closes));
      pulse_q        <= window_enable && (window_opens || (window_high && !window_closes));

      // Next window
      // A single pulse (period 0) switches itself off after its window.
      if (window_advance) begin
        if (window_period == '0) begin
          pulse_enable_q <= 1'b0;
        end else begin
          pulse_rise_q <= window_rise + SampleIndexWidth'(window_period);
          pulse_end_q  <= window_end + SampleIndexWidth'(window_period);
        end
      end
    end
  end

  assign pulse_o = pulse_q;

  // Core domain

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Epoch schedule
  // The next epoch and the one after it are kept precomputed from registers,
  // so a consumed epoch only moves registers and no add sits behind the
  // block compare. Each index-plus-period add takes two cycles: the lower
  // halves are added and the upper half and its increment registered first,
  // and the carry selects between them in the second cycle. After a load, and
  // after the second of two epochs taken in consecutive cycles, the schedule
  // waits a few cycles to form the next one.
  localparam int unsigned EpochHighWidth = SampleIndexWidth - EpochPeriodWidth;

  typedef struct packed {
    logic [EpochPeriodWidth:0] low;
    logic [EpochHighWidth-1:0] high;
    logic [EpochHighWidth-1:0] high_carry;
  } epoch_part_t;

  function automatic epoch_part_t epoch_part(input logic [SampleIndexWidth-1:0] index,
                                             input logic [EpochPeriodWidth-1:0] period);
    epoch_part_t part;
    part.low = {1'b0, index[EpochPeriodWidth-1:0]} + {1'b0, period};
    part.high = index[SampleIndexWidth-1:EpochPeriodWidth];
    part.high_carry = part.high + 1'b1;
    return part;
  endfunction

  function automatic logic [SampleIndexWidth-1:0] epoch_join(input epoch_part_t part);
    return {
      part.low[EpochPeriodWidth] ? part.high_carry : part.high, part.low[EpochPeriodWidth-1:0]
    };
  endfunction

  logic                               epoch_on_q;
  logic                               epoch_next_ok_q;
  logic                               epoch_after_ok_q;
  logic        [SampleIndexWidth-1:0] epoch_current_q;
  logic        [SampleIndexWidth-1:0] epoch_next_q;
  logic        [SampleIndexWidth-1:0] epoch_after_q;
  logic        [EpochPeriodWidth-1:0] epoch_period_q;
  logic                               epoch_cancelled_q;
  epoch_part_t                        current_part_q;
  logic                               current_part_ok_q;
  epoch_part_t                        next_part_q;
  logic                               next_part_ok_q;

  logic                               block_take;
  logic                               block_is_restart;
  logic        [ BlockIndexWidth-1:0] epoch_block;
  logic                               epoch_here;
  logic                               epoch_late;
  logic                               epoch_tag;
  logic                               epoch_consume;
  logic                               epoch_cancel;
  logic                               epoch_wait;
  logic                               tag_free;

  assign block_is_restart = block_i.kind == BlockRestart;
  assign epoch_block = epoch_current_q[SampleIndexWidth-1:BlockOffsetWidth];
  assign epoch_here = epoch_block == block_i.block;
  assign epoch_late = epoch_block < block_i.block;
  assign epoch_tag = epoch_on_q && !block_is_restart && (epoch_here || epoch_late);

  assign epoch_wait = epoch_on_q && !epoch_next_ok_q;
  assign tag_free = !tag_valid_o || tag_ready_i;
  assign block_ready_o = run_q && tag_free && !epoch_wait;
  assign block_take = block_valid_i && block_ready_o;
  assign epoch_consume = block_take && epoch_tag;
  assign epoch_cancel = block_take && block_is_restart && epoch_on_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      epoch_on_q        <= 1'b0;
      epoch_next_ok_q   <= 1'b0;
      epoch_after_ok_q  <= 1'b0;
      epoch_current_q   <= '0;
      epoch_next_q      <= '0;
      epoch_after_q     <= '0;
      epoch_period_q    <= '0;
      epoch_cancelled_q <= 1'b0;
      current_part_q    <= '0;
      current_part_ok_q <= 1'b0;
      next_part_q       <= '0;
      next_part_ok_q    <= 1'b0;
    end else begin
      epoch_cancelled_q <= epoch_cancel;

      // First step of both adds. A part is valid only when formed from a
      // register that does not change at this edge.
      current_part_q    <= epoch_part(epoch_current_q, epoch_period_q);
      current_part_ok_q <= !epoch_consume && !epoch_load_i;
      next_part_q       <= epoch_part(epoch_next_q, epoch_period_q);
      next_part_ok_q    <= epoch_next_ok_q && !epoch_consume && !epoch_load_i;

      // Second step of the add for the epoch after next
      epoch_after_q     <= epoch_join(next_part_q);
      epoch_after_ok_q  <= next_part_ok_q && !epoch_consume && !epoch_load_i;

      if (epoch_consume) begin
        epoch_current_q <= epoch_next_q;
        epoch_next_q    <= epoch_after_q;
        epoch_next_ok_q <= epoch_after_ok_q;
      end else if (!epoch_next_ok_q && current_part_ok_q) begin
        epoch_next_q    <= epoch_join(current_part_q);
        epoch_next_ok_q <= 1'b1;
      end

      if (epoch_cancel || epoch_stop_i) begin
        epoch_on_q <= 1'b0;
      end

      // A load in the cycle a restart marker passes starts the new
      // schedule after the old one has been cancelled.
      if (epoch_load_i) begin
        epoch_on_q       <= 1'b1;
        epoch_next_ok_q  <= 1'b0;
        epoch_after_ok_q <= 1'b0;
        epoch_current_q  <= epoch_cfg_i.start;
        epoch_period_q   <= epoch_cfg_i.period;
      end
    end
  end

  assign epoch_enabled_o   = epoch_on_q;
  assign epoch_cancelled_o = epoch_cancelled_q;

  // Tag register
  logic       tag_valid_q;
  block_tag_t tag_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_q       <= '0;
    end else begin
      // A tag taken while the schedule waits must still leave the register,
      // or it would be passed on twice.
      if (tag_free) begin
        tag_valid_q <= block_take;
      end
      if (block_take) begin
        tag_q.blk          <= block_i;
        tag_q.epoch        <= epoch_tag || epoch_cancel;
        tag_q.epoch_late   <= epoch_tag && epoch_late;
        tag_q.epoch_offset <= epoch_late ? '0 : epoch_current_q[BlockOffsetWidth-1:0];
      end
    end
  end

  assign tag_valid_o = tag_valid_q;
  assign tag_o       = tag_q;

  // Parameter checks
  if (FirstSampleEdge < 6) begin : gen_first_edge_check
    $error("mgb_timebase needs the first sample edge past the two reset synchronizers");
  end

`ifndef SYNTHESIS
  // Tag output handshake
  tag_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      tag_valid_o && !tag_ready_i |=> tag_valid_o && $stable(
      tag_o
  ));

  // A taken tag leaves the register unless a new one replaces it
  tag_leaves_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      tag_valid_o && tag_ready_i && !block_take |=> !tag_valid_o);

  // A restart marker's epoch bit reports a cancelled schedule and is never late
  tag_restart_untagged_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      tag_valid_o && tag_o.blk.kind == BlockRestart |-> !tag_o.epoch_late);

  // Late tags carry offset zero
  tag_late_offset_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      tag_valid_o && tag_o.epoch_late |-> tag_o.epoch && tag_o.epoch_offset == '0);

  // Nothing accepted while in reset or before the first cycle after it
  block_reset_a :
  assert property (@(posedge clk_i) !run_q |-> !block_ready_o);

  // The consumed epoch always has its successor ready
  epoch_next_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      epoch_consume |-> epoch_next_ok_q &&
      epoch_next_q == epoch_current_q + SampleIndexWidth'(epoch_period_q));

  epoch_after_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      epoch_after_ok_q |-> epoch_next_ok_q &&
      epoch_after_q == epoch_next_q + SampleIndexWidth'(epoch_period_q));

  // No sample before the first allowed edge
  fe_settle_a :
  assert property (@(posedge fe_clk_i) disable iff (!fe_rst_n) !fe_counting |-> fe_index_q == '0);

  // Sample counter moves by one per accepted sample
  fe_index_step_a :
  assert property (@(posedge fe_clk_i) disable iff (!fe_rst_n) fe_accept |=> fe_index_q == $past(
      fe_index_q
  ) + 1'b1);

  fe_index_hold_a :
  assert property (@(posedge fe_clk_i) disable iff (!fe_rst_n) !fe_accept |=> $stable(fe_index_q));

  // Pulse output changes only when a sample is accepted
  pulse_hold_a :
  assert property (@(posedge fe_clk_i) disable iff (!fe_rst_n) !fe_accept |=> $stable(pulse_q));

  // Overrun count saturates and never wraps
  mark_overrun_saturate_a :
  assert property (@(posedge fe_clk_i) disable iff (!fe_rst_n)
      mark_overruns_q == OverrunMax && !mark_send |=> mark_overruns_q == OverrunMax);
`endif

endmodule
