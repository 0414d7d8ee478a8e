// Bit synchronization of the loop engine
//
// We follow each channel's bit position from the period index of its dumps, count prompt sign
// changes per boundary position in a histogram until one position wins, and then sum the
// prompt over each bit to give data bits. The dump that declares sync also asks the correlator
// to realign its integration count to the bit edge. The register stages sit at fixed steps of
// the dump program, from the enable (steps 4 and 5) to the realignment count (steps 9 to 11).
module mgb_loop_bitsync
  import mgb_pkg::*;
  import mgb_loop_pkg::*;
#(
    localparam int unsigned SumWidth = 32,
    localparam int unsigned BitCountWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,
    input logic [StepWidth-1:0] step_i,

    // Dump and profile
    input logic                            short_i,
    input logic                            continuous_i,
    input logic                            prompt_valid_i,
    input logic                            pll_lock_i,
    input logic signed [  PromptWidth-1:0] prompt_i,
    input logic signed [  PromptWidth-1:0] stored_prompt_i,
    input logic        [IntCountWidth-1:0] int_periods_i,
    input logic        [IntCountWidth-1:0] advance_i,
    input logic        [PositionWidth-1:0] bit_period_i,
    input logic        [     BinWidth-1:0] threshold_i,

    // Stored bit state
    input logic        [PositionWidth-1:0] position_i,
    input logic        [PositionWidth-1:0] edge_i,
    input logic                            sync_i,
    input logic                            data_bit_i,
    input logic                            bit_valid_i,
    input logic                            bad_i,
    input logic        [BitCountWidth-1:0] bit_count_i,
    input logic signed [     SumWidth-1:0] sum_i,
    input logic        [Bins*BinWidth-1:0] histogram_i,

    // New bit state, valid from step StepDone
    output logic        [PositionWidth-1:0] position_o,
    output logic        [PositionWidth-1:0] edge_o,
    output logic                            sync_o,
    output logic                            data_bit_o,
    output logic                            bit_valid_o,
    output logic                            bad_o,
    output logic        [BitCountWidth-1:0] bit_count_o,
    output logic signed [     SumWidth-1:0] sum_o,
    output logic        [Bins*BinWidth-1:0] histogram_o,
    output logic                            align_o,
    output logic        [IntCountWidth-1:0] int_count_o,
    output logic                            search_o
);

  localparam int unsigned RemainderSteps = 5;
  localparam int unsigned FirstSteps = 3;
  localparam int unsigned WideWidth = IntCountWidth + RemainderSteps;

  typedef logic [BinWidth-1:0] bin_t;

  // Bit synchronization is on for a bit period of 2 to 20 that N divides. The remainder of the
  // bit period by N takes five compare and subtract steps over two cycles ahead of the position
  // step.
  logic [WideWidth-1:0] period_partial;
  logic [WideWidth-1:0] period_partial_q;
  logic [WideWidth-1:0] period_remainder;
  logic enabled;

  always_comb begin
    period_partial = WideWidth'(bit_period_i);
    for (int k = RemainderSteps - 1; k >= RemainderSteps - FirstSteps; k--) begin
      if (period_partial >= (WideWidth'(int_periods_i) << k)) begin
        period_partial = period_partial - (WideWidth'(int_periods_i) << k);
      end
    end
  end

  always_comb begin
    period_remainder = period_partial_q;
    for (int k = RemainderSteps - FirstSteps - 1; k >= 0; k--) begin
      if (period_remainder >= (WideWidth'(int_periods_i) << k)) begin
        period_remainder = period_remainder - (WideWidth'(int_periods_i) << k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepBitsPeriod) begin
      period_partial_q <= period_partial;
    end
    if (run_i && step_i == StepBitsOn) begin
      enabled <= (bit_period_i >= PositionWidth'(2)) && (bit_period_i <= PositionWidth'(Bins)) &&
          (int_periods_i <= IntCountWidth'(bit_period_i)) && (int_periods_i != '0) &&
          (period_remainder == '0);
    end
  end

  // Position and histogram count
  logic [IntCountWidth:0] position_sum;
  logic [PositionWidth-1:0] next_position;
  logic keep;
  logic count_enable;
  logic change;
  bin_t [Bins-1:0] bins_in;
  bin_t [Bins-1:0] bins_inc;

  assign position_sum = (IntCountWidth + 1)'(position_i) + (IntCountWidth + 1)'(advance_i);
  assign search_o = enabled && int_periods_i > IntCountWidth'(1);
  assign keep = enabled && continuous_i;
  assign count_enable = keep && !short_i && prompt_valid_i && pll_lock_i && !sync_i;
  assign change = prompt_i[PromptWidth-1] != stored_prompt_i[PromptWidth-1];
  assign bins_in = histogram_i;

  always_comb begin
    if (!keep) begin
      next_position = '0;
    end else if (position_sum >= (IntCountWidth + 1)'(bit_period_i)) begin
      next_position = PositionWidth'(position_sum - (IntCountWidth + 1)'(bit_period_i));
    end else begin
      next_position = PositionWidth'(position_sum);
    end
  end

  always_comb begin
    bins_inc = bins_in;
    if (count_enable && change) begin
      bins_inc[position_i] = bins_in[position_i] + 1'b1;
    end
  end

  logic s1_keep_q;
  logic s1_counted_q;
  logic [PositionWidth-1:0] s1_position_q;
  logic [PositionWidth-1:0] s1_old_position_q;
  bin_t [Bins-1:0] s1_bins_q;

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepPosition) begin
      s1_keep_q <= keep;
      s1_counted_q <= count_enable && change;
      s1_position_q <= next_position;
      s1_old_position_q <= position_i;
      s1_bins_q <= bins_inc;
    end
  end

  // Sync decision
  logic reached;
  logic others_low;
  logic declare;

  assign reached = s1_counted_q && (s1_bins_q[s1_old_position_q] == threshold_i);

  always_comb begin
    others_low = 1'b1;
    for (int j = 0; j < Bins; j++) begin
      if (PositionWidth'(j) != s1_old_position_q &&
          {1'b0, s1_bins_q[j], 1'b0} > {1'b0, 1'b0, threshold_i}) begin
        others_low = 1'b0;
      end
    end
  end

  assign declare = reached && others_low;

  logic s2_keep_q;
  logic s2_declare_q;
  logic s2_sync_q;
  logic [PositionWidth-1:0] s2_position_q;
  logic [PositionWidth-1:0] s2_edge_q;
  bin_t [Bins-1:0] s2_bins_q;

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepDecide) begin
      s2_keep_q <= s1_keep_q;
      s2_declare_q <= declare;
      s2_sync_q <= s1_keep_q && (sync_i || declare);
      s2_position_q <= s1_position_q;
      if (declare) begin
        s2_edge_q <= s1_old_position_q;
      end else begin
        s2_edge_q <= s1_keep_q ? edge_i : '0;
      end
      if (!s1_keep_q || reached) begin
        s2_bins_q <= '0;
      end else begin
        s2_bins_q <= s1_bins_q;
      end
    end
  end

  // Data bits. Both candidate sums are formed a step ahead, so that the declare decision only
  // selects one.
  logic signed [SumWidth-1:0] first_sum_q;
  logic signed [SumWidth-1:0] next_sum_q;
  logic signed [SumWidth-1:0] bit_sum;
  logic bit_bad;
  logic complete;

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepDecide) begin
      first_sum_q <= short_i ? '0 : SumWidth'(prompt_i);
      next_sum_q  <= short_i ? sum_i : sum_i + SumWidth'(prompt_i);
    end
  end

  assign bit_sum  = s2_declare_q ? first_sum_q : next_sum_q;
  assign bit_bad  = short_i || (!s2_declare_q && bad_i);
  assign complete = s2_position_q == s2_edge_q;

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepBits) begin
      position_o <= s2_position_q;
      edge_o <= s2_edge_q;
      sync_o <= s2_sync_q;
      histogram_o <= s2_bins_q;
      if (!s2_sync_q) begin
        data_bit_o <= 1'b0;
        bit_valid_o <= 1'b0;
        bad_o <= 1'b0;
        bit_count_o <= '0;
        sum_o <= '0;
      end else if (complete) begin
        data_bit_o <= bit_sum[SumWidth-1];
        bit_valid_o <= !bit_bad;
        bad_o <= 1'b0;
        bit_count_o <= s2_declare_q ? 8'd1 : bit_count_i + 1'b1;
        sum_o <= '0;
      end else begin
        data_bit_o <= s2_declare_q ? 1'b0 : data_bit_i;
        bit_valid_o <= s2_declare_q ? 1'b0 : bit_valid_i;
        bad_o <= bit_bad;
        bit_count_o <= s2_declare_q ? '0 : bit_count_i;
        sum_o <= bit_sum;
      end
    end
  end

  // Realignment count, the distance to the edge registered ahead of the modulo steps
  logic signed [PositionWidth+1:0] edge_distance;
  logic [PositionWidth-1:0] delta;
  logic [PositionWidth-1:0] delta_q;
  logic declare_q;
  logic [WideWidth-1:0] partial;
  logic [WideWidth-1:0] partial_q;
  logic partial_declare_q;
  logic [WideWidth-1:0] remainder;

  assign edge_distance = (PositionWidth + 2)'(s2_edge_q) - (PositionWidth + 2)'(s2_position_q);

  always_comb begin
    if (edge_distance == '0) begin
      delta = bit_period_i;
    end else if (edge_distance < 0) begin
      delta = PositionWidth'(edge_distance + (PositionWidth + 2)'(bit_period_i));
    end else begin
      delta = PositionWidth'(edge_distance);
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepRealign) begin
      delta_q   <= delta;
      declare_q <= s2_declare_q;
    end
  end

  // (delta - 1) mod N by five compare and subtract steps over two cycles
  always_comb begin
    partial = WideWidth'(delta_q) - 1'b1;
    for (int k = RemainderSteps - 1; k >= RemainderSteps - FirstSteps; k--) begin
      if (partial >= (WideWidth'(int_periods_i) << k)) begin
        partial = partial - (WideWidth'(int_periods_i) << k);
      end
    end
  end

  always_comb begin
    remainder = partial_q;
    for (int k = RemainderSteps - FirstSteps - 1; k >= 0; k--) begin
      if (remainder >= (WideWidth'(int_periods_i) << k)) begin
        remainder = remainder - (WideWidth'(int_periods_i) << k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepRealignCount) begin
      partial_q <= partial;
      partial_declare_q <= declare_q;
    end
    if (run_i && step_i == StepRealignFinal) begin
      align_o <= partial_declare_q;
      int_count_o <= partial_declare_q ? IntCountWidth'(remainder) + 1'b1 : '0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepBits && s2_sync_q |-> s2_keep_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepRealignFinal && partial_declare_q |->
                   remainder < WideWidth'(int_periods_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepPosition && keep && position_i < bit_period_i |->
                   next_position < bit_period_i);
`endif

endmodule
