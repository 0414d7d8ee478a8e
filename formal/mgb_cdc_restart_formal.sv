// Formal harness for the start of mgb_cdc_restart after a reset of side A
//
// Side A is the front-end (write) side and side B the core (read) side, on
// free clocks with A no faster than B and free raw resets. Samples count
// from the FirstSampleEdge-th edge after A's raw release, and word 0 is
// offered eight edges later. Whenever B's last reset ended before A's, A
// must run by then.
module mgb_cdc_restart_formal (
    input logic a_clk_i,
    input logic a_rst_raw_ni,
    input logic b_clk_i,
    input logic b_rst_raw_ni
);

  // In the engine A's reset passes two synchronizers of two stages, here
  // one, so word 0 may come at this edge after our release at the earliest.
  localparam int unsigned FirstWordEdge = mgb_pkg::FirstSampleEdge - 4 + 8;
  localparam int unsigned SettleWidth = $clog2(FirstWordEdge);
  localparam logic [SettleWidth-1:0] SettleDone = SettleWidth'(FirstWordEdge - 1);

  logic a_rst_n;
  logic b_rst_n;
  logic a_run;
  logic a_held;
  logic b_run;

  mgb_reset_sync u_a_reset (
      .clk_i (a_clk_i),
      .rst_ni(a_rst_raw_ni),
      .rst_no(a_rst_n)
  );

  mgb_reset_sync u_b_reset (
      .clk_i (b_clk_i),
      .rst_ni(b_rst_raw_ni),
      .rst_no(b_rst_n)
  );

  mgb_cdc_restart u_restart (
      .a_clk_i (a_clk_i),
      .a_rst_ni(a_rst_n),
      .a_run_o (a_run),
      .a_held_o(a_held),
      .b_clk_i (b_clk_i),
      .b_rst_ni(b_rst_n),
      .b_run_o (b_run)
  );

  // Start in reset
  logic a_started_q = 1'b0;
  logic b_started_q = 1'b0;

  always_ff @(posedge a_clk_i) begin
    a_started_q <= 1'b1;
  end

  always_ff @(posedge b_clk_i) begin
    b_started_q <= 1'b1;
  end

  always_comb begin
    assume (a_started_q || !a_rst_raw_ni);
    assume (b_started_q || !b_rst_raw_ni);
  end

  // Clock ratio
  // Every A edge flips a mark that the next B edge copies. An A edge that
  // finds the copy behind had no B edge since the one before, and traces
  // with such an edge are left out.
  logic a_mark_q = 1'b0;
  logic b_mark_q = 1'b0;
  logic ratio_broken_q = 1'b0;

  always_ff @(posedge a_clk_i) begin
    a_mark_q <= !a_mark_q;
    ratio_broken_q <= ratio_broken_q || b_mark_q != a_mark_q;
  end

  always_ff @(posedge b_clk_i) begin
    b_mark_q <= a_mark_q;
  end

  always_comb begin
    assume (!ratio_broken_q);
  end

  // First word edge after A's release
  logic [SettleWidth-1:0] settle_q;
  logic                   open;

  assign open = settle_q == SettleDone;

  always_ff @(posedge a_clk_i or negedge a_rst_n) begin
    if (!a_rst_n) begin
      settle_q <= '0;
    end else if (!open) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // B saw A in reset after its own last reset
  logic a_reset_seen_q;

  always_ff @(posedge b_clk_i or negedge b_rst_n) begin
    if (!b_rst_n) begin
      a_reset_seen_q <= 1'b0;
    end else if (!a_rst_n) begin
      a_reset_seen_q <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    assert (!(open && a_reset_seen_q && !a_run));
    assert (!a_held || !a_run);
  end

  // Reachability
  always_comb begin
    cover (open && a_reset_seen_q && a_run && b_run);
  end

  logic unused;
  assign unused = b_run;

endmodule
