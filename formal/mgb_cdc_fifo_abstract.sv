// Stand-in for mgb_cdc_fifo in proofs on one clock that rest on its own proof
//
// The mgb_cdc_fifo proof shows that the reader takes, after each restart,
// exactly the words the writer stored since both sides last started, in order.
// Here that is all we keep: both sides run from one clock, the FIFO starts at
// a free time after both resets are released, any word may find it full, and
// the reader sees the oldest word at free times. This allows every ordering
// of writes and reads that the real crossing allows, and skips its start-up
// handshake, which shortens the traces of the ingest proof.
module mgb_cdc_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 8,
    parameter int unsigned StartFill = Depth / 2,
    parameter int unsigned SyncStages = 2,
    localparam int unsigned AddressWidth = unsigned'($clog2(Depth)),
    localparam int unsigned PointerWidth = AddressWidth + 1
) (
    input  logic                     wr_clk_i,
    input  logic                     wr_rst_ni,
    input  logic                     wr_valid_i,
    input  data_t                    wr_data_i,
    output logic                     wr_full_o,
    output logic                     wr_drop_o,
    output logic                     wr_running_o,
    output logic                     wr_held_o,
    input  logic                     rd_clk_i,
    input  logic                     rd_rst_ni,
    output logic                     rd_valid_o,
    output data_t                    rd_data_o,
    input  logic                     rd_ready_i,
    output logic  [PointerWidth-1:0] rd_level_o,
    output logic                     rd_running_o,
    output logic                     rd_restart_o
);

  typedef logic [PointerWidth-1:0] pointer_t;

  logic start;
  logic full;
  logic present;
  logic held;

  mgb_formal_free #(
      .Width(4)
  ) u_free (
      .value_o({start, full, present, held})
  );

  logic run_q;
  logic run_seen_q;
  pointer_t write_q;
  pointer_t read_q;
  pointer_t fill;
  data_t [Depth-1:0] storage_q;
  logic push;
  logic pop;

  assign fill = write_q - read_q;
  assign wr_full_o = run_q && (full || fill == pointer_t'(Depth));
  assign push = wr_valid_i && run_q && !wr_full_o;
  assign rd_valid_o = run_q && fill != '0 && present;
  assign pop = rd_valid_o && rd_ready_i;
  assign rd_data_o = storage_q[read_q[AddressWidth-1:0]];

  // Either reset stops both sides and empties the FIFO
  logic both_rst_n;

  assign both_rst_n = rd_rst_ni && wr_rst_ni;

  always_ff @(posedge rd_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      run_q <= 1'b0;
      run_seen_q <= 1'b0;
      write_q <= '0;
      read_q <= '0;
    end else begin
      run_seen_q <= run_q;
      if (!run_q && start) begin
        run_q <= 1'b1;
      end
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      storage_q[write_q[AddressWidth-1:0]] <= wr_data_i;
    end
  end

  // Drops are reported a cycle late, as in the real crossing
  logic drop_q;

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= wr_valid_i && wr_full_o;
    end
  end

  assign wr_drop_o    = drop_q;
  assign wr_running_o = run_q;
  assign wr_held_o    = !run_q && held;
  assign rd_level_o   = run_q ? fill : '0;
  assign rd_running_o = run_q;
  assign rd_restart_o = run_q && !run_seen_q;

  logic unused;
  assign unused = ^{StartFill, SyncStages};

endmodule
