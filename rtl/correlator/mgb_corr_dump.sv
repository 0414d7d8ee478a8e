// Correlator visit end and record formation
//
// We finish visit slots in order: store the channel context, emit the visit's
// items (truncated dump, loop-init, dump, measurement, then events) and free
// the slot. Events that belong to no visit wait in mgb_corr_owed and fill idle
// cycles. Items are spaced at the loop engine's worst accept schedule, so the
// buffer behind us never fills and we never wait on the record path.
module mgb_corr_dump
  import mgb_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg,
    parameter type code_ctx_t = mgb_code_ctx_t,
    parameter type item_t = mgb_loop_item_t,
    localparam int unsigned NumChannels = Cfg.NumChannels
) (
    input logic clk_i,
    input logic rst_ni,

    // Visit slots and outcome
    input mgb_corr_visit_t  [VisitSlots-1:0] slot_i,
    input logic             [VisitSlots-1:0] slot_valid_i,
    input mgb_corr_result_t [VisitSlots-1:0] result_i,
    input logic             [VisitSlots-1:0] done_i,

    // Code generator state after a visit
    input logic                         cg_store_valid_i,
    input logic      [ChannelWidth-1:0] cg_store_channel_i,
    input code_ctx_t                    cg_store_i,

    // Channel state and owed events
    input  logic                                            stop_i,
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
    output logic                                            busy_o,

    // Items to the loop engine
    output logic  item_valid_o,
    output item_t item_o,

    // Slot release and channel updates
    output logic                       slot_free_valid_o,
    output logic [ VisitSlotWidth-1:0] slot_free_index_o,
    output logic                       store_valid_o,
    output logic [  RingAddrWidth-1:0] store_addr_o,
    output logic [   ContextWidth-1:0] store_data_o,
    output logic                       error_set_valid_o,
    output logic [   ChannelWidth-1:0] error_set_channel_o,
    output logic                       loop_set_valid_o,
    output logic [   ChannelWidth-1:0] loop_set_channel_o,
    output logic                       chan_error_irq_o,
    output logic [BlockIndexWidth-1:0] block_index_o,
    output logic                       block_lost_o
);

  localparam int unsigned RecordKinds = 12;
  localparam int unsigned KindWidth = 4;
  localparam int unsigned WordSelectWidth = 2;
  localparam int unsigned RecordGap = 4;
  localparam int unsigned DumpGap = 48;
  localparam int unsigned GapWidth = 6;

  typedef enum logic [KindWidth-1:0] {
    KindTruncated = 4'd0,
    KindLoopInit = 4'd1,
    KindDump = 4'd2,
    KindMeas = 4'd3,
    KindCommitLate = 4'd4,
    KindCommandCancelled = 4'd5,
    KindCommitApplied = 4'd6,
    KindLoopMode = 4'd7,
    KindCommandStale = 4'd8,
    KindCommandApplied = 4'd9,
    KindChannelError = 4'd10,
    KindBlockLost = 4'd11
  } kind_e;

  function automatic logic [KindWidth:0] first_kind(input logic [RecordKinds-1:0] mask);
    logic [KindWidth:0] result;
    result = '0;
    for (int k = RecordKinds - 1; k >= 0; k--) begin
      if (mask[k]) begin
        result = {1'b1, KindWidth'(k)};
      end
    end
    return result;
  endfunction

  // Code generator store, held until the visit end takes it
  logic store_held_q;
  logic [ChannelWidth-1:0] store_channel_q;
  code_ctx_t store_ctx_q;
  logic store_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_held_q <= 1'b0;
      store_channel_q <= '0;
    end else begin
      if (store_take) begin
        store_held_q <= 1'b0;
      end
      if (cg_store_valid_i) begin
        store_held_q <= 1'b1;
        store_channel_q <= cg_store_channel_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cg_store_valid_i) begin
      store_ctx_q <= cg_store_i;
    end
  end

  // Visit end sequencer
  logic [VisitSlotWidth-1:0] seq_slot_q;
  logic running_q;
  logic [RecordKinds-1:0] pending_q;
  logic store_needed_q;
  logic [WordSelectWidth-1:0] store_word_q;
  logic start;
  logic finish;
  logic [RecordKinds-1:0] kinds;
  logic [KindWidth:0] next_kind;
  logic seq_emit;
  logic store_write;
  logic record_space;
  logic owed_emit;

  // We follow the loop engine's worst accept schedule: after an item it takes
  // nothing for RecordGap cycles, and after a hardware-loop dump nothing for
  // DumpGap cycles. Items thus never pile up in the buffer behind us, and a
  // visit that dumps for hardware loops holds its later items until the loop
  // engine could take them.
  logic [GapWidth-1:0] engine_gap_q;
  logic next_is_dump;
  logic next_hw_dump;
  logic emit_hw_dump;

  assign record_space = (engine_gap_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_gap_q <= '0;
    end else if (emit_hw_dump) begin
      engine_gap_q <= GapWidth'(DumpGap - 1);
    end else if (seq_emit || owed_emit) begin
      engine_gap_q <= GapWidth'(RecordGap - 1);
    end else if (!record_space) begin
      engine_gap_q <= engine_gap_q - 1'b1;
    end
  end

  mgb_chan_ctx_t channel_context;

  assign start = !running_q && slot_valid_i[seq_slot_q] && done_i[seq_slot_q];
  assign finish = running_q && (pending_q == '0) && !store_needed_q;
  assign next_kind = first_kind(pending_q);
  assign next_is_dump = (next_kind[KindWidth-1:0] == KindTruncated) ||
      (next_kind[KindWidth-1:0] == KindDump);
  assign next_hw_dump = (next_kind[KindWidth-1:0] == KindDump) ? slot_i[seq_slot_q].loop_mode :
      (next_kind[KindWidth-1:0] == KindTruncated) && slot_i[seq_slot_q].truncated_loop_mode;
  assign seq_emit = running_q && next_kind[KindWidth] && record_space;
  assign emit_hw_dump = seq_emit && next_hw_dump;
  assign store_write = running_q && store_needed_q && store_held_q;
  assign store_take = store_write && (store_word_q == 2'd3);

  always_comb begin
    kinds = '0;
    kinds[KindTruncated] = slot_i[seq_slot_q].truncated;
    kinds[KindLoopInit] = slot_i[seq_slot_q].loop_init;
    kinds[KindDump] = result_i[seq_slot_q].dump;
    kinds[KindMeas] = slot_i[seq_slot_q].latch && result_i[seq_slot_q].meas && !result_i[seq_slot_q].error;
    kinds[KindCommitLate] = slot_i[seq_slot_q].commit_late;
    kinds[KindCommandCancelled] = slot_i[seq_slot_q].command_cancelled;
    kinds[KindCommitApplied] = slot_i[seq_slot_q].commit_applied;
    kinds[KindLoopMode] = slot_i[seq_slot_q].mode_changed;
    kinds[KindCommandStale] = slot_i[seq_slot_q].command_stale;
    kinds[KindCommandApplied] = slot_i[seq_slot_q].command_applied;
    kinds[KindChannelError] = result_i[seq_slot_q].error;
    kinds[KindBlockLost] = slot_i[seq_slot_q].block_last && slot_i[seq_slot_q].lost;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_slot_q <= '0;
      running_q <= 1'b0;
      pending_q <= '0;
      store_needed_q <= 1'b0;
      store_word_q <= '0;
    end else begin
      if (start) begin
        running_q <= 1'b1;
        pending_q <= kinds;
        store_needed_q <= slot_i[seq_slot_q].stream;
        store_word_q <= '0;
      end
      if (seq_emit) begin
        pending_q[next_kind[KindWidth-1:0]] <= 1'b0;
      end
      if (store_write) begin
        store_word_q <= store_word_q + 1'b1;
        if (store_word_q == 2'd3) begin
          store_needed_q <= 1'b0;
        end
      end
      if (finish) begin
        running_q  <= 1'b0;
        seq_slot_q <= seq_slot_q + 1'b1;
      end
    end
  end

  // Context words after the visit
  always_comb begin
    channel_context = '0;
    channel_context.code = store_ctx_q;
    channel_context.carrier_phase = result_i[seq_slot_q].end_phase;
    channel_context.carrier_rate = slot_i[seq_slot_q].carrier_rate;
    channel_context.int_count = result_i[seq_slot_q].end_int_count;
    channel_context.period_index = result_i[seq_slot_q].end_period_index;
    channel_context.accumulating = result_i[seq_slot_q].end_accumulating;
    channel_context.int_invalid = result_i[seq_slot_q].end_invalid;
    channel_context.int_saturated = result_i[seq_slot_q].end_saturated;
    channel_context.acc = result_i[seq_slot_q].end_acc;
  end

  assign store_valid_o = store_write;
  assign store_addr_o  = {slot_i[seq_slot_q].channel, store_word_q};
  assign store_data_o  = channel_context[ContextWidth*store_word_q+:ContextWidth];

  // Channel updates when the visit finishes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_set_valid_o <= 1'b0;
      error_set_channel_o <= '0;
      loop_set_valid_o <= 1'b0;
      loop_set_channel_o <= '0;
      chan_error_irq_o <= 1'b0;
      block_index_o <= '0;
      block_lost_o <= 1'b0;
    end else begin
      error_set_valid_o <= finish && result_i[seq_slot_q].error;
      error_set_channel_o <= slot_i[seq_slot_q].channel;
      loop_set_valid_o <= emit_hw_dump;
      loop_set_channel_o <= slot_i[seq_slot_q].channel;
      chan_error_irq_o <= (finish && result_i[seq_slot_q].error) ||
          (restart_valid_i && (restart_stopped_i != '0));
      block_lost_o <= finish && slot_i[seq_slot_q].block_last && slot_i[seq_slot_q].lost;
      if (finish && slot_i[seq_slot_q].block_last) begin
        block_index_o <= slot_i[seq_slot_q].block;
      end
    end
  end

  // The slot is freed one cycle after the channel updates are registered
  logic free_q;
  logic [VisitSlotWidth-1:0] free_index_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
      free_index_q <= '0;
    end else begin
      free_q <= finish;
      free_index_q <= seq_slot_q;
    end
  end

  assign slot_free_valid_o = free_q;
  assign slot_free_index_o = free_index_q;

  // Owed events
  logic  owed_valid;
  item_t owed_item;

  mgb_corr_owed #(
      .Cfg   (Cfg),
      .item_t(item_t)
  ) u_owed (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .generation_i          (generation_i),
      .loop_mode_i           (loop_mode_i),
      .cancel_event_valid_i  (cancel_event_valid_i),
      .cancel_event_channel_i(cancel_event_channel_i),
      .stale_event_valid_i   (stale_event_valid_i),
      .stale_event_channel_i (stale_event_channel_i),
      .stale_event_block_i   (stale_event_block_i),
      .restart_valid_i       (restart_valid_i),
      .restart_stopped_i     (restart_stopped_i),
      .restart_commits_i     (restart_commits_i),
      .restart_commands_i    (restart_commands_i),
      .restart_modes_i       (restart_modes_i),
      .restart_mode_hw_i     (restart_mode_hw_i),
      .restart_epoch_i       (restart_epoch_i),
      .events_busy_o         (events_busy_o),
      .owed_valid_o          (owed_valid),
      .owed_item_o           (owed_item),
      .owed_take_i           (owed_emit)
  );

  assign owed_emit = !seq_emit && record_space && !stop_i && owed_valid;
  assign busy_o = running_q;

  // Record formation
  logic [SampleIndexWidth-1:0] block_start;
  logic [ChannelWidth-1:0] channel;
  mgb_rec_item_t record;
  item_t item;

  assign block_start = {slot_i[seq_slot_q].block, BlockOffsetWidth'(0)};
  assign channel = slot_i[seq_slot_q].channel;

  always_comb begin
    record = '0;
    if (seq_emit) begin
      unique case (kind_e'(next_kind[KindWidth-1:0]))
        KindTruncated: begin
          record.ring = RingDump;
          record.record = pack_dump(
            channel,
            slot_i[seq_slot_q].truncated_flags,
            slot_i[seq_slot_q].truncated_generation,
            block_start,
            slot_i[seq_slot_q].acc,
            slot_i[seq_slot_q].truncated_period_index
          );
        end
        KindLoopInit: begin
          record.record.header.channel = channel;
          record.record.header.generation = slot_i[seq_slot_q].generation;
        end
        KindDump: begin
          record.ring = RingDump;
          record.record = pack_dump(
            channel,
            result_i[seq_slot_q].dump_flags,
            slot_i[seq_slot_q].generation,
            {
              slot_i[seq_slot_q].block, result_i[seq_slot_q].dump_offset
            },
            result_i[seq_slot_q].dump_acc,
            result_i[seq_slot_q].dump_period_index
          );
        end
        KindMeas: begin
          record.ring = RingMeas;
          record.record = pack_meas(
            channel,
            {
              5'd0,
              result_i[seq_slot_q].meas_accumulating,
              slot_i[seq_slot_q].lost,
              slot_i[seq_slot_q].latch_late
            },
            slot_i[seq_slot_q].generation,
            {
              slot_i[seq_slot_q].block, slot_i[seq_slot_q].latch_offset
            },
            result_i[seq_slot_q].meas_phase,
            slot_i[seq_slot_q].carrier_rate,
            slot_i[seq_slot_q].code_rate,
            result_i[seq_slot_q].meas_code_index,
            result_i[seq_slot_q].meas_code_frac,
            result_i[seq_slot_q].meas_period_index,
            result_i[seq_slot_q].meas_int_count
          );
        end
        KindCommitLate: begin
          record.ring = RingEvent;
          record.record = pack_event(EvCommitLate, channel, '0, slot_i[seq_slot_q].generation,
                                     slot_i[seq_slot_q].block, '0);
        end
        KindCommandCancelled: begin
          record.ring = RingEvent;
          record.record = pack_event(
            EvCommandCancelled,
            channel,
            '0,
            slot_i[seq_slot_q].truncated_generation,
            slot_i[seq_slot_q].block,
            '0
          );
        end
        KindCommitApplied: begin
          record.ring = RingEvent;
          record.record = pack_event(
            EvCommitApplied,
            channel,
            '0,
            slot_i[seq_slot_q].truncated_generation + 1'b1,
            slot_i[seq_slot_q].block,
            64'(slot_i[seq_slot_q].commit_start)
          );
        end
        KindLoopMode: begin
          record.ring = RingEvent;
          record.record = pack_event(
            EvLoopMode,
            channel,
            '0,
            slot_i[seq_slot_q].generation,
            slot_i[seq_slot_q].block,
            64'(slot_i[seq_slot_q].loop_mode)
          );
        end
        KindCommandStale: begin
          record.ring = RingEvent;
          record.record = pack_event(EvCommandStale, channel, '0, slot_i[seq_slot_q].generation,
                                     slot_i[seq_slot_q].block, '0);
        end
        KindCommandApplied: begin
          record.ring = RingEvent;
          record.record = pack_event(
            EvCommandApplied,
            channel,
            {
              7'd0, slot_i[seq_slot_q].command_late
            },
            slot_i[seq_slot_q].generation,
            slot_i[seq_slot_q].block,
            '0
          );
        end
        KindChannelError: begin
          record.ring = RingEvent;
          record.record = pack_event(EvChannelError, channel, '0, slot_i[seq_slot_q].generation,
                                     slot_i[seq_slot_q].block, '0);
        end
        default: begin
          record.ring   = RingEvent;
          record.record = pack_event(EvBlockLost, '0, '0, '0, slot_i[seq_slot_q].block, '0);
        end
      endcase
    end
  end

  // Loop fields: the old track's for a truncated dump and the visit's for its
  // other items
  always_comb begin
    item = '0;
    item.rec = record;
    if (seq_emit) begin
      item.kind = (next_kind[KindWidth-1:0] == KindLoopInit) ? LoopItemInit : LoopItemRecord;
      if (next_kind[KindWidth-1:0] == KindTruncated) begin
        item.hw_loop = slot_i[seq_slot_q].truncated_loop_mode;
        item.profile = slot_i[seq_slot_q].truncated_profile;
        item.int_periods = slot_i[seq_slot_q].truncated_int_periods;
        item.carrier_rate = slot_i[seq_slot_q].truncated_carrier_rate;
        item.code_rate = slot_i[seq_slot_q].truncated_code_rate;
      end else if (next_kind[KindWidth-1:0] != KindBlockLost) begin
        item.hw_loop = slot_i[seq_slot_q].loop_mode;
        item.profile = slot_i[seq_slot_q].loop_profile;
        item.int_periods = slot_i[seq_slot_q].int_periods;
        item.carrier_rate = slot_i[seq_slot_q].carrier_rate;
        item.code_rate = slot_i[seq_slot_q].code_rate;
      end
    end else begin
      item = owed_item;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_o <= 1'b0;
    end else begin
      item_valid_o <= seq_emit || owed_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_emit || owed_emit) begin
      item_o <= item;
    end
  end

`ifndef SYNTHESIS
  // A code generator store is taken before the next one arrives
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cg_store_valid_i |-> !store_held_q || store_take);

  // The store belongs to the visit being finished
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_write |-> store_channel_q == slot_i[seq_slot_q].channel);

  // At most one dump per visit besides the truncated one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start |-> !(slot_i[seq_slot_q].fresh && result_i[seq_slot_q].dump));

  // A slot is finished only when the datapath is done with it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   running_q |-> slot_valid_i[seq_slot_q] && done_i[seq_slot_q]);

  // No records while stopped outside a visit
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_emit |-> !stop_i);

  // Nothing leaves within DumpGap cycles of a hardware-loop dump
  logic [GapWidth-1:0] since_hw_dump_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_hw_dump_q <= GapWidth'(DumpGap);
    end else if (emit_hw_dump) begin
      since_hw_dump_q <= '0;
    end else if (since_hw_dump_q != GapWidth'(DumpGap)) begin
      since_hw_dump_q <= since_hw_dump_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seq_emit || owed_emit |-> since_hw_dump_q >= GapWidth'(DumpGap - 1));

  // Only dump items mark a channel for the interlock
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_hw_dump |-> next_is_dump);

  // A loop-init item precedes the dump of its visit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seq_emit && next_kind[KindWidth-1:0] == KindDump |-> !pending_q[KindLoopInit]);
`endif

endmodule
