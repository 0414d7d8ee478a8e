// Ordered block-event queue of the sample ingest
//
// Block events arrive in block order and leave one per cycle. Because every
// block gets exactly one event, the queue holds no block numbers: the head
// counter names the block of the next event, and a run of lost blocks is one
// entry holding the block where the run ends, so a long stall costs one
// entry. A run that follows another run is merged into it, and a second
// restart marker with only lost blocks since the first one is folded into it,
// which bounds the queue by the number of ring slots. The blocks dropped by a
// fold get no event, but they are counted out on block_lost_o like the others.
module mgb_ingest_events #(
    parameter int unsigned Slots = 4,
    parameter type block_t = mgb_pkg::mgb_block_t
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Head block after a core reset
    input  logic                                                    sync_valid_i,
    input  logic                     [mgb_pkg::BlockIndexWidth-1:0] sync_block_i,
    // New event
    input  logic                                                    push_valid_i,
    input  mgb_pkg::mgb_block_kind_e                                push_kind_i,
    input  logic                     [mgb_pkg::BlockIndexWidth-1:0] push_block_i,
    input  logic                     [mgb_pkg::BlockIndexWidth-1:0] push_block_next_i,
    input  logic                                                    push_through_i,
    input  logic                     [      mgb_pkg::SlotWidth-1:0] push_slot_i,
    input  logic                                                    push_lose_i,
    // Events to the timebase
    output logic                                                    block_valid_o,
    input  logic                                                    block_ready_i,
    output block_t                                                  block_o,
    output logic                                                    block_lost_o
);
  import mgb_pkg::*;

  // Ready entries are bounded by the slots. Between two ready or restart
  // entries there is at most one run, and restart entries need a ready one
  // between them, which gives 2 * Slots + 1 other entries and as many runs
  // plus one.
  localparam int unsigned Depth = 4 * Slots + 3;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned RestartCountWidth = $clog2(Slots + 2);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  typedef struct packed {
    mgb_block_kind_e            kind;
    logic                       lose;
    logic [SlotWidth-1:0]       slot;
    logic [BlockIndexWidth-1:0] block;
  } entry_t;

  entry_t [            Depth-1:0] entries_q;
  logic   [         PtrWidth-1:0] head_ptr_q;
  logic   [         PtrWidth-1:0] tail_ptr_q;
  logic   [       CountWidth-1:0] count_q;
  logic   [RestartCountWidth-1:0] restarts_q;
  logic                           restart_open_q;
  logic   [  BlockIndexWidth-1:0] head_block_q;
  logic   [  BlockIndexWidth-1:0] head_next_q;
  logic                           out_valid_q;
  block_t                         out_q;
  logic                           lost_q;

  // Pointer steps
  function automatic logic [PtrWidth-1:0] ptr_inc(input logic [PtrWidth-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [PtrWidth-1:0] ptr_dec(input logic [PtrWidth-1:0] ptr);
    return (ptr == '0) ? LastPtr : ptr - 1'b1;
  endfunction

  // Expander
  entry_t head;
  logic   advance;
  logic   head_run_done;
  logic   pop;
  logic   pop_restart;
  logic   clear_lose;
  block_t out_next;

  assign head = entries_q[head_ptr_q];
  assign advance = count_q != '0 && (!out_valid_q || block_ready_i);
  assign head_run_done = head_next_q == head.block;

  always_comb begin
    pop         = 1'b0;
    pop_restart = 1'b0;
    clear_lose  = 1'b0;
    out_next    = '0;
    unique case (head.kind)
      BlockReady: begin
        out_next.kind  = BlockReady;
        out_next.block = head_block_q;
        out_next.slot  = head.slot;
        pop            = advance;
      end
      BlockLost: begin
        out_next.kind  = BlockLost;
        out_next.block = head_block_q;
        pop            = advance && head_run_done;
      end
      default: begin
        if (head.lose) begin
          out_next.kind  = BlockLost;
          out_next.block = head_block_q;
          clear_lose     = advance;
        end else begin
          out_next.kind = BlockRestart;
          pop           = advance;
          pop_restart   = advance;
        end
      end
    endcase
  end

  // Tail side
  mgb_block_kind_e                last_kind;
  logic            [PtrWidth-1:0] last_ptr;
  logic                           last_leaving;
  logic                           merge;
  logic                           fold;
  logic                           fold_drop_run;
  logic                           append;
  entry_t                         push_entry;

  assign last_ptr = ptr_dec(tail_ptr_q);
  assign last_kind = entries_q[last_ptr].kind;
  assign last_leaving = pop && count_q == CountWidth'(1);

  assign merge = push_valid_i && push_kind_i == BlockLost && count_q != '0
      && last_kind == BlockLost && !last_leaving;
  assign fold = push_valid_i && push_kind_i == BlockRestart && restart_open_q
      && !(pop_restart && restarts_q == RestartCountWidth'(1));
  assign fold_drop_run = fold && last_kind == BlockLost;
  assign append = push_valid_i && !merge && !fold;

  always_comb begin
    push_entry       = '0;
    push_entry.kind  = push_kind_i;
    push_entry.lose  = push_lose_i;
    push_entry.slot  = push_slot_i;
    push_entry.block = push_through_i ? push_block_next_i : push_block_i;
  end

  // Queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ptr_q     <= '0;
      tail_ptr_q     <= '0;
      count_q        <= '0;
      restarts_q     <= '0;
      restart_open_q <= 1'b0;
    end else begin
      if (pop) begin
        head_ptr_q <= ptr_inc(head_ptr_q);
      end

      if (append) begin
        tail_ptr_q <= ptr_inc(tail_ptr_q);
      end else if (fold_drop_run) begin
        tail_ptr_q <= last_ptr;
      end

      count_q <= count_q + CountWidth'(append) - CountWidth'(pop) - CountWidth'(fold_drop_run);

      restarts_q <= restarts_q + RestartCountWidth'(append && push_kind_i == BlockRestart)
          - RestartCountWidth'(pop_restart);

      if (append && push_kind_i == BlockRestart) begin
        restart_open_q <= 1'b1;
      end else if (append && push_kind_i == BlockReady) begin
        restart_open_q <= 1'b0;
      end else if (pop_restart && restarts_q == RestartCountWidth'(1)) begin
        restart_open_q <= 1'b0;
      end
    end
  end

  // Entries are data and need no reset; the pointers decide what is valid
  always_ff @(posedge clk_i) begin
    if (clear_lose) begin
      entries_q[head_ptr_q].lose <= 1'b0;
    end
    if (merge) begin
      entries_q[last_ptr].block <= push_entry.block;
    end
    if (append) begin
      entries_q[tail_ptr_q] <= push_entry;
    end
  end

  // Blocks of an abandoned count
  // The count between two folded markers holds only lost blocks, from 0 to
  // the end of the dropped run, and the block being filled at the second
  // marker. We add them up in two steps and pay them out one per cycle in
  // which no lost event leaves.
  localparam int unsigned AbandonedWidth = 32;
  localparam logic [AbandonedWidth-1:0] AbandonedMax = '1;

  logic [BlockIndexWidth-1:0] fold_run;
  logic                       abandoned_valid_q;
  logic [ AbandonedWidth-1:0] abandoned_new_q;
  logic [ AbandonedWidth-1:0] abandoned_q;
  logic [   AbandonedWidth:0] abandoned_sum;
  logic [   AbandonedWidth:0] abandoned_fold;
  logic                       lost_event;
  logic                       lost_pay;

  assign fold_run = fold_drop_run ? entries_q[last_ptr].block : '0;
  assign abandoned_fold = {1'b0, fold_run[AbandonedWidth-1:0]} + (AbandonedWidth + 1)'(push_lose_i);
  assign abandoned_sum = {1'b0, abandoned_q} + {1'b0, abandoned_new_q};
  assign lost_event = block_valid_o && block_ready_i && block_o.kind == BlockLost;
  assign lost_pay = !lost_event && !abandoned_valid_q && abandoned_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandoned_valid_q <= 1'b0;
      abandoned_new_q   <= '0;
      abandoned_q       <= '0;
    end else begin
      abandoned_valid_q <= fold;
      if (fold) begin
        abandoned_new_q <= (fold_run[BlockIndexWidth-1:AbandonedWidth] != '0 ||
                            abandoned_fold[AbandonedWidth]) ? AbandonedMax :
            abandoned_fold[AbandonedWidth-1:0];
      end
      if (abandoned_valid_q) begin
        abandoned_q <= abandoned_sum[AbandonedWidth] ? AbandonedMax :
            abandoned_sum[AbandonedWidth-1:0];
      end else if (lost_pay) begin
        abandoned_q <= abandoned_q - 1'b1;
      end
    end
  end

  // Head block and output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_block_q <= '0;
      head_next_q  <= BlockIndexWidth'(1);
      out_valid_q  <= 1'b0;
      out_q        <= '0;
      lost_q       <= 1'b0;
    end else begin
      lost_q <= lost_event || lost_pay;

      if (!out_valid_q || block_ready_i) begin
        out_valid_q <= count_q != '0;
        if (count_q != '0) begin
          out_q <= out_next;
        end
      end

      if (sync_valid_i) begin
        head_block_q <= sync_block_i;
        head_next_q  <= sync_block_i + 1'b1;
      end else if (advance && out_next.kind == BlockRestart) begin
        head_block_q <= '0;
        head_next_q  <= BlockIndexWidth'(1);
      end else if (advance && !clear_lose) begin
        head_block_q <= head_next_q;
        head_next_q  <= head_next_q + 1'b1;
      end
    end
  end

  assign block_valid_o = out_valid_q;
  assign block_o       = out_q;
  assign block_lost_o  = lost_q;

`ifndef SYNTHESIS
  // The block after the pushed one comes precomputed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> push_block_next_i == push_block_i + 1'b1);

  // Queue bound
  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      append |-> count_q < CountWidth'(Depth) || pop);

  // Output handshake
  out_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_valid_o && !block_ready_i |=> block_valid_o && $stable(
      block_o
  ));

  // A ready entry is emitted with its own block
  ready_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && head.kind == BlockReady |-> head.block == head_block_q);

  // A run never ends at or before its first block
  run_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && head.kind == BlockLost |-> head_block_q < head.block);

  // The head counter is only set while the queue is empty
  sync_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_valid_i |-> count_q == '0 && !(push_valid_i && push_kind_i == BlockRestart));

  head_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_next_q == head_block_q + 1'b1);

  // Events leave in consecutive block order between restart markers
  logic                       seen_block_q;
  logic [BlockIndexWidth-1:0] seen_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_block_q <= 1'b0;
      seen_last_q  <= '0;
    end else if (block_valid_o && block_ready_i) begin
      seen_block_q <= block_o.kind != BlockRestart;
      seen_last_q  <= block_o.block;
    end
  end

  event_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_valid_o && block_o.kind != BlockRestart && seen_block_q
      |-> block_o.block == seen_last_q + 1'b1);

  // A dropped run lies behind the marker it is folded into
  fold_run_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_drop_run |-> entries_q[last_ptr].kind == BlockLost && last_ptr != head_ptr_q);

  // Folds are far apart, so each one is added before the next
  fold_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fold |-> !abandoned_valid_q);

  restart_first_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_valid_o && block_ready_i && block_o.kind == BlockRestart
      |=> !block_valid_o || block_o.kind == BlockRestart || block_o.block == '0);
`endif

endmodule
