// Snapshot capture of the acquisition engine
//
// An armed capture watches the word stream for word 64B, then checks that
// every word follows the one before and passes the words through a small
// FIFO to a lane-serial boxcar. Each point is the sum of D sample levels,
// requantized by an arithmetic shift and a clamp to 4-bit codes, and four
// points make one word of the snapshot RAM. A gap, a late arm or a
// front-end restart ends the capture with an event.
module mgb_acq_capture
  import mgb_pkg::*;
  import mgb_acq_pkg::*;
#(
    parameter type word_t = mgb_pkg::mgb_word_t,
    parameter type cfg_t  = mgb_acq_pkg::mgb_acq_capture_cfg_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  word_valid_i,
    input word_t word_i,
    input logic  fe_restart_i,

    input logic arm_i,
    input cfg_t cfg_i,
    input logic cancel_i,

    output logic                                       armed_o,
    output logic                                       running_o,
    output logic                                       snapshot_valid_o,
    output mgb_capture_outcome_e                       outcome_o,
    output logic                 [BlockIndexWidth-1:0] snapshot_block_o,

    output logic                         ram_req_o,
    output logic [SnapshotAddrWidth-1:0] ram_addr_o,
    output logic [SnapshotWordWidth-1:0] ram_wdata_o,

    output logic                       event_valid_o,
    input  logic                       event_ready_i,
    output logic [                7:0] event_code_o,
    output logic [                7:0] event_flags_o,
    output logic [BlockIndexWidth-1:0] event_block_o,
    output logic [               63:0] event_detail_o
);

  localparam int unsigned FifoDepth = 2;
  localparam int unsigned LowWidth = 30;
  localparam int unsigned HighWidth = WordIndexWidth - LowWidth;
  localparam logic signed [BoxcarWidth-1:0] CodeMax = 7;
  localparam logic signed [BoxcarWidth-1:0] CodeMin = -8;

  typedef enum logic [1:0] {
    StateIdle    = 2'd0,
    StateArmed   = 2'd1,
    StateRunning = 2'd2
  } state_e;

  typedef logic signed [BoxcarWidth-1:0] boxcar_t;

  state_e state_q;
  cfg_t cfg_q;
  logic [BlockIndexWidth-1:0] start_block;
  logic [WordIndexWidth-1:0] start_word;

  // Arriving word
  logic word_valid_q;
  word_t word_q;
  logic [LowWidth-1:0] expected_low_q;
  logic low_wrap_q;
  logic [HighWidth-1:0] high_q;
  logic [HighWidth-1:0] high_next_q;
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q   <= 1'b0;
      word_q         <= '0;
      expected_low_q <= '0;
      low_wrap_q     <= 1'b0;
      high_q         <= '0;
      high_next_q    <= '0;
      seen_q         <= 1'b0;
    end else begin
      word_valid_q <= word_valid_i;
      if (word_valid_i) begin
        word_q <= word_i;
      end
      if (word_valid_q) begin
        expected_low_q <= word_q.index[LowWidth-1:0] + 1'b1;
        low_wrap_q     <= &word_q.index[LowWidth-1:0];
        high_q         <= word_q.index[WordIndexWidth-1-:HighWidth];
        high_next_q    <= word_q.index[WordIndexWidth-1-:HighWidth] + 1'b1;
        seen_q         <= 1'b1;
      end
      if (fe_restart_i) begin
        seen_q <= 1'b0;
      end
    end
  end

  // Index checks, split so that no compare is wider than 31 bits. The
  // expected index is kept as a low half and both candidates for the high
  // half, so no carry runs through all 61 bits.
  logic [HighWidth-1:0] expected_high;
  logic check_valid_q;
  word_t check_word_q;
  logic check_follows_q;
  logic check_start_q;
  logic check_high_above_q;
  logic check_high_equal_q;
  logic check_low_above_q;
  logic check_past;

  // A word checked in the cycle of an ARM is judged by the armed block, so
  // the start block follows the register until the capture leaves idle.
  assign start_block = (state_q == StateIdle) ? cfg_i.block : cfg_q.block;
  assign start_word = {start_block, 6'd0};
  assign expected_high = low_wrap_q ? high_next_q : high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q      <= 1'b0;
      check_word_q       <= '0;
      check_follows_q    <= 1'b0;
      check_start_q      <= 1'b0;
      check_high_above_q <= 1'b0;
      check_high_equal_q <= 1'b0;
      check_low_above_q  <= 1'b0;
    end else begin
      check_valid_q <= word_valid_q && !fe_restart_i;
      if (word_valid_q) begin
        check_word_q <= word_q;
        check_follows_q <= !seen_q || ((word_q.index[LowWidth-1:0] == expected_low_q) &&
            (word_q.index[WordIndexWidth-1-:HighWidth] == expected_high));
        check_start_q <= (word_q.index == start_word);
        check_high_above_q <= word_q.index[WordIndexWidth-1-:HighWidth] >
            start_word[WordIndexWidth-1-:HighWidth];
        check_high_equal_q <= word_q.index[WordIndexWidth-1-:HighWidth] ==
            start_word[WordIndexWidth-1-:HighWidth];
        check_low_above_q <= word_q.index[LowWidth-1:0] > start_word[LowWidth-1:0];
      end
    end
  end

  assign check_past = check_high_above_q || (check_high_equal_q && check_low_above_q);

  // Word FIFO to the boxcar
  logic fifo_push;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic fifo_flush;
  word_t fifo_word;
  logic [$clog2(FifoDepth+1)-1:0] fifo_level;

  mgb_fifo #(
      .data_t(word_t),
      .Depth (FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fifo_flush),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (check_word_q),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_word),
      .level_o    (fifo_level)
  );

  // Control
  logic start_capture;
  logic end_gap;
  logic end_overrun;
  logic end_late;
  logic end_complete;
  logic end_cancel;
  logic raise_event;
  logic [7:0] raise_code;
  logic [7:0] raise_flags;
  logic [BlockIndexWidth-1:0] raise_block;
  logic [63:0] raise_detail;
  logic point_done;
  logic [SnapshotPointWidth-1:0] point_q;
  logic valid_q;
  mgb_capture_outcome_e outcome_q;

  assign start_capture = (state_q == StateArmed) && check_valid_q && check_start_q;
  assign end_late = (state_q == StateArmed) && check_valid_q && !check_start_q && check_past &&
      check_follows_q;
  assign end_gap = check_valid_q && !check_follows_q &&
      ((state_q == StateRunning) || ((state_q == StateArmed) && check_past && !check_start_q));
  assign end_overrun = (state_q == StateRunning) && check_valid_q && check_follows_q &&
      (fifo_level == $bits(
      fifo_level
  )'(FifoDepth));
  assign end_complete = (state_q == StateRunning) && point_done &&
      (point_q == SnapshotPointWidth'(SnapshotPoints - 1));
  assign end_cancel = (state_q != StateIdle) && (cancel_i || fe_restart_i);
  // The start word is taken even after a gap, which lies before the snapshot
  assign fifo_push = (start_capture || ((state_q == StateRunning) && check_follows_q)) &&
      check_valid_q && fifo_ready && !end_cancel;
  assign fifo_flush = (state_q == StateIdle) || end_gap || end_overrun || end_complete ||
      end_cancel;

  always_comb begin
    raise_event  = 1'b0;
    raise_code   = EvCaptureAborted;
    raise_flags  = '0;
    raise_block  = cfg_q.block;
    raise_detail = 64'(check_word_q.index);
    if (fe_restart_i && (state_q != StateIdle)) begin
      raise_event = 1'b1;
      raise_code = EvCaptureCancelled;
      raise_flags[EventFlagFrontEnd] = 1'b1;
      raise_detail = '0;
    end else if (cancel_i) begin
      raise_event = 1'b0;
    end else if (end_late) begin
      raise_event = 1'b1;
      raise_code  = EvCaptureLate;
    end else if (end_gap || end_overrun) begin
      raise_event = 1'b1;
      raise_code  = EvCaptureAborted;
      raise_block = check_word_q.index[WordIndexWidth-1:6];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StateIdle;
      cfg_q     <= '0;
      valid_q   <= 1'b0;
      outcome_q <= CaptureNone;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (arm_i) begin
            state_q   <= StateArmed;
            cfg_q     <= cfg_i;
            valid_q   <= 1'b0;
            outcome_q <= CaptureNone;
          end
        end
        StateArmed: begin
          if (start_capture) begin
            state_q <= StateRunning;
          end
        end
        default: ;
      endcase
      if (end_complete) begin
        state_q   <= StateIdle;
        valid_q   <= 1'b1;
        outcome_q <= CaptureComplete;
      end
      if (end_late) begin
        state_q   <= StateIdle;
        outcome_q <= CaptureLate;
      end
      if (end_gap) begin
        state_q   <= StateIdle;
        outcome_q <= CaptureGap;
      end
      if (end_overrun) begin
        state_q   <= StateIdle;
        outcome_q <= CaptureOverrun;
      end
      if (end_cancel) begin
        state_q   <= StateIdle;
        outcome_q <= fe_restart_i ? CaptureRestart : CaptureCancelled;
      end
    end
  end

  // Event held until the record mux takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o  <= 1'b0;
      event_code_o   <= '0;
      event_flags_o  <= '0;
      event_block_o  <= '0;
      event_detail_o <= '0;
    end else begin
      if (event_valid_o && event_ready_i) begin
        event_valid_o <= 1'b0;
      end
      if (raise_event) begin
        event_valid_o  <= 1'b1;
        event_code_o   <= raise_code;
        event_flags_o  <= raise_flags;
        event_block_o  <= raise_block;
        event_detail_o <= raise_detail;
      end
    end
  end

  logic unused_index;
  assign unused_index = ^fifo_word.index;

  // Lane-serial boxcar
  logic busy_q;
  logic [LaneWidth-1:0] lane_q;
  mgb_sample_t [Lanes-1:0] lane_samples_q;
  logic [DecimationWidth-1:0] count_q;
  boxcar_t sum_i_q;
  boxcar_t sum_q_q;
  boxcar_t level_i;
  boxcar_t level_q;
  boxcar_t next_i;
  boxcar_t next_q;
  logic boxcar_run;

  assign boxcar_run = busy_q && (state_q == StateRunning);
  assign fifo_pop = fifo_valid && (!busy_q || (lane_q == LaneWidth'(Lanes - 1))) &&
      (state_q == StateRunning);
  assign level_i = boxcar_t'($signed({lane_samples_q[lane_q].i, 1'b1}));
  assign level_q = boxcar_t'($signed({lane_samples_q[lane_q].q, 1'b1}));
  assign next_i = sum_i_q + level_i;
  assign next_q = sum_q_q + level_q;

  logic sample_point;
  assign sample_point = boxcar_run && (count_q == cfg_q.decimation - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      lane_q         <= '0;
      lane_samples_q <= '0;
      count_q        <= '0;
      sum_i_q        <= '0;
      sum_q_q        <= '0;
    end else begin
      if (fifo_pop) begin
        busy_q         <= 1'b1;
        lane_samples_q <= fifo_word.samples;
        lane_q         <= '0;
      end else if (boxcar_run && (lane_q == LaneWidth'(Lanes - 1))) begin
        busy_q <= 1'b0;
      end else if (boxcar_run) begin
        lane_q <= lane_q + 1'b1;
      end
      if (boxcar_run) begin
        if (sample_point) begin
          count_q <= '0;
          sum_i_q <= '0;
          sum_q_q <= '0;
        end else begin
          count_q <= count_q + 1'b1;
          sum_i_q <= next_i;
          sum_q_q <= next_q;
        end
      end
      if (state_q != StateRunning) begin
        busy_q  <= 1'b0;
        count_q <= '0;
        sum_i_q <= '0;
        sum_q_q <= '0;
      end
    end
  end

  // Requantization and packing
  function automatic logic [SampleCodeWidth-1:0] requantize(
      input boxcar_t value, input logic [RequantShiftWidth-1:0] shift);
    boxcar_t scaled;
    logic [SampleCodeWidth-1:0] result;
    // The sum is one bit wider than the field, so k = 7 shifts by eight
    scaled = value >>> ((RequantShiftWidth + 1)'(shift) + 1'b1);
    if (scaled > CodeMax) begin
      result = SampleCodeWidth'(CodeMax);
    end else if (scaled < CodeMin) begin
      result = SampleCodeWidth'(CodeMin);
    end else begin
      result = scaled[SampleCodeWidth-1:0];
    end
    requantize = result;
  endfunction

  logic point_valid_q;
  boxcar_t point_i_q;
  boxcar_t point_q_q;
  logic [SnapshotWordWidth-9:0] pack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_q <= 1'b0;
      point_i_q     <= '0;
      point_q_q     <= '0;
    end else begin
      point_valid_q <= sample_point;
      if (sample_point) begin
        point_i_q <= next_i;
        point_q_q <= next_q;
      end
    end
  end

  logic [7:0] point_code;
  assign point_code = {requantize(point_i_q, cfg_q.shift), requantize(point_q_q, cfg_q.shift)};
  assign point_done = point_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_q <= '0;
      pack_q  <= '0;
    end else begin
      if (state_q != StateRunning) begin
        point_q <= '0;
      end else if (point_done) begin
        point_q <= point_q + 1'b1;
        pack_q  <= {point_code, pack_q[SnapshotWordWidth-9:8]};
      end
    end
  end

  assign ram_req_o = (state_q == StateRunning) && point_done && (point_q[1:0] == 2'd3);
  assign ram_addr_o = point_q[SnapshotPointWidth-1:2];
  assign ram_wdata_o = {point_code, pack_q};

  assign armed_o = (state_q == StateArmed);
  assign running_o = (state_q == StateRunning);
  assign snapshot_valid_o = valid_q;
  assign outcome_o = outcome_q;
  assign snapshot_block_o = cfg_q.block;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({word_valid_i, arm_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_i |-> state_q == StateIdle);
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_i |-> cfg_i.decimation != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o && !event_ready_i |=> event_valid_o && $stable(
      event_code_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) raise_event |-> !event_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {end_complete, end_late, end_gap, end_overrun}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop |-> fifo_valid);
  // The split checks agree with full-width compares against the armed block
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == StateArmed) && check_valid_q |->
      (check_start_q == (check_word_q.index == start_word)) &&
      (check_past == (check_word_q.index > start_word)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_capture && !end_cancel |-> fifo_push);
`endif

endmodule
