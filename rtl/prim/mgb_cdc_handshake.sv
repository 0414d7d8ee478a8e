// Four-phase handshake moving one value between clock domains
//
// The source holds its value in a register and raises a request. The
// destination takes the value when it sees the request, pulses dst_valid_o and
// answers with an acknowledge, and the source is ready again once the
// acknowledge has fallen. A reset on either side is carried to the other by
// mgb_cdc_restart, which stops both sides until its handshake completes. A
// transfer in flight at such a reset is delivered once with its value intact
// or not at all, and the source cannot tell which. A transfer accepted in the
// first source cycles after a destination reset can be lost the same way.
module mgb_cdc_handshake #(
    parameter type data_t = logic,
    parameter int unsigned SyncStages = 2
) (
    input  logic  src_clk_i,
    input  logic  src_rst_ni,
    input  logic  src_valid_i,
    output logic  src_ready_o,
    input  data_t src_data_i,
    input  logic  dst_clk_i,
    input  logic  dst_rst_ni,
    output logic  dst_valid_o,
    output data_t dst_data_o
);

  logic  src_run;
  logic  src_held;
  logic  src_request_q;
  logic  src_accept;
  data_t src_data_q;
  logic  acknowledge_in_src;

  logic  dst_run;
  logic  dst_acknowledge_q;
  logic  dst_capture;
  logic  dst_valid_q;
  data_t dst_data_q;
  logic  request_in_dst;

  // Restart handshake
  mgb_cdc_restart #(
      .SyncStages(SyncStages)
  ) u_restart (
      .a_clk_i (src_clk_i),
      .a_rst_ni(src_rst_ni),
      .a_run_o (src_run),
      .a_held_o(src_held),
      .b_clk_i (dst_clk_i),
      .b_rst_ni(dst_rst_ni),
      .b_run_o (dst_run)
  );

  logic unused_held;
  assign unused_held = src_held;

  // Source side
  mgb_sync #(
      .Width (1),
      .Stages(SyncStages)
  ) u_sync_acknowledge (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_acknowledge_q),
      .q_o   (acknowledge_in_src)
  );

  assign src_ready_o = src_run && !src_request_q && !acknowledge_in_src;
  assign src_accept  = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_request_q <= 1'b0;
    end else if (!src_run) begin
      src_request_q <= 1'b0;
    end else if (src_accept) begin
      src_request_q <= 1'b1;
    end else if (acknowledge_in_src) begin
      src_request_q <= 1'b0;
    end
  end

  // Destination side
  mgb_sync #(
      .Width (1),
      .Stages(SyncStages)
  ) u_sync_request (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_request_q),
      .q_o   (request_in_dst)
  );

  assign dst_capture = dst_run && request_in_dst && !dst_acknowledge_q;

  always_ff @(posedge dst_clk_i) begin
    if (dst_capture) begin
      dst_data_q <= src_data_q;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_acknowledge_q <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_acknowledge_q <= dst_run && request_in_dst;
      dst_valid_q <= dst_capture;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_request_q && !$rose(
      src_request_q
  ) |-> $stable(
      src_data_q
  ));
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_accept |-> !src_request_q);
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_valid_o |=> !dst_valid_o);
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) !$isunknown(src_ready_o));
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) !$isunknown(dst_valid_o));
`endif

endmodule
