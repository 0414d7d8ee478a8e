// Multiply-accumulate unit for the loop engine
//
// The unit computes c + round(a * b / 2^s) on 64 bits, one operation per
// cycle, in four stages: two partial products, their sum, the rounding
// shift and the accumulate. A product that ends exactly on a half rounds up,
// which lets the rounding bit ride in as the carry of the final add.
module mgb_loop_mac #(
    parameter type tag_t = logic [7:0],
    localparam int unsigned OperandWidth = 25,
    localparam int unsigned AccumWidth = 64,
    localparam int unsigned ShiftWidth = 6
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    in_valid_i,
    input  logic [OperandWidth-1:0] a_i,
    input  logic [OperandWidth-1:0] b_i,
    input  logic [  AccumWidth-1:0] c_i,
    input  logic [  ShiftWidth-1:0] shift_i,
    input  tag_t                    tag_i,
    output logic                    out_valid_o,
    output logic [  AccumWidth-1:0] result_o,
    output tag_t                    tag_o
);

  localparam int unsigned Latency = 4;
  localparam int unsigned LowWidth = 13;
  localparam int unsigned HighWidth = OperandWidth - LowWidth;
  localparam int unsigned LowProductWidth = OperandWidth + LowWidth;
  localparam int unsigned HighProductWidth = OperandWidth + HighWidth;
  localparam int unsigned ProductWidth = 2 * OperandWidth;

  logic [Latency-1:0] valid_q;
  tag_t tag_q[Latency];

  // Partial products
  logic signed [OperandWidth-1:0] a_signed;
  logic signed [LowWidth:0] b_low;
  logic signed [HighWidth-1:0] b_high;
  logic signed [LowProductWidth-1:0] low_product;
  logic signed [HighProductWidth-1:0] high_product;
  logic signed [LowProductWidth-1:0] s1_low_q;
  logic signed [HighProductWidth-1:0] s1_high_q;
  logic [AccumWidth-1:0] s1_c_q;
  logic [ShiftWidth-1:0] s1_shift_q;

  assign a_signed = $signed(a_i);
  assign b_low = $signed({1'b0, b_i[LowWidth-1:0]});
  assign b_high = $signed(b_i[OperandWidth-1:LowWidth]);
  assign low_product = LowProductWidth'(a_signed) * LowProductWidth'(b_low);
  assign high_product = HighProductWidth'(a_signed) * HighProductWidth'(b_high);

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_low_q <= low_product;
      s1_high_q <= high_product;
      s1_c_q <= c_i;
      s1_shift_q <= shift_i;
    end
  end

  // Product
  logic signed [ProductWidth-1:0] product;
  logic signed [ProductWidth-1:0] s2_product_q;
  logic [AccumWidth-1:0] s2_c_q;
  logic [ShiftWidth-1:0] s2_shift_q;

  assign product = (ProductWidth'(s1_high_q) <<< LowWidth) + ProductWidth'(s1_low_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_product_q <= product;
      s2_c_q <= s1_c_q;
      s2_shift_q <= s1_shift_q;
    end
  end

  // Rounding shift
  // The product is shifted with one extra bit below it, so bit 0 of the
  // result is P[s-1], the rounding bit, and is zero for s = 0.
  logic signed [AccumWidth:0] extended;
  logic signed [AccumWidth:0] shifted;
  logic [AccumWidth-1:0] s3_term_q;
  logic s3_round_q;
  logic [AccumWidth-1:0] s3_c_q;

  assign extended = {AccumWidth'(s2_product_q), 1'b0};
  assign shifted  = extended >>> s2_shift_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_term_q <= shifted[AccumWidth:1];
      s3_round_q <= shifted[0];
      s3_c_q <= s2_c_q;
    end
  end

  // Accumulate
  logic [AccumWidth-1:0] s4_result_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      s4_result_q <= s3_c_q + s3_term_q + AccumWidth'(s3_round_q);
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
  assign result_o = s4_result_q;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));
`endif

endmodule
