// Pending commits, NCO commands and loop-mode changes of the correlator
//
// Commits sit in a few flop entries matched by channel. Command rates and
// command targets sit in two 1R1W register files, with per-channel flags in
// flops, and loop-mode changes are a flag and a mode per channel. The
// scheduler's consuming read takes a snapshot of one channel's entries and
// flags and clears them; a command write in the same cycle wins, and a command
// that is not yet due is put back.
module mgb_corr_pending
  import mgb_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg,
    parameter type commit_req_t = mgb_commit_req_t,
    parameter type commit_rsp_t = mgb_commit_rsp_t,
    parameter type cmd_req_t = mgb_cmd_req_t,
    parameter type cmd_rsp_t = mgb_cmd_rsp_t,
    parameter type loop_cmd_t = mgb_loop_cmd_t,
    parameter type mode_req_t = mgb_mode_req_t,
    parameter type mode_rsp_t = mgb_mode_rsp_t,
    localparam int unsigned NumChannels = Cfg.NumChannels,
    localparam int unsigned NumCommits = Cfg.NumCommits,
    localparam int unsigned CommandWidth = CarrierRateWidth + CodeRateWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Host and loop engine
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
    input  logic        loop_cmd_valid_i,
    input  loop_cmd_t   loop_cmd_i,
    input  logic        mode_req_valid_i,
    output logic        mode_req_ready_o,
    input  mode_req_t   mode_req_i,
    output logic        mode_rsp_valid_o,
    output mode_rsp_t   mode_rsp_o,

    // Channel state kept by the scheduler
    input logic [BlockIndexWidth-1:0]                      block_index_i,
    input logic [    NumChannels-1:0]                      enable_i,
    input logic [    NumChannels-1:0]                      loop_mode_i,
    input logic [    NumChannels-1:0][GenerationWidth-1:0] generation_i,

    // Consuming read and its follow-up
    input  logic                                hold_i,
    input  logic                                consume_i,
    input  logic          [   ChannelWidth-1:0] channel_i,
    input  logic                                consume_commit_i,
    input  logic                                stage_i,
    input  logic                                restore_i,
    input  logic                                restart_i,
    output logic                                snap_cmd_pending_o,
    output logic                                snap_cmd_next_o,
    output logic                                snap_cmd_loop_o,
    output logic          [BlockIndexWidth-1:0] snap_cmd_target_o,
    output logic          [GenerationWidth-1:0] snap_cmd_generation_o,
    output logic          [   CommandWidth-1:0] snap_cmd_rates_o,
    output logic                                snap_cmd_align_o,
    output logic          [  IntCountWidth-1:0] snap_cmd_int_count_o,
    output logic                                snap_mode_pending_o,
    output logic                                snap_mode_hw_o,
    output logic                                snap_commit_hit_o,
    output logic                                snap_commit_start_o,
    output logic          [BlockIndexWidth-1:0] snap_commit_target_o,
    output mgb_chan_cfg_t                       snap_commit_cfg_o,
    output mgb_track_t                          snap_commit_track_o,

    // Masks, status and events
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
    output logic [ChannelWidth-1:0] stale_event_channel_o
);

  localparam int unsigned CommitIndexWidth = (NumCommits > 1) ? $clog2(NumCommits) : 1;
  localparam int unsigned TargetWidth = BlockIndexWidth + 1 + IntCountWidth;

  typedef logic [BlockIndexWidth-1:0] block_index_t;
  typedef logic [ChannelWidth-1:0] channel_t;
  typedef logic [GenerationWidth-1:0] generation_t;

  typedef struct packed {
    channel_t      channel;
    logic          start;
    block_index_t  target;
    mgb_chan_cfg_t cfg;
    mgb_track_t    track;
  } commit_entry_t;

  // Pending commits
  logic [NumCommits-1:0] commit_valid_q;
  logic [NumCommits-1:0] commit_due_q;
  commit_entry_t [NumCommits-1:0] commit_q;
  logic commit_fire;
  logic commit_refuse;
  logic commit_accept;
  logic [NumCommits-1:0] commit_hit;
  logic [NumCommits-1:0] request_hit;
  logic [CommitIndexWidth-1:0] commit_hit_index;
  logic [CommitIndexWidth-1:0] commit_free_index;
  logic commit_rsp_valid_q;
  commit_rsp_t commit_rsp_q;
  logic cancel_event_valid_q;
  channel_t cancel_event_channel_q;
  logic snap_commit_hit_q;
  logic [CommitIndexWidth-1:0] snap_commit_index_q;
  commit_entry_t snap_commit_q;
  logic commit_held_q;

  // Target block of a host command, or the realignment of a loop command
  typedef struct packed {
    logic                     align;
    logic [IntCountWidth-1:0] int_count;
    block_index_t             block;
  } target_t;

  // Pending commands. The flags stay in flops because the status and the
  // restart read all channels at once. The generations stay in flops because
  // both 64 x 64 register files are full.
  logic [NumChannels-1:0] cmd_pending_q;
  logic [NumChannels-1:0] cmd_next_q;
  logic [NumChannels-1:0] cmd_loop_q;
  generation_t [NumChannels-1:0] cmd_generation_q;
  logic loop_valid_q;
  loop_cmd_t loop_q;
  logic loop_current;
  logic loop_write;
  logic cmd_fire;
  logic cmd_refused;
  logic cmd_write;
  channel_t cmd_write_channel;
  logic [CommandWidth-1:0] cmd_write_data;
  logic cmd_write_next;
  logic cmd_write_loop;
  target_t cmd_write_target;
  generation_t cmd_write_generation;
  logic cmd_rsp_valid_q;
  cmd_rsp_t cmd_rsp_q;
  logic stale_event_valid_q;
  channel_t stale_event_channel_q;
  logic snap_cmd_pending_q;
  logic snap_cmd_next_q;
  logic snap_cmd_loop_q;
  generation_t snap_cmd_generation_q;
  logic [CommandWidth-1:0] command_rdata;
  logic [TargetWidth-1:0] target_rdata;
  logic rates_capture_q;
  logic [CommandWidth-1:0] rates_q;
  target_t target_q;
  logic held_valid_q;
  channel_t held_channel_q;
  logic [NumChannels-1:0] held_mask;

  // Pending loop-mode changes
  logic [NumChannels-1:0] mode_pending_q;
  logic [NumChannels-1:0] mode_hw_q;
  logic mode_fire;
  logic mode_refused;
  logic mode_rsp_valid_q;
  mode_rsp_t mode_rsp_q;
  logic snap_mode_pending_q;
  logic snap_mode_hw_q;

  // Entry lookups
  always_comb begin
    commit_hit = '0;
    request_hit = '0;
    commit_hit_index = '0;
    commit_free_index = '0;
    for (int e = 0; e < NumCommits; e++) begin
      commit_hit[e]  = commit_valid_q[e] && (commit_q[e].channel == channel_i);
      request_hit[e] = commit_valid_q[e] && (commit_q[e].channel == commit_req_i.channel);
      if (commit_hit[e]) begin
        commit_hit_index = CommitIndexWidth'(e);
      end
    end
    for (int e = NumCommits - 1; e >= 0; e--) begin
      if (!commit_valid_q[e]) begin
        commit_free_index = CommitIndexWidth'(e);
      end
    end
  end

  always_comb begin
    commit_mask_o = '0;
    commit_due_mask_o = '0;
    for (int e = 0; e < NumCommits; e++) begin
      if (commit_valid_q[e]) begin
        commit_mask_o[commit_q[e].channel] = 1'b1;
      end
      if (commit_valid_q[e] && commit_due_q[e]) begin
        commit_due_mask_o[commit_q[e].channel] = 1'b1;
      end
    end
    if (commit_held_q) begin
      commit_mask_o[snap_commit_q.channel] = 1'b1;
    end
  end

  // Commit held by the visit
  // The decision frees the entry one cycle before the scheduler changes the
  // channel's enable and generation, so the status keeps the consumed commit
  // until the visit stages it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_held_q <= 1'b0;
    end else begin
      if (stage_i || restart_i) begin
        commit_held_q <= 1'b0;
      end
      if (consume_commit_i) begin
        commit_held_q <= 1'b1;
      end
    end
  end

  // Commit requests
  assign commit_req_ready_o = !hold_i;
  assign commit_fire = commit_req_valid_i && commit_req_ready_o;
  assign commit_refuse = (|request_hit) || (&commit_valid_q) ||
      (32'(commit_req_i.channel) >= NumChannels);
  assign commit_accept = commit_fire && (commit_req_i.op == CommitAdd) && !commit_refuse;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= '0;
      commit_due_q <= '0;
      commit_rsp_valid_q <= 1'b0;
      commit_rsp_q <= '0;
      cancel_event_valid_q <= 1'b0;
      cancel_event_channel_q <= '0;
    end else begin
      for (int e = 0; e < NumCommits; e++) begin
        commit_due_q[e] <= commit_q[e].target <= block_index_i;
      end
      commit_rsp_valid_q   <= commit_fire;
      cancel_event_valid_q <= 1'b0;
      if (commit_fire) begin
        if (commit_req_i.op == CommitAdd) begin
          if (commit_refuse) begin
            commit_rsp_q.status <= RspRefused;
          end else begin
            commit_rsp_q.status <= RspOk;
            commit_valid_q[commit_free_index] <= 1'b1;
          end
        end else begin
          commit_rsp_q.status <= RspOk;
          for (int e = 0; e < NumCommits; e++) begin
            if (request_hit[e]) begin
              commit_valid_q[e] <= 1'b0;
            end
          end
          cancel_event_valid_q   <= |request_hit;
          cancel_event_channel_q <= commit_req_i.channel;
        end
      end
      if (consume_commit_i) begin
        commit_valid_q[snap_commit_index_q] <= 1'b0;
      end
      if (restart_i) begin
        commit_valid_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // A refused add must leave every entry alone
    if (commit_accept) begin
      commit_q[commit_free_index].channel <= commit_req_i.channel;
      commit_q[commit_free_index].start <= commit_req_i.start;
      commit_q[commit_free_index].target <= commit_req_i.target;
      commit_q[commit_free_index].cfg <= commit_req_i.cfg;
      commit_q[commit_free_index].track <= commit_req_i.track;
    end
    if (consume_i) begin
      snap_commit_q <= commit_q[commit_hit_index];
    end
  end

  assign commit_rsp_valid_o = commit_rsp_valid_q;
  assign commit_rsp_o = commit_rsp_q;
  assign commit_used_o = commit_valid_q;
  assign cancel_event_valid_o = cancel_event_valid_q;
  assign cancel_event_channel_o = cancel_event_channel_q;

  // Loop commands are registered and own the command write port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q <= 1'b0;
      loop_q <= '0;
    end else begin
      loop_valid_q <= loop_cmd_valid_i;
      if (loop_cmd_valid_i) begin
        loop_q <= loop_cmd_i;
      end
    end
  end

  // Every returned command releases the interlock, current or stale. A
  // current command for a channel that has been disabled since its dump is
  // dropped, so no rate waits in the slot of a stopped channel.
  assign loop_current = loop_valid_q && (loop_q.generation == generation_i[loop_q.channel]);
  assign loop_write = loop_current && loop_q.has_command && enable_i[loop_q.channel];
  assign loop_clear_valid_o = loop_valid_q;
  assign loop_clear_channel_o = loop_q.channel;

  assign cmd_req_ready_o = !loop_valid_q && !restart_i;
  assign cmd_fire = cmd_req_valid_i && cmd_req_ready_o;
  assign cmd_refused = (32'(cmd_req_i.channel) >= NumChannels) || !enable_i[cmd_req_i.channel] ||
      loop_mode_i[cmd_req_i.channel];

  always_comb begin
    cmd_write_target = '0;
    if (loop_valid_q) begin
      cmd_write = loop_write;
      cmd_write_channel = loop_q.channel;
      cmd_write_data = {loop_q.code_rate, loop_q.carrier_rate};
      cmd_write_next = 1'b1;
      cmd_write_loop = 1'b1;
      cmd_write_target.align = loop_q.align;
      cmd_write_target.int_count = loop_q.int_count;
      cmd_write_generation = loop_q.generation;
    end else begin
      cmd_write = cmd_fire && !cmd_refused;
      cmd_write_channel = cmd_req_i.channel;
      cmd_write_data = {cmd_req_i.code_rate, cmd_req_i.carrier_rate};
      cmd_write_next = cmd_req_i.next_visit;
      cmd_write_loop = 1'b0;
      cmd_write_target.block = cmd_req_i.target;
      cmd_write_generation = generation_i[cmd_req_i.channel];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_rsp_valid_q <= 1'b0;
      cmd_rsp_q <= '0;
      stale_event_valid_q <= 1'b0;
      stale_event_channel_q <= '0;
    end else begin
      cmd_rsp_valid_q <= cmd_fire;
      if (cmd_fire) begin
        cmd_rsp_q.status <= cmd_refused ? RspRefused : RspOk;
      end
      stale_event_valid_q   <= loop_valid_q && !loop_current && loop_q.has_command;
      stale_event_channel_q <= loop_q.channel;
    end
  end

  assign cmd_rsp_valid_o = cmd_rsp_valid_q;
  assign cmd_rsp_o = cmd_rsp_q;
  assign stale_event_valid_o = stale_event_valid_q;
  assign stale_event_channel_o = stale_event_channel_q;

  // Command rates and targets, read together at the consuming read
  mgb_ram_1r1w #(
      .Words(64),
      .Width(CommandWidth)
  ) u_command_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (consume_i),
      .raddr_i(channel_i),
      .rdata_o(command_rdata),
      .we_i   (cmd_write),
      .waddr_i(cmd_write_channel),
      .wdata_i(cmd_write_data)
  );

  mgb_ram_1r1w #(
      .Words(64),
      .Width(TargetWidth)
  ) u_target_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (consume_i),
      .raddr_i(channel_i),
      .rdata_o(target_rdata),
      .we_i   (cmd_write),
      .waddr_i(cmd_write_channel),
      .wdata_i(cmd_write_target)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rates_capture_q <= 1'b0;
    end else begin
      rates_capture_q <= consume_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rates_capture_q) begin
      rates_q  <= command_rdata;
      target_q <= target_t'(target_rdata);
    end
  end

  // Command flags; a write in the consuming cycle wins over the clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pending_q <= '0;
      cmd_next_q <= '0;
      cmd_loop_q <= '0;
      cmd_generation_q <= '0;
    end else begin
      if (consume_i) begin
        cmd_pending_q[channel_i] <= 1'b0;
      end
      if (restore_i) begin
        cmd_pending_q[channel_i] <= 1'b1;
      end
      if (cmd_write) begin
        cmd_pending_q[cmd_write_channel] <= 1'b1;
        cmd_next_q[cmd_write_channel] <= cmd_write_next;
        cmd_loop_q[cmd_write_channel] <= cmd_write_loop;
        cmd_generation_q[cmd_write_channel] <= cmd_write_generation;
      end
      if (restart_i) begin
        cmd_pending_q <= '0;
      end
    end
  end

  // Command held by the visit
  // The consuming read clears the flag, so the status ORs in the command that
  // the visit holds until it stages the decision. A command that is not yet
  // due goes back to its flag in that same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q   <= 1'b0;
      held_channel_q <= '0;
    end else begin
      if (stage_i) begin
        held_valid_q <= 1'b0;
      end
      if (consume_i) begin
        held_valid_q   <= cmd_pending_q[channel_i];
        held_channel_q <= channel_i;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      held_mask[c] = held_valid_q && (held_channel_q == ChannelWidth'(c));
    end
  end

  // Snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_cmd_pending_q <= 1'b0;
      snap_cmd_next_q <= 1'b0;
      snap_cmd_loop_q <= 1'b0;
      snap_cmd_generation_q <= '0;
      snap_commit_hit_q <= 1'b0;
      snap_commit_index_q <= '0;
      snap_mode_pending_q <= 1'b0;
      snap_mode_hw_q <= 1'b0;
    end else if (consume_i) begin
      snap_cmd_pending_q <= cmd_pending_q[channel_i];
      snap_cmd_next_q <= cmd_next_q[channel_i];
      snap_cmd_loop_q <= cmd_loop_q[channel_i];
      snap_cmd_generation_q <= cmd_generation_q[channel_i];
      snap_commit_hit_q <= |commit_hit;
      snap_commit_index_q <= commit_hit_index;
      snap_mode_pending_q <= mode_pending_q[channel_i];
      snap_mode_hw_q <= mode_hw_q[channel_i];
    end
  end

  // Loop-mode changes, held off the host while a preload owns them like commits
  assign mode_req_ready_o = !hold_i;
  assign mode_fire = mode_req_valid_i && mode_req_ready_o;
  assign mode_refused = (32'(mode_req_i.channel) >= NumChannels) || !enable_i[mode_req_i.channel] ||
      mode_pending_q[mode_req_i.channel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_pending_q <= '0;
      mode_hw_q <= '0;
      mode_rsp_valid_q <= 1'b0;
      mode_rsp_q <= '0;
    end else begin
      mode_rsp_valid_q <= mode_fire;
      if (mode_fire) begin
        mode_rsp_q.status <= mode_refused ? RspRefused : RspOk;
        if (!mode_refused) begin
          mode_pending_q[mode_req_i.channel] <= 1'b1;
          mode_hw_q[mode_req_i.channel] <= mode_req_i.hw_loop;
        end
      end
      if (consume_i) begin
        mode_pending_q[channel_i] <= 1'b0;
      end
      if (restart_i) begin
        mode_pending_q <= '0;
      end
    end
  end

  assign mode_rsp_valid_o = mode_rsp_valid_q;
  assign mode_rsp_o = mode_rsp_q;
  assign mode_pending_o = mode_pending_q;
  assign mode_hw_o = mode_hw_q;
  assign snap_mode_pending_o = snap_mode_pending_q;
  assign snap_mode_hw_o = snap_mode_hw_q;

  assign snap_cmd_pending_o = snap_cmd_pending_q;
  assign snap_cmd_next_o = snap_cmd_next_q;
  assign snap_cmd_loop_o = snap_cmd_loop_q;
  assign snap_cmd_target_o = target_q.block;
  assign snap_cmd_align_o = target_q.align;
  assign snap_cmd_int_count_o = target_q.int_count;
  assign snap_cmd_generation_o = snap_cmd_generation_q;
  assign snap_cmd_rates_o = rates_q;
  assign snap_commit_hit_o = snap_commit_hit_q;
  assign snap_commit_start_o = snap_commit_q.start;
  assign snap_commit_target_o = snap_commit_q.target;
  assign snap_commit_cfg_o = snap_commit_q.cfg;
  assign snap_commit_track_o = snap_commit_q.track;
  assign cmd_pending_o = cmd_pending_q | held_mask;
  assign cmd_host_o = cmd_pending_q & ~cmd_loop_q;

`ifndef SYNTHESIS
  // One entry per channel
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(commit_hit));

  // Entries change only outside the consuming window
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume_i |-> hold_i);

  // The consumed entry belongs to the channel that was read
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   consume_commit_i |-> snap_commit_hit_q && snap_commit_q.channel == channel_i);

  // Mode requests are answered one cycle after they are taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_fire |=> mode_rsp_valid_o);

  // A mode change is pending only for a channel that was enabled when it was taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mode_fire && !mode_refused |-> enable_i[mode_req_i.channel]);

  // Host commands carry no realignment
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_write && !loop_valid_q |-> !cmd_write_target.align);

  // One held command, released before the next read or a restart
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume_i || restart_i |-> !held_valid_q);

  // A pending status bit falls only when its visit stages the command or at a restart
  logic [NumChannels-1:0] status_kept_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_kept_q <= '0;
    end else begin
      status_kept_q <= restart_i ? '0 : stage_i ? cmd_pending_o & ~held_mask : cmd_pending_o;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (cmd_pending_o & status_kept_q) == status_kept_q);

  // One held commit, released before the next read or a restart
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   consume_i || restart_i |-> !commit_held_q);

  // A commit-pending bit falls only when its visit stages the commit, at a
  // cancel of its channel or at a restart
  logic [NumChannels-1:0] commit_kept_q;
  logic [NumChannels-1:0] commit_leave;

  always_comb begin
    commit_leave = '0;
    if (commit_fire && commit_req_i.op == CommitCancel) begin
      commit_leave[commit_req_i.channel] = 1'b1;
    end
    if (stage_i && commit_held_q) begin
      commit_leave[snap_commit_q.channel] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_kept_q <= '0;
    end else begin
      commit_kept_q <= restart_i ? '0 : commit_mask_o & ~commit_leave;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (commit_mask_o & commit_kept_q) == commit_kept_q);
`endif

endmodule
