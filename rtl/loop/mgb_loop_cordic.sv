// Vectoring CORDIC for the loop engine
//
// A pre-step folds the vector into the right half plane, and sixteen
// iterations then rotate it onto the x axis while the angle accumulates.
// Every step is its own pipeline stage, so an operation can enter in every
// cycle and leaves exactly 17 cycles later with its tag.
module mgb_loop_cordic #(
    parameter type tag_t = logic [7:0],
    localparam int unsigned InWidth = 24,
    localparam int unsigned WorkWidth = 27,
    localparam int unsigned AngleWidth = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    input  logic [   InWidth-1:0] x_i,
    input  logic [   InWidth-1:0] y_i,
    input  logic                  four_quadrant_i,
    input  tag_t                  tag_i,
    output logic                  out_valid_o,
    output logic [AngleWidth-1:0] angle_o,
    output logic [ WorkWidth-1:0] magnitude_o,
    output tag_t                  tag_o
);

  import mgb_loop_tables_pkg::CordicAngle;

  localparam int unsigned Iterations = 16;
  localparam int unsigned Latency = Iterations + 1;
  localparam logic [AngleWidth-1:0] HalfCycle = AngleWidth'(1) << (AngleWidth - 1);

  // Stage 0 holds the pre-step and stage i+1 iteration i
  logic [Iterations:0] valid_q;
  tag_t tag_q[Iterations+1];
  logic signed [WorkWidth-1:0] x_q[Iterations+1];
  logic signed [WorkWidth-1:0] y_q[Iterations+1];
  logic [AngleWidth-1:0] z_q[Iterations+1];

  logic signed [WorkWidth-1:0] x_in;
  logic signed [WorkWidth-1:0] y_in;
  logic signed [WorkWidth-1:0] x_next[Iterations];
  logic signed [WorkWidth-1:0] y_next[Iterations];
  logic [AngleWidth-1:0] z_next[Iterations];

  // Pre-step
  assign x_in = WorkWidth'($signed(x_i));
  assign y_in = WorkWidth'($signed(y_i));

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      if (x_in < 0) begin
        x_q[0] <= -x_in;
        y_q[0] <= -y_in;
        z_q[0] <= four_quadrant_i ? HalfCycle : '0;
      end else begin
        x_q[0] <= x_in;
        y_q[0] <= y_in;
        z_q[0] <= '0;
      end
    end
  end

  // Iterations
  always_comb begin
    for (int i = 0; i < Iterations; i++) begin
      if (y_q[i] >= 0) begin
        x_next[i] = x_q[i] + (y_q[i] >>> i);
        y_next[i] = y_q[i] - (x_q[i] >>> i);
        z_next[i] = z_q[i] + CordicAngle[i];
      end else begin
        x_next[i] = x_q[i] - (y_q[i] >>> i);
        y_next[i] = y_q[i] + (x_q[i] >>> i);
        z_next[i] = z_q[i] - CordicAngle[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Iterations; i++) begin
      if (valid_q[i]) begin
        x_q[i+1] <= x_next[i];
        y_q[i+1] <= y_next[i];
        z_q[i+1] <= z_next[i];
      end
    end
  end

  // Valid and tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int i = 0; i <= Iterations; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      valid_q  <= {valid_q[Iterations-1:0], in_valid_i};
      tag_q[0] <= tag_i;
      for (int i = 0; i < Iterations; i++) begin
        tag_q[i+1] <= tag_q[i];
      end
    end
  end

  assign out_valid_o = valid_q[Iterations];
  assign angle_o = z_q[Iterations];
  assign magnitude_o = x_q[Iterations];
  assign tag_o = tag_q[Iterations];

`ifndef SYNTHESIS
  // Assertions
  // The checks look back over the whole pipeline, which only costs simulation memory.
  // verilator lint_off TICKCOUNT
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, Latency
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> tag_o == $past(
      tag_i, Latency
  ));
  // verilator lint_on TICKCOUNT
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !magnitude_o[WorkWidth-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));
`endif

endmodule
