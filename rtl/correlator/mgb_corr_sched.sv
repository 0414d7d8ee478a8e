// Correlator scheduler
//
// We take tagged blocks in order and visit every enabled channel, or channel
// with a due commit or a pending loop-mode change, in increasing channel
// order. While the previous visit streams, mgb_corr_preload reads the next
// channel's state and stages its visit, and we issue it into one of two visit
// slots. The per-channel flags and the front-end restart are kept here.
module mgb_corr_sched
  import mgb_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg,
    parameter type block_tag_t = mgb_block_tag_t,
    parameter type cg_load_t = mgb_cg_load_t,
    parameter type commit_req_t = mgb_commit_req_t,
    parameter type commit_rsp_t = mgb_commit_rsp_t,
    parameter type cmd_req_t = mgb_cmd_req_t,
    parameter type cmd_rsp_t = mgb_cmd_rsp_t,
    parameter type loop_cmd_t = mgb_loop_cmd_t,
    parameter type mode_req_t = mgb_mode_req_t,
    parameter type mode_rsp_t = mgb_mode_rsp_t,
    localparam int unsigned NumChannels = Cfg.NumChannels,
    localparam int unsigned NumCommits = Cfg.NumCommits
) (
    input logic clk_i,
    input logic rst_ni,

    // Tagged blocks
    input  logic       block_valid_i,
    output logic       block_ready_o,
    input  block_tag_t block_i,

    // Code generator load
    output logic     cg_load_valid_o,
    input  logic     cg_load_ready_i,
    output cg_load_t cg_load_o,

    // Host commits and commands
    input  logic        commit_req_valid_i,
    output logic        commit_req_ready_o,
    input  commit_req_t commit_req_i,
    output logic        commit_rsp_valid_o,
    output commit_rsp_t commit_rsp_o,
    input  logic        cmd_req_valid_i,
    output logic        cmd_req_ready_o,
    input  cmd_req_t    cmd_req_i,
    output logic        cmd_rsp_valid_o,
    output cmd_rsp_t    cmd_rsp_o,

    // Loop engine and loop-mode changes
    input  logic      loop_cmd_valid_i,
    input  loop_cmd_t loop_cmd_i,
    input  logic      mode_req_valid_i,
    output logic      mode_req_ready_o,
    input  mode_req_t mode_req_i,
    output logic      mode_rsp_valid_o,
    output mode_rsp_t mode_rsp_o,

    // Control and status
    input  logic                                                    stop_i,
    output logic                                                    idle_o,
    input  logic             [NumChannels-1:0]                      chan_error_clear_i,
    output mgb_chan_status_t [NumChannels-1:0]                      chan_status_o,
    output logic             [NumChannels-1:0]                      chan_enable_o,
    output logic             [NumChannels-1:0]                      chan_error_o,
    output logic             [ NumCommits-1:0]                      commit_used_o,
    output logic             [NumChannels-1:0][GenerationWidth-1:0] generation_o,
    output logic             [NumChannels-1:0]                      loop_mode_o,

    // Visit slots
    output mgb_corr_visit_t [    VisitSlots-1:0] slot_o,
    output logic            [    VisitSlots-1:0] slot_valid_o,
    input  logic                                 slot_free_valid_i,
    input  logic            [VisitSlotWidth-1:0] slot_free_index_i,

    // Context store and channel updates from the visit end
    input logic                     store_valid_i,
    input logic [RingAddrWidth-1:0] store_addr_i,
    input logic [ ContextWidth-1:0] store_data_i,
    input logic                     error_set_valid_i,
    input logic [ ChannelWidth-1:0] error_set_channel_i,
    input logic                     loop_set_valid_i,
    input logic [ ChannelWidth-1:0] loop_set_channel_i,

    // Events owed to the record path
    output logic                       cancel_event_valid_o,
    output logic [   ChannelWidth-1:0] cancel_event_channel_o,
    output logic                       stale_event_valid_o,
    output logic [   ChannelWidth-1:0] stale_event_channel_o,
    output logic [BlockIndexWidth-1:0] stale_event_block_o,
    output logic                       restart_valid_o,
    output logic [    NumChannels-1:0] restart_stopped_o,
    output logic [    NumChannels-1:0] restart_commits_o,
    output logic [    NumChannels-1:0] restart_commands_o,
    output logic [    NumChannels-1:0] restart_modes_o,
    output logic [    NumChannels-1:0] restart_mode_hw_o,
    output logic                       restart_epoch_o,
    input  logic                       events_busy_i,
    input  logic                       visit_end_busy_i
);

  localparam int unsigned WordSelectWidth = 2;

  typedef logic [BlockIndexWidth-1:0] block_index_t;
  typedef logic [ChannelWidth-1:0] channel_t;
  typedef logic [GenerationWidth-1:0] generation_t;

  typedef enum logic [4:0] {
    StIdle,
    StBlock,
    StBlockMask,
    StFirstPick,
    StFirstSelect,
    StWait,
    StRead0,
    StRead1,
    StRead2,
    StRead3,
    StCapture,
    StApply1,
    StApply2,
    StApply3,
    StNextPick,
    StNextSelect,
    StIssue,
    StRestartDrain,
    StRestartApply,
    StRestartWait
  } state_e;

  function automatic logic [NumChannels-1:0] mask_above(input channel_t channel);
    logic [NumChannels-1:0] result;
    for (int c = 0; c < NumChannels; c++) begin
      result[c] = (ChannelWidth'(c) > channel);
    end
    return result;
  endfunction

  state_e state_q, state_d;

  // Current block and channel
  block_tag_t tag_q;
  channel_t channel_q;
  channel_t next_channel_q;
  logic [NumChannels-1:0] visit_mask_q;
  logic [NumChannels-1:0] pick_mask_q;
  logic [ChannelWidth:0] pick_first;
  block_index_t block_index;

  // Per-channel flops
  logic [NumChannels-1:0] enable_q;
  logic [NumChannels-1:0] error_q;
  logic [NumChannels-1:0] loop_mode_q;
  logic [NumChannels-1:0] loop_out_q;
  logic [NumChannels-1:0] busy_q;
  generation_t [NumChannels-1:0] generation_q;

  // Pending commits and commands
  logic [NumChannels-1:0] commit_mask;
  logic [NumChannels-1:0] commit_due_mask;
  logic [NumChannels-1:0] cmd_pending;
  logic [NumChannels-1:0] cmd_host;
  logic [NumChannels-1:0] mode_pending;
  logic [NumChannels-1:0] mode_hw;
  logic loop_clear_valid;
  logic [ChannelWidth-1:0] loop_clear_channel;
  logic commit_hold;

  // Visit slots
  mgb_corr_visit_t [VisitSlots-1:0] slot_q;
  logic [VisitSlots-1:0] slot_valid_q;
  logic [VisitSlotWidth-1:0] slot_write_q;

  // Preload
  mgb_corr_visit_t visit;
  logic load_pending;
  logic [WordSelectWidth-1:0] read_word;
  logic context_read;
  logic commit_apply;
  logic commit_start;
  logic mode_apply;
  logic new_mode;
  generation_t new_generation;

  // Restart
  logic restart_valid_q;
  logic [NumChannels-1:0] restart_stopped_q;
  logic [NumChannels-1:0] restart_commits_q;
  logic [NumChannels-1:0] restart_commands_q;
  logic [NumChannels-1:0] restart_modes_q;
  logic [NumChannels-1:0] restart_mode_hw_q;

  // Handshakes
  logic block_fire;
  logic issue_fire;
  logic consume;
  logic apply_commit_update;
  logic apply_channel_update;
  logic in_preload;

  assign block_index = tag_q.blk.block;

  assign pick_first = first_set(MaxChannels'(pick_mask_q));

  // Scheduler state
  assign block_ready_o = (state_q == StIdle) && !stop_i;
  assign block_fire = block_valid_i && block_ready_o;
  assign read_word = (state_q == StRead1) ? 2'd1 :
                     (state_q == StRead2) ? 2'd2 :
                     (state_q == StRead3) ? 2'd3 : 2'd0;
  assign in_preload = (state_q inside {StRead0, StRead1, StRead2, StRead3});
  assign context_read = in_preload && !store_valid_i;
  assign consume = (state_q == StRead0) && context_read;
  assign issue_fire = (state_q == StIssue) && !slot_valid_q[slot_write_q] && !load_pending;
  assign apply_commit_update = (state_q == StApply2) && commit_apply;
  assign apply_channel_update = (state_q == StApply2) && (commit_apply || mode_apply);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (block_fire) begin
          state_d = (block_i.blk.kind == BlockRestart) ? StRestartDrain : StBlock;
        end
      end
      StBlock: state_d = StBlockMask;
      StBlockMask: state_d = StFirstPick;
      StFirstPick: state_d = StFirstSelect;
      StFirstSelect: state_d = pick_first[ChannelWidth] ? StWait : StIssue;
      StWait: begin
        if (!busy_q[channel_q] && !loop_out_q[channel_q]) begin
          state_d = StRead0;
        end
      end
      StRead0: state_d = context_read ? StRead1 : StRead0;
      StRead1: state_d = context_read ? StRead2 : StRead1;
      StRead2: state_d = context_read ? StRead3 : StRead2;
      StRead3: state_d = context_read ? StCapture : StRead3;
      StCapture: state_d = StApply1;
      StApply1: state_d = StApply2;
      StApply2: state_d = StApply3;
      StApply3: state_d = StNextPick;
      StNextPick: state_d = StNextSelect;
      StNextSelect: state_d = StIssue;
      StIssue: begin
        if (issue_fire) begin
          state_d = visit.block_last ? StIdle : StWait;
        end
      end
      // Outstanding loop commands are waited for, so none can release the
      // interlock of a channel that a later commit restarts.
      StRestartDrain: begin
        if (slot_valid_q == '0 && !visit_end_busy_i && loop_out_q == '0) begin
          state_d = StRestartApply;
        end
      end
      StRestartApply: state_d = StRestartWait;
      StRestartWait: begin
        if (!restart_valid_q && !events_busy_i) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      tag_q <= '0;
      channel_q <= '0;
      next_channel_q <= '0;
      visit_mask_q <= '0;
      pick_mask_q <= '0;
    end else begin
      state_q <= state_d;
      visit_mask_q <= enable_q | commit_due_mask | mode_pending;
      if (block_fire) begin
        tag_q <= block_i;
      end
      if (state_q == StFirstPick) begin
        pick_mask_q <= visit_mask_q;
      end
      if (state_q == StNextPick) begin
        pick_mask_q <= visit_mask_q & mask_above(channel_q);
      end
      if (state_q == StFirstSelect && pick_first[ChannelWidth]) begin
        channel_q <= pick_first[ChannelWidth-1:0];
      end
      if (state_q == StNextSelect) begin
        next_channel_q <= pick_first[ChannelWidth-1:0];
      end
      if (issue_fire && !visit.block_last) begin
        channel_q <= next_channel_q;
      end
    end
  end

  mgb_corr_preload #(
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
  ) u_preload (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .context_read_i        (context_read),
      .read_word_i           (read_word),
      .consume_i             (consume),
      .decide_i              (state_q == StApply1),
      .stage_i               (state_q == StApply2),
      .load_i                (state_q == StApply3),
      .lane_steps_i          (state_q == StNextPick),
      .block_last_valid_i    (state_q == StNextSelect),
      .block_last_i          (!pick_first[ChannelWidth]),
      .empty_block_i         (state_q == StFirstSelect && !pick_first[ChannelWidth]),
      .issue_i               (issue_fire),
      .hold_i                (commit_hold),
      .restart_i             (state_q == StRestartApply),
      .tag_i                 (tag_q),
      .channel_i             (channel_q),
      .enable_i              (enable_q),
      .loop_mode_i           (loop_mode_q),
      .generation_i          (generation_q),
      .store_valid_i         (store_valid_i),
      .store_addr_i          (store_addr_i),
      .store_data_i          (store_data_i),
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
      .commit_mask_o         (commit_mask),
      .commit_due_mask_o     (commit_due_mask),
      .cmd_pending_o         (cmd_pending),
      .cmd_host_o            (cmd_host),
      .mode_pending_o        (mode_pending),
      .mode_hw_o             (mode_hw),
      .commit_used_o         (commit_used_o),
      .loop_clear_valid_o    (loop_clear_valid),
      .loop_clear_channel_o  (loop_clear_channel),
      .cancel_event_valid_o  (cancel_event_valid_o),
      .cancel_event_channel_o(cancel_event_channel_o),
      .stale_event_valid_o   (stale_event_valid_o),
      .stale_event_channel_o (stale_event_channel_o),
      .commit_apply_o        (commit_apply),
      .commit_start_o        (commit_start),
      .mode_apply_o          (mode_apply),
      .new_mode_o            (new_mode),
      .new_generation_o      (new_generation),
      .visit_o               (visit),
      .load_pending_o        (load_pending),
      .cg_load_valid_o       (cg_load_valid_o),
      .cg_load_ready_i       (cg_load_ready_i),
      .cg_load_o             (cg_load_o)
  );

  // Visit slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_write_q <= '0;
    end else begin
      if (slot_free_valid_i) begin
        slot_valid_q[slot_free_index_i] <= 1'b0;
      end
      if (issue_fire) begin
        slot_valid_q[slot_write_q] <= 1'b1;
        slot_write_q <= slot_write_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      slot_q[slot_write_q] <= visit;
    end
  end

  assign slot_o = slot_q;
  assign slot_valid_o = slot_valid_q;

  // Pending commits and commands are held off the host while a preload owns them
  assign commit_hold = (state_q inside {StRead0, StRead1, StRead2, StRead3, StCapture, StApply1,
                                        StRestartApply});

  assign stale_event_block_o = block_index;

  // Channel flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
      error_q <= '0;
      loop_mode_q <= '0;
      loop_out_q <= '0;
      busy_q <= '0;
      generation_q <= '0;
    end else begin
      error_q <= error_q & ~chan_error_clear_i;
      if (apply_commit_update) begin
        enable_q[channel_q] <= commit_start;
      end
      if (apply_channel_update) begin
        loop_mode_q[channel_q]  <= new_mode;
        generation_q[channel_q] <= new_generation;
      end
      if (error_set_valid_i) begin
        enable_q[error_set_channel_i] <= 1'b0;
        error_q[error_set_channel_i]  <= 1'b1;
      end
      if (loop_set_valid_i) begin
        loop_out_q[loop_set_channel_i] <= 1'b1;
      end
      if (loop_clear_valid) begin
        loop_out_q[loop_clear_channel] <= 1'b0;
      end
      if (slot_free_valid_i && slot_q[slot_free_index_i].visit) begin
        busy_q[slot_q[slot_free_index_i].channel] <= 1'b0;
      end
      if (issue_fire && visit.visit) begin
        busy_q[visit.channel] <= 1'b1;
      end
      if (state_q == StRestartApply) begin
        enable_q <= '0;
        error_q  <= (error_q & ~chan_error_clear_i) | enable_q;
      end
    end
  end

  // Front-end restart
  // On a restart marker the epoch bit says the timebase switched the
  // measurement schedule off, which the restart event reports.
  logic restart_epoch_seen_q;
  logic restart_epoch_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_epoch_seen_q <= 1'b0;
      restart_epoch_q <= 1'b0;
    end else begin
      if (block_fire && block_i.blk.kind == BlockRestart) begin
        restart_epoch_seen_q <= block_i.epoch;
      end
      if (state_q == StRestartApply) begin
        restart_epoch_q <= restart_epoch_seen_q;
      end
    end
  end

  assign restart_epoch_o = restart_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_valid_q <= 1'b0;
      restart_stopped_q <= '0;
      restart_commits_q <= '0;
      restart_commands_q <= '0;
      restart_modes_q <= '0;
      restart_mode_hw_q <= '0;
    end else begin
      restart_valid_q <= (state_q == StRestartApply);
      if (state_q == StRestartApply) begin
        restart_stopped_q  <= enable_q;
        restart_commits_q  <= commit_mask;
        restart_commands_q <= cmd_host;
        restart_modes_q    <= mode_pending;
        restart_mode_hw_q  <= mode_hw;
      end
    end
  end

  assign restart_valid_o = restart_valid_q;
  assign restart_stopped_o = restart_stopped_q;
  assign restart_commits_o = restart_commits_q;
  assign restart_commands_o = restart_commands_q;
  assign restart_modes_o = restart_modes_q;
  assign restart_mode_hw_o = restart_mode_hw_q;

  // Status
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      chan_status_o[c].hw_loop = loop_mode_q[c];
      chan_status_o[c].enabled = enable_q[c];
      chan_status_o[c].error = error_q[c];
      chan_status_o[c].commit_pending = commit_mask[c];
      chan_status_o[c].command_pending = cmd_pending[c];
      chan_status_o[c].generation = generation_q[c];
    end
  end

  assign chan_enable_o = enable_q;
  assign chan_error_o = error_q;
  assign generation_o = generation_q;
  assign loop_mode_o = loop_mode_q;
  assign idle_o = (state_q == StIdle) && (slot_valid_q == '0);

`ifndef SYNTHESIS
  // Issued visits do not overwrite a live slot
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_fire |-> !slot_valid_q[slot_write_q]);

  // No preload read of a channel with a store or loop command outstanding
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   consume |-> !busy_q[channel_q] && !loop_out_q[channel_q]);

  // Visits in channel order within a block
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StNextSelect && pick_first[ChannelWidth]
                   |-> pick_first[ChannelWidth-1:0] > channel_q);

  // At most one slot per channel
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_fire && visit.visit |-> !busy_q[visit.channel]);

  // A freed slot was live
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_free_valid_i |-> slot_valid_q[slot_free_index_i]);

  // Blocks in order
  logic order_seen_q;
  block_index_t order_last_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_seen_q <= 1'b0;
      order_last_q <= '0;
    end else if (block_fire) begin
      if (block_i.blk.kind == BlockRestart) begin
        order_seen_q <= 1'b0;
      end else begin
        order_seen_q <= 1'b1;
        order_last_q <= block_i.blk.block;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_fire && order_seen_q && block_i.blk.kind != BlockRestart
                   |-> block_i.blk.block == order_last_q + 1'b1);
`endif

endmodule
