// Correlator datapath
//
// We join each code generator group with its ring word, give every lane its
// own carrier phase, wipe the samples off and sum them per tap into a closing
// and an opening partial sum split at the integration boundary lane. The
// accumulators, integration counters and measurement latch are kept here, and
// each visit leaves its outcome in the result registers of its slot.
module mgb_corr_datapath
  import mgb_pkg::*;
#(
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

  localparam int unsigned RingDepth = 4;
  localparam int unsigned OutstandingWidth = 3;
  localparam int unsigned LevelWidth = 5;
  localparam int unsigned ProductWidth = 8;
  localparam int unsigned WipeWidth = 8;
  localparam int unsigned PairWidth = 9;
  localparam int unsigned PartWidth = 11;
  localparam int unsigned SplitWidth = 4;
  localparam int unsigned Components = 2;
  localparam logic [GroupWidth-1:0] LastGroup = GroupWidth'(BlockGroups - 1);
  localparam logic [SplitWidth-1:0] NoSplit = SplitWidth'(Lanes);

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [WipeWidth-1:0] wipe_t;
  typedef logic signed [PairWidth-1:0] pair_t;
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

  typedef struct packed {
    control_t                      control;
    mgb_sample_t [Lanes-1:0]       samples;
    logic [NumTaps-1:0][Lanes-1:0] replica;
    logic [SplitWidth-1:0]         split;
  } join_t;

  function automatic logic signed [2:0] sine(input logic [3:0] k);
    unique case (k)
      4'd0, 4'd7: return 3'sd1;
      4'd1, 4'd2, 4'd5, 4'd6: return 3'sd2;
      4'd3, 4'd4: return 3'sd3;
      4'd8, 4'd15: return -3'sd1;
      4'd9, 4'd10, 4'd13, 4'd14: return -3'sd2;
      default: return -3'sd3;
    endcase
  endfunction

  function automatic logic signed [2:0] cosine(input logic [3:0] k);
    return sine(k + 4'd4);
  endfunction

  function automatic logic signed [LevelWidth-1:0] level(input sample_code_t code);
    return {code, 1'b1};
  endfunction

  function automatic product_t scale(input logic signed [LevelWidth-1:0] value,
                                     input logic signed [2:0] factor);
    return product_t'(value) * product_t'(factor);
  endfunction

  localparam logic signed [AccWidth:0] AccMax = {2'b00, {(AccWidth - 1) {1'b1}}};
  localparam logic signed [AccWidth:0] AccMin = {2'b11, {(AccWidth - 1) {1'b0}}};

  function automatic logic [AccWidth-1:0] clamp(input logic signed [AccWidth:0] sum,
                                                output logic clamped);
    clamped = (sum > AccMax) || (sum < AccMin);
    if (sum > AccMax) begin
      return AccMax[AccWidth-1:0];
    end else if (sum < AccMin) begin
      return AccMin[AccWidth-1:0];
    end
    return sum[AccWidth-1:0];
  endfunction

  // Ring requests
  slot_index_t request_slot_q;
  logic [GroupWidth-1:0] request_group_q;
  logic [VisitSlots-1:0] requested_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic request_active;
  logic request_reads;
  logic request_fire;
  logic ring_pop;
  logic ring_out_valid;
  ring_rsp_t ring_out;
  logic ring_in_ready;
  logic [$clog2(RingDepth + 1)-1:0] ring_level;

  assign request_active = slot_valid_i[request_slot_q] && !requested_q[request_slot_q];
  assign request_reads = slot_i[request_slot_q].stream && slot_i[request_slot_q].block_ready;
  assign ring_req_valid_o = request_active && request_reads &&
      (outstanding_q < OutstandingWidth'(RingDepth));
  assign ring_req_o.addr = {slot_i[request_slot_q].ring_slot, request_group_q};
  assign request_fire = ring_req_valid_o && ring_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_slot_q <= '0;
      request_group_q <= '0;
      requested_q <= '0;
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(request_fire) -
          OutstandingWidth'(ring_pop);
      if (slot_free_valid_i) begin
        requested_q[slot_free_index_i] <= 1'b0;
      end
      if (request_fire) begin
        request_group_q <= request_group_q + 1'b1;
      end
      if ((request_fire && request_group_q == LastGroup) || (request_active && !request_reads)) begin
        requested_q[request_slot_q] <= 1'b1;
        request_slot_q <= request_slot_q + 1'b1;
      end
    end
  end

  mgb_fifo #(
      .data_t(ring_rsp_t),
      .Depth (RingDepth)
  ) u_ring_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ring_rsp_valid_i),
      .in_ready_o (ring_in_ready),
      .in_data_i  (ring_rsp_i),
      .out_valid_o(ring_out_valid),
      .out_ready_i(ring_pop),
      .out_data_o (ring_out),
      .level_o    (ring_level)
  );

  // Join of code groups and ring words
  slot_index_t join_slot_q;
  logic [GroupWidth-1:0] join_group_q;
  logic [VisitSlots-1:0] joined_q;
  logic join_active;
  logic join_needs_ring;
  logic join_fire;
  logic join_end;
  logic release_valid_q;
  logic [SlotWidth-1:0] release_slot_q;

  assign join_active = slot_valid_i[join_slot_q] && !joined_q[join_slot_q];
  assign join_needs_ring = slot_i[join_slot_q].block_ready;
  assign cg_group_ready_o = join_active && slot_i[join_slot_q].stream &&
      (!join_needs_ring || ring_out_valid);
  assign join_fire = join_active && (!slot_i[join_slot_q].stream || (cg_group_valid_i && cg_group_ready_o));
  assign ring_pop = join_fire && slot_i[join_slot_q].stream && join_needs_ring;
  assign join_end = join_fire && (!slot_i[join_slot_q].stream || join_group_q == LastGroup);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_slot_q <= '0;
      join_group_q <= '0;
      joined_q <= '0;
      release_valid_q <= 1'b0;
      release_slot_q <= '0;
    end else begin
      release_valid_q <= join_end && slot_i[join_slot_q].block_last && slot_i[join_slot_q].block_ready;
      release_slot_q <= slot_i[join_slot_q].ring_slot;
      if (slot_free_valid_i) begin
        joined_q[slot_free_index_i] <= 1'b0;
      end
      if (join_fire && slot_i[join_slot_q].stream) begin
        join_group_q <= join_group_q + 1'b1;
      end
      if (join_end) begin
        joined_q[join_slot_q] <= 1'b1;
        join_slot_q <= join_slot_q + 1'b1;
      end
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_slot_o  = release_slot_q;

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
        s1_slot_q <= join_slot_q;
        s1_first_q <= !slot_i[join_slot_q].stream || join_group_q == '0;
        s1_last_q <= join_end;
        s1_token_q <= !slot_i[join_slot_q].stream;
        s1_group_q <= join_group_q;
        s1_epoch_q <= slot_i[join_slot_q].stream && cg_group_i.epoch;
        s1_epoch_lane_q <= cg_group_i.epoch_lane;
        s1_cg_latch_q <= slot_i[join_slot_q].stream && cg_group_i.latch;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_fire) begin
      s1_samples_q <= join_needs_ring ? ring_out.samples : '0;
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
  logic [Lanes-1:0][3:0] s2_sector_q;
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
    for (int lane = 0; lane < Lanes; lane++) begin
      s2_sector_q[lane] <= lane_phase[lane][31:28];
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

  logic s3_valid_q;
  control_t s3_control_q;
  logic [SplitWidth-1:0] s3_split_q;
  logic [NumTaps-1:0][Lanes-1:0] s3_replica_q;
  product_t [Lanes-1:0] s3_i_cos_q;
  product_t [Lanes-1:0] s3_q_sin_q;
  product_t [Lanes-1:0] s3_q_cos_q;
  product_t [Lanes-1:0] s3_i_sin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q   <= 1'b0;
      s3_control_q <= '0;
    end else begin
      s3_valid_q   <= s2_valid_q;
      s3_control_q <= s2_control_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_split_q   <= s2_split_q;
    s3_replica_q <= s2_replica_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      s3_i_cos_q[lane] <= scale(level(s2_samples_q[lane].i), cosine(s2_sector_q[lane]));
      s3_q_sin_q[lane] <= scale(level(s2_samples_q[lane].q), sine(s2_sector_q[lane]));
      s3_q_cos_q[lane] <= scale(level(s2_samples_q[lane].q), cosine(s2_sector_q[lane]));
      s3_i_sin_q[lane] <= scale(level(s2_samples_q[lane].i), sine(s2_sector_q[lane]));
    end
  end

  // Stage 3: wipe-off
  logic s4_valid_q;
  control_t s4_control_q;
  logic [SplitWidth-1:0] s4_split_q;
  logic [NumTaps-1:0][Lanes-1:0] s4_replica_q;
  wipe_t [Components-1:0][Lanes-1:0] s4_wipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q   <= 1'b0;
      s4_control_q <= '0;
    end else begin
      s4_valid_q   <= s3_valid_q;
      s4_control_q <= s3_control_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_split_q   <= s3_split_q;
    s4_replica_q <= s3_replica_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      s4_wipe_q[0][lane] <= wipe_t'(s3_i_cos_q[lane]) + wipe_t'(s3_q_sin_q[lane]);
      s4_wipe_q[1][lane] <= wipe_t'(s3_q_cos_q[lane]) - wipe_t'(s3_i_sin_q[lane]);
    end
  end

  // Stage 4: replica sign and pair sums on each side of the split
  logic s5_valid_q;
  control_t s5_control_q;
  pair_t [NumTaps-1:0][Components-1:0][Lanes/2-1:0] s5_closing_q;
  pair_t [NumTaps-1:0][Components-1:0][Lanes/2-1:0] s5_opening_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q   <= 1'b0;
      s5_control_q <= '0;
    end else begin
      s5_valid_q   <= s4_valid_q;
      s5_control_q <= s4_control_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      for (int component = 0; component < Components; component++) begin
        for (int pair = 0; pair < Lanes / 2; pair++) begin
          pair_t closing_sum;
          pair_t opening_sum;
          closing_sum = '0;
          opening_sum = '0;
          for (int half = 0; half < 2; half++) begin
            int lane;
            pair_t value;
            lane  = 2 * pair + half;
            value = pair_t'(s4_wipe_q[component][lane]);
            if (s4_replica_q[tap][lane]) begin
              value = -value;
            end
            if (SplitWidth'(lane) < s4_split_q) begin
              closing_sum = closing_sum + value;
            end else begin
              opening_sum = opening_sum + value;
            end
          end
          s5_closing_q[tap][component][pair] <= closing_sum;
          s5_opening_q[tap][component][pair] <= opening_sum;
        end
      end
    end
  end

  // Stage 5: partial sums
  logic s6_valid_q;
  control_t s6_control_q;
  part_t [NumTaps-1:0][Components-1:0] s6_closing_q;
  part_t [NumTaps-1:0][Components-1:0] s6_opening_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q   <= 1'b0;
      s6_control_q <= '0;
    end else begin
      s6_valid_q   <= s5_valid_q;
      s6_control_q <= s5_control_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      for (int component = 0; component < Components; component++) begin
        part_t closing_sum;
        part_t opening_sum;
        closing_sum = '0;
        opening_sum = '0;
        for (int pair = 0; pair < Lanes / 2; pair++) begin
          closing_sum = closing_sum + part_t'(s5_closing_q[tap][component][pair]);
          opening_sum = opening_sum + part_t'(s5_opening_q[tap][component][pair]);
        end
        s6_closing_q[tap][component] <= closing_sum;
        s6_opening_q[tap][component] <= opening_sum;
      end
    end
  end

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

  assign s6_work = s6_valid_q && slot_i[s6_control_q.slot].stream;
  assign saturated_now = s6_control_q.first ? slot_i[s6_control_q.slot].int_saturated : saturated_q;
  // An integration that closes on sample 0 of a lost block holds none of it
  assign invalid_now = s6_control_q.first ? (slot_i[s6_control_q.slot].int_invalid ||
      (slot_i[s6_control_q.slot].lost && !s6_control_q.clean_head)) : invalid_q;

  always_comb begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      acc_now[tap][0] = slot_i[s6_control_q.slot].fresh ? '0 : slot_i[s6_control_q.slot].acc[tap].i;
      acc_now[tap][1] = slot_i[s6_control_q.slot].fresh ? '0 : slot_i[s6_control_q.slot].acc[tap].q;
      for (int component = 0; component < Components; component++) begin
        logic signed [AccWidth:0] sum;
        if (!s6_control_q.first) begin
          acc_now[tap][component] = acc_q[tap][component];
        end
        sum = (AccWidth + 1)'(signed'(acc_now[tap][component])) +
            (AccWidth + 1)'(s6_closing_q[tap][component]);
        acc_closed[tap][component] = clamp(sum, clamped[tap][component]);
        if (!s6_control_q.closing) begin
          acc_closed[tap][component] = acc_now[tap][component];
          clamped[tap][component] = 1'b0;
        end
        if (s6_control_q.boundary) begin
          acc_next[tap][component] = s6_control_q.lost ? '0 :
              AccWidth'(s6_opening_q[tap][component]);
        end else begin
          acc_next[tap][component] = acc_closed[tap][component];
        end
      end
    end
  end

  assign saturated_closed = saturated_now || (|clamped);
  assign saturated_next = s6_control_q.boundary ? 1'b0 : saturated_closed;
  assign invalid_next = s6_control_q.boundary ? slot_i[s6_control_q.slot].lost : invalid_now;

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
      if (s6_work && s6_control_q.dump) begin
        dump_q[s6_control_q.slot] <= 1'b1;
      end
      if (s6_valid_q && s6_control_q.last) begin
        done_q[s6_control_q.slot] <= 1'b1;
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
    if (s6_work && s6_control_q.dump) begin
      for (int tap = 0; tap < NumTaps; tap++) begin
        result_q[s6_control_q.slot].dump_acc[tap].i <= acc_closed[tap][0];
        result_q[s6_control_q.slot].dump_acc[tap].q <= acc_closed[tap][1];
      end
      result_q[s6_control_q.slot].dump_flags <= {5'd0, 1'b0, saturated_closed, invalid_now};
    end
    if (s6_work && s6_control_q.last) begin
      for (int tap = 0; tap < NumTaps; tap++) begin
        result_q[s6_control_q.slot].end_acc[tap].i <= acc_next[tap][0];
        result_q[s6_control_q.slot].end_acc[tap].q <= acc_next[tap][1];
      end
      result_q[s6_control_q.slot].end_saturated <= saturated_next;
      result_q[s6_control_q.slot].end_invalid   <= invalid_next;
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
  // Ring handshake holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ring_req_valid_o && !ring_req_ready_i |=>
                   ring_req_valid_o && $stable(
      ring_req_o
  ));

  // Ring reads only for a live slot of a ready block
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ring_req_valid_o |-> slot_valid_i[request_slot_q] && slot_i[request_slot_q].block_ready);

  // The response FIFO holds only requested words
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   OutstandingWidth'(ring_level) <= outstanding_q);

  // The response FIFO never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_rsp_valid_i |-> ring_in_ready);

  // Groups arrive in visit order, the last one flagged
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   join_fire && slot_i[join_slot_q].stream |->
                   cg_group_i.last == (join_group_q == LastGroup));

  // The code generator latch agrees with the tagged offset
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_work && slot_i[s1_slot_q].latch |-> s1_cg_latch_q == latch_group);

  // Slots finish in order and only once
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s6_valid_q && s6_control_q.last |-> !done_q[s6_control_q.slot]);
`endif

endmodule
