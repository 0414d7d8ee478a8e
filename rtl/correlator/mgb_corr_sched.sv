// Correlator scheduler
//
// We take tagged blocks in order and visit every enabled channel, or channel
// with a due commit or a pending loop-mode change, in increasing channel
// order. For each visit the preload reads the configuration, the four context
// words and the pending command, applies commits, mode changes and commands,
// sends the code generator its load and fills one of two visit slots, all
// while the previous visit streams.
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
  localparam int unsigned CommandWidth = CarrierRateWidth + CodeRateWidth;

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

  // Sum of two lane steps as a 32-bit add and an upper part selected by its
  // carry, because the flow builds ripple-carry adders
  localparam int unsigned StepLowWidth = 32;

  function automatic lane_step_t step_add(input lane_step_t a, input lane_step_t b);
    logic [StepLowWidth:0] low;
    logic [LaneStepWidth-StepLowWidth-1:0] high;
    logic [LaneStepWidth-StepLowWidth-1:0] high_carry;
    low = {1'b0, a[StepLowWidth-1:0]} + {1'b0, b[StepLowWidth-1:0]};
    high = a[LaneStepWidth-1:StepLowWidth] + b[LaneStepWidth-1:StepLowWidth];
    high_carry = high + 1'b1;
    return {low[StepLowWidth] ? high_carry : high, low[StepLowWidth-1:0]};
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

  // Preload staging
  mgb_corr_visit_t visit_q;
  cg_load_t load_q;
  logic load_pending_q;
  logic [ContextWords-1:0][ContextWidth-1:0] context_q;
  // Spare context bits are written by the store and never read back
  /* verilator lint_off UNUSEDSIGNAL */
  mgb_chan_ctx_t channel_context;
  /* verilator lint_on UNUSEDSIGNAL */
  mgb_chan_cfg_t cfg_q;
  logic [WordSelectWidth-1:0] read_word;
  logic context_read;
  logic context_capture_q;
  logic [WordSelectWidth-1:0] context_capture_word_q;
  logic side_capture_q;
  logic [ContextWidth-1:0] context_rdata;
  logic [ContextWidth-1:0] cfg_rdata;

  // Snapshot taken by the consuming read
  logic snap_enable_q;
  generation_t snap_generation_q;
  logic snap_cmd_pending_q;
  logic snap_cmd_next_q;
  logic snap_cmd_loop_q;
  block_index_t snap_cmd_target_q;
  generation_t snap_cmd_generation_q;
  logic [CommandWidth-1:0] command_q;
  logic snap_cmd_align_q;
  logic [IntCountWidth-1:0] snap_cmd_int_count_q;
  logic snap_mode_pending_q;
  logic snap_mode_hw_q;
  logic snap_loop_mode_q;
  logic snap_commit_hit_q;
  logic snap_commit_start_q;
  block_index_t snap_commit_target_q;
  mgb_chan_cfg_t snap_commit_cfg_q;
  mgb_track_t snap_commit_track_q;

  // Decisions
  logic commit_apply_q;
  logic commit_late_q;
  logic stream_q;
  logic cmd_apply_q;
  logic cmd_host_q;
  logic cmd_late_q;
  logic cmd_stale_q;
  logic cmd_cancel_q;
  logic cmd_restore_q;
  logic cmd_align_q;
  logic mode_apply_q;
  logic new_mode_q;
  generation_t new_generation_q;
  logic loop_init_q;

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
  logic consume_commit;
  logic apply_commit_update;
  logic apply_channel_update;
  logic in_preload;

  assign block_index = tag_q.blk.block;
  assign channel_context = mgb_chan_ctx_t'(context_q);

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
  assign issue_fire = (state_q == StIssue) && !slot_valid_q[slot_write_q] && !load_pending_q;
  assign consume_commit = (state_q == StApply1) && snap_commit_hit_q &&
      (snap_commit_target_q <= block_index);
  assign apply_commit_update = (state_q == StApply2) && commit_apply_q;
  assign apply_channel_update = (state_q == StApply2) && (commit_apply_q || mode_apply_q);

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
          state_d = visit_q.block_last ? StIdle : StWait;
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
      if (issue_fire && !visit_q.block_last) begin
        channel_q <= next_channel_q;
      end
    end
  end

  // Context RAM, store writes win the port
  logic [RingAddrWidth-1:0] context_addr;
  assign context_addr = store_valid_i ? store_addr_i : {channel_q, read_word};

  mgb_ram_sp #(
      .Words(256),
      .Width(ContextWidth)
  ) u_context_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (store_valid_i || context_read),
      .we_i   (store_valid_i),
      .addr_i (context_addr),
      .wdata_i(store_data_i),
      .rdata_o(context_rdata)
  );

  // Configuration RAM, written by an applied commit
  mgb_ram_sp #(
      .Words(64),
      .Width(ContextWidth)
  ) u_cfg_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (consume || (state_q == StApply3 && commit_apply_q)),
      .we_i   (state_q == StApply3),
      .addr_i (channel_q),
      .wdata_i(visit_cfg_word()),
      .rdata_o(cfg_rdata)
  );

  function automatic logic [ContextWidth-1:0] visit_cfg_word();
    return ContextWidth'(load_q.cfg);
  endfunction

  // Read capture, one cycle after each read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_capture_q <= 1'b0;
      context_capture_word_q <= '0;
      side_capture_q <= 1'b0;
    end else begin
      context_capture_q <= context_read;
      context_capture_word_q <= read_word;
      side_capture_q <= consume;
    end
  end

  always_ff @(posedge clk_i) begin
    if (context_capture_q) begin
      context_q[context_capture_word_q] <= context_rdata;
    end
    if (side_capture_q) begin
      cfg_q <= mgb_chan_cfg_t'(cfg_rdata);
    end
  end

  // Channel snapshot by the consuming read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_enable_q <= 1'b0;
      snap_generation_q <= '0;
      snap_loop_mode_q <= 1'b0;
    end else if (consume) begin
      snap_enable_q <= enable_q[channel_q];
      snap_generation_q <= generation_q[channel_q];
      snap_loop_mode_q <= loop_mode_q[channel_q];
    end
  end

  // Commit and command decisions
  logic commit_here;
  logic commit_now;
  logic stream_now;
  logic cmd_stale;
  logic cmd_live;
  logic cmd_due;

  assign commit_here = snap_commit_hit_q && (snap_commit_target_q <= block_index);
  assign commit_now = commit_here && (snap_commit_target_q == block_index);
  assign stream_now = commit_now ? snap_commit_start_q : snap_enable_q;
  assign cmd_stale = snap_cmd_pending_q && (snap_cmd_generation_q != snap_generation_q);
  assign cmd_live = snap_cmd_pending_q && !cmd_stale;
  assign cmd_due = snap_cmd_loop_q || snap_cmd_next_q || (snap_cmd_target_q <= block_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_apply_q <= 1'b0;
      commit_late_q <= 1'b0;
      stream_q <= 1'b0;
      cmd_apply_q <= 1'b0;
      cmd_host_q <= 1'b0;
      cmd_late_q <= 1'b0;
      cmd_stale_q <= 1'b0;
      cmd_cancel_q <= 1'b0;
      cmd_restore_q <= 1'b0;
      cmd_align_q <= 1'b0;
      mode_apply_q <= 1'b0;
      new_mode_q <= 1'b0;
      new_generation_q <= '0;
      loop_init_q <= 1'b0;
    end else if (state_q == StApply1) begin
      commit_apply_q <= commit_now;
      commit_late_q <= commit_here && !commit_now;
      stream_q <= stream_now;
      cmd_cancel_q <= commit_now && snap_cmd_pending_q;
      cmd_stale_q <= !commit_now && cmd_stale;
      cmd_apply_q <= !commit_now && stream_now && cmd_live && cmd_due;
      cmd_host_q <= !snap_cmd_loop_q;
      cmd_late_q <= !snap_cmd_loop_q && !snap_cmd_next_q && (snap_cmd_target_q < block_index);
      cmd_restore_q <= !commit_now && cmd_live && !(stream_now && cmd_due);
      cmd_align_q <= snap_cmd_loop_q && snap_cmd_align_q;
      // A mode change pending at a commit's visit applies after the commit
      mode_apply_q <= snap_mode_pending_q;
      new_mode_q <= snap_mode_pending_q ? snap_mode_hw_q :
          commit_now ? snap_commit_cfg_q.loop_mode : snap_loop_mode_q;
      new_generation_q <= snap_generation_q + generation_t'(commit_now) +
          generation_t'(snap_mode_pending_q);
      loop_init_q <= commit_now || (snap_mode_pending_q && snap_mode_hw_q);
    end
  end

  // State carried over from the context
  mgb_code_ctx_t context_code;
  logic [CarrierRateWidth-1:0] context_carrier_rate;
  logic [CodeRateWidth-1:0] context_code_rate;

  always_comb begin
    context_code = channel_context.code;
    context_carrier_rate = channel_context.carrier_rate;
    context_code_rate = channel_context.code.code_rate;
    if (cmd_apply_q) begin
      context_carrier_rate = command_q[CarrierRateWidth-1:0];
      context_code_rate = command_q[CommandWidth-1:CarrierRateWidth];
    end
    context_code.code_rate = context_code_rate;
  end

  // Visit staging
  lane_step_t rate_one;
  lane_step_t rate_triple_q;

  assign rate_one = LaneStepWidth'(signed'(visit_q.carrier_rate));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_q <= '0;
      load_q <= '0;
      load_pending_q <= 1'b0;
      rate_triple_q <= '0;
    end else begin
      if (cg_load_valid_o && cg_load_ready_i) begin
        load_pending_q <= 1'b0;
      end

      // Empty block
      if (state_q == StFirstSelect && !pick_first[ChannelWidth]) begin
        visit_q <= '0;
        visit_q.block <= block_index;
        visit_q.ring_slot <= tag_q.blk.slot;
        visit_q.lost <= (tag_q.blk.kind == BlockLost);
        visit_q.block_ready <= (tag_q.blk.kind == BlockReady);
        visit_q.block_last <= 1'b1;
      end

      // Channel state after the commit or command
      if (state_q == StApply2) begin
        visit_q <= '0;
        visit_q.channel <= channel_q;
        visit_q.block <= block_index;
        visit_q.ring_slot <= tag_q.blk.slot;
        visit_q.visit <= 1'b1;
        visit_q.stream <= stream_q;
        visit_q.lost <= (tag_q.blk.kind == BlockLost);
        visit_q.block_ready <= (tag_q.blk.kind == BlockReady);
        visit_q.latch <= stream_q && tag_q.epoch;
        visit_q.latch_late <= tag_q.epoch_late;
        visit_q.latch_offset <= tag_q.epoch_offset;
        visit_q.acc <= channel_context.acc;
        visit_q.truncated <= commit_apply_q && snap_enable_q && channel_context.accumulating;
        visit_q.truncated_flags <= {
          5'd0, 1'b1, channel_context.int_saturated, channel_context.int_invalid
        };
        visit_q.truncated_period_index <= channel_context.period_index;
        visit_q.truncated_generation <= snap_generation_q;
        visit_q.truncated_loop_mode <= snap_loop_mode_q;
        visit_q.truncated_profile <= cfg_q.loop_profile;
        visit_q.truncated_int_periods <= cfg_q.int_periods;
        visit_q.truncated_carrier_rate <= channel_context.carrier_rate;
        visit_q.truncated_code_rate <= channel_context.code.code_rate;
        visit_q.loop_mode <= new_mode_q;
        visit_q.loop_init <= loop_init_q;
        visit_q.mode_changed <= mode_apply_q;
        visit_q.generation <= new_generation_q;
        visit_q.commit_applied <= commit_apply_q;
        visit_q.commit_start <= snap_commit_start_q;
        visit_q.commit_late <= commit_late_q;
        visit_q.command_cancelled <= cmd_cancel_q;
        visit_q.command_applied <= cmd_apply_q && cmd_host_q;
        visit_q.command_late <= cmd_apply_q && cmd_late_q;
        visit_q.command_stale <= cmd_stale_q;
        if (commit_apply_q) begin
          visit_q.loop_profile <= snap_commit_cfg_q.loop_profile;
          visit_q.carrier_phase <= snap_commit_track_q.carrier_phase;
          visit_q.carrier_rate <= snap_commit_track_q.carrier_rate;
          visit_q.code_rate <= snap_commit_track_q.code_rate;
          visit_q.int_periods <= snap_commit_cfg_q.int_periods;
          visit_q.int_count <= snap_commit_track_q.int_count;
          visit_q.period_index <= snap_commit_track_q.period_index;
          visit_q.fresh <= 1'b1;
          load_q.cfg <= snap_commit_cfg_q;
          load_q.ctx <= '0;
          load_q.ctx.code_index <= snap_commit_track_q.code_index;
          load_q.ctx.code_frac <= snap_commit_track_q.code_frac;
          load_q.ctx.code_rate <= snap_commit_track_q.code_rate;
          load_q.ctx.gen_index <= snap_commit_track_q.code_index;
          load_q.ctx.lfsr1_state <= snap_commit_track_q.lfsr1_state;
          load_q.ctx.lfsr2_state <= snap_commit_track_q.lfsr2_state;
          load_q.ctx.lfsr1_count <= snap_commit_track_q.lfsr1_count;
          load_q.ctx.lfsr2_count <= snap_commit_track_q.lfsr2_count;
          load_q.fresh <= 1'b1;
        end else begin
          visit_q.loop_profile <= cfg_q.loop_profile;
          visit_q.carrier_phase <= channel_context.carrier_phase;
          visit_q.carrier_rate <= context_carrier_rate;
          visit_q.code_rate <= context_code_rate;
          visit_q.int_periods <= cfg_q.int_periods;
          visit_q.int_count <= (cmd_apply_q && cmd_align_q) ? snap_cmd_int_count_q :
              channel_context.int_count;
          visit_q.period_index <= channel_context.period_index;
          visit_q.accumulating <= channel_context.accumulating;
          visit_q.int_invalid <= channel_context.int_invalid;
          visit_q.int_saturated <= channel_context.int_saturated;
          load_q.cfg <= cfg_q;
          load_q.ctx <= context_code;
          load_q.fresh <= 1'b0;
        end
        load_q.channel <= channel_q;
        load_q.latch <= stream_q && tag_q.epoch;
        load_q.latch_offset <= tag_q.epoch_offset;
      end

      // Rate multiples and the code generator load
      // Three times the rate is formed one state ahead, so every multiple
      // takes one add at most.
      if (state_q == StApply3) begin
        rate_triple_q  <= step_add(rate_one, rate_one <<< 1);
        load_pending_q <= visit_q.stream;
      end

      if (state_q == StNextPick) begin
        visit_q.lane_step[0] <= '0;
        visit_q.lane_step[1] <= rate_one;
        visit_q.lane_step[2] <= rate_one <<< 1;
        visit_q.lane_step[3] <= rate_triple_q;
        visit_q.lane_step[4] <= rate_one <<< 2;
        visit_q.lane_step[5] <= step_add(rate_one, rate_one <<< 2);
        visit_q.lane_step[6] <= rate_triple_q <<< 1;
        visit_q.lane_step[7] <= step_add(rate_triple_q, rate_one <<< 2);
      end

      if (state_q == StNextSelect) begin
        visit_q.block_last <= !pick_first[ChannelWidth];
      end
    end
  end

  assign cg_load_valid_o = load_pending_q;
  assign cg_load_o = load_q;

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
      slot_q[slot_write_q] <= visit_q;
    end
  end

  assign slot_o = slot_q;
  assign slot_valid_o = slot_valid_q;

  // Pending commits and commands, held off the host while a preload owns them
  assign commit_hold = (state_q inside {StRead0, StRead1, StRead2, StRead3, StCapture, StApply1,
                                        StRestartApply});

  mgb_corr_pending #(
      .Cfg         (Cfg),
      .commit_req_t(commit_req_t),
      .commit_rsp_t(commit_rsp_t),
      .cmd_req_t   (cmd_req_t),
      .cmd_rsp_t   (cmd_rsp_t),
      .loop_cmd_t  (loop_cmd_t),
      .mode_req_t  (mode_req_t),
      .mode_rsp_t  (mode_rsp_t)
  ) u_pending (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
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
      .block_index_i         (block_index),
      .enable_i              (enable_q),
      .loop_mode_i           (loop_mode_q),
      .generation_i          (generation_q),
      .hold_i                (commit_hold),
      .consume_i             (consume),
      .channel_i             (channel_q),
      .consume_commit_i      (consume_commit),
      .restore_i             (state_q == StApply2 && cmd_restore_q),
      .restart_i             (state_q == StRestartApply),
      .snap_cmd_pending_o    (snap_cmd_pending_q),
      .snap_cmd_next_o       (snap_cmd_next_q),
      .snap_cmd_loop_o       (snap_cmd_loop_q),
      .snap_cmd_target_o     (snap_cmd_target_q),
      .snap_cmd_generation_o (snap_cmd_generation_q),
      .snap_cmd_rates_o      (command_q),
      .snap_cmd_align_o      (snap_cmd_align_q),
      .snap_cmd_int_count_o  (snap_cmd_int_count_q),
      .snap_mode_pending_o   (snap_mode_pending_q),
      .snap_mode_hw_o        (snap_mode_hw_q),
      .snap_commit_hit_o     (snap_commit_hit_q),
      .snap_commit_start_o   (snap_commit_start_q),
      .snap_commit_target_o  (snap_commit_target_q),
      .snap_commit_cfg_o     (snap_commit_cfg_q),
      .snap_commit_track_o   (snap_commit_track_q),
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
      .stale_event_channel_o (stale_event_channel_o)
  );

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
        enable_q[channel_q] <= snap_commit_start_q;
      end
      if (apply_channel_update) begin
        loop_mode_q[channel_q]  <= new_mode_q;
        generation_q[channel_q] <= new_generation_q;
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
      if (issue_fire && visit_q.visit) begin
        busy_q[visit_q.channel] <= 1'b1;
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
  // Handshakes hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cg_load_valid_o && !cg_load_ready_i |=> cg_load_valid_o && $stable(
      cg_load_o
  ));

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
                   issue_fire && visit_q.visit |-> !busy_q[visit_q.channel]);

  // A freed slot was live
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_free_valid_i |-> slot_valid_q[slot_free_index_i]);

  // Store writes and preload reads never meet on the context port
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_valid_i |-> !context_read);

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

  // A realignment from the loop engine keeps int_count inside the integration
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StApply2 && cmd_apply_q && cmd_align_q && !commit_apply_q
                   |-> snap_cmd_int_count_q != '0 && snap_cmd_int_count_q <= cfg_q.int_periods);

  // A loop-init item goes with every applied commit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_fire && visit_q.commit_applied |-> visit_q.loop_init);

  // Lane steps are the multiples of the visit's carrier rate
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_step_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_fire |-> visit_q.lane_step[lane] ==
        lane_step_t'(rate_one * signed'(LaneStepWidth'(lane))));
  end
`endif

endmodule
