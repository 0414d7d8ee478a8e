// Code NCO and tap positions, one group of eight lanes per cycle
//
// The first stage adds the lane multiples of the rate to the group's code
// fraction, which gives each lane's chip carry and fraction. The second
// stage runs the chip index against the code length to find the epoch lane,
// and turns each tap offset into a chip position inside the window (counted
// from the chip behind the prompt of lane 0) and a subcarrier bit.
module mgb_codegen_phase #(
    parameter int unsigned Slots = 2,
    parameter type visit_t = mgb_pkg::mgb_cg_visit_t,
    parameter type stage_t = mgb_pkg::mgb_cg_stage_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  visit_t [Slots-1:0] visit_i,
    input  logic               start_valid_i,
    input  logic               start_slot_i,
    output logic               start_ready_o,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output stage_t             out_o
);

  import mgb_pkg::*;

  localparam int unsigned CarryWidth = 4;
  localparam int unsigned SumWidth = CodeFracWidth + CarryWidth;

  // First stage
  logic s0_valid_q;
  logic s0_slot_q;
  logic [GroupWidth-1:0] s0_group_q;
  logic [CodeFracWidth-1:0] s0_frac_q;
  logic [Lanes-1:0][CodeRateWidth+3:0] s0_multiple_q;
  logic s0_latch_on_q;
  logic [BlockOffsetWidth-1:0] s0_latch_offset_q;
  logic s0_start;
  logic s0_advance;
  logic s0_last;
  logic [Lanes-1:0][SumWidth-1:0] lane_sum;
  logic [LaneWidth-1:0] s0_latch_lane;
  logic s0_latch;
  logic [CodeFracWidth-1:0] s0_latch_frac;

  // Second stage
  logic s1_valid_q;
  logic s1_slot_q;
  logic s1_first_q;
  logic s1_last_q;
  logic [Lanes:1][CarryWidth-1:0] s1_carry_q;
  logic [Lanes-1:0][7:0] s1_top_q;
  logic s1_latch_q;
  logic [LaneWidth-1:0] s1_latch_lane_q;
  logic [CodeFracWidth-1:0] s1_latch_frac_q;
  logic [CodeFracWidth-1:0] s1_next_frac_q;
  logic s1_advance;

  // Integer phase of the group after the one in the second stage
  logic [CodeIndexWidth-1:0] index_q;
  logic [CodeIndexWidth-1:0] distance_q;

  stage_t stage_d;
  logic [CodeIndexWidth-1:0] index_next;
  logic [CodeIndexWidth-1:0] distance_next;

  assign s1_advance = s1_valid_q && (!out_valid_o || out_ready_i);
  assign s0_advance = s0_valid_q && (!s1_valid_q || s1_advance);
  assign s0_last = (s0_group_q == GroupWidth'(BlockGroups - 1));
  assign start_ready_o = !s0_valid_q || (s0_advance && s0_last);

  // Lane fractions
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_sum[i] = SumWidth'(s0_frac_q) + SumWidth'(s0_multiple_q[i]);
    end
  end

  assign s0_latch = s0_latch_on_q &&
      (s0_group_q == s0_latch_offset_q[BlockOffsetWidth-1:LaneWidth]);
  assign s0_latch_lane = s0_latch_offset_q[LaneWidth-1:0];

  always_comb begin
    s0_latch_frac = s0_frac_q;
    for (int i = 1; i < Lanes; i++) begin
      if (s0_latch_lane == LaneWidth'(i)) begin
        s0_latch_frac = lane_sum[i-1][CodeFracWidth-1:0];
      end
    end
  end

  // The visit constants of the first stage are copied when its slot starts,
  // so the lane adds do not go through the slot select.
  assign s0_start = !(s0_valid_q && !s0_last && s0_advance) && start_ready_o && start_valid_i;

  always_ff @(posedge clk_i) begin
    if (s0_start) begin
      s0_multiple_q <= visit_i[start_slot_i].multiple;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_slot_q <= 1'b0;
      s0_group_q <= '0;
      s0_frac_q <= '0;
      s0_latch_on_q <= 1'b0;
      s0_latch_offset_q <= '0;
    end else begin
      if (s0_start) begin
        s0_latch_on_q <= visit_i[start_slot_i].latch;
        s0_latch_offset_q <= visit_i[start_slot_i].latch_offset;
      end
      if (s0_valid_q && !s0_last && s0_advance) begin
        s0_group_q <= s0_group_q + 1'b1;
        s0_frac_q  <= lane_sum[Lanes-1][CodeFracWidth-1:0];
      end else if (start_ready_o) begin
        s0_valid_q <= start_valid_i;
        if (start_valid_i) begin
          s0_slot_q  <= start_slot_i;
          s0_group_q <= '0;
          s0_frac_q  <= visit_i[start_slot_i].frac;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s0_advance) begin
      s1_valid_q <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_advance) begin
      s1_slot_q  <= s0_slot_q;
      s1_first_q <= (s0_group_q == '0);
      s1_last_q  <= s0_last;
      for (int i = 1; i <= Lanes; i++) begin
        s1_carry_q[i] <= lane_sum[i-1][SumWidth-1:CodeFracWidth];
      end
      s1_top_q[0] <= s0_frac_q[CodeFracWidth-1-:8];
      for (int i = 1; i < Lanes; i++) begin
        s1_top_q[i] <= lane_sum[i-1][CodeFracWidth-1-:8];
      end
      s1_latch_q <= s0_latch;
      s1_latch_lane_q <= s0_latch_lane;
      s1_latch_frac_q <= s0_latch_frac;
      s1_next_frac_q <= lane_sum[Lanes-1][CodeFracWidth-1:0];
    end
  end

  // Epoch and integer phase
  logic [CodeIndexWidth-1:0] index_cur;
  logic [CodeIndexWidth-1:0] distance_cur;
  logic [Lanes-1:0][CarryWidth-1:0] carry;
  logic [Lanes-1:0] past_end;
  logic epoch;
  logic [LaneWidth-1:0] epoch_lane;
  logic near_end;
  logic [CarryWidth-1:0] distance_small;

  assign index_cur = s1_first_q ? visit_i[s1_slot_q].index : index_q;
  assign distance_cur = s1_first_q ? visit_i[s1_slot_q].distance : distance_q;
  assign near_end = (distance_cur < CodeIndexWidth'(Lanes));
  assign distance_small = distance_cur[CarryWidth-1:0];

  always_comb begin
    carry[0] = '0;
    for (int i = 1; i < Lanes; i++) begin
      carry[i] = s1_carry_q[i];
    end
    for (int i = 0; i < Lanes; i++) begin
      past_end[i] = near_end && (carry[i] >= distance_small);
    end
    epoch = past_end[Lanes-1];
    epoch_lane = '0;
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (past_end[i]) begin
        epoch_lane = LaneWidth'(i);
      end
    end
  end

  always_comb begin
    if (epoch) begin
      index_next = CodeIndexWidth'(s1_carry_q[Lanes] - distance_small);
      distance_next = visit_i[s1_slot_q].length + CodeIndexWidth'(distance_small) -
          CodeIndexWidth'(s1_carry_q[Lanes]);
    end else begin
      index_next = index_cur + CodeIndexWidth'(s1_carry_q[Lanes]);
      distance_next = distance_cur - CodeIndexWidth'(s1_carry_q[Lanes]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      distance_q <= '0;
    end else if (s1_advance) begin
      index_q <= index_next;
      distance_q <= distance_next;
    end
  end

  // Taps, subcarrier and latch
  always_comb begin
    logic [CarryWidth-1:0] latch_carry;
    stage_d = '0;
    stage_d.slot = s1_slot_q;
    stage_d.last = s1_last_q;
    stage_d.need = s1_carry_q[Lanes-1] + 4'd3;
    stage_d.advance = s1_carry_q[Lanes];
    stage_d.epoch = epoch;
    stage_d.epoch_lane = epoch ? epoch_lane : '0;
    for (int i = 0; i < Lanes; i++) begin
      logic [8:0] scaled;
      scaled = 9'(visit_i[s1_slot_q].boc_k) * 9'(s1_top_q[i]);
      for (int t = 0; t < NumTaps; t++) begin
        logic signed [10:0] shifted;
        logic signed [2:0] whole;
        logic sub_bit;
        shifted = $signed({3'b000, s1_top_q[i]}) + 11'(visit_i[s1_slot_q].tap_offset[t]);
        whole = 3'(shifted >>> 8);
        stage_d.chip_select[t][i] = 4'(carry[i]) + 4'd1 + 4'(whole);
        sub_bit = 1'((scaled + visit_i[s1_slot_q].boc_offset[t]) >> 8);
        stage_d.subcarrier[t][i] = (visit_i[s1_slot_q].boc_k != '0) &&
            (sub_bit ^ (visit_i[s1_slot_q].boc_k[0] & whole[0]));
      end
    end
    latch_carry   = carry[s1_latch_lane_q];
    stage_d.latch = s1_latch_q;
    if (s1_latch_q) begin
      stage_d.latch_frac = s1_latch_frac_q;
      if (past_end[s1_latch_lane_q]) begin
        stage_d.latch_index = CodeIndexWidth'(latch_carry - distance_small);
      end else begin
        stage_d.latch_index = index_cur + CodeIndexWidth'(latch_carry);
      end
    end
    stage_d.next_epoch = (distance_next == '0);
    stage_d.next_index = stage_d.next_epoch ? '0 : index_next;
    stage_d.next_frac  = s1_next_frac_q;
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else if (s1_advance) begin
      out_valid_o <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      out_o <= stage_d;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // One wrap at most per group: after an epoch the chip index stays below
  // the code length, and without one the distance never goes negative.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && epoch |-> s1_carry_q[Lanes] >= distance_small);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && !epoch |-> distance_cur >= CodeIndexWidth'(s1_carry_q[Lanes]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q |-> distance_cur <= visit_i[s1_slot_q].length);
`endif

endmodule
