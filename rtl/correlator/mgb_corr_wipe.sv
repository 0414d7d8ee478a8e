// Correlator carrier wipe-off and tap sums
//
// We add each lane's dither (its reversed block offset XOR the visit's block
// term) to its phase, look up the 3-bit cosine and sine of the dithered
// phase, wipe the carrier off, and add the lanes per tap with the replica
// sign into a closing sum for lanes before the split and an opening sum for
// the rest. The stages run at one group per cycle with no stall, and the
// accumulator control rides along unchanged.
module mgb_corr_wipe
  import mgb_pkg::*;
#(
    parameter type control_t = logic,
    parameter int unsigned SplitWidth = 4,
    parameter int unsigned PartWidth = 11,
    localparam int unsigned Components = 2,
    localparam int unsigned IndexWidth = 5,
    localparam int unsigned DitherWidth = LaneWidth + GroupWidth,
    localparam int unsigned SpanWidth = 2,
    localparam int unsigned PhaseWidth = IndexWidth + DitherWidth - SpanWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Group with the top bits of its lane phases
    input logic                                          valid_i,
    input control_t                                      control_i,
    input logic        [ GroupWidth-1:0]                 group_i,
    input logic        [DitherWidth-1:0]                 block_dither_i,
    input logic        [      Lanes-1:0][PhaseWidth-1:0] phase_i,
    input mgb_sample_t [      Lanes-1:0]                 samples_i,
    input logic        [    NumTaps-1:0][     Lanes-1:0] replica_i,
    input logic        [ SplitWidth-1:0]                 split_i,

    // Partial sums on each side of the split
    output logic                                                  valid_o,
    output control_t                                              control_o,
    output logic     [NumTaps-1:0][Components-1:0][PartWidth-1:0] closing_o,
    output logic     [NumTaps-1:0][Components-1:0][PartWidth-1:0] opening_o
);

  localparam int unsigned LevelWidth = 5;
  localparam int unsigned ProductWidth = 8;
  localparam int unsigned WipeWidth = 8;
  localparam int unsigned PairWidth = 9;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [WipeWidth-1:0] wipe_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [PartWidth-1:0] part_t;

  localparam int unsigned StepShift = DitherWidth - SpanWidth;

  typedef logic [IndexWidth-1:0] index_t;

  // The entries are not samples of a sine. Each run of four sums to a phasor
  // at the phase where the four-step dither window starts, so the dithered
  // replica follows the phase with a near-constant length. Entry k + 16 is
  // entry k negated.
  function automatic logic signed [2:0] sine(input index_t k);
    logic signed [2:0] result;
    unique case (k[IndexWidth-2:0])
      4'd0: result = -3'sd1;
      4'd1, 4'd2: result = 3'sd0;
      4'd3, 4'd4, 4'd15: result = 3'sd1;
      4'd7, 4'd9, 4'd10, 4'd12: result = 3'sd3;
      default: result = 3'sd2;
    endcase
    return k[IndexWidth-1] ? -result : result;
  endfunction

  function automatic logic signed [2:0] cosine(input index_t k);
    return sine(k + index_t'(8));
  endfunction

  // Offset term: the lane's offset in the block, bits reversed
  function automatic logic [DitherWidth-1:0] dither(input logic [GroupWidth-1:0] group,
                                                    input logic [LaneWidth-1:0] lane);
    logic [DitherWidth-1:0] offset;
    logic [DitherWidth-1:0] result;
    offset = {group, lane};
    for (int b = 0; b < DitherWidth; b++) begin
      result[b] = offset[DitherWidth-1-b];
    end
    return result;
  endfunction

  function automatic logic signed [LevelWidth-1:0] level(input sample_code_t code);
    return {code, 1'b1};
  endfunction

  function automatic product_t scale(input logic signed [LevelWidth-1:0] value,
                                     input logic signed [2:0] factor);
    return product_t'(value) * product_t'(factor);
  endfunction

  // Stage 2: dithered table index, sine and cosine, products
  index_t [Lanes-1:0] index;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [DitherWidth-1:0] lane_dither;
      lane_dither = dither(group_i, LaneWidth'(lane)) ^ block_dither_i;
      index[lane] = IndexWidth'((phase_i[lane] + PhaseWidth'(lane_dither)) >> StepShift);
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
      s3_valid_q   <= valid_i;
      s3_control_q <= control_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_split_q   <= split_i;
    s3_replica_q <= replica_i;
    for (int lane = 0; lane < Lanes; lane++) begin
      s3_i_cos_q[lane] <= scale(level(samples_i[lane].i), cosine(index[lane]));
      s3_q_sin_q[lane] <= scale(level(samples_i[lane].q), sine(index[lane]));
      s3_q_cos_q[lane] <= scale(level(samples_i[lane].q), cosine(index[lane]));
      s3_i_sin_q[lane] <= scale(level(samples_i[lane].i), sine(index[lane]));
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

  assign valid_o   = s6_valid_q;
  assign control_o = s6_control_q;
  assign closing_o = s6_closing_q;
  assign opening_o = s6_opening_q;

`ifndef SYNTHESIS
  localparam int unsigned Latency = 4;
  localparam int MaxLevel = 2 ** SampleCodeWidth - 1;
  localparam real Pi = 3.14159265358979;

  function automatic int magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int table_reach();
    int result;
    result = 0;
    for (int k = 0; k < 2 ** IndexWidth; k++) begin
      int reach;
      reach = magnitude(int'(cosine(index_t'(k)))) + magnitude(int'(sine(index_t'(k))));
      if (reach > result) begin
        result = reach;
      end
    end
    return result;
  endfunction

  // Worst case of the sums
  // Every product and wiped sample is within MaxLevel times the largest
  // |COS| + |SIN| of the table (15 * 4 = 60), so a pair is within 120 and the
  // closing and opening sums of a group together within 8 * 60 = 480, which
  // PartWidth must hold.
  localparam int MaxWipe = MaxLevel * table_reach();

  if (MaxWipe > 2 ** (ProductWidth - 1) - 1 || MaxWipe > 2 ** (WipeWidth - 1) - 1 ||
      2 * MaxWipe > 2 ** (PairWidth - 1) - 1 || Lanes * MaxWipe > 2 ** (PartWidth - 1) - 1)
  begin : gen_width_check
    $error("mgb_corr_wipe: the sum widths cannot hold the largest group");
  end

  // Carrier table
  // This runs at time zero over all 32 entries and stops the simulation,
  // because a fault in a constant table would fall inside no test.
  initial begin
    for (int k = 0; k < 2 ** IndexWidth; k++) begin
      logic negated;
      logic turned;
      int   run_cos;
      int   run_sin;
      int   length_squared;
      real  error;

      // An entry of -4 would pass the comparison, because it is its own negation in three bits
      negated = sine(index_t'(k)) != 3'sb100 && sine(index_t'(k + 16)) == -sine(index_t'(k));
      turned = cosine(index_t'(k)) == sine(index_t'(k + 8)) &&
          cosine(index_t'(k + 8)) == -sine(index_t'(k));

      run_cos = 0;
      run_sin = 0;
      for (int step = 0; step < 4; step++) begin
        run_cos += int'(cosine(index_t'(k + step)));
        run_sin += int'(sine(index_t'(k + step)));
      end
      length_squared = run_cos * run_cos + run_sin * run_sin;
      error = $atan2(real'(run_sin), real'(run_cos)) * 180.0 / Pi - 360.0 * k / 32.0;
      if (error > 180.0) error -= 360.0;
      if (error < -180.0) error += 360.0;

      assert (negated)
      else $fatal(1, "mgb_corr_wipe: entry %0d is not entry %0d negated", k + 16, k);
      assert (turned)
      else $fatal(1, "mgb_corr_wipe: entry %0d is not entry %0d turned", k + 8, k);

      // A length of 10 to 11.3, at that precision, is a square of 100 to 128
      assert (length_squared >= 100 && length_squared <= 128)
      else $fatal(1, "mgb_corr_wipe: run %0d has a squared length of %0d", k, length_squared);
      assert (error <= 0.95 && error >= -0.95)
      else $fatal(1, "mgb_corr_wipe: run %0d is %f degrees off its phase", k, error);
    end
  end

  // Valid and control pipeline
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Latency valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(valid_i, Latency));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> control_o == $past(
      control_i, Latency
  ));

  // Table index from the phase and dither alone
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_index_check
    logic [DitherWidth-1:0] offset_reversed;
    logic [PhaseWidth-1:0] dithered_phase;
    index_t expected;

    assign offset_reversed = {<<{group_i, LaneWidth'(lane)}};
    assign dithered_phase = phase_i[lane] + PhaseWidth'(offset_reversed ^ block_dither_i);
    assign expected = index_t'(dithered_phase >> (PhaseWidth - IndexWidth));

    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> index[lane] == expected);
  end

  // Wiped samples within the worst case
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_wipe_check
    for (genvar component = 0; component < Components; component++) begin : gen_component
      int wipe_magnitude;

      assign wipe_magnitude = magnitude(int'(s4_wipe_q[component][lane]));

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       s4_valid_q |-> wipe_magnitude <= MaxWipe);
    end
  end

  // Exact sums on each side of the split
  typedef logic signed [31:0] exact_t;

  exact_t [NumTaps-1:0][Components-1:0] closing_exact;
  exact_t [NumTaps-1:0][Components-1:0] opening_exact;

  always_comb begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      for (int component = 0; component < Components; component++) begin
        closing_exact[tap][component] = 0;
        opening_exact[tap][component] = 0;
        for (int lane = 0; lane < Lanes; lane++) begin
          exact_t level_i;
          exact_t level_q;
          exact_t wiped;
          level_i = 2 * exact_t'(signed'(samples_i[lane].i)) + 1;
          level_q = 2 * exact_t'(signed'(samples_i[lane].q)) + 1;
          if (component == 0) begin
            wiped = level_i * exact_t'(cosine(index[lane])) + level_q * exact_t'(sine(index[lane]));
          end else begin
            wiped = level_q * exact_t'(cosine(index[lane])) - level_i * exact_t'(sine(index[lane]));
          end
          if (replica_i[tap][lane]) begin
            wiped = -wiped;
          end
          if (lane < int'(split_i)) begin
            closing_exact[tap][component] = exact_t'(closing_exact[tap][component]) + wiped;
          end else begin
            opening_exact[tap][component] = exact_t'(opening_exact[tap][component]) + wiped;
          end
        end
      end
    end
  end

  for (genvar tap = 0; tap < NumTaps; tap++) begin : gen_sum_check
    for (genvar component = 0; component < Components; component++) begin : gen_component
      exact_t closing_value;
      exact_t opening_value;

      assign closing_value = exact_t'(part_t'(closing_o[tap][component]));
      assign opening_value = exact_t'(part_t'(opening_o[tap][component]));

      assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> closing_value == $past(
          closing_exact[tap][component], Latency
      ));
      assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> opening_value == $past(
          opening_exact[tap][component], Latency
      ));
    end
  end
`endif

endmodule
