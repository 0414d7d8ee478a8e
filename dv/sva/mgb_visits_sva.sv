// Visit checks on the ports of mgb_correlator
//
// A visit that streams loads the code generator once, so the loads between
// two block handshakes are the block's visits. No channel may be visited
// twice in a block, channels come in ascending order, and a channel enabled
// from the block's start up to its turn must be visited. Every streaming visit
// of a ready block reads the 64 words of the block's slot once each, in
// order, and the slot is released once, after the last of those reads.
module mgb_visits_sva
  import mgb_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    parameter type block_tag_t = mgb_block_tag_t,
    parameter type ring_req_t = mgb_ring_req_t,
    parameter type cg_load_t = mgb_cg_load_t
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         block_valid_i,
    input logic                         block_ready_o,
    input block_tag_t                   block_i,
    input logic                         ring_req_valid_o,
    input logic                         ring_req_ready_i,
    input ring_req_t                    ring_req_o,
    input logic                         release_valid_o,
    input logic       [  SlotWidth-1:0] release_slot_o,
    input logic                         cg_load_valid_o,
    input logic                         cg_load_ready_i,
    input cg_load_t                     cg_load_o,
    input logic       [NumChannels-1:0] chan_enable_o
);

  localparam int unsigned Slots = 2 ** SlotWidth;
  localparam int unsigned ReadQueueDepth = 4;
  localparam int unsigned ReadCountWidth = 3;

  typedef logic [ChannelWidth-1:0] channel_t;

  logic block_fire;
  logic ring_fire;
  logic load_fire;

  assign block_fire = block_valid_i && block_ready_o;
  assign ring_fire  = ring_req_valid_o && ring_req_ready_i;
  assign load_fire  = cg_load_valid_o && cg_load_ready_i;

  // Current block
  block_tag_t tag_q;
  logic tag_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      tag_valid_q <= 1'b0;
    end else if (block_fire) begin
      tag_q <= block_i;
      tag_valid_q <= block_i.blk.kind != BlockRestart;
    end
  end

  // Visits of the current block
  logic [NumChannels-1:0] visited_q;
  logic [NumChannels-1:0] owed_q;
  logic visit_seen_q;
  channel_t visit_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visited_q <= '0;
      owed_q <= '0;
      visit_seen_q <= 1'b0;
      visit_last_q <= '0;
    end else if (block_fire) begin
      visited_q <= '0;
      owed_q <= (block_i.blk.kind == BlockRestart) ? '0 : chan_enable_o;
      visit_seen_q <= 1'b0;
    end else begin
      if (load_fire) begin
        visited_q[cg_load_o.channel] <= 1'b1;
        visit_seen_q <= 1'b1;
        visit_last_q <= cg_load_o.channel;
      end
      owed_q <= owed_q & chan_enable_o;
    end
  end

  // Reads owed by streaming visits of ready blocks, in visit order
  logic [ReadQueueDepth-1:0][SlotWidth-1:0] read_slot_q;
  logic [ReadCountWidth-1:0] read_count_q;
  logic [GroupWidth-1:0] read_group_q;
  logic read_push;
  logic read_pop;
  logic [ReadCountWidth-1:0] read_tail;

  assign read_push = load_fire && tag_q.blk.kind == BlockReady;
  assign read_pop  = ring_fire && read_group_q == GroupWidth'(BlockGroups - 1);
  assign read_tail = read_count_q - ReadCountWidth'(read_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
      read_group_q <= '0;
      read_slot_q  <= '0;
    end else begin
      read_count_q <= read_count_q + ReadCountWidth'(read_push) - ReadCountWidth'(read_pop);
      if (ring_fire) begin
        read_group_q <= read_group_q + 1'b1;
      end
      if (read_pop) begin
        for (int e = 0; e < ReadQueueDepth - 1; e++) begin
          read_slot_q[e] <= read_slot_q[e+1];
        end
      end
      if (read_push) begin
        read_slot_q[read_tail] <= tag_q.blk.slot;
      end
    end
  end

  // Ring slots held by the correlator
  logic [Slots-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (release_valid_o && release_slot_o == SlotWidth'(s)) begin
          held_q[s] <= 1'b0;
        end
        if (block_fire && block_i.blk.kind == BlockReady && block_i.blk.slot == SlotWidth'(s)) begin
          held_q[s] <= 1'b1;
        end
      end
    end
  end

  logic release_owed;

  always_comb begin
    release_owed = 1'b0;
    for (int e = 0; e < ReadQueueDepth; e++) begin
      if (ReadCountWidth'(e) < read_count_q && read_slot_q[e] == release_slot_o) begin
        release_owed = 1'b1;
      end
    end
  end

  // No channel is visited twice in one block
  visit_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_fire |-> !visited_q[cg_load_o.channel]);

  // Channels in ascending order
  visit_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_fire && visit_seen_q |-> cg_load_o.channel > visit_last_q);

  // Every channel enabled from the block's start up to its turn is visited
  visit_every_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_fire && tag_valid_q |-> (owed_q & ~visited_q) == '0);

  // A restart marker has no visits
  visit_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_fire |-> tag_valid_q);

  // Reads belong to a streaming visit of a ready block, one word each in order
  read_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_fire |-> read_count_q != '0);

  read_address_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_fire |-> ring_req_o.addr == {read_slot_q[0], read_group_q});

  read_queue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_count_q <= ReadCountWidth'(ReadQueueDepth));

  // A slot is released once, after every read of its block
  release_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_o |-> held_q[release_slot_o] && !release_owed);

endmodule
