// Reciprocal seed for the loop engine
//
// The operand is normalized to a mantissa in [1, 2) with the position of
// its leading one, and the top six fraction bits pick a Q1.15 estimate of
// 1 / m from a 64-entry table. The loop engine refines the estimate with one
// Newton step on the multiply-accumulate unit. Three stages: leading one,
// normalization, table.
module mgb_loop_recip #(
    parameter type tag_t = logic [7:0],
    localparam int unsigned OperandWidth = 48,
    localparam int unsigned PositionWidth = 6,
    localparam int unsigned FractionWidth = 16,
    localparam int unsigned SeedWidth = 16
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    input  logic [ OperandWidth-1:0] operand_i,
    input  tag_t                     tag_i,
    output logic                     out_valid_o,
    output logic                     zero_o,
    output logic [PositionWidth-1:0] position_o,
    output logic [  FractionWidth:0] mantissa_o,
    output logic [    SeedWidth-1:0] seed_o,
    output tag_t                     tag_o
);

  import mgb_loop_tables_pkg::RecipSeed;

  localparam int unsigned Latency = 3;
  localparam int unsigned IndexWidth = 6;

  logic [Latency-1:0] stage_valid;

  // Leading one and normalization
  logic s2_valid;
  logic s2_zero;
  logic [PositionWidth-1:0] s2_position;
  logic [FractionWidth-1:0] s2_fraction;

  mgb_normalize #(
      .ValueWidth   (OperandWidth),
      .PositionWidth(PositionWidth),
      .FractionWidth(FractionWidth)
  ) u_normalize (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .value_i    (operand_i),
      .out_valid_o(s2_valid),
      .zero_o     (s2_zero),
      .position_o (s2_position),
      .fraction_o (s2_fraction)
  );

  // Table
  logic [IndexWidth-1:0] index;
  logic s3_zero_q;
  logic [PositionWidth-1:0] s3_position_q;
  logic [FractionWidth-1:0] s3_fraction_q;
  logic [SeedWidth-1:0] s3_seed_q;

  assign index = s2_fraction[FractionWidth-1-:IndexWidth];

  always_ff @(posedge clk_i) begin
    if (s2_valid) begin
      s3_zero_q <= s2_zero;
      s3_position_q <= s2_position;
      s3_fraction_q <= s2_fraction;
      s3_seed_q <= RecipSeed[index];
    end
  end

  // Valid and tag
  mgb_tag_pipe #(
      .tag_t  (tag_t),
      .Latency(Latency)
  ) u_tag_pipe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(in_valid_i),
      .tag_i     (tag_i),
      .valid_o   (stage_valid),
      .tag_o     (tag_o)
  );

  assign out_valid_o = stage_valid[Latency-1];
  assign zero_o = s3_zero_q;
  assign position_o = s3_position_q;
  assign mantissa_o = {1'b1, s3_fraction_q};
  assign seed_o = s3_seed_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid == stage_valid[1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));
`endif

endmodule
