// Leading one and normalization of an unsigned value
//
// The first stage finds the position of the leading one and the second
// shifts the bits below it up into a left-aligned fraction, so the value is
// (1 + fraction) * 2^position with the lowest bits cut off. Zero and one both
// give position zero and a zero fraction, and zero is flagged on its own.
module mgb_normalize #(
    parameter int unsigned ValueWidth = 48,
    parameter int unsigned PositionWidth = 6,
    parameter int unsigned FractionWidth = 16
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    input  logic [   ValueWidth-1:0] value_i,
    output logic                     out_valid_o,
    output logic                     zero_o,
    output logic [PositionWidth-1:0] position_o,
    output logic [FractionWidth-1:0] fraction_o
);

  localparam int unsigned Latency = 2;

  logic [Latency-1:0] valid_q;

  // Leading one
  logic [PositionWidth-1:0] position;
  logic [ValueWidth-1:0] s1_value_q;
  logic [PositionWidth-1:0] s1_position_q;

  always_comb begin
    position = '0;
    for (int i = 1; i < ValueWidth; i++) begin
      if (value_i[i]) begin
        position = PositionWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_value_q <= value_i;
      s1_position_q <= position;
    end
  end

  // Normalization
  logic [FractionWidth-1:0] fraction;
  logic s2_zero_q;
  logic [PositionWidth-1:0] s2_position_q;
  logic [FractionWidth-1:0] s2_fraction_q;

  assign fraction = FractionWidth'({s1_value_q, FractionWidth'(0)} >> s1_position_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_zero_q <= (s1_value_q == '0);
      s2_position_q <= s1_position_q;
      s2_fraction_q <= fraction;
    end
  end

  // Valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[Latency-1];
  assign zero_o = s2_zero_q;
  assign position_o = s2_position_q;
  assign fraction_o = s2_fraction_q;

  // Parameter checks
  if (ValueWidth < 2 || ValueWidth > 2 ** PositionWidth) begin : gen_width_check
    $error("mgb_normalize needs a value of 2 to 2^PositionWidth bits");
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, Latency
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[0] |-> s1_value_q == '0 ||
                   s1_value_q >> s1_position_q == ValueWidth'(1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && zero_o |->
                   position_o == '0 && fraction_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));
`endif

endmodule
