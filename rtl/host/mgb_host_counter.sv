// Saturating 32-bit event counter, cleared by a register write
module mgb_host_counter #(
    parameter int unsigned AmountWidth = 1
) (
    input  logic                   clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                   clear_i,
    input  logic [AmountWidth-1:0] amount_i,
    output logic [           31:0] count_o
);

  logic [31:0] count_q;
  logic [32:0] sum;

  // An event in the clearing cycle is kept, so the count restarts from it
  assign sum = {1'b0, clear_i ? 32'd0 : count_q} + 33'(amount_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i || amount_i != '0) begin
      count_q <= sum[32] ? '1 : sum[31:0];
    end
  end

  assign count_o = count_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !clear_i && count_q == '1 |=> count_q == '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i && amount_i == '0 |=> $stable(
      count_q
  ));
`endif

endmodule
