// Per-block progress checks on the ports of mgb_correlator
//
// From the handshake that gives the scheduler a block, the scheduler must be
// ready for the next block, and the block's last visit must have completed
// (block_index_o reaches it), within the bound. The bound is the 80-cycle visit
// budget for every channel plus one visit, and one 48-cycle loop-engine
// answer. The count pauses while STOP is set, because the scheduler then
// takes no block. A block whose index is already on block_index_o when it is
// taken is not tracked.
module mgb_progress_sva
  import mgb_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    parameter type block_tag_t = mgb_block_tag_t
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             block_valid_i,
    input logic                             block_ready_o,
    input block_tag_t                       block_i,
    input logic                             stop_i,
    input logic       [BlockIndexWidth-1:0] block_index_o
);

  localparam int unsigned VisitBudget = 80;
  localparam int unsigned LoopAnswer = 48;
  localparam int unsigned BlockBound = (NumChannels + 1) * VisitBudget + LoopAnswer;
  localparam int unsigned AgeWidth = 16;
  localparam int unsigned OpenDepth = 3;
  localparam int unsigned OpenCountWidth = 3;

  typedef logic [BlockIndexWidth-1:0] block_index_t;
  typedef logic [AgeWidth-1:0] age_t;

  logic block_fire;
  assign block_fire = block_valid_i && block_ready_o;

  // Scheduler ready again
  age_t age_q;
  logic block_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
      block_open_q <= 1'b0;
    end else if (block_fire) begin
      age_q <= '0;
      block_open_q <= 1'b1;
    end else if (block_open_q) begin
      if (block_ready_o) begin
        block_open_q <= 1'b0;
      end else if (!stop_i && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // Blocks taken and not yet completed
  block_index_t [OpenDepth-1:0] open_block_q;
  age_t [OpenDepth-1:0] open_age_q;
  logic [OpenCountWidth-1:0] open_count_q;
  logic open_push;
  logic open_pop;
  logic [OpenCountWidth-1:0] open_tail;

  assign open_push = block_fire && block_i.blk.kind != BlockRestart
      && block_i.blk.block != block_index_o;
  assign open_pop = open_count_q != '0 && block_index_o == open_block_q[0];
  assign open_tail = open_count_q - OpenCountWidth'(open_pop);

  function automatic age_t older(input age_t age);
    return (age != '1) ? age + 1'b1 : age;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q <= '0;
      open_block_q <= '0;
      open_age_q   <= '0;
    end else begin
      open_count_q <= open_count_q + OpenCountWidth'(open_push) - OpenCountWidth'(open_pop);
      for (int e = 0; e < OpenDepth; e++) begin
        if (!stop_i) begin
          open_age_q[e] <= older(open_age_q[e]);
        end
      end
      if (open_pop) begin
        for (int e = 0; e < OpenDepth - 1; e++) begin
          open_block_q[e] <= open_block_q[e+1];
          open_age_q[e]   <= stop_i ? open_age_q[e+1] : older(open_age_q[e+1]);
        end
      end
      if (open_push) begin
        open_block_q[open_tail] <= block_i.blk.block;
        open_age_q[open_tail]   <= '0;
      end
    end
  end

  // Scheduler ready for the next block within the bound
  scheduler_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_open_q |-> age_q < age_t'(BlockBound));

  // Every visit of the oldest open block completed within the bound
  block_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_count_q != '0 |-> open_age_q[0] < age_t'(BlockBound));

  open_depth_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_count_q <= OpenCountWidth'(OpenDepth));

endmodule
