// Synchronous flop FIFO, first word fall through
//
// A word pushed in one cycle can be popped in the next. The input is ready
// whenever the FIFO is not full and no flush is requested, so a full FIFO
// takes no word in the cycle it gives one. This keeps out_ready_i off the
// in_ready_o path. A flush empties the FIFO at the clock edge, after any pop
// in the same cycle.
module mgb_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned PointerWidth = (Depth > 1) ? unsigned'($clog2(Depth)) : 1,
    localparam int unsigned LevelWidth = unsigned'($clog2(Depth + 1))
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  data_t                  in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output data_t                  out_data_o,
    output logic  [LevelWidth-1:0] level_o
);

  localparam logic [PointerWidth-1:0] LastIndex = PointerWidth'(Depth - 1);

  data_t storage_q[Depth];
  logic [PointerWidth-1:0] write_index_q;
  logic [PointerWidth-1:0] read_index_q;
  logic [LevelWidth-1:0] level_q;
  logic full;
  logic empty;
  logic push;
  logic pop;

  assign full = (level_q == LevelWidth'(Depth));
  assign empty = (level_q == '0);
  assign in_ready_o = !full && !flush_i;
  assign out_valid_o = !empty;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_index_q] <= in_data_i;
    end
  end

  assign out_data_o = storage_q[read_index_q];

  // Pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
      read_index_q <= '0;
      level_q <= '0;
    end else if (flush_i) begin
      write_index_q <= '0;
      read_index_q <= '0;
      level_q <= '0;
    end else begin
      if (push) begin
        write_index_q <= (write_index_q == LastIndex) ? '0 : write_index_q + 1'b1;
      end
      if (pop) begin
        read_index_q <= (read_index_q == LastIndex) ? '0 : read_index_q + 1'b1;
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  assign level_o = level_q;

  if (Depth < 2) begin : gen_depth_check
    $error("mgb_fifo needs a depth of at least two");
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !full);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> !empty);
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= LevelWidth'(Depth));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_ready_o, out_valid_o}));
`endif

endmodule
