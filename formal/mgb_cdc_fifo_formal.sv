// Formal harness for mgb_cdc_fifo
//
// Both clocks and both raw resets are free inputs sampled on the solver's
// global clock. The writer stores its sequence number since it last started,
// and the reader must see exactly its own count of words since it last
// started, which rules out lost, repeated and reordered words across restarts.
module mgb_cdc_fifo_formal (
    input logic wr_clk_i,
    input logic wr_rst_raw_ni,
    input logic wr_valid_i,
    input logic rd_clk_i,
    input logic rd_rst_raw_ni,
    input logic rd_ready_i
);

  localparam int unsigned Depth = 4;
  // Sequence numbers modulo 8 are enough: the FIFO holds at most four
  // words, so a lost, repeated or reordered word always reads as a number
  // other than the expected one. The narrower storage shortens the proof.
  localparam int unsigned CountWidth = 3;

  typedef logic [CountWidth-1:0] count_t;

  logic wr_rst_n;
  logic rd_rst_n;
  logic wr_full;
  logic wr_drop;
  logic wr_running;
  logic rd_valid;
  count_t rd_data;
  logic [$clog2(Depth):0] rd_level;
  logic rd_running;
  logic rd_restart;
  count_t write_count_q;
  count_t read_count_q;

  mgb_reset_sync u_wr_reset (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_raw_ni),
      .rst_no(wr_rst_n)
  );

  mgb_reset_sync u_rd_reset (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_raw_ni),
      .rst_no(rd_rst_n)
  );

  mgb_cdc_fifo #(
      .data_t(count_t),
      .Depth (Depth)
  ) u_fifo (
      .wr_clk_i    (wr_clk_i),
      .wr_rst_ni   (wr_rst_n),
      .wr_valid_i  (wr_valid_i),
      .wr_data_i   (write_count_q),
      .wr_full_o   (wr_full),
      .wr_drop_o   (wr_drop),
      .wr_running_o(wr_running),
      .rd_clk_i    (rd_clk_i),
      .rd_rst_ni   (rd_rst_n),
      .rd_valid_o  (rd_valid),
      .rd_data_o   (rd_data),
      .rd_ready_i  (rd_ready_i),
      .rd_level_o  (rd_level),
      .rd_running_o(rd_running),
      .rd_restart_o(rd_restart)
  );

  // Sequence counters
  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      write_count_q <= '0;
    end else if (!wr_running) begin
      write_count_q <= '0;
    end else if (wr_valid_i && !wr_full) begin
      write_count_q <= write_count_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      read_count_q <= '0;
    end else if (!rd_running) begin
      read_count_q <= '0;
    end else if (rd_valid && rd_ready_i) begin
      read_count_q <= read_count_q + 1'b1;
    end
  end

  // Start in reset
  // Each raw reset is held low until its clock has had one edge, so every
  // register starts from its reset value except the FIFO storage.
  logic wr_started_q = 1'b0;
  logic rd_started_q = 1'b0;

  always_ff @(posedge wr_clk_i) begin
    wr_started_q <= 1'b1;
  end

  always_ff @(posedge rd_clk_i) begin
    rd_started_q <= 1'b1;
  end

  always_comb begin
    assume (wr_started_q || !wr_rst_raw_ni);
    assume (rd_started_q || !rd_rst_raw_ni);
  end

  // Properties
  always_comb begin
    assert (!rd_valid || rd_data == read_count_q);
    assert (!rd_restart || rd_running);
    assert (!rd_valid || rd_running);
    assert (!(wr_full && !wr_running));
    assert (rd_level <= Depth);
  end

  // Reachability
  logic [1:0] restarts_q;

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      restarts_q <= '0;
    end else if (rd_restart && restarts_q != 2'd3) begin
      restarts_q <= restarts_q + 1'b1;
    end
  end

  always_comb begin
    cover (rd_valid && rd_ready_i && read_count_q == 2);
    cover (wr_drop && wr_running);
    cover (restarts_q == 2'd2 && rd_valid && rd_ready_i && read_count_q == 1);
  end

endmodule
