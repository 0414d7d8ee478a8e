// Gray-pointer asynchronous FIFO with a fixed-fill reader
//
// The writer stores words at its own clock and passes its Gray pointer to the
// reader, and the reader passes its pointer back. The reader holds rd_valid_o
// low until its view of the fill reaches StartFill and from then on takes a
// word whenever that fill is at least StartFill. In steady traffic the fill
// therefore sits at StartFill - 1 between writes, and each word leaves a fixed
// distance behind the write that brings the fill up to StartFill.
//
// Read timing. Word n is presented once word n + StartFill - 1 is visible to
// the reader. A write becomes visible after read-clock edge PointerStages or
// PointerStages + 1, counting the first read-clock edge after the write as
// edge one, and the extra edge is the synchronizer uncertainty. With words
// written every T and rd_ready_i high, word n is taken more than
// (StartFill - 1) * T + PointerStages * Tr and at most
// (StartFill - 1) * T + (PointerStages + 2) * Tr after its own write (Tr is
// the read-clock period). Words that become visible together leave one per
// read cycle, and the last StartFill - 1 words wait for further writes. The
// writer sees reads late, so words written at least
// (PointerStages + 2) * (Tw + Tr) / (Depth - StartFill + 1) apart never find
// the FIFO full (Tw + Tr with the default sizes).
//
// Resets. Each side is reset only by its own reset, and mgb_cdc_restart
// carries a reset of either side to the other as an alarm and a handshake.
// While either side is in reset or restarting, the writer drops every word,
// the reader presents none and both pointers are held at zero. Both sides
// then run again from an empty FIFO and rd_restart_o pulses once. The
// pointers cross with one synchronizer stage more than the alarms, so a
// pointer cleared by a reset is never seen before the alarm that stops the
// other side. The writer learns of a reader reset only through the
// synchronizer, so a word accepted in the first write cycles after a reader
// reset is lost with the restart. wr_held_o marks the write cycles in which
// the writer sees the reader side in reset or restarting, so the source can
// tell those drops from drops in its own restart.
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

  localparam int unsigned PointerStages = SyncStages + 1;
  localparam logic [PointerWidth-1:0] DepthLevel = PointerWidth'(Depth);
  localparam logic [PointerWidth-1:0] StartLevel = PointerWidth'(StartFill);

  typedef logic [PointerWidth-1:0] pointer_t;

  function automatic pointer_t binary_to_gray(pointer_t binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic pointer_t gray_to_binary(pointer_t gray);
    pointer_t binary;
    binary[PointerWidth-1] = gray[PointerWidth-1];
    for (int i = int'(PointerWidth) - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  data_t storage_q[Depth];

  logic wr_run;
  logic wr_held;
  pointer_t wr_binary_q;
  pointer_t wr_gray_q;
  pointer_t rd_gray_in_wr;
  pointer_t wr_fill;
  logic wr_full;
  logic wr_push;
  logic wr_drop_q;

  logic rd_run;
  logic rd_run_q;
  pointer_t rd_binary_q;
  pointer_t rd_gray_q;
  pointer_t wr_gray_in_rd;
  pointer_t rd_fill;
  logic rd_pop;

  // Restart handshake
  mgb_cdc_restart #(
      .SyncStages(SyncStages)
  ) u_restart (
      .a_clk_i (wr_clk_i),
      .a_rst_ni(wr_rst_ni),
      .a_run_o (wr_run),
      .a_held_o(wr_held),
      .b_clk_i (rd_clk_i),
      .b_rst_ni(rd_rst_ni),
      .b_run_o (rd_run)
  );

  // Write side
  mgb_sync #(
      .Width (PointerWidth),
      .Stages(PointerStages)
  ) u_sync_rd_pointer (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_in_wr)
  );

  assign wr_fill = wr_binary_q - gray_to_binary(rd_gray_in_wr);
  assign wr_full = (wr_fill == DepthLevel);
  assign wr_push = wr_valid_i && wr_run && !wr_full;

  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      storage_q[wr_binary_q[AddressWidth-1:0]] <= wr_data_i;
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_binary_q <= '0;
      wr_gray_q   <= '0;
      wr_drop_q   <= 1'b0;
    end else begin
      if (!wr_run) begin
        wr_binary_q <= '0;
        wr_gray_q   <= '0;
      end else if (wr_push) begin
        wr_binary_q <= wr_binary_q + 1'b1;
        wr_gray_q   <= binary_to_gray(wr_binary_q + 1'b1);
      end
      wr_drop_q <= wr_valid_i && !wr_push;
    end
  end

  assign wr_full_o = wr_run && wr_full;
  assign wr_drop_o = wr_drop_q;
  assign wr_running_o = wr_run;
  assign wr_held_o = wr_held;

  // Read side
  mgb_sync #(
      .Width (PointerWidth),
      .Stages(PointerStages)
  ) u_sync_wr_pointer (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_in_rd)
  );

  assign rd_fill = gray_to_binary(wr_gray_in_rd) - rd_binary_q;
  assign rd_valid_o = rd_run && (rd_fill >= StartLevel);
  assign rd_pop = rd_valid_o && rd_ready_i;
  assign rd_data_o = storage_q[rd_binary_q[AddressWidth-1:0]];

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_binary_q <= '0;
      rd_gray_q <= '0;
      rd_run_q <= 1'b0;
    end else begin
      if (!rd_run) begin
        rd_binary_q <= '0;
        rd_gray_q   <= '0;
      end else if (rd_pop) begin
        rd_binary_q <= rd_binary_q + 1'b1;
        rd_gray_q   <= binary_to_gray(rd_binary_q + 1'b1);
      end
      rd_run_q <= rd_run;
    end
  end

  assign rd_level_o   = rd_run ? rd_fill : '0;
  assign rd_running_o = rd_run;
  assign rd_restart_o = rd_run && !rd_run_q;

  // Parameter checks
  if (Depth < 4 || (Depth & (Depth - 1)) != 0) begin : gen_depth_check
    $error("mgb_cdc_fifo needs a power-of-two depth of at least four");
  end
  if (StartFill < 1 || StartFill > Depth) begin : gen_start_fill_check
    $error("mgb_cdc_fifo needs StartFill between one and Depth");
  end

`ifdef FORMAL
  // Properties for the formal proof
  always_comb begin
    assert (!wr_run || wr_fill <= DepthLevel);
    assert (!rd_run || rd_fill <= DepthLevel);
    assert (!rd_valid_o || rd_fill >= StartLevel);
    assert (wr_gray_q == binary_to_gray(wr_binary_q));
    assert (rd_gray_q == binary_to_gray(rd_binary_q));
  end
`endif

`ifndef SYNTHESIS
  // Word tags for checking
  // Every stored word gets its sequence number since the writer last started,
  // and the reader checks that it takes them in order from zero after a restart.
  int unsigned write_sequence_q;
  int unsigned read_sequence_q;
  int unsigned tag_q[Depth];

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      write_sequence_q <= 0;
    end else if (!wr_run) begin
      write_sequence_q <= 0;
    end else if (wr_push) begin
      write_sequence_q <= write_sequence_q + 1;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      tag_q[wr_binary_q[AddressWidth-1:0]] <= write_sequence_q;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      read_sequence_q <= 0;
    end else if (!rd_run) begin
      read_sequence_q <= 0;
    end else if (rd_pop) begin
      read_sequence_q <= read_sequence_q + 1;
    end
  end

  // Assertions
  logic [AddressWidth-1:0] rd_address;
  logic wr_outputs_known;
  logic rd_outputs_known;

  assign rd_address = rd_binary_q[AddressWidth-1:0];
  assign wr_outputs_known = !$isunknown({wr_full_o, wr_drop_o, wr_running_o});
  assign rd_outputs_known = !$isunknown({rd_valid_o, rd_running_o, rd_restart_o});

  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_push |-> !wr_full);
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_run |-> wr_fill <= DepthLevel);
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_drop_o |-> $past(wr_valid_i));
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_outputs_known);
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_run |-> rd_fill <= DepthLevel);
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
                   rd_valid_o |-> rd_fill >= StartLevel);
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
                   rd_pop |-> tag_q[rd_address] == read_sequence_q);
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_restart_o |-> rd_running_o);
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
                   rd_valid_o && !rd_ready_i |=> !rd_running_o || rd_valid_o);
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
                   rd_valid_o && !rd_ready_i && rd_running_o |=> $stable(
      rd_data_o
  ));
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_outputs_known);
`endif

endmodule
