// Sample ingest: packing, clock crossing, sample ring and block events
//
// The front-end side packs eight accepted samples into a word and pushes it,
// with its word index and the count of words dropped before it, into the
// fixed-fill crossing. The core side never stalls the crossing: it writes
// every word of a block that owns a free slot into the ring, tracks the block
// being filled, and queues one event per block in block order (ready, lost, or
// a restart marker after a front-end reset). Ring writes take the single RAM
// port, so the correlator's read request is refused in a write cycle. Every
// word that crossed goes on to the acquisition engine, ring slot or not.
module mgb_ingest #(
    parameter mgb_pkg::mgb_cfg_t Cfg = mgb_pkg::MgbDefaultCfg,
    parameter type word_t = mgb_pkg::mgb_word_t,
    parameter type block_t = mgb_pkg::mgb_block_t,
    parameter type ring_req_t = mgb_pkg::mgb_ring_req_t,
    parameter type ring_rsp_t = mgb_pkg::mgb_ring_rsp_t
) (
    // Core domain
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Front-end domain
    input  logic                                      fe_clk_i,
    input  logic                                      fe_rst_ni,
    input  logic                                      fe_accept_i,
    input  logic      [mgb_pkg::SampleIndexWidth-1:0] fe_index_i,
    input  logic      [ mgb_pkg::SampleCodeWidth-1:0] fe_i_i,
    input  logic      [ mgb_pkg::SampleCodeWidth-1:0] fe_q_i,
    // Block events
    output logic                                      block_valid_o,
    input  logic                                      block_ready_i,
    output block_t                                    block_o,
    // Ring read port
    input  logic                                      ring_req_valid_i,
    output logic                                      ring_req_ready_o,
    input  ring_req_t                                 ring_req_i,
    output logic                                      ring_rsp_valid_o,
    output ring_rsp_t                                 ring_rsp_o,
    // Slot release
    input  logic                                      release_valid_i,
    input  logic      [       mgb_pkg::SlotWidth-1:0] release_slot_i,
    // Word stream to acquisition
    output logic                                      word_valid_o,
    output word_t                                     word_o,
    // Status
    output logic                                      fifo_drop_o,
    output logic                                      block_lost_o,
    output logic                                      slot_busy_o,
    output logic                                      fe_restart_o,
    output logic                                      fe_running_o,
    output logic      [mgb_pkg::SampleIndexWidth-1:0] sample_index_o
);
  import mgb_pkg::*;

  localparam int unsigned Slots = 2 ** SlotWidth;
  localparam int unsigned RingWords = Slots * BlockGroups;
  localparam int unsigned FifoDepth = Cfg.CdcDepth;
  localparam int unsigned FifoStartFill = Cfg.CdcDepth / 2;
  localparam int unsigned DropWidth = 16;
  localparam int unsigned PendingWidth = 32;
  localparam int unsigned WordInBlockWidth = $clog2(Cfg.BlockWords);
  localparam logic [WordInBlockWidth-1:0] LastWordInBlock = '1;
  localparam logic [DropWidth-1:0] DropMax = '1;
  localparam logic [PendingWidth-1:0] PendingMax = '1;

  typedef struct packed {
    logic [DropWidth-1:0] drops;
    word_t                word;
  } fe_word_t;

  logic unused_cfg;
  assign unused_cfg = ^{Cfg.NumChannels, Cfg.NumCommits, Cfg.RecordQueueDepth, Cfg.MaxBursts,
                        Cfg.CodeMemWords, Cfg.NumSignals};

  // Front-end domain

  // Front-end reset
  logic fe_rst_n;

  mgb_reset_sync u_fe_reset_sync (
      .clk_i (fe_clk_i),
      .rst_ni(fe_rst_ni),
      .rst_no(fe_rst_n)
  );

  // Packer
  // The timebase releases its own copy of the front-end reset, which can
  // end a cycle away from ours. A word is pushed only when its lane 0 was
  // taken since our reset, so a word cut by the skew is dropped whole.
  mgb_sample_t [    Lanes-2:0] lanes_q;
  mgb_sample_t                 fe_sample;
  logic        [LaneWidth-1:0] fe_lane;
  logic                        fe_whole_q;
  logic                        fe_word_valid_q;
  word_t                       fe_word_q;

  assign fe_sample.i = fe_i_i;
  assign fe_sample.q = fe_q_i;
  assign fe_lane = fe_index_i[LaneWidth-1:0];

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      lanes_q         <= '0;
      fe_whole_q      <= 1'b0;
      fe_word_valid_q <= 1'b0;
      fe_word_q       <= '0;
    end else begin
      fe_word_valid_q <= 1'b0;
      if (fe_accept_i) begin
        if (fe_lane == LaneWidth'(Lanes - 1)) begin
          fe_whole_q        <= 1'b0;
          fe_word_valid_q   <= fe_whole_q;
          fe_word_q.index   <= fe_index_i[SampleIndexWidth-1:LaneWidth];
          fe_word_q.samples <= {fe_sample, lanes_q};
        end else begin
          lanes_q[fe_lane] <= fe_sample;
          if (fe_lane == '0) begin
            fe_whole_q <= 1'b1;
          end
        end
      end
    end
  end

  // Drop count
  // Words that find the crossing full, or still restarting after our own
  // reset, are counted here, and the count rides with the next word that
  // gets through. Words that arrive while the crossing is held by a core
  // reset are discarded without a count. The outcome is taken from the flags
  // because the crossing reports drops a cycle late.
  logic                     wr_drop;
  logic                     wr_running;
  logic                     wr_held;
  logic                     wr_full;
  logic                     fe_word_lost;
  logic     [DropWidth-1:0] fe_drops_q;
  fe_word_t                 fe_push;

  assign fe_push.drops = fe_drops_q;
  assign fe_push.word  = fe_word_q;
  assign fe_word_lost  = fe_word_valid_q && (wr_full || !wr_running);

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      fe_drops_q <= '0;
    end else if (wr_held) begin
      fe_drops_q <= '0;
    end else if (fe_word_valid_q) begin
      if (!fe_word_lost) begin
        fe_drops_q <= '0;
      end else if (fe_drops_q != DropMax) begin
        fe_drops_q <= fe_drops_q + 1'b1;
      end
    end
  end

  // Crossing

  logic                           rst_n;
  logic                           rd_valid;
  fe_word_t                       rd_data;
  logic     [$clog2(FifoDepth):0] rd_level;
  logic                           rd_running;
  logic                           rd_restart;

  mgb_reset_sync u_core_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  mgb_cdc_fifo #(
      .data_t   (fe_word_t),
      .Depth    (FifoDepth),
      .StartFill(FifoStartFill)
  ) u_crossing (
      .wr_clk_i    (fe_clk_i),
      .wr_rst_ni   (fe_rst_n),
      .wr_valid_i  (fe_word_valid_q),
      .wr_data_i   (fe_push),
      .wr_full_o   (wr_full),
      .wr_drop_o   (wr_drop),
      .wr_running_o(wr_running),
      .wr_held_o   (wr_held),
      .rd_clk_i    (clk_i),
      .rd_rst_ni   (rst_n),
      .rd_valid_o  (rd_valid),
      .rd_data_o   (rd_data),
      .rd_ready_i  (1'b1),
      .rd_level_o  (rd_level),
      .rd_running_o(rd_running),
      .rd_restart_o(rd_restart)
  );

  logic unused_crossing;
  assign unused_crossing = ^{wr_drop, rd_level};

  // Core domain

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Word register
  logic                  in_valid_q;
  logic                  in_restart_q;
  word_t                 in_word_q;
  logic  [DropWidth-1:0] in_drops_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q   <= 1'b0;
      in_restart_q <= 1'b0;
      in_drops_q   <= '0;
    end else begin
      in_valid_q   <= rd_valid;
      in_restart_q <= rd_restart;
      in_drops_q   <= rd_valid ? rd_data.drops : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid) begin
      in_word_q <= rd_data.word;
    end
  end

  // Block tracking state
  // The crossing restarts once after every core reset. Any later restart
  // can only come from a front-end reset, which restarted the sample count.
  logic                        synced_q;
  logic                        restart_seen_q;
  logic [  WordIndexWidth-1:0] next_word_q;
  logic [ BlockIndexWidth-1:0] next_block_q;
  logic                        fill_good_q;
  logic [           Slots-1:0] busy_q;

  logic [ BlockIndexWidth-1:0] word_block;
  logic [ BlockIndexWidth-1:0] word_block_next;
  logic [WordInBlockWidth-1:0] word_in_block;
  logic [       SlotWidth-1:0] word_slot;
  logic [ BlockIndexWidth-1:0] fill_block;
  logic [WordInBlockWidth-1:0] fill_word;
  logic [       SlotWidth-1:0] fill_slot;
  logic                        fill_open;
  logic                        in_order;
  logic                        fe_restart;

  assign word_block    = in_word_q.index[WordInBlockWidth+:BlockIndexWidth];
  assign word_in_block = in_word_q.index[WordInBlockWidth-1:0];
  assign word_slot     = in_word_q.index[WordInBlockWidth+SlotWidth-1:WordInBlockWidth];
  assign fill_block    = next_word_q[WordInBlockWidth+:BlockIndexWidth];
  assign fill_word     = next_word_q[WordInBlockWidth-1:0];
  assign fill_slot     = next_word_q[WordInBlockWidth+SlotWidth-1:WordInBlockWidth];
  assign fill_open     = fill_word != '0;
  assign in_order      = in_word_q.index == next_word_q;
  assign fe_restart    = in_restart_q && restart_seen_q;

  // Next block as two halves of at most 32 bits, the upper one selected by
  // the carry of the lower one
  localparam int unsigned BlockLowWidth = 32;
  logic [BlockLowWidth:0] word_block_low_next;
  logic [BlockIndexWidth-BlockLowWidth-1:0] word_block_high_next;

  assign word_block_low_next = {1'b0, word_block[BlockLowWidth-1:0]} + 1'b1;
  assign word_block_high_next = word_block_low_next[BlockLowWidth] ?
      word_block[BlockIndexWidth-1:BlockLowWidth] + 1'b1 :
      word_block[BlockIndexWidth-1:BlockLowWidth];
  assign word_block_next = {word_block_high_next, word_block_low_next[BlockLowWidth-1:0]};

  // Word decision
  logic            release_fire;
  logic            drop_fill;
  logic            slot_free;
  logic            fill_reported;
  logic            run_empty;
  logic            block_start;
  logic            claim;
  logic            write;
  logic            good_next;
  logic            push_valid;
  mgb_block_kind_e push_kind;
  logic            push_through;
  logic            push_lose;
  logic            slot_busy;
  logic            sync;

  assign release_fire  = release_valid_i && run_q;
  assign fill_reported = fill_open && !fill_good_q;

  always_comb begin
    drop_fill = 1'b0;
    slot_free = 1'b0;
    run_empty = 1'b0;
    block_start = 1'b0;
    claim = 1'b0;
    write = 1'b0;
    good_next = fill_good_q;
    push_valid = 1'b0;
    push_kind = BlockLost;
    push_through = 1'b0;
    push_lose = 1'b0;
    slot_busy = 1'b0;
    sync = 1'b0;

    // Partial block freed by a gap or a front-end restart
    drop_fill = synced_q && fill_open && fill_good_q && ((in_valid_q && !in_order) || fe_restart);

    slot_free = !busy_q[word_slot]
        || (release_fire && release_slot_i == word_slot)
        || (drop_fill && fill_slot == word_slot);

    if (fe_restart) begin
      // Lose the partial block, then the marker
      push_valid = 1'b1;
      push_kind  = BlockRestart;
      push_lose  = drop_fill;
      good_next  = 1'b0;
    end else if (in_valid_q && !synced_q) begin
      // Skip to the first word of a block
      block_start = word_in_block == '0;
      sync        = block_start;
    end else if (in_valid_q && in_order) begin
      block_start = word_in_block == '0;
      if (!block_start && word_in_block == LastWordInBlock && fill_good_q) begin
        push_valid = 1'b1;
        push_kind  = BlockReady;
      end
    end else if (in_valid_q) begin
      // Gap: the run covers the open block, every skipped block, and the
      // new block unless this word starts it
      block_start = word_in_block == '0;
      if (block_start) begin
        run_empty = fill_reported && word_block == next_block_q;
      end else begin
        run_empty = fill_reported && word_block == fill_block;
      end
      push_valid   = !run_empty;
      push_kind    = BlockLost;
      push_through = !block_start;
      good_next    = 1'b0;
    end

    // Block start: claim the slot or lose the block as slot-busy
    if (block_start) begin
      claim     = slot_free;
      good_next = slot_free;
      if (!slot_free) begin
        slot_busy    = 1'b1;
        push_valid   = 1'b1;
        push_kind    = BlockLost;
        push_through = 1'b1;
      end
    end

    write = in_valid_q && !fe_restart
        && (block_start ? slot_free : (in_order && synced_q && fill_good_q));
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      synced_q       <= 1'b0;
      restart_seen_q <= 1'b0;
      next_word_q    <= '0;
      next_block_q   <= BlockIndexWidth'(1);
      fill_good_q    <= 1'b0;
      busy_q         <= '0;
    end else begin
      if (in_restart_q) begin
        restart_seen_q <= 1'b1;
      end

      if (fe_restart) begin
        synced_q     <= 1'b1;
        next_word_q  <= '0;
        next_block_q <= BlockIndexWidth'(1);
      end else if (in_valid_q) begin
        next_word_q  <= in_word_q.index + 1'b1;
        next_block_q <= word_block_next;
        if (sync) begin
          synced_q <= 1'b1;
        end
      end

      fill_good_q <= good_next;

      // Slot ownership: release and drop first, then the claim
      for (int s = 0; s < Slots; s++) begin
        if ((release_fire && release_slot_i == SlotWidth'(s))
            || (drop_fill && fill_slot == SlotWidth'(s))) begin
          busy_q[s] <= 1'b0;
        end
        if (claim && word_slot == SlotWidth'(s)) begin
          busy_q[s] <= 1'b1;
        end
      end
    end
  end

  // Ring write and event stage
  logic                                  we_q;
  word_t                                 write_word_q;
  logic                                  push_valid_q;
  mgb_block_kind_e                       push_kind_q;
  logic            [BlockIndexWidth-1:0] push_block_q;
  logic            [BlockIndexWidth-1:0] push_block_next_q;
  logic                                  push_through_q;
  logic            [      SlotWidth-1:0] push_slot_q;
  logic                                  push_lose_q;
  logic                                  sync_q;
  logic                                  slot_busy_q;
  logic                                  fe_restart_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      we_q              <= 1'b0;
      push_valid_q      <= 1'b0;
      push_kind_q       <= BlockLost;
      push_block_q      <= '0;
      push_block_next_q <= '0;
      push_through_q    <= 1'b0;
      push_slot_q       <= '0;
      push_lose_q       <= 1'b0;
      sync_q            <= 1'b0;
      slot_busy_q       <= 1'b0;
      fe_restart_q      <= 1'b0;
    end else begin
      we_q              <= write;
      push_valid_q      <= push_valid;
      push_kind_q       <= push_kind;
      push_block_q      <= word_block;
      push_block_next_q <= word_block_next;
      push_through_q    <= push_through;
      push_slot_q       <= word_slot;
      push_lose_q       <= push_lose;
      sync_q            <= sync;
      slot_busy_q       <= slot_busy;
      fe_restart_q      <= fe_restart;
    end
  end

  // The ring takes this word only with we_q, but acquisition takes every one
  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      write_word_q <= in_word_q;
    end
  end

  // Sample ring
  logic                     ring_take;
  logic                     ram_req;
  logic [RingAddrWidth-1:0] ram_addr;
  logic [    WordWidth-1:0] ram_rdata;
  logic                     ring_rsp_valid_q;

  assign ring_req_ready_o = run_q && !we_q;
  assign ring_take = ring_req_valid_i && ring_req_ready_o;
  assign ram_req = we_q || ring_take;
  assign ram_addr = we_q ?
      {write_word_q.index[WordInBlockWidth+:SlotWidth], GroupWidth'(write_word_q.index[WordInBlockWidth-1:0])} :
      ring_req_i.addr;

  mgb_ram_sp #(
      .Words(RingWords),
      .Width(WordWidth)
  ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .req_i  (ram_req),
      .we_i   (we_q),
      .addr_i (ram_addr),
      .wdata_i(write_word_q.samples),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ring_rsp_valid_q <= 1'b0;
    end else begin
      ring_rsp_valid_q <= ring_take;
    end
  end

  assign ring_rsp_valid_o   = ring_rsp_valid_q;
  assign ring_rsp_o.samples = ram_rdata;

  // Word stream to acquisition, in step with fe_restart_o
  logic word_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= in_valid_q;
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_o       = write_word_q;

  // Block events
  mgb_ingest_events #(
      .Slots  (Slots),
      .block_t(block_t)
  ) u_events (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .sync_valid_i     (sync_q),
      .sync_block_i     (push_block_q),
      .push_valid_i     (push_valid_q),
      .push_kind_i      (push_kind_q),
      .push_block_i     (push_block_q),
      .push_block_next_i(push_block_next_q),
      .push_through_i   (push_through_q),
      .push_slot_i      (push_slot_q),
      .push_lose_i      (push_lose_q),
      .block_valid_o    (block_valid_o),
      .block_ready_i    (block_ready_i),
      .block_o          (block_o),
      .block_lost_o     (block_lost_o)
  );

  // Drop pulses
  // Counts that arrive with words are added to a pending count, which is
  // paid out as one pulse per dropped word. Before the first word 0 after a
  // core reset a count belongs to words that are discarded without a
  // report, so it is ignored.
  logic [PendingWidth-1:0] pending_drops_q;
  logic [  PendingWidth:0] pending_sum;
  logic                    drop_pulse_q;
  logic [   DropWidth-1:0] in_drops;

  assign in_drops    = synced_q ? in_drops_q : '0;
  assign pending_sum = {1'b0, pending_drops_q} + (PendingWidth + 1)'(in_drops);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pending_drops_q <= '0;
      drop_pulse_q    <= 1'b0;
    end else if (in_drops != '0) begin
      pending_drops_q <= pending_sum[PendingWidth] ? PendingMax : pending_sum[PendingWidth-1:0];
      drop_pulse_q    <= 1'b0;
    end else begin
      drop_pulse_q <= pending_drops_q != '0;
      if (pending_drops_q != '0) begin
        pending_drops_q <= pending_drops_q - 1'b1;
      end
    end
  end

  assign fifo_drop_o    = drop_pulse_q;
  assign slot_busy_o    = slot_busy_q;
  assign fe_restart_o   = fe_restart_q;
  assign fe_running_o   = rd_running;
  assign sample_index_o = {next_word_q, LaneWidth'(0)};

  // Parameter checks
  if (Cfg.RingSlots != Slots) begin : gen_slots_check
    $error("mgb_ingest addresses the ring by word index and needs %0d slots", Slots);
  end

  if (Cfg.BlockWords < 2 || Cfg.BlockWords > BlockGroups
      || Cfg.BlockWords != 2 ** WordInBlockWidth) begin : gen_block_check
    $error("mgb_ingest needs a power of two from 2 to %0d words a block", BlockGroups);
  end

`ifndef SYNTHESIS
  // Ring slots handed to the correlator and not yet released
  logic [Slots-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (release_fire && release_slot_i == SlotWidth'(s)) begin
          held_q[s] <= 1'b0;
        end
        if (push_valid && push_kind == BlockReady && word_slot == SlotWidth'(s)) begin
          held_q[s] <= 1'b1;
        end
      end
    end
  end

  // No ring write into a slot the correlator holds
  write_free_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write |-> !held_q[word_slot] && (busy_q[word_slot] || claim));

  // A slot is released only while held
  release_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) release_fire |-> held_q[release_slot_i]);

  // Acquisition sees every word that the ring takes
  write_streamed_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) we_q |-> word_valid_o);

  // Ring reads are never granted in a write cycle
  read_not_in_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ring_take |-> !we_q);

  // Response one cycle after each accepted read
  read_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ring_take |=> ring_rsp_valid_o);

  // Words arrive in increasing index order between restarts
  word_forward_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      in_valid_q && synced_q && !in_restart_q |-> in_word_q.index >= next_word_q);

  // A restart never comes with a word
  restart_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) in_restart_q |-> !in_valid_q);

  // A ready block was written in full into its own slot
  ready_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      push_valid && push_kind == BlockReady |-> busy_q[word_slot] && write);

  // Core reset or restart seen since our release. The crossing shows the
  // core side held at the first two edges after our release whatever its
  // state, so the flag is taken from the third edge on.
  logic [1:0] fe_edges_q;
  logic       core_restarted_q;

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      fe_edges_q       <= '0;
      core_restarted_q <= 1'b0;
    end else begin
      if (fe_edges_q != 2'd2) begin
        fe_edges_q <= fe_edges_q + 1'b1;
      end
      if (!rst_n || (wr_held && fe_edges_q == 2'd2)) begin
        core_restarted_q <= 1'b1;
      end
    end
  end

  // A word of counted samples never finds the writer still restarting
  // after our own reset while the core runs. The first sample edge is
  // placed so that this holds at every allowed clock ratio. Such a word is
  // still counted and its block lost, but the first sample edge is then
  // too early.
  word_not_early_a :
  assert property (@(posedge fe_clk_i) disable iff (!fe_rst_n)
      fe_word_valid_q && !core_restarted_q |-> wr_running);

  // Every word popped is written or accounted to a lost block
  nothing_accepted_in_reset_a :
  assert property (@(posedge clk_i) !run_q |-> !ring_req_ready_o);
`endif

endmodule
