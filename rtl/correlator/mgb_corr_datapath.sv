// Correlator datapath
//
// We take each joined group of code bits and ring samples from mgb_corr_join,
// give every lane its own carrier phase, and pass the top bits of the lane
// phases to mgb_corr_wipe, which returns a closing and an opening partial
// sum per tap split at the integration boundary lane. The accumulators, integration
// counters and measurement latch are kept here, and each visit leaves its
// outcome in the result registers of its slot.
module mgb_corr_datapath
  import mgb_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg,
    parameter type ring_req_t = mgb_ring_req_t,
    parameter type ring_rsp_t = mgb_ring_rsp_t,
    parameter type cg_group_t = mgb_cg_group_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Visit slots
    input mgb_corr_visit_t [    VisitSlots-1:0] slot_i,
    input logic            [    VisitSlots-1:0] slot_valid_i,
    input logic                                 slot_free_valid_i,
    input logic            [VisitSlotWidth-1:0] slot_free_index_i,

    // Sample ring
    output logic                      ring_req_valid_o,
    input  logic                      ring_req_ready_i,
    output ring_req_t                 ring_req_o,
    input  logic                      ring_rsp_valid_i,
    input  ring_rsp_t                 ring_rsp_i,
    output logic                      release_valid_o,
    output logic      [SlotWidth-1:0] release_slot_o,

    // Code generator groups
    input  logic      cg_group_valid_i,
    output logic      cg_group_ready_o,
    input  cg_group_t cg_group_i,

    // Visit outcome
    output mgb_corr_result_t [VisitSlots-1:0] result_o,
    output logic             [VisitSlots-1:0] done_o
);

  localparam int unsigned PartWidth = 11;
  localparam int unsigned SplitWidth = 4;
  localparam int unsigned Components = 2;
  localparam int unsigned TablePhaseWidth = 12;
  localparam logic [SplitWidth-1:0] NoSplit = SplitWidth'(Lanes);

  typedef logic signed [PartWidth-1:0] part_t;
  typedef logic [VisitSlotWidth-1:0] slot_index_t;

  // Accumulator control carried to the last stage
  typedef struct packed {
    slot_index_t slot;
    logic        first;
    logic        last;
    logic        boundary;
    logic        dump;
    logic        closing;
    logic        lost;
    logic        clean_head;
  } control_t;

  localparam logic signed [AccWidth:0] AccMax = {2'b00, {(AccWidth - 1) {1'b1}}};
  localparam logic signed [AccWidth:0] AccMin = {2'b11, {(AccWidth - 1) {1'b0}}};

  function automatic logic [AccWidth-1:0] clamp(input logic signed [AccWidth:0] sum,
                                                output logic clamped);
    logic [AccWidth-1:0] result;
    clamped = (sum > AccMax) || (sum < AccMin);
    if (sum > AccMax) begin
      result = AccMax[AccWidth-1:0];
    end else if (sum < AccMin) begin
      result = AccMin[AccWidth-1:0];
    end else begin
      result = sum[AccWidth-1:0];
    end
    return result;
  endfunction

  // Ring reads and the join of code groups
  logic join_fire;
  logic join_end;
  slot_index_t join_slot;
  logic [GroupWidth-1:0] join_group;
  mgb_sample_t [Lanes-1:0] join_samples;

  mgb_corr_join #(
      .Cfg       (Cfg),
      .ring_req_t(ring_req_t),
      .ring_rsp_t(ring_rsp_t)
  ) u_join (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_i           (slot_i),
      .slot_valid_i     (slot_valid_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_index_i(slot_free_index_i),
      .ring_req_valid_o (ring_req_valid_o),
      .ring_req_ready_i (ring_req_ready_i),
      .ring_req_o       (ring_req_o),
      .ring_rsp_valid_i (ring_rsp_valid_i),
      .ring_rsp_i       (ring_rsp_i),
      .release_valid_o  (release_valid_o),
      .release_slot_o   (release_slot_o),
      .cg_group_valid_i (cg_group_valid_i),
      .cg_group_ready_o (cg_group_ready_o),
      .cg_group_last_i  (cg_group_i.last),
      .join_fire_o      (join_fire),
      .join_end_o       (join_end),
      .join_slot_o      (join_slot),
      .join_group_o     (join_group),
      .join_samples_o   (join_samples)
  );

  // Stage 1 input: joined group
  logic s1_valid_q;
  slot_index_t s1_slot_q;
  logic s1_first_q;
  logic s1_last_q;
  logic s1_token_q;
  logic [GroupWidth-1:0] s1_group_q;
  mgb_sample_t [Lanes-1:0] s1_samples_q;
  logic [NumTaps-1:0][Lanes-1:0] s1_replica_q;
  logic s1_epoch_q;
  logic [LaneWidth-1:0] s1_epoch_lane_q;
  logic s1_cg_latch_q;
  logic [CodeIndexWidth-1:0] s1_code_index_q;
  logic [CodeFracWidth-1:0] s1_code_frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_slot_q <= '0;
      s1_first_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_token_q <= 1'b0;
      s1_group_q <= '0;
      s1_epoch_q <= 1'b0;
      s1_epoch_lane_q <= '0;
      s1_cg_latch_q <= 1'b0;
    end else begin
      s1_valid_q <= join_fire;
      if (join_fire) begin
        s1_slot_q <= join_slot;
        s1_first_q <= !slot_i[join_slot].stream || join_group == '0;
        s1_last_q <= join_end;
        s1_token_q <= !slot_i[join_slot].stream;
        s1_group_q <= join_group;
        s1_epoch_q <= slot_i[join_slot].stream && cg_group_i.epoch;
        s1_epoch_lane_q <= cg_group_i.epoch_lane;
        s1_cg_latch_q <= slot_i[join_slot].stream && cg_group_i.latch;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_fire) begin
      s1_samples_q <= join_samples;
      s1_replica_q <= cg_group_i.replica;
      s1_code_index_q <= cg_group_i.latch_code_index;
      s1_code_frac_q <= cg_group_i.latch_code_frac;
    end
  end

  // Stage 1: lane phases and integration boundaries
  logic [IntCountWidth-1:0] count_q;
  logic [PeriodIndexWidth-1:0] period_q;
  logic accumulating_q;
  logic boundary_seen_q;
  logic error_q;
  logic [31:0] phase_low_q;

  logic [IntCountWidth-1:0] count_now;
  logic [PeriodIndexWidth-1:0] period_now;
  logic accumulating_now;
  logic boundary_seen_now;
  logic error_now;
  logic [31:0] phase_now;
  logic [IntCountWidth-1:0] count_next;
  logic [PeriodIndexWidth-1:0] period_next;
  logic boundary;
  logic first_boundary;
  logic second_boundary;
  logic [32:0] phase_step;
  logic [Lanes-1:0][32:0] lane_phase;
  logic latch_group;
  logic [LaneWidth-1:0] latch_lane;
  logic latch_after_epoch;
  logic s1_work;

  assign s1_work = s1_valid_q && !s1_token_q;
  assign count_now = s1_first_q ? slot_i[s1_slot_q].int_count : count_q;
  assign period_now = s1_first_q ? slot_i[s1_slot_q].period_index : period_q;
  assign accumulating_now = s1_first_q ? slot_i[s1_slot_q].accumulating : accumulating_q;
  assign boundary_seen_now = s1_first_q ? 1'b0 : boundary_seen_q;
  assign error_now = s1_first_q ? 1'b0 : error_q;
  assign phase_now = s1_first_q ? slot_i[s1_slot_q].carrier_phase[31:0] : phase_low_q;

  assign boundary = s1_epoch_q && (count_now == IntCountWidth'(1));
  assign first_boundary = boundary && !boundary_seen_now && !error_now;
  assign second_boundary = boundary && boundary_seen_now && !error_now;
  assign period_next = s1_epoch_q ? period_now + 1'b1 : period_now;
  assign count_next = !s1_epoch_q ? count_now : boundary ? slot_i[s1_slot_q].int_periods :
      count_now - 1'b1;

  assign phase_step = {1'b0, phase_now} + {1'b0, slot_i[s1_slot_q].carrier_rate[28:0], 3'b000};
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_phase[lane] = {1'b0, phase_now} + {1'b0, slot_i[s1_slot_q].lane_step[lane][31:0]};
    end
  end

  assign latch_lane = slot_i[s1_slot_q].latch_offset[LaneWidth-1:0];
  assign latch_group = s1_work && slot_i[s1_slot_q].latch &&
      (slot_i[s1_slot_q].latch_offset[BlockOffsetWidth-1:LaneWidth] == s1_group_q);
  assign latch_after_epoch = s1_epoch_q && (s1_epoch_lane_q <= latch_lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      period_q <= '0;
      accumulating_q <= 1'b0;
      boundary_seen_q <= 1'b0;
      error_q <= 1'b0;
      phase_low_q <= '0;
    end else if (s1_work) begin
      count_q <= count_next;
      period_q <= period_next;
      accumulating_q <= accumulating_now || first_boundary;
      boundary_seen_q <= boundary_seen_now || boundary;
      error_q <= error_now || second_boundary;
      phase_low_q <= phase_step[31:0];
    end
  end

  // Stage 2 input
  logic s2_valid_q;
  logic s2_token_q;
  logic s2_first_q;
  logic s2_last_q;
  slot_index_t s2_slot_q;
  logic s2_carry_q;
  logic [31:0] s2_end_low_q;
  logic s2_latch_q;
  logic [31:0] s2_latch_low_q;
  logic s2_latch_carry_q;
  logic [2:0] s2_latch_step_q;
  logic [GroupWidth-1:0] s2_group_q;
  logic [BlockOffsetWidth-1:0] s2_block_dither_q;
  logic [Lanes-1:0][TablePhaseWidth-1:0] s2_phase_q;
  mgb_sample_t [Lanes-1:0] s2_samples_q;
  logic [NumTaps-1:0][Lanes-1:0] s2_replica_q;
  logic [SplitWidth-1:0] s2_split_q;
  control_t s2_control_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_token_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q <= 1'b0;
      s2_slot_q <= '0;
      s2_latch_q <= 1'b0;
      s2_control_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_token_q <= s1_token_q;
      s2_first_q <= s1_first_q;
      s2_last_q <= s1_last_q;
      s2_slot_q <= s1_slot_q;
      s2_latch_q <= latch_group;
      s2_control_q.slot <= s1_slot_q;
      s2_control_q.first <= s1_first_q;
      s2_control_q.last <= s1_last_q;
      s2_control_q.boundary <= s1_work && first_boundary;
      s2_control_q.dump <= s1_work && first_boundary && accumulating_now;
      s2_control_q.closing <= s1_work && accumulating_now && !error_now && !second_boundary &&
          !slot_i[s1_slot_q].lost;
      s2_control_q.lost <= slot_i[s1_slot_q].lost || !s1_work || error_now || second_boundary;
      s2_control_q.clean_head <= s1_first_q && first_boundary && (s1_epoch_lane_q == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    s2_carry_q <= phase_step[32];
    s2_end_low_q <= phase_step[31:0];
    s2_latch_low_q <= lane_phase[latch_lane][31:0];
    s2_latch_carry_q <= lane_phase[latch_lane][32];
    s2_latch_step_q <= slot_i[s1_slot_q].lane_step[latch_lane][LaneStepWidth-1:32];
    s2_group_q <= s1_group_q;
    s2_block_dither_q <= slot_i[s1_slot_q].block_dither;
    for (int lane = 0; lane < Lanes; lane++) begin
      s2_phase_q[lane] <= lane_phase[lane][31-:TablePhaseWidth];
    end
    s2_samples_q <= s1_samples_q;
    s2_replica_q <= s1_replica_q;
    s2_split_q   <= first_boundary ? SplitWidth'(s1_epoch_lane_q) : NoSplit;
  end

  // Stage 2: phase high word, sine and cosine, products
  logic [31:0] phase_high_q;
  logic [31:0] phase_high_now;
  logic [31:0] phase_high_next;
  logic [31:0] latch_high;

  assign phase_high_now = s2_first_q ? slot_i[s2_slot_q].carrier_phase[63:32] : phase_high_q;
  assign phase_high_next = phase_high_now + {{29{slot_i[s2_slot_q].carrier_rate[31]}},
                                             slot_i[s2_slot_q].carrier_rate[31:29]} + 32'(s2_carry_q);
  assign latch_high = phase_high_now + {{29{s2_latch_step_q[2]}}, s2_latch_step_q} +
      32'(s2_latch_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_high_q <= '0;
    end else if (s2_valid_q && !s2_token_q) begin
      phase_high_q <= phase_high_next;
    end
  end

  // Stages 2 to 5: wipe-off and tap sums
  logic s6_valid;
  control_t s6_control;
  part_t [NumTaps-1:0][Components-1:0] s6_closing;
  part_t [NumTaps-1:0][Components-1:0] s6_opening;

  mgb_corr_wipe #(
      .control_t (control_t),
      .SplitWidth(SplitWidth),
      .PartWidth (PartWidth)
  ) u_wipe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (s2_valid_q),
      .control_i     (s2_control_q),
      .group_i       (s2_group_q),
      .block_dither_i(s2_block_dither_q),
      .phase_i       (s2_phase_q),
      .samples_i     (s2_samples_q),
      .replica_i     (s2_replica_q),
      .split_i       (s2_split_q),
      .valid_o       (s6_valid),
      .control_o     (s6_control),
      .closing_o     (s6_closing),
      .opening_o     (s6_opening)
  );

  // Stage 6: saturating accumulators
  logic [NumTaps-1:0][Components-1:0][AccWidth-1:0] acc_q;
  logic saturated_q;
  logic invalid_q;
  logic [NumTaps-1:0][Components-1:0][AccWidth-1:0] acc_now;
  logic [NumTaps-1:0][Components-1:0][AccWidth-1:0] acc_closed;
  logic [NumTaps-1:0][Components-1:0][AccWidth-1:0] acc_next;
  logic [NumTaps-1:0][Components-1:0] clamped;
  logic saturated_now;
  logic invalid_now;
  logic saturated_closed;
  logic saturated_next;
  logic invalid_next;
  logic s6_work;

  assign s6_work = s6_valid && slot_i[s6_control.slot].stream;
  assign saturated_now = s6_control.first ? slot_i[s6_control.slot].int_saturated : saturated_q;
  // An integration that closes on sample 0 of a lost block holds none of it
  assign invalid_now = s6_control.first ? (slot_i[s6_control.slot].int_invalid ||
      (slot_i[s6_control.slot].lost && !s6_control.clean_head)) : invalid_q;

  always_comb begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      acc_now[tap][0] = slot_i[s6_control.slot].fresh ? '0 : slot_i[s6_control.slot].acc[tap].i;
      acc_now[tap][1] = slot_i[s6_control.slot].fresh ? '0 : slot_i[s6_control.slot].acc[tap].q;
      for (int component = 0; component < Components; component++) begin
        logic signed [AccWidth:0] sum;
        if (!s6_control.first) begin
          acc_now[tap][component] = acc_q[tap][component];
        end
        sum = (AccWidth + 1)'(signed'(acc_now[tap][component])) +
            (AccWidth + 1)'(s6_closing[tap][component]);
        acc_closed[tap][component] = clamp(sum, clamped[tap][component]);
        if (!s6_control.closing) begin
          acc_closed[tap][component] = acc_now[tap][component];
          clamped[tap][component] = 1'b0;
        end
        if (s6_control.boundary) begin
          acc_next[tap][component] = s6_control.lost ? '0 : AccWidth'(s6_opening[tap][component]);
        end else begin
          acc_next[tap][component] = acc_closed[tap][component];
        end
      end
    end
  end

  assign saturated_closed = saturated_now || (|clamped);
  assign saturated_next = s6_control.boundary ? 1'b0 : saturated_closed;
  assign invalid_next = s6_control.boundary ? slot_i[s6_control.slot].lost : invalid_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      saturated_q <= 1'b0;
      invalid_q <= 1'b0;
    end else if (s6_work) begin
      acc_q <= acc_next;
      saturated_q <= saturated_next;
      invalid_q <= invalid_next;
    end
  end

  // Result registers
  logic [VisitSlots-1:0] dump_q;
  logic [VisitSlots-1:0] meas_q;
  logic [VisitSlots-1:0] error_flag_q;
  logic [VisitSlots-1:0] done_q;
  mgb_corr_result_t [VisitSlots-1:0] result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_q <= '0;
      meas_q <= '0;
      error_flag_q <= '0;
      done_q <= '0;
    end else begin
      if (s1_valid_q && s1_first_q) begin
        dump_q[s1_slot_q] <= 1'b0;
        meas_q[s1_slot_q] <= 1'b0;
        error_flag_q[s1_slot_q] <= 1'b0;
      end
      if (latch_group) begin
        meas_q[s1_slot_q] <= 1'b1;
      end
      if (s1_work && second_boundary) begin
        error_flag_q[s1_slot_q] <= 1'b1;
      end
      if (s6_work && s6_control.dump) begin
        dump_q[s6_control.slot] <= 1'b1;
      end
      if (s6_valid && s6_control.last) begin
        done_q[s6_control.slot] <= 1'b1;
      end
      if (slot_free_valid_i) begin
        done_q[slot_free_index_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // Boundary sample and counters
    if (s1_work && first_boundary && accumulating_now) begin
      result_q[s1_slot_q].dump_offset <= {s1_group_q, s1_epoch_lane_q};
      result_q[s1_slot_q].dump_period_index <= period_next;
    end

    // Measurement latch
    if (latch_group) begin
      result_q[s1_slot_q].meas_code_index <= s1_code_index_q;
      result_q[s1_slot_q].meas_code_frac <= s1_code_frac_q;
      result_q[s1_slot_q].meas_period_index <= latch_after_epoch ? period_next : period_now;
      result_q[s1_slot_q].meas_int_count <= latch_after_epoch ? count_next : count_now;
      result_q[s1_slot_q].meas_accumulating <= accumulating_now ||
          (latch_after_epoch && first_boundary);
    end
    if (s2_latch_q) begin
      result_q[s2_slot_q].meas_phase <= {latch_high, s2_latch_low_q};
    end

    // Channel state after the visit
    if (s1_work && s1_last_q) begin
      result_q[s1_slot_q].end_int_count <= count_next;
      result_q[s1_slot_q].end_period_index <= period_next;
      result_q[s1_slot_q].end_accumulating <= accumulating_now || first_boundary;
    end
    if (s2_valid_q && !s2_token_q && s2_last_q) begin
      result_q[s2_slot_q].end_phase <= {phase_high_next, s2_end_low_q};
    end

    // Dump values and the open integration
    if (s6_work && s6_control.dump) begin
      for (int tap = 0; tap < NumTaps; tap++) begin
        result_q[s6_control.slot].dump_acc[tap].i <= acc_closed[tap][0];
        result_q[s6_control.slot].dump_acc[tap].q <= acc_closed[tap][1];
      end
      result_q[s6_control.slot].dump_flags <= {5'd0, 1'b0, saturated_closed, invalid_now};
    end
    if (s6_work && s6_control.last) begin
      for (int tap = 0; tap < NumTaps; tap++) begin
        result_q[s6_control.slot].end_acc[tap].i <= acc_next[tap][0];
        result_q[s6_control.slot].end_acc[tap].q <= acc_next[tap][1];
      end
      result_q[s6_control.slot].end_saturated <= saturated_next;
      result_q[s6_control.slot].end_invalid   <= invalid_next;
    end
  end

  always_comb begin
    result_o = result_q;
    for (int slot = 0; slot < VisitSlots; slot++) begin
      result_o[slot].dump  = dump_q[slot];
      result_o[slot].meas  = meas_q[slot];
      result_o[slot].error = error_flag_q[slot];
    end
  end

  assign done_o = done_q;

`ifndef SYNTHESIS
  // The code generator latch agrees with the tagged offset
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_work && slot_i[s1_slot_q].latch |-> s1_cg_latch_q == latch_group);

  // Slots finish in order and only once
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s6_valid && s6_control.last |-> !done_q[s6_control.slot]);

  // A finished visit has dumped only if it streams and started accumulating.
  // A commit's visit starts with accumulating clear, so this keeps its dumps
  // to the truncated one, and the formal stand-in of this module assumes it.
  for (genvar slot = 0; slot < VisitSlots; slot++) begin : gen_dump_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     done_q[slot] && dump_q[slot] |->
                     slot_i[slot].stream && slot_i[slot].accumulating);
  end
`endif

endmodule
