// Formal harness for the correlator's visits and its per-block progress
//
// The real scheduler, ring reads and visit end run with two channels, two
// commit entries and two words a block, so both channels can start in one
// block and a short trace holds whole blocks. The progress proof runs at 16
// words (LONG_BLOCK), because at two the next visit's code generator store
// can arrive before the visit end has taken the previous one, which a block
// of 16 words or more rules out. The RAMs return free values,
// and the datapath is replaced by a delay line with a free outcome.
// Everything around them is free within its own interface rules: the host,
// the tagged block stream, the sample ring's read port, a code generator that
// gives a block's groups per load, and a loop engine that answers each
// hardware-loop dump within the specification's 48 cycles.
module mgb_correlator_formal
  import mgb_pkg::*;
#(
    // Block indices of the trace, and the targets of commits and commands,
    // are eight bits wide and zero above
    localparam int unsigned SmallBlockWidth = 8,
    localparam int unsigned Channels = 2,
    localparam int unsigned Commits = 2
) (
    input logic clk_i,
    input logic rst_raw_ni,

    input logic                                 block_valid_i,
    input mgb_block_tag_t                       block_free_i,
    input logic           [SmallBlockWidth-1:0] block_number_i,

    input logic          ring_req_ready_i,
    input mgb_ring_rsp_t ring_rsp_i,

    input logic          cg_load_ready_i,
    input logic          cg_group_valid_i,
    input mgb_cg_group_t cg_group_i,
    input mgb_code_ctx_t cg_store_i,

    input logic                                  commit_req_valid_i,
    input mgb_commit_req_t                       commit_free_i,
    input logic            [SmallBlockWidth-1:0] commit_target_i,
    input logic                                  cmd_req_valid_i,
    input mgb_cmd_req_t                          cmd_free_i,
    input logic            [SmallBlockWidth-1:0] cmd_target_i,
    input logic                                  mode_req_valid_i,
    input mgb_mode_req_t                         mode_req_i,
    input logic                                  stop_i,
    input logic            [       Channels-1:0] chan_error_clear_i,

    input logic item_ready_i,

    input logic          loop_cmd_valid_i,
    input mgb_loop_cmd_t loop_cmd_i,

    input logic pick_i
);

`ifdef LONG_BLOCK
  localparam int unsigned BlockWords = 16;
`else
  localparam int unsigned BlockWords = 2;
`endif
  localparam mgb_cfg_t Cfg = '{
      NumChannels: Channels,
      NumCommits: Commits,
      RingSlots: 4,
      CdcDepth: 4,
      RecordQueueDepth: 4,
      MaxBursts: 1,
      CodeMemWords: 1,
      NumSignals: 1,
      BlockWords: BlockWords
  };
  localparam int unsigned NumChannels = Cfg.NumChannels;
  localparam int unsigned Slots = 2 ** SlotWidth;
  // Loop engine answer, from the dump's acceptance to its command
  localparam int unsigned LoopAnswer = 48;
  // Progress bound of one block: the 80-cycle visit budget for every channel
  // and one more visit for the scheduler's own steps, plus one loop-engine
  // answer that the interlock may wait for
  localparam int unsigned VisitBudget = 80;
  localparam int unsigned BlockBound = (NumChannels + 1) * VisitBudget + LoopAnswer;
  localparam int unsigned AgeWidth = 10;
  localparam int unsigned ReadQueueDepth = 4;
  localparam int unsigned CgLoads = 2;
  localparam logic [GroupWidth-1:0] LastGroup = GroupWidth'(Cfg.BlockWords - 1);

  typedef logic [BlockIndexWidth-1:0] block_index_t;
  typedef logic [ChannelWidth-1:0] channel_t;

  // Block indices and targets below 256, with constant upper bits. A trace
  // that needs more blocks than that restarts the count with a marker.
  mgb_block_tag_t block_i;
  mgb_commit_req_t commit_req_i;
  mgb_cmd_req_t cmd_req_i;

  always_comb begin
    block_i = block_free_i;
    block_i.blk.block = BlockIndexWidth'(block_number_i);
    commit_req_i = commit_free_i;
    commit_req_i.target = BlockIndexWidth'(commit_target_i);
    cmd_req_i = cmd_free_i;
    cmd_req_i.target = BlockIndexWidth'(cmd_target_i);
  end

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_raw_ni);
    end
  end

  logic rst_n;

  mgb_reset_sync u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_raw_ni),
      .rst_no(rst_n)
  );

  // Design under proof
  logic                                  block_ready;
  logic                                  ring_req_valid;
  mgb_ring_req_t                         ring_req;
  logic                                  ring_rsp_valid_q;
  logic                                  release_valid;
  logic             [     SlotWidth-1:0] release_slot;
  logic                                  cg_load_valid;
  logic                                  cg_load_ready;
  mgb_cg_load_t                          cg_load;
  logic                                  cg_group_valid;
  logic                                  cg_group_ready;
  logic                                  cg_store_valid_q;
  channel_t                              cg_store_channel_q;
  logic                                  commit_req_ready;
  logic                                  commit_rsp_valid;
  mgb_commit_rsp_t                       commit_rsp;
  logic                                  cmd_req_ready;
  logic                                  cmd_rsp_valid;
  mgb_cmd_rsp_t                          cmd_rsp;
  logic                                  mode_req_ready;
  logic                                  mode_rsp_valid;
  mgb_mode_rsp_t                         mode_rsp;
  logic                                  stopped;
  logic                                  busy;
  mgb_chan_status_t [   NumChannels-1:0] chan_status;
  logic             [   NumChannels-1:0] chan_enable;
  logic             [   NumChannels-1:0] chan_error;
  logic             [Cfg.NumCommits-1:0] commit_used;
  block_index_t                          block_index;
  logic                                  chan_error_irq;
  logic                                  block_lost;
  logic                                  item_valid;
  mgb_loop_item_t                        item;

  mgb_correlator #(
      .Cfg(Cfg)
  ) u_correlator (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .block_valid_i     (block_valid_i),
      .block_ready_o     (block_ready),
      .block_i           (block_i),
      .ring_req_valid_o  (ring_req_valid),
      .ring_req_ready_i  (ring_req_ready_i),
      .ring_req_o        (ring_req),
      .ring_rsp_valid_i  (ring_rsp_valid_q),
      .ring_rsp_i        (ring_rsp_i),
      .release_valid_o   (release_valid),
      .release_slot_o    (release_slot),
      .cg_load_valid_o   (cg_load_valid),
      .cg_load_ready_i   (cg_load_ready),
      .cg_load_o         (cg_load),
      .cg_group_valid_i  (cg_group_valid),
      .cg_group_ready_o  (cg_group_ready),
      .cg_group_i        (cg_group_i),
      .cg_store_valid_i  (cg_store_valid_q),
      .cg_store_channel_i(cg_store_channel_q),
      .cg_store_i        (cg_store_i),
      .commit_req_valid_i(commit_req_valid_i),
      .commit_req_ready_o(commit_req_ready),
      .commit_req_i      (commit_req_i),
      .commit_rsp_valid_o(commit_rsp_valid),
      .commit_rsp_o      (commit_rsp),
      .cmd_req_valid_i   (cmd_req_valid_i),
      .cmd_req_ready_o   (cmd_req_ready),
      .cmd_req_i         (cmd_req_i),
      .cmd_rsp_valid_o   (cmd_rsp_valid),
      .cmd_rsp_o         (cmd_rsp),
      .mode_req_valid_i  (mode_req_valid_i),
      .mode_req_ready_o  (mode_req_ready),
      .mode_req_i        (mode_req_i),
      .mode_rsp_valid_o  (mode_rsp_valid),
      .mode_rsp_o        (mode_rsp),
      .stop_i            (stop_i),
      .stopped_o         (stopped),
      .busy_o            (busy),
      .chan_error_clear_i(chan_error_clear_i),
      .chan_status_o     (chan_status),
      .chan_enable_o     (chan_enable),
      .chan_error_o      (chan_error),
      .commit_used_o     (commit_used),
      .block_index_o     (block_index),
      .chan_error_irq_o  (chan_error_irq),
      .block_lost_o      (block_lost),
      .item_valid_o      (item_valid),
      .item_ready_i      (item_ready_i),
      .item_o            (item),
      .loop_cmd_valid_i  (loop_cmd_valid_i),
      .loop_cmd_i        (loop_cmd_i)
  );

  logic unused;
  assign unused = ^{commit_rsp_valid, commit_rsp, cmd_rsp_valid, cmd_rsp, mode_rsp_valid,
                    mode_rsp, stopped, chan_status, chan_error, commit_used, block_index,
                    chan_error_irq, block_lost};

  // Handshakes
  logic block_fire;
  logic ring_fire;
  logic load_fire;
  logic group_fire;
  logic item_fire;

  assign block_fire = block_valid_i && block_ready;
  assign ring_fire  = ring_req_valid && ring_req_ready_i;
  assign load_fire  = cg_load_valid && cg_load_ready;
  assign group_fire = cg_group_valid && cg_group_ready;
  assign item_fire  = item_valid && item_ready_i;

  // Host requests and the block stream hold until taken. The correlator
  // reads only the channel, operation and target of a waiting commit or
  // command and takes the rest at the handshake, so the rest is left free.
  typedef struct packed {
    mgb_commit_op_e             op;
    logic [ChannelWidth-1:0]    channel;
    logic                       start;
    logic [BlockIndexWidth-1:0] target;
  } commit_held_t;

  typedef struct packed {
    logic [ChannelWidth-1:0]    channel;
    logic [BlockIndexWidth-1:0] target;
    logic                       next_visit;
  } cmd_held_t;

  commit_held_t   commit_control;
  cmd_held_t      cmd_control;
  logic           block_wait_q;
  mgb_block_tag_t block_held_q;
  logic           commit_wait_q;
  commit_held_t   commit_held_q;
  logic           cmd_wait_q;
  cmd_held_t      cmd_held_q;
  logic           mode_wait_q;
  mgb_mode_req_t  mode_held_q;

  assign commit_control = '{
          op: commit_req_i.op,
          channel: commit_req_i.channel,
          start: commit_req_i.start,
          target: commit_req_i.target
      };
  assign cmd_control = '{
          channel: cmd_req_i.channel,
          target: cmd_req_i.target,
          next_visit: cmd_req_i.next_visit
      };

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      block_wait_q  <= 1'b0;
      commit_wait_q <= 1'b0;
      cmd_wait_q    <= 1'b0;
      mode_wait_q   <= 1'b0;
    end else begin
      block_wait_q  <= block_valid_i && !block_ready;
      commit_wait_q <= commit_req_valid_i && !commit_req_ready;
      cmd_wait_q    <= cmd_req_valid_i && !cmd_req_ready;
      mode_wait_q   <= mode_req_valid_i && !mode_req_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    block_held_q  <= block_i;
    commit_held_q <= commit_control;
    cmd_held_q    <= cmd_control;
    mode_held_q   <= mode_req_i;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!block_valid_i);
      assume (!commit_req_valid_i);
      assume (!cmd_req_valid_i);
      assume (!mode_req_valid_i);
      assume (!loop_cmd_valid_i);
    end
    if (block_wait_q) begin
      assume (block_valid_i && block_i == block_held_q);
    end
    if (commit_wait_q) begin
      assume (commit_req_valid_i && commit_control == commit_held_q);
    end
    if (cmd_wait_q) begin
      assume (cmd_req_valid_i && cmd_control == cmd_held_q);
    end
    if (mode_wait_q) begin
      assume (mode_req_valid_i && mode_req_i == mode_held_q);
    end
  end

  // Tagged block stream: consecutive blocks, block 0 after a restart marker,
  // and a ready block only in a ring slot that the correlator has released
  logic [Slots-1:0] held_q;
  logic order_seen_q;
  block_index_t order_last_q;
  logic order_restart_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      order_seen_q    <= 1'b0;
      order_last_q    <= '0;
      order_restart_q <= 1'b0;
    end else if (block_fire) begin
      order_seen_q    <= block_i.blk.kind != BlockRestart;
      order_last_q    <= block_i.blk.block;
      order_restart_q <= block_i.blk.kind == BlockRestart;
    end
  end

  always_comb begin
    if (block_valid_i && block_i.blk.kind != BlockRestart) begin
      if (order_seen_q) begin
        assume (block_i.blk.block == order_last_q + 1'b1);
      end
      if (order_restart_q) begin
        assume (block_i.blk.block == '0);
      end
    end
    if (block_valid_i && block_i.blk.kind == BlockReady) begin
      assume (block_i.blk.slot == block_i.blk.block[SlotWidth-1:0]);
      assume (!held_q[block_i.blk.slot]);
    end
  end

  // Sample ring: a response one cycle after each accepted read
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ring_rsp_valid_q <= 1'b0;
    end else begin
      ring_rsp_valid_q <= ring_fire;
    end
  end

  // Code generator: a block's groups per load in load order, the last one
  // flagged, then its context store

  logic [1:0] cg_loads_q;
  logic [GroupWidth-1:0] cg_group_q;
  channel_t [CgLoads-1:0] cg_channel_q;
  logic cg_last_group;

  assign cg_load_ready  = cg_load_ready_i && (cg_loads_q < 2'(CgLoads));
  assign cg_group_valid = cg_group_valid_i && (cg_loads_q != '0);
  assign cg_last_group  = group_fire && (cg_group_q == LastGroup);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cg_loads_q <= '0;
      cg_group_q <= '0;
      cg_channel_q <= '0;
      cg_store_valid_q <= 1'b0;
      cg_store_channel_q <= '0;
    end else begin
      cg_loads_q <= cg_loads_q + 2'(load_fire) - 2'(cg_last_group);
      if (group_fire) begin
        cg_group_q <= (cg_group_q + 1'b1) & LastGroup;
      end
      if (load_fire) begin
        cg_channel_q[cg_loads_q-2'(cg_last_group)] <= cg_load.channel;
      end
      if (cg_last_group) begin
        cg_channel_q[0] <= cg_channel_q[1];
      end
      cg_store_valid_q   <= cg_last_group;
      cg_store_channel_q <= cg_channel_q[0];
    end
  end

  always_comb begin
    assume (cg_group_i.last == (cg_group_q == LastGroup));
  end

  // Loop engine: each hardware-loop dump that leaves the item buffer is
  // answered by one command of its channel within LoopAnswer cycles
  logic hw_dump_fire;
  channel_t hw_dump_channel;
  logic [NumChannels-1:0] owed_q;
  logic [NumChannels-1:0][AgeWidth-1:0] owed_age_q;

  assign hw_dump_fire = item_fire && item.kind == LoopItemRecord && item.hw_loop
      && item.rec.record.header.rec_type == RecDump;
  assign hw_dump_channel = item.rec.record.header.channel;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      owed_age_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (owed_q[c]) begin
          owed_age_q[c] <= owed_age_q[c] + 1'b1;
        end
        if (loop_cmd_valid_i && loop_cmd_i.channel == ChannelWidth'(c)) begin
          owed_q[c] <= 1'b0;
        end
        if (hw_dump_fire && hw_dump_channel == ChannelWidth'(c)) begin
          owed_q[c] <= 1'b1;
          owed_age_q[c] <= '0;
        end
      end
    end
  end

  always_comb begin
    if (loop_cmd_valid_i) begin
      assume (32'(loop_cmd_i.channel) < NumChannels);
      assume (owed_q[loop_cmd_i.channel]);
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (owed_q[c] && owed_age_q[c] >= AgeWidth'(LoopAnswer - 1)) begin
        assume (loop_cmd_valid_i && loop_cmd_i.channel == ChannelWidth'(c));
      end
    end
  end

`ifdef PROGRESS
  // Progress needs the neighbours to keep moving: the ring refuses a read
  // only in a ring-write cycle, never two in a row, the code generator never
  // stalls two cycles in a row, the record path holds ready low at most
  // four cycles at a time, and STOP stays low.
  logic ring_refused_q;
  logic load_stalled_q;
  logic group_stalled_q;
  logic [2:0] item_stall_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ring_refused_q <= 1'b0;
      load_stalled_q <= 1'b0;
      group_stalled_q <= 1'b0;
      item_stall_q <= '0;
    end else begin
      ring_refused_q <= !ring_req_ready_i;
      load_stalled_q <= !cg_load_ready_i;
      group_stalled_q <= !cg_group_valid_i;
      item_stall_q <= (item_valid && !item_ready_i) ? item_stall_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (!stop_i);
    if (ring_refused_q) begin
      assume (ring_req_ready_i);
    end
    if (load_stalled_q) begin
      assume (cg_load_ready_i);
    end
    if (group_stalled_q) begin
      assume (cg_group_valid_i);
    end
    if (item_stall_q >= 3'd4) begin
      assume (item_ready_i);
    end
  end
`endif

  // Current block
  mgb_block_tag_t tag_q;
  logic tag_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      tag_valid_q <= 1'b0;
    end else if (block_fire) begin
      tag_q <= block_i;
      tag_valid_q <= block_i.blk.kind != BlockRestart;
    end
  end

  // Visits of the current block, seen as code generator loads
  logic [NumChannels-1:0] visited_q;
  logic [NumChannels-1:0] owed_visit_q;
  logic visit_seen_q;
  channel_t visit_last_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      visited_q <= '0;
      owed_visit_q <= '0;
      visit_seen_q <= 1'b0;
      visit_last_q <= '0;
    end else if (block_fire) begin
      visited_q <= '0;
      owed_visit_q <= (block_i.blk.kind == BlockRestart) ? '0 : chan_enable;
      visit_seen_q <= 1'b0;
    end else begin
      if (load_fire) begin
        visited_q[cg_load.channel] <= 1'b1;
        visit_seen_q <= 1'b1;
        visit_last_q <= cg_load.channel;
      end
      // A channel disabled before its visit is no longer owed one
      owed_visit_q <= owed_visit_q & chan_enable;
    end
  end

  // Ring reads owed by the streaming visits of ready blocks, in visit order
  logic [ReadQueueDepth-1:0][SlotWidth-1:0] read_slot_q;
  logic [2:0] read_count_q;
  logic [GroupWidth-1:0] read_group_q;
  logic read_push;
  logic read_pop;

  assign read_push = load_fire && tag_q.blk.kind == BlockReady;
  assign read_pop  = ring_fire && read_group_q == LastGroup;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q <= '0;
      read_group_q <= '0;
    end else begin
      read_count_q <= read_count_q + 3'(read_push) - 3'(read_pop);
      if (ring_fire) begin
        read_group_q <= (read_group_q + 1'b1) & LastGroup;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pop) begin
      for (int e = 0; e < ReadQueueDepth - 1; e++) begin
        read_slot_q[e] <= read_slot_q[e+1];
      end
    end
    if (read_push) begin
      read_slot_q[read_count_q-3'(read_pop)] <= tag_q.blk.slot;
    end
  end

  // Ring slots held by the correlator
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (release_valid && release_slot == SlotWidth'(s)) begin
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
      if (3'(e) < read_count_q && read_slot_q[e] == release_slot) begin
        release_owed = 1'b1;
      end
    end
  end

  // Progress of the scheduler and of each block's visits
  logic [AgeWidth-1:0] age_q;
  logic block_open_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
      block_open_q <= 1'b0;
    end else if (block_fire) begin
      age_q <= '0;
      block_open_q <= 1'b1;
    end else if (block_open_q) begin
      if (block_ready) begin
        block_open_q <= 1'b0;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // One block, picked by the solver when it is taken, until its completion
  // is seen on block_index_o. Checking any one block this way checks every
  // block, with one age counter instead of one per block in flight. A block
  // whose index is already on block_index_o when it is taken is not picked,
  // because its completion cannot be seen.
  logic watch_pick;
  logic watch_open_q;
  block_index_t watch_block_q;
  logic [AgeWidth-1:0] watch_age_q;

  assign watch_pick = block_fire && pick_i && !watch_open_q
      && block_i.blk.kind != BlockRestart && block_i.blk.block != block_index;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watch_open_q  <= 1'b0;
      watch_block_q <= '0;
      watch_age_q   <= '0;
    end else if (watch_pick) begin
      watch_open_q  <= 1'b1;
      watch_block_q <= block_i.blk.block;
      watch_age_q   <= '0;
    end else if (watch_open_q) begin
      if (block_index == watch_block_q) begin
        watch_open_q <= 1'b0;
      end else if (watch_age_q != '1) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
`ifndef PROGRESS
    if (rst_n) begin
      // No channel is visited twice in one block, and channels come in order
      assert (!(load_fire && visited_q[cg_load.channel]));
      assert (!(load_fire && visit_seen_q && cg_load.channel <= visit_last_q));

      // Every channel enabled from the block's start up to its visit is visited
      assert (!(block_fire && tag_valid_q && (owed_visit_q & ~visited_q) != '0));

      // Nothing visits a restart marker
      assert (!(load_fire && !tag_valid_q));

      // Each streaming visit of a ready block reads its slot's 64 words
      // once each in order, and visits of lost blocks read nothing
      assert (!(ring_fire && read_count_q == '0));
      assert (!(ring_fire && ring_req.addr != {read_slot_q[0], read_group_q}));
      assert (read_count_q <= 3'(ReadQueueDepth));

      // A slot is released once, after every read of its block
      assert (!(release_valid && !held_q[release_slot]));
      assert (!(release_valid && release_owed));

      // The code generator model stays in step with the visits
      assert (!(cg_group_ready && cg_group_valid_i && cg_loads_q == '0));
    end
`elsif INVARIANTS
`else
    if (rst_n) begin
      // The scheduler is ready for the next block within the bound
      assert (!(block_open_q && age_q >= AgeWidth'(BlockBound)));

      // Every visit of a block has completed within the bound
      assert (!(watch_open_q && block_index != watch_block_q
                && watch_age_q >= AgeWidth'(BlockBound - 1)));
    end
`endif
  end

`ifdef PROGRESS
  // Helper invariants of the progress proof. They read the design's own state
  // through hierarchical references and are proved by k-induction in the
  // invariants task, and again with the bound in the progress task.
  localparam logic [4:0] StIdle = 5'd0;
  localparam logic [4:0] StBlock = 5'd1;
  localparam logic [4:0] StRead0 = 5'd6;
  localparam logic [4:0] StApply3 = 5'd13;
  localparam logic [4:0] StNextPick = 5'd14;
  localparam logic [4:0] StNextSelect = 5'd15;
  localparam logic [4:0] StIssue = 5'd16;
  localparam logic [4:0] StRestartDrain = 5'd17;
  localparam logic [4:0] StRestartWait = 5'd19;
  localparam int unsigned KindTruncated = 0;
  localparam int unsigned KindDump = 2;
  localparam int unsigned EndStages = 6;

  // Scheduler and preload
  logic [4:0] sched_state;
  mgb_block_tag_t sched_tag;
  channel_t sched_channel;
  channel_t sched_next_channel;
  mgb_corr_visit_t staged;
  logic load_pending;
  logic staged_loaded;
  logic [NumChannels-1:0] chan_busy;
  logic [NumChannels-1:0] loop_out;

  assign sched_state = u_correlator.u_sched.state_q;
  assign sched_tag = u_correlator.u_sched.tag_q;
  assign sched_channel = u_correlator.u_sched.channel_q;
  assign sched_next_channel = u_correlator.u_sched.next_channel_q;
  assign staged = u_correlator.u_sched.u_preload.visit_q;
  assign load_pending = u_correlator.u_sched.u_preload.load_pending_q;
  assign chan_busy = u_correlator.u_sched.busy_q;
  assign loop_out = u_correlator.u_sched.loop_out_q;

  // A staged streaming visit whose code generator load was taken
  assign staged_loaded = (sched_state inside {StNextPick, StNextSelect, StIssue}) && staged.stream
      && !load_pending;

  // Visit slots
  mgb_corr_visit_t [VisitSlots-1:0] slot;
  mgb_corr_result_t [VisitSlots-1:0] result;
  logic [VisitSlots-1:0] slot_valid;
  logic [VisitSlotWidth-1:0] slot_write;
  logic [VisitSlots-1:0] requested;
  logic [VisitSlots-1:0] joined;
  logic [VisitSlots-1:0] done;
  logic [VisitSlotWidth-1:0] request_slot;
  logic [VisitSlotWidth-1:0] join_slot;
  logic [GroupWidth-1:0] request_group;
  logic [GroupWidth-1:0] join_group;
  logic [EndStages-1:0] end_line;
  logic [EndStages-1:0][VisitSlotWidth-1:0] end_line_slot;

  assign slot = u_correlator.u_sched.slot_q;
  assign result = u_correlator.u_datapath.result_o;
  assign slot_valid = u_correlator.u_sched.slot_valid_q;
  assign slot_write = u_correlator.u_sched.slot_write_q;
  assign requested = u_correlator.u_datapath.u_join.requested_q;
  assign joined = u_correlator.u_datapath.u_join.joined_q;
  assign done = u_correlator.u_datapath.done_q;
  assign request_slot = u_correlator.u_datapath.u_join.request_slot_q;
  assign join_slot = u_correlator.u_datapath.u_join.join_slot_q;
  assign request_group = u_correlator.u_datapath.u_join.request_group_q;
  assign join_group = u_correlator.u_datapath.u_join.join_group_q;
  assign end_line = u_correlator.u_datapath.end_q;
  assign end_line_slot = u_correlator.u_datapath.end_slot_q;

  // Visit end
  logic end_running;
  logic [VisitSlotWidth-1:0] seq_slot;
  logic free_pending;
  logic [VisitSlotWidth-1:0] free_index;
  logic [11:0] end_pending;
  logic [11:0] end_kinds;
  logic store_needed;
  logic [1:0] store_word;
  logic store_held;
  logic store_take;

  assign end_running = u_correlator.u_dump.running_q;
  assign seq_slot = u_correlator.u_dump.seq_slot_q;
  assign free_pending = u_correlator.u_dump.free_q;
  assign free_index = u_correlator.u_dump.free_index_q;
  assign end_pending = u_correlator.u_dump.pending_q;
  assign end_kinds = u_correlator.u_dump.kinds;
  assign store_needed = u_correlator.u_dump.store_needed_q;
  assign store_word = u_correlator.u_dump.store_word_q;
  assign store_held = u_correlator.u_dump.store_held_q;
  assign store_take = u_correlator.u_dump.store_take;

  // The oldest live slot is the one being freed, or else the visit end's
  logic [VisitSlotWidth-1:0] oldest;
  logic [VisitSlotWidth-1:0] younger;

  assign oldest  = free_pending ? free_index : seq_slot;
  assign younger = oldest + 1'b1;

  // Ring words and code generator loads in flight
  logic [2:0] ring_outstanding;
  logic [2:0] ring_level;
  logic [VisitSlots-1:0] slot_reads;
  logic [GroupWidth:0] words_requested;
  logic [GroupWidth:0] words_joined;
  logic [2:0] loads_open;
  logic [VisitSlots-1:0][EndStages-1:0] ends_in_flight;

  assign ring_outstanding = u_correlator.u_datapath.u_join.outstanding_q;
  assign ring_level = u_correlator.u_datapath.u_join.ring_level;

  // Visits whose code generator store has come or is on its way and is not
  // yet taken, and the cycles until the oldest live visit's store is taken
  // if its visit end starts as soon as it is done
  logic [VisitSlots-1:0] store_owed;
  logic [7:0] store_left;

  always_comb begin
    for (int s = 0; s < VisitSlots; s++) begin
      store_owed[s] = slot_valid[s] && slot[s].stream && joined[s]
          && !(free_pending && free_index == VisitSlotWidth'(s))
          && !(end_running && seq_slot == VisitSlotWidth'(s) && !store_needed);
    end
    store_left = '0;
    if (end_running && seq_slot == oldest) begin
      store_left = 8'd3 - 8'(store_word);
    end else if (done[oldest]) begin
      store_left = 8'd4;
    end else begin
      for (int k = 0; k < EndStages; k++) begin
        if (ends_in_flight[oldest][k]) begin
          store_left = 8'(EndStages - k) + 8'd4;
        end
      end
    end
  end

  always_comb begin
    words_requested = '0;
    words_joined = '0;
    loads_open = 3'(staged_loaded);
    for (int s = 0; s < VisitSlots; s++) begin
      slot_reads[s] = slot[s].stream && slot[s].block_ready;
      if (slot_valid[s] && slot_reads[s]) begin
        if (requested[s]) begin
          words_requested += (GroupWidth + 1)'(Cfg.BlockWords);
        end else if (request_slot == VisitSlotWidth'(s)) begin
          words_requested += (GroupWidth + 1)'(request_group);
        end
        if (joined[s]) begin
          words_joined += (GroupWidth + 1)'(Cfg.BlockWords);
        end else if (join_slot == VisitSlotWidth'(s)) begin
          words_joined += (GroupWidth + 1)'(join_group);
        end
      end
      if (slot_valid[s] && slot[s].stream && !joined[s]) begin
        loads_open += 3'd1;
      end
      for (int k = 0; k < EndStages; k++) begin
        ends_in_flight[s][k] = end_line[k] && end_line_slot[k] == VisitSlotWidth'(s);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Scheduler, blocks and channels in range
      assert (sched_state <= StRestartWait);
      assert (block_open_q || sched_state == StIdle);
      assert (sched_tag == tag_q);
      assert (sched_tag.blk.block[BlockIndexWidth-1:SmallBlockWidth] == '0);
      assert (block_index[BlockIndexWidth-1:SmallBlockWidth] == '0);
      assert (watch_block_q[BlockIndexWidth-1:SmallBlockWidth] == '0);
      assert (order_last_q[BlockIndexWidth-1:SmallBlockWidth] == '0);
      assert (32'(sched_channel) < NumChannels);
      assert (32'(sched_next_channel) < NumChannels);
      assert (32'(staged.channel) < NumChannels);
      if (sched_state inside {[StBlock : StIssue]}) begin
        assert (sched_tag.blk.kind != BlockRestart);
      end
      if (sched_state inside {[StRestartDrain : StRestartWait]}) begin
        assert (sched_tag.blk.kind == BlockRestart);
      end
      for (int s = 0; s < VisitSlots; s++) begin
        if (slot_valid[s]) begin
          assert (32'(slot[s].channel) < NumChannels);
          assert (slot[s].block[BlockIndexWidth-1:SmallBlockWidth] == '0);
        end
      end

      // Staged visit
      if (sched_state inside {[StApply3 : StIssue]}) begin
        assert (staged.block == sched_tag.blk.block);
        assert (!staged.visit || staged.channel == sched_channel);
        assert (staged.visit || sched_state == StIssue);
        assert (staged.visit || !staged.stream);
        assert (!staged.truncated || (staged.visit && !staged.accumulating));
      end
      if (load_pending) begin
        assert ((sched_state inside {StNextPick, StNextSelect, StIssue}) && staged.stream);
      end

      // A channel being preloaded has no visit or loop command outstanding
      if (sched_state inside {[StRead0 : StNextSelect]} || (sched_state == StIssue && staged.visit))
      begin
        assert (!chan_busy[sched_channel] && !loop_out[sched_channel]);
      end

      // Slots are issued, requested, joined, done and freed in order
      if (free_pending) begin
        assert (slot_valid[free_index] && seq_slot == free_index + 1'b1 && !end_running);
      end
      if (slot_valid == '0) begin
        assert (slot_write == seq_slot && !free_pending);
      end else if (slot_valid != '1) begin
        assert (slot_valid[oldest] && slot_write == younger);
      end else begin
        assert (slot_write == oldest);
      end
      if (end_running) begin
        assert (slot_valid[seq_slot] && done[seq_slot]);
        assert ((end_pending & ~end_kinds) == '0);
      end
      for (int s = 0; s < VisitSlots; s++) begin
        if (done[s]) begin
          assert (slot_valid[s] && joined[s]);
        end
        if (joined[s]) begin
          assert (slot_valid[s] && requested[s]);
        end
        if (requested[s]) begin
          assert (slot_valid[s]);
        end
      end
      if (slot_valid == '1) begin
        assert (!requested[younger] || requested[oldest]);
        assert (!joined[younger] || joined[oldest]);
        assert (!done[younger] || done[oldest]);
      end
      if (slot_valid[oldest] && !requested[oldest]) begin
        assert (request_slot == oldest);
      end else if (slot_valid[younger] && !requested[younger]) begin
        assert (request_slot == younger);
      end else begin
        assert (request_slot == slot_write);
      end
      if (slot_valid[oldest] && !joined[oldest]) begin
        assert (join_slot == oldest);
      end else if (slot_valid[younger] && !joined[younger]) begin
        assert (join_slot == younger);
      end else begin
        assert (join_slot == slot_write);
      end
      if (!(slot_valid[request_slot] && !requested[request_slot] && slot_reads[request_slot])) begin
        assert (request_group == '0);
      end
      if (!(slot_valid[join_slot] && !joined[join_slot] && slot[join_slot].stream)) begin
        assert (join_group == '0);
      end

      // Ring words requested and not yet joined are in flight or queued
      assert (ring_level <= 3'(ReadQueueDepth) && ring_outstanding <= 3'(ReadQueueDepth));
      assert (ring_outstanding == ring_level + 3'(ring_rsp_valid_q));
      assert ((GroupWidth + 1)'(ring_outstanding) == words_requested - words_joined);
      assert (u_correlator.u_datapath.u_join.u_ring_fifo.write_index_q
              == 2'(u_correlator.u_datapath.u_join.u_ring_fifo.read_index_q + 2'(ring_level)));
      assert (u_correlator.u_item_buffer.write_index_q
              == 2'(u_correlator.u_item_buffer.read_index_q
                    + 2'(u_correlator.u_item_buffer.level_q)));

      // The code generator model holds the loads of the visits not yet joined
      assert (cg_group_q == join_group);
      assert (cg_loads_q == 2'(loads_open));

      // Every joined visit that is not done is in the delay line, once
      for (int s = 0; s < VisitSlots; s++) begin
        assert ((slot_valid[s] && joined[s] && !done[s]) == (ends_in_flight[s] != '0));
        assert ((ends_in_flight[s] & (ends_in_flight[s] - 1'b1)) == '0);
      end
      if (ends_in_flight[0] != '0 && ends_in_flight[1] != '0) begin
        assert (ends_in_flight[oldest] > ends_in_flight[younger]);
      end

      // A channel is busy exactly while a live slot holds its visit
      if (slot_valid == '1 && slot[0].visit && slot[1].visit) begin
        assert (slot[0].channel != slot[1].channel);
      end
      for (int c = 0; c < NumChannels; c++) begin
        assert (chan_busy[c] == ((slot_valid[0] && slot[0].visit && slot[0].channel == channel_t'(c))
                                 || (slot_valid[1] && slot[1].visit
                                     && slot[1].channel == channel_t'(c))));
      end

      // A commit's visit starts with accumulating clear and the datapath
      // dumps only in a visit that started accumulating, so a visit end has
      // at most one dump item
      for (int s = 0; s < VisitSlots; s++) begin
        if (slot_valid[s]) begin
          assert (slot[s].visit || !slot[s].stream);
          assert (!slot[s].truncated || (slot[s].visit && !slot[s].accumulating));
          if (done[s] && result[s].dump) begin
            assert (slot[s].stream && slot[s].accumulating);
          end
        end
      end
      if (end_running) begin
        assert (!(end_kinds[KindTruncated] && end_kinds[KindDump]));
      end

      // Each code generator store is taken before the next one arrives,
      // because the next visit's last group comes after the older visit's
      // store is taken
      assert (3'(store_owed[0]) + 3'(store_owed[1]) == 3'(store_held) + 3'(cg_store_valid_q));
      if (end_running) begin
        assert (store_owed[seq_slot] == store_needed);
      end
      if (slot_valid == '1 && store_owed[oldest] && slot[younger].stream && !joined[younger]) begin
        assert (store_left <= 8'(BlockWords) - 8'(join_slot == younger ? join_group : '0));
      end
      if (cg_store_valid_q) begin
        assert (!store_held || store_take);
      end

      // The watched block is still with the scheduler, or its last visit is
      // in a slot, until its completion is seen
      if (watch_open_q && block_index != watch_block_q) begin
        assert ((sched_state inside {[StBlock : StIssue]}
                 && sched_tag.blk.block == watch_block_q)
                || (slot_valid[0] && slot[0].block_last && slot[0].block == watch_block_q)
                || (slot_valid[1] && slot[1].block_last && slot[1].block == watch_block_q));
      end
    end
  end
`endif

  // Blocks with a visit, up to three
  logic [1:0] visited_blocks_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      visited_blocks_q <= '0;
    end else if (block_fire && tag_valid_q && visited_q != '0 && visited_blocks_q != '1) begin
      visited_blocks_q <= visited_blocks_q + 1'b1;
    end
  end

  // Reachability within the bounded depth
  always_comb begin
    cover (block_fire && tag_valid_q && visited_q != '0 && visited_blocks_q == 2'd1);
    cover (ring_fire && read_group_q == LastGroup);
    cover (load_fire && visited_q == 2'b01 && cg_load.channel == ChannelWidth'(1));
    cover (block_fire && tag_valid_q && visited_q == 2'b11);
  end

endmodule
