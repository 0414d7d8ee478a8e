// Correlator visit preload
//
// While the previous visit streams, we read the channel's configuration and
// its four context words, take its pending commit, command and mode change in
// the consuming read, and decide what applies. The visit and the code
// generator load are staged here for the scheduler to issue, and the eight
// lane steps of the carrier rate are formed in the two states before the issue.
module mgb_corr_preload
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
    localparam int unsigned NumCommits = Cfg.NumCommits,
    localparam int unsigned WordSelectWidth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Scheduler steps
    input logic                       context_read_i,
    input logic [WordSelectWidth-1:0] read_word_i,
    input logic                       consume_i,
    input logic                       decide_i,
    input logic                       stage_i,
    input logic                       load_i,
    input logic                       lane_steps_i,
    input logic                       block_last_valid_i,
    input logic                       block_last_i,
    input logic                       empty_block_i,
    input logic                       issue_i,
    input logic                       hold_i,
    input logic                       restart_i,

    // Block and channel
    input block_tag_t                                         tag_i,
    input logic       [ChannelWidth-1:0]                      channel_i,
    input logic       [ NumChannels-1:0]                      enable_i,
    input logic       [ NumChannels-1:0]                      loop_mode_i,
    input logic       [ NumChannels-1:0][GenerationWidth-1:0] generation_i,

    // Context store from the visit end
    input logic                     store_valid_i,
    input logic [RingAddrWidth-1:0] store_addr_i,
    input logic [ ContextWidth-1:0] store_data_i,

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

    // Pending state
    output logic [ NumChannels-1:0] commit_mask_o,
    output logic [ NumChannels-1:0] commit_due_mask_o,
    output logic [ NumChannels-1:0] cmd_pending_o,
    output logic [ NumChannels-1:0] cmd_host_o,
    output logic [ NumChannels-1:0] mode_pending_o,
    output logic [ NumChannels-1:0] mode_hw_o,
    output logic [  NumCommits-1:0] commit_used_o,
    output logic                    loop_clear_valid_o,
    output logic [ChannelWidth-1:0] loop_clear_channel_o,
    output logic                    cancel_event_valid_o,
    output logic [ChannelWidth-1:0] cancel_event_channel_o,
    output logic                    stale_event_valid_o,
    output logic [ChannelWidth-1:0] stale_event_channel_o,

    // Decisions for the channel flags
    output logic                       commit_apply_o,
    output logic                       commit_start_o,
    output logic                       mode_apply_o,
    output logic                       new_mode_o,
    output logic [GenerationWidth-1:0] new_generation_o,

    // Staged visit and code generator load
    output mgb_corr_visit_t visit_o,
    output logic            load_pending_o,
    output logic            cg_load_valid_o,
    input  logic            cg_load_ready_i,
    output cg_load_t        cg_load_o
);

  localparam int unsigned CommandWidth = CarrierRateWidth + CodeRateWidth;

  typedef logic [BlockIndexWidth-1:0] block_index_t;
  typedef logic [GenerationWidth-1:0] generation_t;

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

  // Block term of the carrier dither, the nine bits of 91 (b XOR b[3:2])
  // reversed. Bits 3:2 reorder the four blocks of each millisecond, so the
  // table's error does not repeat every millisecond for satellites a few
  // hertz apart. The XOR and the odd stride are both bijective, so 512
  // consecutive blocks still take every term once.
  localparam logic [BlockOffsetWidth-1:0] DitherStride = BlockOffsetWidth'(91);

  function automatic logic [BlockOffsetWidth-1:0] block_dither(
      input logic [BlockOffsetWidth-1:0] block);
    logic [BlockOffsetWidth-1:0] turned;
    logic [BlockOffsetWidth-1:0] stride;
    logic [BlockOffsetWidth-1:0] result;
    turned = block ^ BlockOffsetWidth'(block[3:2]);
    stride = turned * DitherStride;
    for (int b = 0; b < BlockOffsetWidth; b++) begin
      result[b] = stride[BlockOffsetWidth-1-b];
    end
    return result;
  endfunction

  block_index_t block_index;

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

  assign block_index = tag_i.blk.block;
  assign channel_context = mgb_chan_ctx_t'(context_q);

  // Context RAM, store writes win the port
  logic [RingAddrWidth-1:0] context_addr;
  assign context_addr = store_valid_i ? store_addr_i : {channel_i, read_word_i};

  mgb_ram_sp #(
      .Words(256),
      .Width(ContextWidth)
  ) u_context_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (store_valid_i || context_read_i),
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
      .req_i  (consume_i || (load_i && commit_apply_q)),
      .we_i   (load_i),
      .addr_i (channel_i),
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
      context_capture_q <= context_read_i;
      context_capture_word_q <= read_word_i;
      side_capture_q <= consume_i;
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
    end else if (consume_i) begin
      snap_enable_q <= enable_i[channel_i];
      snap_generation_q <= generation_i[channel_i];
      snap_loop_mode_q <= loop_mode_i[channel_i];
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
    end else if (decide_i) begin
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
      if (empty_block_i) begin
        visit_q <= '0;
        visit_q.block <= block_index;
        visit_q.block_dither <= block_dither(block_index[BlockOffsetWidth-1:0]);
        visit_q.ring_slot <= tag_i.blk.slot;
        visit_q.lost <= (tag_i.blk.kind == BlockLost);
        visit_q.block_ready <= (tag_i.blk.kind == BlockReady);
        visit_q.block_last <= 1'b1;
      end

      // Channel state after the commit or command
      if (stage_i) begin
        visit_q <= '0;
        visit_q.channel <= channel_i;
        visit_q.block <= block_index;
        visit_q.block_dither <= block_dither(block_index[BlockOffsetWidth-1:0]);
        visit_q.ring_slot <= tag_i.blk.slot;
        visit_q.visit <= 1'b1;
        visit_q.stream <= stream_q;
        visit_q.lost <= (tag_i.blk.kind == BlockLost);
        visit_q.block_ready <= (tag_i.blk.kind == BlockReady);
        visit_q.latch <= stream_q && tag_i.epoch;
        visit_q.latch_late <= tag_i.epoch_late;
        visit_q.latch_offset <= tag_i.epoch_offset;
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
        load_q.channel <= channel_i;
        load_q.latch <= stream_q && tag_i.epoch;
        load_q.latch_offset <= tag_i.epoch_offset;
      end

      // Rate multiples and the code generator load
      // Three times the rate is formed one state ahead, so every multiple
      // takes one add at most.
      if (load_i) begin
        rate_triple_q  <= step_add(rate_one, rate_one <<< 1);
        load_pending_q <= visit_q.stream;
      end

      if (lane_steps_i) begin
        visit_q.lane_step[0] <= '0;
        visit_q.lane_step[1] <= rate_one;
        visit_q.lane_step[2] <= rate_one <<< 1;
        visit_q.lane_step[3] <= rate_triple_q;
        visit_q.lane_step[4] <= rate_one <<< 2;
        visit_q.lane_step[5] <= step_add(rate_one, rate_one <<< 2);
        visit_q.lane_step[6] <= rate_triple_q <<< 1;
        visit_q.lane_step[7] <= step_add(rate_triple_q, rate_one <<< 2);
      end

      if (block_last_valid_i) begin
        visit_q.block_last <= block_last_i;
      end
    end
  end

  assign cg_load_valid_o = load_pending_q;
  assign cg_load_o = load_q;

  // Pending commits and commands, held off the host while a preload owns them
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
      .enable_i              (enable_i),
      .loop_mode_i           (loop_mode_i),
      .generation_i          (generation_i),
      .hold_i                (hold_i),
      .consume_i             (consume_i),
      .channel_i             (channel_i),
      .consume_commit_i      (decide_i && commit_here),
      .stage_i               (stage_i),
      .restore_i             (stage_i && cmd_restore_q),
      .restart_i             (restart_i),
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
      .commit_mask_o         (commit_mask_o),
      .commit_due_mask_o     (commit_due_mask_o),
      .cmd_pending_o         (cmd_pending_o),
      .cmd_host_o            (cmd_host_o),
      .mode_pending_o        (mode_pending_o),
      .mode_hw_o             (mode_hw_o),
      .commit_used_o         (commit_used_o),
      .loop_clear_valid_o    (loop_clear_valid_o),
      .loop_clear_channel_o  (loop_clear_channel_o),
      .cancel_event_valid_o  (cancel_event_valid_o),
      .cancel_event_channel_o(cancel_event_channel_o),
      .stale_event_valid_o   (stale_event_valid_o),
      .stale_event_channel_o (stale_event_channel_o)
  );

  assign commit_apply_o = commit_apply_q;
  assign commit_start_o = snap_commit_start_q;
  assign mode_apply_o = mode_apply_q;
  assign new_mode_o = new_mode_q;
  assign new_generation_o = new_generation_q;
  assign visit_o = visit_q;
  assign load_pending_o = load_pending_q;

`ifndef SYNTHESIS
  // Handshakes hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cg_load_valid_o && !cg_load_ready_i |=> cg_load_valid_o && $stable(
      cg_load_o
  ));

  // Store writes and preload reads never meet on the context port
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_valid_i |-> !context_read_i);

  // A realignment from the loop engine keeps int_count inside the integration
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_i && cmd_apply_q && cmd_align_q && !commit_apply_q
                   |-> snap_cmd_int_count_q != '0 && snap_cmd_int_count_q <= cfg_q.int_periods);

  // A loop-init item goes with every applied commit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_i && visit_q.commit_applied |-> visit_q.loop_init);

  // The dither term belongs to the visit's own block
  logic [BlockOffsetWidth-1:0] issue_dither;
  assign issue_dither = block_dither(visit_q.block[BlockOffsetWidth-1:0]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_i |-> visit_q.block_dither == issue_dither);

  // Lane steps are the multiples of the visit's carrier rate
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_step_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_i |-> visit_q.lane_step[lane] ==
        lane_step_t'(rate_one * signed'(LaneStepWidth'(lane))));
  end
`endif

endmodule
