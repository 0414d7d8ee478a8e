// Formal harness for mgb_cdc_fifo
//
// Both clocks and both raw resets are free inputs sampled on the solver's
// global clock. Each word carries its number since the writer last started
// running, which the reader must see in order from zero after every
// restart, and a flag telling that a word was offered before the writer
// ran, counting from the first sample that the source may accept after a
// write reset. When the writer was released after the reader no word may
// carry the flag, so a word lost before the crossing runs is seen. The
// first word may come at any time after a write reset here. That the writer
// runs by then when it was released after the reader is proved on its own
// for the engine's first sample edge and for a write clock no faster than
// the read clock (mgb_cdc_restart_formal), and assumed here.
module mgb_cdc_fifo_formal (
    input logic wr_clk_i,
    input logic wr_rst_raw_ni,
    input logic wr_valid_i,
    input logic wr_open_i,
    input logic rd_clk_i,
    input logic rd_rst_raw_ni,
    input logic rd_ready_i
);

  localparam int unsigned Depth = 4;
  // Sequence numbers modulo 8 are enough: the FIFO holds at most four
  // words, so a lost, repeated or reordered word always reads as a number
  // other than the expected one. The narrower storage shortens the proof.
  localparam int unsigned CountWidth = 3;

  typedef struct packed {
    logic                  early;
    logic [CountWidth-1:0] number;
  } tag_t;

  logic wr_rst_n;
  logic rd_rst_n;
  logic wr_full;
  logic wr_drop;
  logic wr_running;
  logic wr_held;
  logic rd_valid;
  tag_t rd_data;
  logic [$clog2(Depth):0] rd_level;
  logic rd_running;
  logic rd_restart;
  tag_t write_tag;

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
      .data_t(tag_t),
      .Depth (Depth)
  ) u_fifo (
      .wr_clk_i    (wr_clk_i),
      .wr_rst_ni   (wr_rst_n),
      .wr_valid_i  (wr_valid_i),
      .wr_data_i   (write_tag),
      .wr_full_o   (wr_full),
      .wr_drop_o   (wr_drop),
      .wr_running_o(wr_running),
      .wr_held_o   (wr_held),
      .rd_clk_i    (rd_clk_i),
      .rd_rst_ni   (rd_rst_n),
      .rd_valid_o  (rd_valid),
      .rd_data_o   (rd_data),
      .rd_ready_i  (rd_ready_i),
      .rd_level_o  (rd_level),
      .rd_running_o(rd_running),
      .rd_restart_o(rd_restart)
  );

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

  // Word source
  // No word before the first allowed edge, which comes at a free time after
  // the write reset here. A word that finds the FIFO full takes no number,
  // as it is dropped with a count.
  logic                  open_q;
  logic                  early_q;
  logic [CountWidth-1:0] write_count_q;

  assign write_tag.early  = early_q;
  assign write_tag.number = write_count_q;

  always_comb begin
    assume (!wr_valid_i || open_q);
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      open_q        <= 1'b0;
      early_q       <= 1'b0;
      write_count_q <= '0;
    end else begin
      if (wr_open_i) begin
        open_q <= 1'b1;
      end
      if (wr_valid_i && !wr_running) begin
        early_q <= 1'b1;
      end
      if (!wr_running) begin
        write_count_q <= '0;
      end else if (wr_valid_i && !wr_full) begin
        write_count_q <= write_count_q + 1'b1;
      end
    end
  end

  // Writer start
  // The read side saw the writer in reset after its own last reset, so the
  // writer's last release came after the reader's. The reset is taken one
  // read edge late, when the reader also sees the writer's alarm, so that a
  // restart already under way when the writer resets again is not taken as
  // the one that follows it. A run of the reader is checked against the
  // first sample when such a writer reset came before the restart that
  // began it, so words left over from an earlier run are never checked.
  logic writer_reset_q;
  logic writer_later_q;
  logic writer_reset_pending_q;
  logic checked_q;
  logic checked;

  assign checked = rd_restart ? writer_reset_pending_q : checked_q;

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      writer_reset_q         <= 1'b0;
      writer_later_q         <= 1'b0;
      writer_reset_pending_q <= 1'b0;
      checked_q              <= 1'b0;
    end else begin
      writer_reset_q <= !wr_rst_n;
      if (rd_restart) begin
        checked_q              <= writer_reset_pending_q;
        writer_reset_pending_q <= 1'b0;
      end
      if (writer_reset_q) begin
        writer_later_q         <= 1'b1;
        writer_reset_pending_q <= 1'b1;
      end
    end
  end

  always_comb begin
    assume (!(open_q && writer_later_q && !wr_running));
  end

  // Word sink
  logic                  pop;
  logic [CountWidth-1:0] read_count_q;

  assign pop = rd_valid && rd_ready_i;

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      read_count_q <= '0;
    end else if (!rd_running) begin
      read_count_q <= '0;
    end else if (pop) begin
      read_count_q <= read_count_q + 1'b1;
    end
  end

  // Properties
  always_comb begin
    assert (!pop || rd_data.number == read_count_q);
    assert (!pop || !checked || !rd_data.early);
    assert (!wr_held || !wr_running);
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
    cover (pop && checked && rd_data.number == 3'd2);
    cover (wr_drop && wr_running);
    cover (restarts_q == 2'd2 && pop && read_count_q == 3'd1);
  end

endmodule
