// Formal harness for the correlator's visits and its per-block progress
//
// The real scheduler, ring reads and visit end run with two channels, two
// commit entries and two words a block, so both channels can start in one
// block and a short trace holds whole blocks. The RAMs return free values,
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

  localparam mgb_cfg_t Cfg = '{
      NumChannels: Channels,
      NumCommits: Commits,
      RingSlots: 4,
      CdcDepth: 4,
      RecordQueueDepth: 4,
      MaxBursts: 1,
      CodeMemWords: 1,
      NumSignals: 1,
      BlockWords: 2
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
