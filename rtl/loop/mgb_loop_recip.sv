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

  logic [Latency-1:0] valid_q;
  tag_t tag_q[Latency];

  // Leading one
  logic [PositionWidth-1:0] position;
  logic [OperandWidth-1:0] s1_operand_q;
  logic [PositionWidth-1:0] s1_position_q;

  always_comb begin
    position = '0;
    for (int i = 1; i < OperandWidth; i++) begin
      if (operand_i[i]) begin
        position = PositionWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_operand_q  <= operand_i;
      s1_position_q <= position;
    end
  end

  // Normalization
  logic [FractionWidth-1:0] fraction;
  logic s2_zero_q;
  logic [PositionWidth-1:0] s2_position_q;
  logic [FractionWidth-1:0] s2_fraction_q;

  assign fraction = FractionWidth'({s1_operand_q, FractionWidth'(0)} >> s1_position_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_zero_q <= (s1_operand_q == '0);
      s2_position_q <= s1_position_q;
      s2_fraction_q <= fraction;
    end
  end

  // Table
  logic [IndexWidth-1:0] index;
  logic s3_zero_q;
  logic [PositionWidth-1:0] s3_position_q;
  logic [FractionWidth-1:0] s3_fraction_q;
  logic [SeedWidth-1:0] s3_seed_q;

  assign index = s2_fraction_q[FractionWidth-1-:IndexWidth];

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_zero_q <= s2_zero_q;
      s3_position_q <= s2_position_q;
      s3_fraction_q <= s2_fraction_q;
      s3_seed_q <= RecipSeed[index];
    end
  end

  // Valid and tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int i = 0; i < Latency; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      valid_q  <= {valid_q[Latency-2:0], in_valid_i};
      tag_q[0] <= tag_i;
      for (int i = 1; i < Latency; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  assign out_valid_o = valid_q[Latency-1];
  assign zero_o = s3_zero_q;
  assign position_o = s3_position_q;
  assign mantissa_o = {1'b1, s3_fraction_q};
  assign seed_o = s3_seed_q;
  assign tag_o = tag_q[Latency-1];

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, Latency
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> tag_o == $past(
      tag_i, Latency
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[0] |-> s1_operand_q == '0 ||
                   s1_operand_q >> s1_position_q == OperandWidth'(1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));
`endif

endmodule
