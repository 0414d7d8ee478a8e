// Correlator owed events
//
// Events that belong to no visit are owed per channel and wait here: commits,
// commands and mode changes cancelled by a front-end restart, the restart
// itself, host cancels and stale loop commands. We offer the first owed event
// in that order as a finished item, and the visit end takes it in an idle
// cycle.
module mgb_corr_owed
  import mgb_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg,
    parameter type item_t = mgb_loop_item_t,
    localparam int unsigned NumChannels = Cfg.NumChannels
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel state and events from the scheduler
    input  logic [    NumChannels-1:0][GenerationWidth-1:0] generation_i,
    input  logic [    NumChannels-1:0]                      loop_mode_i,
    input  logic                                            cancel_event_valid_i,
    input  logic [   ChannelWidth-1:0]                      cancel_event_channel_i,
    input  logic                                            stale_event_valid_i,
    input  logic [   ChannelWidth-1:0]                      stale_event_channel_i,
    input  logic [BlockIndexWidth-1:0]                      stale_event_block_i,
    input  logic                                            restart_valid_i,
    input  logic [    NumChannels-1:0]                      restart_stopped_i,
    input  logic [    NumChannels-1:0]                      restart_commits_i,
    input  logic [    NumChannels-1:0]                      restart_commands_i,
    input  logic [    NumChannels-1:0]                      restart_modes_i,
    input  logic [    NumChannels-1:0]                      restart_mode_hw_i,
    input  logic                                            restart_epoch_i,
    output logic                                            events_busy_o,

    // First owed event
    output logic  owed_valid_o,
    output item_t owed_item_o,
    input  logic  owed_take_i
);

  localparam int unsigned OwedKinds = 5;

  // Owed events
  logic [NumChannels-1:0] owed_fe_commit_q;
  logic [NumChannels-1:0] owed_fe_command_q;
  logic [NumChannels-1:0] owed_fe_mode_q;
  logic [NumChannels-1:0] restart_mode_hw_q;
  logic owed_restart_q;
  logic [NumChannels-1:0] restart_detail_q;
  logic restart_epoch_q;
  logic [NumChannels-1:0] owed_cancel_q;
  logic [NumChannels-1:0] owed_stale_q;
  logic [ChannelWidth:0] fe_commit_first;
  logic [ChannelWidth:0] fe_command_first;
  logic [ChannelWidth:0] fe_mode_first;
  logic [ChannelWidth:0] cancel_first;
  logic [ChannelWidth:0] stale_first;
  logic [OwedKinds-1:0] owed_select;

  assign fe_commit_first = first_set(MaxChannels'(owed_fe_commit_q));
  assign fe_command_first = first_set(MaxChannels'(owed_fe_command_q));
  assign fe_mode_first = first_set(MaxChannels'(owed_fe_mode_q));
  assign cancel_first = first_set(MaxChannels'(owed_cancel_q));
  assign stale_first = first_set(MaxChannels'(owed_stale_q));

  always_comb begin
    owed_select = '0;
    if (fe_commit_first[ChannelWidth]) begin
      owed_select[0] = 1'b1;
    end else if (fe_command_first[ChannelWidth]) begin
      owed_select[1] = 1'b1;
    end else if (fe_mode_first[ChannelWidth]) begin
      owed_select[2] = 1'b1;
    end else if (owed_restart_q) begin
      owed_select[3] = 1'b1;
    end else if (cancel_first[ChannelWidth] || stale_first[ChannelWidth]) begin
      owed_select[4] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_fe_commit_q <= '0;
      owed_fe_command_q <= '0;
      owed_fe_mode_q <= '0;
      restart_mode_hw_q <= '0;
      owed_restart_q <= 1'b0;
      restart_detail_q <= '0;
      restart_epoch_q <= 1'b0;
      owed_cancel_q <= '0;
      owed_stale_q <= '0;
    end else begin
      if (owed_take_i) begin
        if (owed_select[0]) begin
          owed_fe_commit_q[fe_commit_first[ChannelWidth-1:0]] <= 1'b0;
        end
        if (owed_select[1]) begin
          owed_fe_command_q[fe_command_first[ChannelWidth-1:0]] <= 1'b0;
        end
        if (owed_select[2]) begin
          owed_fe_mode_q[fe_mode_first[ChannelWidth-1:0]] <= 1'b0;
        end
        if (owed_select[3]) begin
          owed_restart_q <= 1'b0;
        end
        if (owed_select[4] && cancel_first[ChannelWidth]) begin
          owed_cancel_q[cancel_first[ChannelWidth-1:0]] <= 1'b0;
        end
        if (owed_select[4] && !cancel_first[ChannelWidth]) begin
          owed_stale_q[stale_first[ChannelWidth-1:0]] <= 1'b0;
        end
      end
      if (restart_valid_i) begin
        owed_fe_commit_q <= restart_commits_i;
        owed_fe_command_q <= restart_commands_i;
        owed_fe_mode_q <= restart_modes_i;
        restart_mode_hw_q <= restart_mode_hw_i;
        owed_restart_q <= 1'b1;
        restart_detail_q <= restart_stopped_i;
        restart_epoch_q <= restart_epoch_i;
      end
      if (cancel_event_valid_i) begin
        owed_cancel_q[cancel_event_channel_i] <= 1'b1;
      end
      if (stale_event_valid_i) begin
        owed_stale_q[stale_event_channel_i] <= 1'b1;
      end
    end
  end

  assign events_busy_o = restart_valid_i || owed_restart_q || (owed_fe_commit_q != '0) ||
      (owed_fe_command_q != '0) || (owed_fe_mode_q != '0);
  assign owed_valid_o = (owed_select != '0);

  // Record of the first owed event
  logic [7:0] front_end_flags;
  mgb_rec_item_t record;

  assign front_end_flags = 8'(1 << EventFlagFrontEnd);

  always_comb begin
    record = '0;
    if (owed_select[0]) begin
      record.ring = RingEvent;
      record.record = pack_event(
        EvCommitCancelled,
        fe_commit_first[ChannelWidth-1:0],
        front_end_flags,
        generation_i[fe_commit_first[ChannelWidth-1:0]],
        '0,
        '0
      );
    end else if (owed_select[1]) begin
      record.ring = RingEvent;
      record.record = pack_event(
        EvCommandCancelled,
        fe_command_first[ChannelWidth-1:0],
        front_end_flags,
        generation_i[fe_command_first[ChannelWidth-1:0]],
        '0,
        '0
      );
    end else if (owed_select[2]) begin
      record.ring = RingEvent;
      record.record = pack_event(
        EvLoopMode,
        fe_mode_first[ChannelWidth-1:0],
        front_end_flags,
        generation_i[fe_mode_first[ChannelWidth-1:0]],
        '0,
        64'(restart_mode_hw_q[fe_mode_first[ChannelWidth-1:0]])
      );
    end else if (owed_select[3]) begin
      record.ring = RingEvent;
      record.record =
          pack_event(EvFrontEndRestart, '0, front_end_flags, '0, '0, 64'(restart_detail_q));
      record.record.beat4 = {63'd0, restart_epoch_q};
    end else if (cancel_first[ChannelWidth]) begin
      record.ring = RingEvent;
      record.record = pack_event(
        EvCommitCancelled,
        cancel_first[ChannelWidth-1:0],
        '0,
        generation_i[cancel_first[ChannelWidth-1:0]],
        '0,
        '0
      );
    end else begin
      record.ring = RingEvent;
      record.record = pack_event(
        EvCommandStale,
        stale_first[ChannelWidth-1:0],
        '0,
        generation_i[stale_first[ChannelWidth-1:0]],
        stale_event_block_i,
        '0
      );
    end
  end

  // Loop fields: only the loop mode, of the event's channel
  always_comb begin
    owed_item_o = '0;
    owed_item_o.rec = record;
    if (owed_select[0] || owed_select[1] || owed_select[2] || owed_select[4]) begin
      owed_item_o.kind = LoopItemRecord;
      owed_item_o.hw_loop = loop_mode_i[record.record.header.channel];
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [5*NumChannels:0] owed_all;
  int owed_count;
  logic new_event;

  assign owed_all = {
    owed_fe_commit_q, owed_fe_command_q, owed_fe_mode_q, owed_restart_q, owed_cancel_q, owed_stale_q
  };
  assign owed_count = $countones(owed_all);
  assign new_event = restart_valid_i || cancel_event_valid_i || stale_event_valid_i;

  // An event is taken only when one is owed
  assert property (owed_take_i |-> owed_valid_o);

  // Events name channels of this build
  assert property (cancel_event_valid_i |-> 32'(cancel_event_channel_i) < NumChannels);
  assert property (stale_event_valid_i |-> 32'(stale_event_channel_i) < NumChannels);

  // A restart overwrites the front-end sets, so the previous one must be fully taken
  assert property (restart_valid_i |-> !owed_restart_q && owed_fe_commit_q == '0 &&
                   owed_fe_command_q == '0 && owed_fe_mode_q == '0);

  // Each take removes exactly one event, and no event leaves untaken
  assert property (owed_take_i && !new_event |=> owed_count == $past(owed_count) - 1);
  for (genvar b = 0; b <= 5 * NumChannels; b++) begin : gen_owed_check
    assert property (owed_all[b] && !owed_take_i && !restart_valid_i |=> owed_all[b]);
  end
`endif

endmodule
