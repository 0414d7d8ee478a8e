// Valid and tag delay line of a fixed-latency pipeline
//
// The valid bit of every stage comes out, so that the stages of the
// pipeline can take their inputs on it, and the tag leaves with the last.
module mgb_tag_pipe #(
    parameter type tag_t = logic [7:0],
    parameter int unsigned Latency = 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    input  tag_t               tag_i,
    output logic [Latency-1:0] valid_o,
    output tag_t               tag_o
);

  logic [Latency-1:0] valid_q;
  tag_t tag_q[Latency];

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

  assign valid_o = valid_q;
  assign tag_o = tag_q[Latency-1];

  // Parameter checks
  if (Latency < 2) begin : gen_latency_check
    $error("mgb_tag_pipe needs a latency of at least two");
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency
                   valid_o[Latency-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o[Latency-1] |-> $past(
      in_valid_i, Latency
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o[Latency-1] |-> tag_o == $past(
      tag_i, Latency
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o));
`endif

endmodule
