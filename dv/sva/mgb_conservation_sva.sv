// Sample conservation checks on mgb_ingest
//
// Every block reaches the correlator as one event. A ready block must have
// had all 64 of its words written into its own slot, with no other block's
// word in between, and a slot the correlator holds is never written. The
// ring writes are bound from inside the ingest, because its word port to
// acquisition carries every crossed word, written or not. The checks pause
// after a front-end restart until the next core reset, because block indices
// then repeat and the two sides of the event queue see the restart at
// different times.
module mgb_conservation_sva
  import mgb_pkg::*;
#(
    parameter type word_t  = mgb_word_t,
    parameter type block_t = mgb_block_t
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   block_valid_o,
    input logic                   block_ready_i,
    input block_t                 block_o,
    input logic                   release_valid_i,
    input logic   [SlotWidth-1:0] release_slot_i,
    input logic                   ring_write_i,
    input word_t                  ring_word_i,
    input logic                   fe_restart_o
);

  localparam int unsigned Slots = 2 ** SlotWidth;

  typedef logic [BlockIndexWidth-1:0] block_index_t;

  logic [GroupWidth-1:0] write_word;
  logic [SlotWidth-1:0] write_slot;
  block_index_t write_block;
  logic take;
  logic take_block;

  assign write_word = ring_word_i.index[GroupWidth-1:0];
  assign write_slot = ring_word_i.index[GroupWidth+SlotWidth-1:GroupWidth];
  assign write_block = ring_word_i.index[WordIndexWidth-1:GroupWidth];
  assign take = block_valid_o && block_ready_i;
  assign take_block = take && block_o.kind != BlockRestart;

  // Slot contents and ownership
  logic [Slots-1:0] held_q;
  logic [Slots-1:0] filled_q;
  block_index_t [Slots-1:0] slot_block_q;
  logic [Slots-1:0][BlockGroups-1:0] slot_words_q;
  logic restart_seen_q;
  logic order_seen_q;
  block_index_t order_last_q;
  logic order_restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      filled_q <= '0;
      slot_block_q <= '0;
      slot_words_q <= '0;
      restart_seen_q <= 1'b0;
      order_seen_q <= 1'b0;
      order_last_q <= '0;
      order_restart_q <= 1'b0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (release_valid_i && release_slot_i == SlotWidth'(s)) begin
          held_q[s] <= 1'b0;
        end
        if (take && block_o.kind == BlockReady && block_o.slot == SlotWidth'(s)) begin
          held_q[s] <= 1'b1;
        end
      end

      if (ring_write_i) begin
        filled_q[write_slot] <= 1'b1;
        slot_block_q[write_slot] <= write_block;
        if (filled_q[write_slot] && slot_block_q[write_slot] == write_block) begin
          slot_words_q[write_slot][write_word] <= 1'b1;
        end else begin
          slot_words_q[write_slot] <= BlockGroups'(1) << write_word;
        end
      end

      if (fe_restart_o || (take && block_o.kind == BlockRestart)) begin
        restart_seen_q <= 1'b1;
      end

      if (take) begin
        order_seen_q <= block_o.kind != BlockRestart;
        order_last_q <= block_o.block;
        order_restart_q <= block_o.kind == BlockRestart;
      end
    end
  end

  logic checking;
  assign checking = !restart_seen_q;

  // A slot the correlator holds is never written
  write_free_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_write_i |-> !held_q[write_slot]);

  // The correlator releases only slots it holds
  release_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> held_q[release_slot_i]);

  // A ready block comes in its own slot, after the correlator released it
  ready_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && block_o.kind == BlockReady
      |-> !held_q[block_o.slot] && block_o.slot == block_o.block[SlotWidth-1:0]);

  // Block events in consecutive order, so no block is reported twice or passed over
  event_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_block && order_seen_q |-> block_o.block == order_last_q + 1'b1);

  // Block 0 first after a restart marker
  event_restart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_block && order_restart_q |-> block_o.block == '0);

  // A ready block had all 64 words written into its own slot
  ready_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checking && take && block_o.kind == BlockReady
      |-> block_o.slot == block_o.block[SlotWidth-1:0] && filled_q[block_o.slot]
          && slot_block_q[block_o.slot] == block_o.block && slot_words_q[block_o.slot] == '1);

  // Nothing is written for a block once it has been reported
  write_unreported_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checking && ring_write_i && order_seen_q |-> write_block > order_last_q);

endmodule
