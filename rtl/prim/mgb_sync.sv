// Multi-flop synchronizer
//
// With MGB_SYNC_LATE_CAPTURE defined, simulation models a first stage that
// resolves to the old value of a recently changed bit.
module mgb_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] stage_q[Stages];
  logic [Width-1:0] first_stage_d;

`ifdef MGB_SYNC_LATE_CAPTURE
  // Late capture model
  // The first stage may take, bit by bit, the value that the input had
  // before its latest change, if that change came after the previous edge.
  // This is what a flop sampling an instant earlier would see, and it mixes
  // the bits of a word that changed several bits at once.
  logic [Width-1:0] prior_value;
  logic [Width-1:0] latest_value;
  logic [Width-1:0] late;
  realtime change_time;
  realtime edge_time;

  always @(d_i) begin
    prior_value  = latest_value;
    latest_value = d_i;
    change_time  = $realtime;
  end

  always @(posedge clk_i) begin
    edge_time <= $realtime;
  end

  always @(negedge clk_i) begin
    late <= Width'($urandom());
  end

  assign first_stage_d = (change_time >= edge_time) ? ((late & prior_value) | (~late & d_i)) : d_i;
`else
  assign first_stage_d = d_i;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Stages; i++) begin
        stage_q[i] <= ResetValue;
      end
    end else begin
      stage_q[0] <= first_stage_d;
      for (int unsigned i = 1; i < Stages; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign q_o = stage_q[Stages-1];

  if (Stages < 2) begin : gen_stages_check
    $error("mgb_sync needs at least two stages");
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(q_o));
  // Latency of exactly Stages edges. It is checked from the first stage,
  // because an asynchronous d_i that changes in the time step of an edge
  // may be taken by the flop and not by the assertion's sampled value.
  logic [Width-1:0] first_q;
  assign first_q = stage_q[0];
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> ##(Stages - 1) q_o == $past(
      first_q, Stages - 1
  ));
`endif

endmodule
