// Formal harness for sample conservation through mgb_ingest
//
// The ingest runs with two words a block, so a short trace holds several
// whole blocks. Both domains run on one clock, and the crossing is replaced
// by a model of what its own proof shows. A local sample counter stands in
// for the timebase, and the correlator side is free except that it releases
// only slots it holds. We watch one block, chosen by the solver, and check it
// against the ring writes and the block events taken by the correlator. The
// ring writes are read from inside the ingest, because its word port carries
// every crossed word to acquisition, written or not.
module mgb_ingest_formal
  import mgb_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_raw_ni,
    input logic                     fe_rst_raw_ni,
    input logic                     fe_valid_i,
    input logic [              7:0] fe_skip_i,
    input logic                     block_ready_i,
    input logic                     release_valid_i,
    input logic [    SlotWidth-1:0] release_slot_i,
    input logic                     ring_req_valid_i,
    input logic [RingAddrWidth-1:0] ring_addr_i
);

  localparam mgb_cfg_t Cfg = '{
      NumChannels: 2,
      NumCommits: 1,
      RingSlots: 4,
      CdcDepth: 4,
      RecordQueueDepth: 4,
      MaxBursts: 1,
      CodeMemWords: 1,
      NumSignals: 1,
      BlockWords: 2
  };
  localparam int unsigned Slots = 2 ** SlotWidth;
  localparam int unsigned WordInBlockWidth = $clog2(Cfg.BlockWords);

  typedef logic [BlockIndexWidth-1:0] block_index_t;

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_raw_ni);
      assume (!fe_rst_raw_ni);
    end
  end

  // Resets as the top level releases them
  logic rst_n;
  logic fe_rst_n;
  logic timebase_rst_n;

  mgb_reset_sync u_core_reset (
      .clk_i (clk_i),
      .rst_ni(rst_raw_ni),
      .rst_no(rst_n)
  );

  mgb_reset_sync u_fe_reset (
      .clk_i (clk_i),
      .rst_ni(fe_rst_raw_ni),
      .rst_no(fe_rst_n)
  );

  mgb_reset_sync u_timebase_reset (
      .clk_i (clk_i),
      .rst_ni(fe_rst_n),
      .rst_no(timebase_rst_n)
  );

  // Sample counter of the timebase
  // The counter may skip ahead by up to 255 samples at each accepted sample.
  // The real counter, which steps by one, is one of these sequences, and the
  // skips let a short trace fill a block from two samples a word. The count
  // is kept to 16 bits, which no bounded trace of up to 256 cycles can
  // leave, so the solver sees constant upper index bits.
  localparam int unsigned CountWidth = 16;

  logic                        fe_accept;
  logic [      CountWidth-1:0] fe_count_q;
  logic [SampleIndexWidth-1:0] fe_index;

  assign fe_accept = fe_valid_i && timebase_rst_n;
  assign fe_index  = SampleIndexWidth'(fe_count_q);

  always_ff @(posedge clk_i or negedge timebase_rst_n) begin
    if (!timebase_rst_n) begin
      fe_count_q <= '0;
    end else if (fe_accept) begin
      fe_count_q <= fe_count_q + 1'b1 + CountWidth'(fe_skip_i);
    end
  end

  // No wrap of the count
  always_comb begin
    assume (!fe_count_q[CountWidth-1]);
  end

  // Design under proof
  logic                                 block_valid;
  mgb_block_t                           block;
  logic                                 ring_req_ready;
  mgb_ring_req_t                        ring_req;
  logic                                 ring_rsp_valid;
  mgb_ring_rsp_t                        ring_rsp;
  logic                                 word_valid;
  mgb_word_t                            word;
  logic                                 fifo_drop;
  logic                                 block_lost;
  logic                                 slot_busy;
  logic                                 fe_restart;
  logic                                 fe_running;
  logic          [SampleIndexWidth-1:0] sample_index;

  assign ring_req.addr = ring_addr_i;

  mgb_ingest #(
      .Cfg(Cfg)
  ) u_ingest (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .fe_clk_i        (clk_i),
      .fe_rst_ni       (fe_rst_n),
      .fe_accept_i     (fe_accept),
      .fe_index_i      (fe_index),
      .fe_i_i          (SampleCodeWidth'(0)),
      .fe_q_i          (SampleCodeWidth'(0)),
      .block_valid_o   (block_valid),
      .block_ready_i   (block_ready_i),
      .block_o         (block),
      .ring_req_valid_i(ring_req_valid_i),
      .ring_req_ready_o(ring_req_ready),
      .ring_req_i      (ring_req),
      .ring_rsp_valid_o(ring_rsp_valid),
      .ring_rsp_o      (ring_rsp),
      .release_valid_i (release_valid_i),
      .release_slot_i  (release_slot_i),
      .word_valid_o    (word_valid),
      .word_o          (word),
      .fifo_drop_o     (fifo_drop),
      .block_lost_o    (block_lost),
      .slot_busy_o     (slot_busy),
      .fe_restart_o    (fe_restart),
      .fe_running_o    (fe_running),
      .sample_index_o  (sample_index)
  );

  logic unused;
  assign unused = ^{ring_req_ready, ring_rsp_valid, ring_rsp, fifo_drop, block_lost, slot_busy,
                    fe_running, sample_index, word_valid, word};

  // Ring writes and block events
  logic ring_write;
  mgb_word_t ring_word;
  logic [WordInBlockWidth-1:0] write_word;
  logic [SlotWidth-1:0] write_slot;
  block_index_t write_block;
  logic take;
  logic take_block;

  assign ring_write = u_ingest.we_q;
  assign ring_word = u_ingest.write_word_q;
  assign write_word = ring_word.index[WordInBlockWidth-1:0];
  assign write_slot = ring_word.index[WordInBlockWidth+:SlotWidth];
  assign write_block = ring_word.index[WordInBlockWidth+:BlockIndexWidth];
  assign take = block_valid && block_ready_i;
  assign take_block = take && block.kind != BlockRestart;

  // Slots held by the correlator
  logic [Slots-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (release_valid_i && release_slot_i == SlotWidth'(s)) begin
          held_q[s] <= 1'b0;
        end
        if (take && block.kind == BlockReady && block.slot == SlotWidth'(s)) begin
          held_q[s] <= 1'b1;
        end
      end
    end
  end

  // The correlator releases only the slots it holds, and none in reset
  always_comb begin
    if (!rst_n) begin
      assume (!release_valid_i);
    end
    if (release_valid_i) begin
      assume (held_q[release_slot_i]);
    end
  end

  // Watched block, any value held for the whole trace. Blocks past the
  // 16-bit sample count are never written or reported, so the watch is kept
  // to the blocks that the count can reach, which gives the solver constant
  // upper bits.
  localparam int unsigned WatchWidth = CountWidth - LaneWidth - WordInBlockWidth;

  logic [WatchWidth-1:0] watch_low;
  block_index_t watch;

  always_ff @(posedge clk_i) begin
    watch_low <= watch_low;
  end

  assign watch = BlockIndexWidth'(watch_low);

  logic restart_seen_q;
  logic [Cfg.BlockWords-1:0] watch_written_q;
  logic watch_clobbered_q;
  logic watch_reported_q;
  logic order_seen_q;
  block_index_t order_last_q;
  logic order_restart_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      restart_seen_q <= 1'b0;
      watch_written_q <= '0;
      watch_clobbered_q <= 1'b0;
      watch_reported_q <= 1'b0;
      order_seen_q <= 1'b0;
      order_last_q <= '0;
      order_restart_q <= 1'b0;
    end else begin
      if (fe_restart || (take && block.kind == BlockRestart)) begin
        restart_seen_q <= 1'b1;
      end
      if (ring_write && write_block == watch) begin
        watch_written_q[write_word] <= 1'b1;
      end
      if (ring_write && write_block != watch && write_slot == watch[SlotWidth-1:0]
          && watch_written_q != '0 && !watch_reported_q) begin
        watch_clobbered_q <= 1'b1;
      end
      if (take_block && block.block == watch) begin
        watch_reported_q <= 1'b1;
      end
      if (take) begin
        order_seen_q <= block.kind != BlockRestart;
        order_last_q <= block.block;
        order_restart_q <= block.kind == BlockRestart;
      end
    end
  end

  // Properties
  logic checking;
  assign checking = rst_n && !restart_seen_q;

  always_comb begin
`ifndef REPORTED
    if (rst_n) begin
      // A ring slot held by the correlator is never written
      assert (!(ring_write && held_q[write_slot]));

      // Block events in consecutive order, from zero after a restart marker
      assert (!(take_block && order_seen_q && block.block != order_last_q + 1'b1));
      assert (!(take_block && order_restart_q && block.block != '0));

      // A ready block comes in its own slot, after the correlator released it
      assert (!(take && block.kind == BlockReady
                && (held_q[block.slot] || block.slot != block.block[SlotWidth-1:0])));
    end

    if (checking) begin
      // A ready block had all of its words written into its own slot, and
      // nothing else was written there before the correlator took it
      assert (!(take && block.kind == BlockReady && block.block == watch
                && (watch_written_q != '1 || watch_clobbered_q
                    || block.slot != watch[SlotWidth-1:0])));

      // Exactly one event per block
      assert (!(take_block && block.block == watch && watch_reported_q));
    end
`else
    // These two take the solver far longer than the others, so the
    // script checks them in a task of their own
    if (checking) begin
      // A block with words in the ring is never passed over without an event
      assert (!(take_block && block.block > watch && watch_written_q != '0 && !watch_reported_q));

      // Nothing written once its block has been reported
      assert (!(ring_write && write_block == watch && watch_reported_q));
    end
`endif
  end

  // Ready blocks taken since reset, up to three
  logic [1:0] ready_taken_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ready_taken_q <= '0;
    end else if (take && block.kind == BlockReady && ready_taken_q != '1) begin
      ready_taken_q <= ready_taken_q + 1'b1;
    end
  end

  // Slots that held a ready block which the correlator then released
  logic [Slots-1:0] ready_slot_q;
  logic [Slots-1:0] released_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ready_slot_q <= '0;
      released_q   <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (take && block.kind == BlockReady && block.slot == SlotWidth'(s)) begin
          ready_slot_q[s] <= 1'b1;
        end
        if (release_valid_i && release_slot_i == SlotWidth'(s) && ready_slot_q[s]) begin
          released_q[s] <= 1'b1;
        end
      end
    end
  end

  // Reachability
  always_comb begin
    cover (checking && take && block.kind == BlockLost && block.block == watch
           && watch_written_q != '0);
    cover (checking && take && block.kind == BlockReady && block.block == watch
           && ready_taken_q == 2'd1);
    // A slot written again after the correlator released its ready block,
    // and a ready block taken from such a slot
    cover (checking && ring_write && released_q[write_slot]);
    cover (checking && take && block.kind == BlockReady && released_q[block.slot]);
  end

endmodule
