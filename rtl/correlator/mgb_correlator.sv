// Correlator and channel scheduler
//
// The scheduler preloads each visit into one of two slots while the previous
// visit streams, the datapath runs the slot's 64 groups through the carrier
// wipe-off, tap sums and accumulators, and the visit end stores the context
// and emits the records and loop-init items to the loop engine through a short
// buffer. Visits of one block follow each other back to back.
module mgb_correlator
  import mgb_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg,
    parameter type block_tag_t = mgb_block_tag_t,
    parameter type ring_req_t = mgb_ring_req_t,
    parameter type ring_rsp_t = mgb_ring_rsp_t,
    parameter type cg_load_t = mgb_cg_load_t,
    parameter type cg_group_t = mgb_cg_group_t,
    parameter type code_ctx_t = mgb_code_ctx_t,
    parameter type commit_req_t = mgb_commit_req_t,
    parameter type commit_rsp_t = mgb_commit_rsp_t,
    parameter type cmd_req_t = mgb_cmd_req_t,
    parameter type cmd_rsp_t = mgb_cmd_rsp_t,
    parameter type loop_cmd_t = mgb_loop_cmd_t,
    parameter type mode_req_t = mgb_mode_req_t,
    parameter type mode_rsp_t = mgb_mode_rsp_t,
    parameter type loop_item_t = mgb_loop_item_t,
    localparam int unsigned NumChannels = Cfg.NumChannels,
    localparam int unsigned NumCommits = Cfg.NumCommits,
    localparam int unsigned ItemBufferDepth = 4,
    localparam int unsigned ItemBufferLevelWidth = $clog2(ItemBufferDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tagged blocks
    input  logic       block_valid_i,
    output logic       block_ready_o,
    input  block_tag_t block_i,

    // Sample ring
    output logic                      ring_req_valid_o,
    input  logic                      ring_req_ready_i,
    output ring_req_t                 ring_req_o,
    input  logic                      ring_rsp_valid_i,
    input  ring_rsp_t                 ring_rsp_i,
    output logic                      release_valid_o,
    output logic      [SlotWidth-1:0] release_slot_o,

    // Code generator
    output logic                         cg_load_valid_o,
    input  logic                         cg_load_ready_i,
    output cg_load_t                     cg_load_o,
    input  logic                         cg_group_valid_i,
    output logic                         cg_group_ready_o,
    input  cg_group_t                    cg_group_i,
    input  logic                         cg_store_valid_i,
    input  logic      [ChannelWidth-1:0] cg_store_channel_i,
    input  code_ctx_t                    cg_store_i,

    // Host
    input  logic                                   commit_req_valid_i,
    output logic                                   commit_req_ready_o,
    input  commit_req_t                            commit_req_i,
    output logic                                   commit_rsp_valid_o,
    output commit_rsp_t                            commit_rsp_o,
    input  logic                                   cmd_req_valid_i,
    output logic                                   cmd_req_ready_o,
    input  cmd_req_t                               cmd_req_i,
    output logic                                   cmd_rsp_valid_o,
    output cmd_rsp_t                               cmd_rsp_o,
    input  logic                                   mode_req_valid_i,
    output logic                                   mode_req_ready_o,
    input  mode_req_t                              mode_req_i,
    output logic                                   mode_rsp_valid_o,
    output mode_rsp_t                              mode_rsp_o,
    input  logic                                   stop_i,
    output logic                                   stopped_o,
    output logic                                   busy_o,
    input  logic             [    NumChannels-1:0] chan_error_clear_i,
    output mgb_chan_status_t [    NumChannels-1:0] chan_status_o,
    output logic             [    NumChannels-1:0] chan_enable_o,
    output logic             [    NumChannels-1:0] chan_error_o,
    output logic             [     NumCommits-1:0] commit_used_o,
    output logic             [BlockIndexWidth-1:0] block_index_o,
    output logic                                   chan_error_irq_o,
    output logic                                   block_lost_o,

    // Records and loop-init items to the loop engine
    output logic       item_valid_o,
    input  logic       item_ready_i,
    output loop_item_t item_o,

    // Loop engine
    input logic      loop_cmd_valid_i,
    input loop_cmd_t loop_cmd_i
);

  mgb_corr_visit_t [VisitSlots-1:0] slot;
  logic [VisitSlots-1:0] slot_valid;
  mgb_corr_result_t [VisitSlots-1:0] result;
  logic [VisitSlots-1:0] done;
  logic slot_free_valid;
  logic [VisitSlotWidth-1:0] slot_free_index;
  logic [NumChannels-1:0][GenerationWidth-1:0] generation;
  logic [NumChannels-1:0] loop_mode;

  logic store_valid;
  logic [RingAddrWidth-1:0] store_addr;
  logic [ContextWidth-1:0] store_data;
  logic error_set_valid;
  logic [ChannelWidth-1:0] error_set_channel;
  logic loop_set_valid;
  logic [ChannelWidth-1:0] loop_set_channel;

  logic cancel_event_valid;
  logic [ChannelWidth-1:0] cancel_event_channel;
  logic stale_event_valid;
  logic [ChannelWidth-1:0] stale_event_channel;
  logic [BlockIndexWidth-1:0] stale_event_block;
  logic restart_valid;
  logic [NumChannels-1:0] restart_stopped;
  logic [NumChannels-1:0] restart_commits;
  logic [NumChannels-1:0] restart_commands;
  logic [NumChannels-1:0] restart_modes;
  logic [NumChannels-1:0] restart_mode_hw;
  logic restart_epoch;
  logic events_busy;
  logic visit_end_busy;
  logic sched_idle;
  logic emit_valid;
  loop_item_t emit_item;
  logic buffer_ready;
  logic [ItemBufferLevelWidth-1:0] buffer_level;

  mgb_corr_sched #(
      .Cfg         (Cfg),
      .block_tag_t (block_tag_t),
      .cg_load_t   (cg_load_t),
      .commit_req_t(commit_req_t),
      .commit_rsp_t(commit_rsp_t),
      .cmd_req_t   (cmd_req_t),
      .cmd_rsp_t   (cmd_rsp_t),
      .loop_cmd_t  (loop_cmd_t),
      .mode_req_t  (mode_req_t),
      .mode_rsp_t  (mode_rsp_t)
  ) u_sched (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .block_valid_i         (block_valid_i),
      .block_ready_o         (block_ready_o),
      .block_i               (block_i),
      .cg_load_valid_o       (cg_load_valid_o),
      .cg_load_ready_i       (cg_load_ready_i),
      .cg_load_o             (cg_load_o),
      .commit_req_valid_i    (commit_req_valid_i),
      .commit_req_ready_o    (commit_req_ready_o),
      .commit_req_i          (commit_req_i),
      .commit_rsp_valid_o    (commit_rsp_valid_o),
      .commit_rsp_o          (commit_rsp_o),
      .cmd_req_valid_i       (cmd_req_valid_i),
      .cmd_req_ready_o       (cmd_req_ready_o),
      .cmd_req_i             (cmd_req_i),
      .cmd_rsp_valid_o       (cmd_rsp_valid_o),
      .cmd_rsp_o             (cmd_rsp_o),
      .loop_cmd_valid_i      (loop_cmd_valid_i),
      .loop_cmd_i            (loop_cmd_i),
      .mode_req_valid_i      (mode_req_valid_i),
      .mode_req_ready_o      (mode_req_ready_o),
      .mode_req_i            (mode_req_i),
      .mode_rsp_valid_o      (mode_rsp_valid_o),
      .mode_rsp_o            (mode_rsp_o),
      .stop_i                (stop_i),
      .idle_o                (sched_idle),
      .chan_error_clear_i    (chan_error_clear_i),
      .chan_status_o         (chan_status_o),
      .chan_enable_o         (chan_enable_o),
      .chan_error_o          (chan_error_o),
      .commit_used_o         (commit_used_o),
      .generation_o          (generation),
      .loop_mode_o           (loop_mode),
      .slot_o                (slot),
      .slot_valid_o          (slot_valid),
      .slot_free_valid_i     (slot_free_valid),
      .slot_free_index_i     (slot_free_index),
      .store_valid_i         (store_valid),
      .store_addr_i          (store_addr),
      .store_data_i          (store_data),
      .error_set_valid_i     (error_set_valid),
      .error_set_channel_i   (error_set_channel),
      .loop_set_valid_i      (loop_set_valid),
      .loop_set_channel_i    (loop_set_channel),
      .cancel_event_valid_o  (cancel_event_valid),
      .cancel_event_channel_o(cancel_event_channel),
      .stale_event_valid_o   (stale_event_valid),
      .stale_event_channel_o (stale_event_channel),
      .stale_event_block_o   (stale_event_block),
      .restart_valid_o       (restart_valid),
      .restart_stopped_o     (restart_stopped),
      .restart_commits_o     (restart_commits),
      .restart_commands_o    (restart_commands),
      .restart_modes_o       (restart_modes),
      .restart_mode_hw_o     (restart_mode_hw),
      .restart_epoch_o       (restart_epoch),
      .events_busy_i         (events_busy),
      .visit_end_busy_i      (visit_end_busy)
  );

  mgb_corr_datapath #(
      .Cfg       (Cfg),
      .ring_req_t(ring_req_t),
      .ring_rsp_t(ring_rsp_t),
      .cg_group_t(cg_group_t)
  ) u_datapath (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_i           (slot),
      .slot_valid_i     (slot_valid),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_index_i(slot_free_index),
      .ring_req_valid_o (ring_req_valid_o),
      .ring_req_ready_i (ring_req_ready_i),
      .ring_req_o       (ring_req_o),
      .ring_rsp_valid_i (ring_rsp_valid_i),
      .ring_rsp_i       (ring_rsp_i),
      .release_valid_o  (release_valid_o),
      .release_slot_o   (release_slot_o),
      .cg_group_valid_i (cg_group_valid_i),
      .cg_group_ready_o (cg_group_ready_o),
      .cg_group_i       (cg_group_i),
      .result_o         (result),
      .done_o           (done)
  );

  mgb_corr_dump #(
      .Cfg       (Cfg),
      .code_ctx_t(code_ctx_t),
      .item_t    (loop_item_t)
  ) u_dump (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .slot_i                (slot),
      .slot_valid_i          (slot_valid),
      .result_i              (result),
      .done_i                (done),
      .cg_store_valid_i      (cg_store_valid_i),
      .cg_store_channel_i    (cg_store_channel_i),
      .cg_store_i            (cg_store_i),
      .stop_i                (stop_i),
      .generation_i          (generation),
      .loop_mode_i           (loop_mode),
      .cancel_event_valid_i  (cancel_event_valid),
      .cancel_event_channel_i(cancel_event_channel),
      .stale_event_valid_i   (stale_event_valid),
      .stale_event_channel_i (stale_event_channel),
      .stale_event_block_i   (stale_event_block),
      .restart_valid_i       (restart_valid),
      .restart_stopped_i     (restart_stopped),
      .restart_commits_i     (restart_commits),
      .restart_commands_i    (restart_commands),
      .restart_modes_i       (restart_modes),
      .restart_mode_hw_i     (restart_mode_hw),
      .restart_epoch_i       (restart_epoch),
      .events_busy_o         (events_busy),
      .busy_o                (visit_end_busy),
      .item_valid_o          (emit_valid),
      .item_o                (emit_item),
      .slot_free_valid_o     (slot_free_valid),
      .slot_free_index_o     (slot_free_index),
      .store_valid_o         (store_valid),
      .store_addr_o          (store_addr),
      .store_data_o          (store_data),
      .error_set_valid_o     (error_set_valid),
      .error_set_channel_o   (error_set_channel),
      .loop_set_valid_o      (loop_set_valid),
      .loop_set_channel_o    (loop_set_channel),
      .chan_error_irq_o      (chan_error_irq_o),
      .block_index_o         (block_index_o),
      .block_lost_o          (block_lost_o)
  );

  // Item buffer toward the loop engine. Items leave the visit end at most one
  // every four cycles and dumps at most one every 48, which the loop engine
  // always keeps up with, so the buffer never fills (see the specification).
  mgb_fifo #(
      .data_t(loop_item_t),
      .Depth (ItemBufferDepth)
  ) u_item_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (emit_valid),
      .in_ready_o (buffer_ready),
      .in_data_i  (emit_item),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o),
      .level_o    (buffer_level)
  );

  assign busy_o = !sched_idle || visit_end_busy || emit_valid || (buffer_level != '0);
  assign stopped_o = stop_i && sched_idle && !visit_end_busy && !emit_valid && (buffer_level == '0);

`ifndef SYNTHESIS
  // Host handshakes hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_valid_i && !block_ready_o |=> block_valid_i && $stable(
      block_i
  ));

  // Releases once per ready block, in the order blocks were taken
  logic [SlotWidth:0] held_slots_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_slots_q <= '0;
    end else begin
      held_slots_q <= held_slots_q + (SlotWidth + 1)'(block_valid_i && block_ready_o &&
                                                block_i.blk.kind == BlockReady) -
          (SlotWidth + 1)'(release_valid_o);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid_o |-> held_slots_q != '0 ||
                   (block_valid_i && block_ready_o && block_i.blk.kind == BlockReady));

  // No items once stopped
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_o |-> !item_valid_o);

  // The item buffer never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_valid |-> buffer_ready);

  // Item handshake holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   item_valid_o && !item_ready_i |=> item_valid_o && $stable(
      item_o
  ));
`endif

endmodule
