// Restart handshake between two clock domains
//
// Each side is reset only by its own reset. A reset raises that side's alarm
// at once, and the other side stops and clears its state while it sees the
// alarm. The resetting side then runs one four-phase request and acknowledge
// with the other side and drops its alarm when the acknowledge has fallen.
// A side runs only while its own alarm is low, it sees no alarm or request
// from the other side and it is not acknowledging one. Side A is held while
// it sees the alarm of side B.
module mgb_cdc_restart #(
    parameter int unsigned SyncStages = 2
) (
    input  logic a_clk_i,
    input  logic a_rst_ni,
    output logic a_run_o,
    output logic a_held_o,
    input  logic b_clk_i,
    input  logic b_rst_ni,
    output logic b_run_o
);

  // The request rises only after the acknowledge has been seen low, so an
  // acknowledge left over from a request cut short by a reset is never taken
  // for the answer to the new one.

  logic a_alarm_q;
  logic a_request_q;
  logic a_answered_q;
  logic a_acknowledge_q;
  logic b_alarm_in_a;
  logic b_request_in_a;
  logic b_acknowledge_in_a;

  logic b_alarm_q;
  logic b_request_q;
  logic b_answered_q;
  logic b_acknowledge_q;
  logic a_alarm_in_b;
  logic a_request_in_b;
  logic a_acknowledge_in_b;

  // Side A
  mgb_sync #(
      .Width     (3),
      .Stages    (SyncStages),
      .ResetValue(3'b101)
  ) u_sync_into_a (
      .clk_i (a_clk_i),
      .rst_ni(a_rst_ni),
      .d_i   ({b_alarm_q, b_request_q, b_acknowledge_q}),
      .q_o   ({b_alarm_in_a, b_request_in_a, b_acknowledge_in_a})
  );

  always_ff @(posedge a_clk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      a_alarm_q <= 1'b1;
      a_request_q <= 1'b0;
      a_answered_q <= 1'b0;
      a_acknowledge_q <= 1'b0;
    end else begin
      if (a_alarm_q) begin
        if (!a_request_q && !a_answered_q && !b_acknowledge_in_a) begin
          a_request_q <= 1'b1;
        end
        if (a_request_q && b_acknowledge_in_a) begin
          a_request_q  <= 1'b0;
          a_answered_q <= 1'b1;
        end
        if (a_answered_q && !b_acknowledge_in_a) begin
          a_alarm_q <= 1'b0;
          a_answered_q <= 1'b0;
        end
      end
      a_acknowledge_q <= b_request_in_a;
    end
  end

  assign a_run_o  = !(a_alarm_q || a_acknowledge_q || b_alarm_in_a || b_request_in_a);
  assign a_held_o = b_alarm_in_a;

  // Side B
  mgb_sync #(
      .Width     (3),
      .Stages    (SyncStages),
      .ResetValue(3'b101)
  ) u_sync_into_b (
      .clk_i (b_clk_i),
      .rst_ni(b_rst_ni),
      .d_i   ({a_alarm_q, a_request_q, a_acknowledge_q}),
      .q_o   ({a_alarm_in_b, a_request_in_b, a_acknowledge_in_b})
  );

  always_ff @(posedge b_clk_i or negedge b_rst_ni) begin
    if (!b_rst_ni) begin
      b_alarm_q <= 1'b1;
      b_request_q <= 1'b0;
      b_answered_q <= 1'b0;
      b_acknowledge_q <= 1'b0;
    end else begin
      if (b_alarm_q) begin
        if (!b_request_q && !b_answered_q && !a_acknowledge_in_b) begin
          b_request_q <= 1'b1;
        end
        if (b_request_q && a_acknowledge_in_b) begin
          b_request_q  <= 1'b0;
          b_answered_q <= 1'b1;
        end
        if (b_answered_q && !a_acknowledge_in_b) begin
          b_alarm_q <= 1'b0;
          b_answered_q <= 1'b0;
        end
      end
      b_acknowledge_q <= a_request_in_b;
    end
  end

  assign b_run_o = !(b_alarm_q || b_acknowledge_q || a_alarm_in_b || a_request_in_b);

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge a_clk_i) disable iff (!a_rst_ni) $fell(
      a_request_q
  ) |-> $past(
      b_acknowledge_in_a
  ));
  assert property (@(posedge b_clk_i) disable iff (!b_rst_ni) $fell(
      b_request_q
  ) |-> $past(
      a_acknowledge_in_b
  ));
  assert property (@(posedge a_clk_i) disable iff (!a_rst_ni) a_request_q |-> a_alarm_q);
  assert property (@(posedge b_clk_i) disable iff (!b_rst_ni) b_request_q |-> b_alarm_q);
  assert property (@(posedge a_clk_i) disable iff (!a_rst_ni) !$rose(a_alarm_q));
  assert property (@(posedge b_clk_i) disable iff (!b_rst_ni) !$rose(b_alarm_q));
`endif

endmodule
