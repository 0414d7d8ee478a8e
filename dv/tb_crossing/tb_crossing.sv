// Testbench for mgb_cdc_fifo and mgb_cdc_handshake, and for sample 0 through
// the front-end path of timebase and ingest

module tb_crossing;

  localparam int unsigned Depth = 8;
  localparam int unsigned StartFill = Depth / 2;
  localparam int unsigned SyncStages = 2;
  localparam int unsigned PointerStages = SyncStages + 1;
  localparam int unsigned LevelWidth = $clog2(Depth) + 1;
  localparam longint unsigned PointerStagesLong = 64'(PointerStages);
  localparam longint unsigned SyncStagesLong = 64'(SyncStages);
  localparam longint unsigned StartFillLong = 64'(StartFill);
  localparam longint unsigned WatchdogCycles = 64'd4_000_000;

  typedef logic [31:0] word_t;

  typedef struct packed {
    logic [15:0] sequence_number;
    logic [31:0] payload;
  } message_t;

  typedef struct {
    word_t index;
    int unsigned epoch;
    longint unsigned time_ps;
  } written_t;

  typedef enum int unsigned {
    TrafficRegular,
    TrafficRandom
  } traffic_e;

  // Clocks
  int unsigned wr_half_ps = 12_207;
  int unsigned rd_half_ps = 1_042;
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;

  always #(wr_half_ps) wr_clk = ~wr_clk;
  always #(rd_half_ps) rd_clk = ~rd_clk;

  function automatic longint unsigned wr_period();
    return 2 * longint'(wr_half_ps);
  endfunction

  function automatic longint unsigned rd_period();
    return 2 * longint'(rd_half_ps);
  endfunction

  // Resets
  logic wr_rst_raw_n = 1'b1;
  logic rd_rst_raw_n = 1'b1;
  logic src_rst_raw_n = 1'b1;
  logic dst_rst_raw_n = 1'b1;
  logic wr_rst_n;
  logic rd_rst_n;
  logic src_rst_n;
  logic dst_rst_n;

  mgb_reset_sync u_wr_reset (
      .clk_i (wr_clk),
      .rst_ni(wr_rst_raw_n),
      .rst_no(wr_rst_n)
  );

  mgb_reset_sync u_rd_reset (
      .clk_i (rd_clk),
      .rst_ni(rd_rst_raw_n),
      .rst_no(rd_rst_n)
  );

  mgb_reset_sync u_src_reset (
      .clk_i (wr_clk),
      .rst_ni(src_rst_raw_n),
      .rst_no(src_rst_n)
  );

  mgb_reset_sync u_dst_reset (
      .clk_i (rd_clk),
      .rst_ni(dst_rst_raw_n),
      .rst_no(dst_rst_n)
  );

  // Crossing under test
  logic wr_valid;
  word_t wr_data;
  logic wr_full;
  logic wr_drop;
  logic wr_running;
  logic wr_held;
  logic rd_valid;
  word_t rd_data;
  logic rd_ready;
  logic [LevelWidth-1:0] rd_level;
  logic rd_running;
  logic rd_restart;

  mgb_cdc_fifo #(
      .data_t    (word_t),
      .Depth     (Depth),
      .StartFill (StartFill),
      .SyncStages(SyncStages)
  ) u_fifo (
      .wr_clk_i    (wr_clk),
      .wr_rst_ni   (wr_rst_n),
      .wr_valid_i  (wr_valid),
      .wr_data_i   (wr_data),
      .wr_full_o   (wr_full),
      .wr_drop_o   (wr_drop),
      .wr_running_o(wr_running),
      .wr_held_o   (wr_held),
      .rd_clk_i    (rd_clk),
      .rd_rst_ni   (rd_rst_n),
      .rd_valid_o  (rd_valid),
      .rd_data_o   (rd_data),
      .rd_ready_i  (rd_ready),
      .rd_level_o  (rd_level),
      .rd_running_o(rd_running),
      .rd_restart_o(rd_restart)
  );

  // Handshake under test
  logic src_valid;
  logic src_ready;
  message_t src_data;
  logic dst_valid;
  message_t dst_data;

  mgb_cdc_handshake #(
      .data_t    (message_t),
      .SyncStages(SyncStages)
  ) u_handshake (
      .src_clk_i  (wr_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (rd_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
  );

  // Error reporting
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("[%0t] ERROR: %s", $time, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Stimulus controls
  traffic_e wr_traffic = TrafficRegular;
  int unsigned wr_interval = 8;
  int unsigned wr_percent = 50;
  bit wr_force_valid = 1'b0;
  bit wr_enable = 1'b0;
  int unsigned rd_ready_percent = 100;
  bit latency_checks = 1'b0;
  bit flooding = 1'b0;

  // Write driver
  int unsigned wr_phase = 0;
  word_t next_index = '0;

  always @(posedge wr_clk) begin
    logic valid;
    valid = 1'b0;
    if (wr_force_valid) begin
      valid = 1'b1;
    end else if (wr_enable) begin
      if (wr_traffic == TrafficRegular) begin
        wr_phase = (wr_phase + 1 >= wr_interval) ? 0 : wr_phase + 1;
        valid = (wr_phase == 0);
      end else begin
        valid = ($urandom_range(99) < wr_percent);
      end
    end
    if (valid) begin
      next_index = next_index + 1;
    end
    wr_valid <= valid;
    wr_data  <= next_index;
  end

  // Read driver
  always @(posedge rd_clk) begin
    rd_ready <= ($urandom_range(99) < rd_ready_percent);
  end

  // Scoreboard state
  written_t expected[$];
  int unsigned write_epoch = 0;
  bit write_running_seen = 1'b0;
  bit expect_drop = 1'b0;
  bit wr_reset_seen = 1'b0;
  longint unsigned accepted_words = 0;
  longint unsigned dropped_words = 0;
  longint unsigned dropped_full = 0;
  longint unsigned lost_at_restart = 0;
  longint unsigned read_words = 0;
  longint unsigned restarts = 0;
  longint unsigned read_times[$];

  // Write monitor
  always @(posedge wr_clk) begin
    bit accepted;
    if (!wr_rst_n) begin
      expect_drop = 1'b0;
      write_running_seen = 1'b0;
      // The first edge in reset applies the reset when the simulation starts.
      if (wr_reset_seen && (wr_running !== 1'b0 || wr_full !== 1'b0)) begin
        fail("write side reports running or full during its reset");
      end
      wr_reset_seen = 1'b1;
    end else begin
      if (wr_reset_seen && wr_running !== 1'b0) begin
        fail("write side running in the first cycle after its reset");
      end
      wr_reset_seen = 1'b0;
      if (wr_drop !== expect_drop) begin
        fail($sformatf("wr_drop_o is %b, expected %b", wr_drop, expect_drop));
      end
      if (wr_running && !write_running_seen) begin
        write_epoch++;
      end
      if (wr_held && wr_running) begin
        fail("wr_held_o while the writer runs");
      end
      write_running_seen = wr_running;
      expect_drop = 1'b0;
      if (wr_valid) begin
        accepted = wr_running && !wr_full;
        if (accepted) begin
          expected.push_back('{index: wr_data, epoch: write_epoch, time_ps: $time});
          accepted_words++;
        end else begin
          expect_drop = 1'b1;
          dropped_words++;
          if (wr_running) begin
            check_full_drop();
            dropped_full++;
            // Steady phases keep the word period above Tw + Tr.
            if (latency_checks && !flooding) begin
              fail("drop on full in steady traffic");
            end
          end
        end
      end
      if (current_epoch_words() > Depth) begin
        fail("more words in flight than the FIFO holds");
      end
    end
  end

  function automatic int unsigned current_epoch_words();
    int unsigned count = 0;
    foreach (expected[i]) begin
      if (expected[i].epoch == write_epoch) begin
        count++;
      end
    end
    return count;
  endfunction

  // A full FIFO must really hold Depth words, apart from reads that have not
  // yet crossed back to the write side.
  function automatic void check_full_drop();
    longint unsigned window;
    int unsigned recent_reads = 0;
    window = (PointerStagesLong + 2) * wr_period() + rd_period();
    foreach (read_times[i]) begin
      if (read_times[i] + window >= $time) begin
        recent_reads++;
      end
    end
    if (current_epoch_words() + recent_reads < Depth) begin
      fail($sformatf(
           "drop on full with only %0d words in flight and %0d recent reads",
           current_epoch_words(),
           recent_reads
           ));
    end
  endfunction

  // Read monitor
  bit read_running_seen = 1'b0;
  bit rd_reset_seen = 1'b0;
  longint unsigned run_start_ps = 0;
  longint unsigned previous_pop_ps = 0;
  longint unsigned latency_min_cycles = '1;
  longint unsigned latency_max_cycles = 0;
  longint unsigned latency_checked = 0;
  longint unsigned traffic_resume_ps = 0;
  longint unsigned total_min_cycles = '1;
  longint unsigned total_max_cycles = 0;

  always @(posedge rd_clk) begin
    written_t word;
    longint unsigned visible_ps;
    longint unsigned lower_ps;
    longint unsigned upper_ps;
    longint unsigned cycles;
    if (!rd_rst_n) begin
      read_running_seen = 1'b0;
      if (rd_reset_seen && (rd_valid !== 1'b0 || rd_running !== 1'b0 || rd_restart !== 1'b0)) begin
        fail("read side active during its reset");
      end
      rd_reset_seen = 1'b1;
    end else begin
      if (rd_reset_seen && (rd_valid !== 1'b0 || rd_running !== 1'b0)) begin
        fail("read side presents data in the first cycle after its reset");
      end
      rd_reset_seen = 1'b0;
      if (rd_restart !== (rd_running && !read_running_seen)) begin
        fail("rd_restart_o is not exactly the first running cycle");
      end
      if (rd_valid && !rd_running) begin
        fail("rd_valid_o while not running");
      end
      if (rd_restart) begin
        restarts++;
        run_start_ps = $time;
        // Words of writer epochs that have ended never come out.
        while (expected.size() > 0 &&
               (expected[0].epoch < write_epoch ||
                (expected[0].epoch == write_epoch && !write_running_seen))) begin
          void'(expected.pop_front());
          lost_at_restart++;
        end
      end
      read_running_seen = rd_running;
      // The level lags the writer, so we only check that it never runs ahead.
      if (rd_running && rd_level > LevelWidth'(current_epoch_words())) begin
        fail($sformatf("rd_level_o %0d ahead of %0d words written", rd_level, current_epoch_words()
             ));
      end
      if (rd_valid && rd_ready) begin
        if (expected.size() == 0) begin
          fail("read with no word written");
        end else begin
          word = expected.pop_front();
          read_words++;
          read_times.push_back($time);
          if (read_times.size() > 64) begin
            void'(read_times.pop_front());
          end
          if (rd_data !== word.index) begin
            fail($sformatf("read word %0d, expected %0d", rd_data, word.index));
          end
          // Fixed-fill rule
          if (expected.size() < StartFill - 1 || expected[StartFill-2].epoch != word.epoch) begin
            fail($sformatf("word %0d left before %0d words were written", word.index, StartFill));
          end else begin
            visible_ps = expected[StartFill-2].time_ps;
            lower_ps   = visible_ps + PointerStagesLong * rd_period();
            upper_ps   = visible_ps + (PointerStagesLong + 2) * rd_period();
            if (previous_pop_ps + rd_period() > upper_ps) begin
              upper_ps = previous_pop_ps + rd_period();
            end
            if (run_start_ps > upper_ps) begin
              upper_ps = run_start_ps;
            end
            if ($time <= lower_ps) begin
              fail($sformatf(
                   "word %0d left %0d ps after word %0d was written, minimum %0d",
                   word.index,
                   $time - visible_ps,
                   word.index + StartFill - 1,
                   PointerStages * rd_period()
                   ));
            end
            if (latency_checks && $time > upper_ps) begin
              fail($sformatf(
                   "word %0d left %0d ps after word %0d was written, maximum %0d",
                   word.index,
                   $time - visible_ps,
                   word.index + StartFill - 1,
                   upper_ps - visible_ps
                   ));
            end
            if (latency_checks && word.time_ps >= traffic_resume_ps &&
                expected[StartFill-2].index == word.index + StartFill - 1 &&
                $time - previous_pop_ps > rd_period() && $time - run_start_ps > rd_period()) begin
              cycles = ($time - word.time_ps + rd_period() - 1) / rd_period();
              latency_checked++;
              if (cycles < latency_min_cycles) begin
                latency_min_cycles = cycles;
              end
              if (cycles > latency_max_cycles) begin
                latency_max_cycles = cycles;
              end
            end
          end
          previous_pop_ps = $time;
        end
      end
    end
  end

  // Handshake scoreboard
  message_t sent[$];
  longint unsigned sent_time_ps[$];
  longint unsigned reset_times_ps[$];
  logic [15:0] next_sequence = 16'd1;
  longint unsigned delivered = 0;
  longint unsigned lost_transfers = 0;
  logic [15:0] last_delivered = 16'd0;
  bit src_reset_seen = 1'b1;
  bit dst_reset_seen = 1'b1;
  bit handshake_enable = 1'b0;

  always @(posedge wr_clk) begin
    if (!src_rst_n) begin
      src_reset_seen = 1'b1;
    end else begin
      if (src_reset_seen && src_ready !== 1'b0) begin
        fail("handshake source ready in the first cycle after its reset");
      end
      src_reset_seen = 1'b0;
      if (src_valid && src_ready) begin
        sent.push_back(src_data);
        sent_time_ps.push_back($time);
        next_sequence = next_sequence + 1'b1;
      end
    end
    src_valid <= handshake_enable && ($urandom_range(3) != 0);
    src_data  <= '{sequence_number: next_sequence, payload: $urandom()};
  end

  always @(posedge rd_clk) begin
    if (!dst_rst_n) begin
      dst_reset_seen = 1'b1;
    end else begin
      if (dst_reset_seen && dst_valid !== 1'b0) begin
        fail("handshake destination valid in the first cycle after its reset");
      end
      dst_reset_seen = 1'b0;
      if (dst_valid) begin
        check_delivery(dst_data);
      end
    end
  end

  function automatic bit reset_near(longint unsigned accepted_ps);
    longint unsigned earliest;
    earliest = accepted_ps - (SyncStagesLong + 3) * wr_period() - rd_period();
    foreach (reset_times_ps[i]) begin
      if (reset_times_ps[i] >= earliest) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_delivery(message_t message);
    while (sent.size() > 0 && sent[0].sequence_number != message.sequence_number) begin
      if (!reset_near(sent_time_ps[0])) begin
        fail($sformatf("handshake lost transfer %0d with no reset near it", sent[0].sequence_number
             ));
      end
      void'(sent.pop_front());
      void'(sent_time_ps.pop_front());
      lost_transfers++;
    end
    if (sent.size() == 0) begin
      fail($sformatf(
           "handshake delivered %0d, which was not sent or came twice", message.sequence_number));
    end else begin
      if (sent[0] !== message) begin
        fail($sformatf("handshake delivered %h, sent %h", message, sent[0]));
      end
      void'(sent.pop_front());
      void'(sent_time_ps.pop_front());
      delivered++;
      last_delivered = message.sequence_number;
    end
  endfunction

  // Front-end path as in mgb_top
  // The timebase and the ingest on the same clocks, with the top-level
  // front-end reset synchronizer, so that sample 0 can be checked against
  // the interface rule: fe_valid_i is ignored at the first 31 rising edges
  // after fe_rst_ni rises, and sample 0 is the first sample presented at
  // the 32nd edge or later.
  localparam int unsigned FirstSampleEdge = 32;

  logic path_fe_rst_raw_n = 1'b1;
  logic path_rst_raw_n = 1'b1;
  logic path_fe_rst_n;
  logic path_valid = 1'b0;
  logic [3:0] path_i = '0;
  logic [3:0] path_q = '0;
  logic [63:0] path_index;
  logic path_accept;
  logic path_pulse;
  logic path_mark_valid;
  mgb_pkg::mgb_mark_t path_mark;
  logic path_pulse_ready;
  logic path_epoch_enabled;
  logic path_epoch_cancelled;
  logic path_tb_block_ready;
  logic path_tag_valid;
  mgb_pkg::mgb_block_tag_t path_tag;
  logic path_block_valid;
  mgb_pkg::mgb_block_t path_block;
  logic path_ring_ready;
  logic path_ring_rsp_valid;
  mgb_pkg::mgb_ring_rsp_t path_ring_rsp;
  logic path_release_valid = 1'b0;
  logic [1:0] path_release_slot = '0;
  logic path_word_valid;
  mgb_pkg::mgb_word_t path_word;
  logic path_fifo_drop;
  logic path_block_lost;
  logic path_slot_busy;
  logic path_fe_restart;
  logic path_fe_running;
  logic [63:0] path_sample_index;

  mgb_reset_sync u_path_fe_reset (
      .clk_i (wr_clk),
      .rst_ni(path_fe_rst_raw_n),
      .rst_no(path_fe_rst_n)
  );

  mgb_timebase u_path_timebase (
      .clk_i            (rd_clk),
      .rst_ni           (path_rst_raw_n),
      .fe_clk_i         (wr_clk),
      .fe_rst_ni        (path_fe_rst_n),
      .fe_valid_i       (path_valid),
      .fe_index_o       (path_index),
      .fe_accept_o      (path_accept),
      .time_mark_i      (1'b0),
      .pulse_o          (path_pulse),
      .mark_valid_o     (path_mark_valid),
      .mark_o           (path_mark),
      .pulse_valid_i    (1'b0),
      .pulse_ready_o    (path_pulse_ready),
      .pulse_cfg_i      ('0),
      .epoch_load_i     (1'b0),
      .epoch_cfg_i      ('0),
      .epoch_stop_i     (1'b0),
      .epoch_enabled_o  (path_epoch_enabled),
      .epoch_cancelled_o(path_epoch_cancelled),
      .block_valid_i    (1'b0),
      .block_ready_o    (path_tb_block_ready),
      .block_i          ('0),
      .tag_valid_o      (path_tag_valid),
      .tag_ready_i      (1'b1),
      .tag_o            (path_tag)
  );

  mgb_ingest u_path_ingest (
      .clk_i           (rd_clk),
      .rst_ni          (path_rst_raw_n),
      .fe_clk_i        (wr_clk),
      .fe_rst_ni       (path_fe_rst_n),
      .fe_accept_i     (path_accept),
      .fe_index_i      (path_index),
      .fe_i_i          (path_i),
      .fe_q_i          (path_q),
      .block_valid_o   (path_block_valid),
      .block_ready_i   (1'b1),
      .block_o         (path_block),
      .ring_req_valid_i(1'b0),
      .ring_req_ready_o(path_ring_ready),
      .ring_req_i      ('0),
      .ring_rsp_valid_o(path_ring_rsp_valid),
      .ring_rsp_o      (path_ring_rsp),
      .release_valid_i (path_release_valid),
      .release_slot_i  (path_release_slot),
      .word_valid_o    (path_word_valid),
      .word_o          (path_word),
      .fifo_drop_o     (path_fifo_drop),
      .block_lost_o    (path_block_lost),
      .slot_busy_o     (path_slot_busy),
      .fe_restart_o    (path_fe_restart),
      .fe_running_o    (path_fe_running),
      .sample_index_o  (path_sample_index)
  );

  // Path stimulus
  // Samples are offered at every edge, in reset too, so that sample 0 is the
  // one presented at the first allowed edge.
  bit path_enable = 1'b0;

  always @(posedge wr_clk) begin
    path_valid <= path_enable;
    path_i <= 4'($urandom());
    path_q <= 4'($urandom());
  end

  // Samples of this count and the one before, by sample index
  logic [7:0] path_samples[$];
  logic [7:0] path_samples_before[$];
  int unsigned path_fe_epoch = 0;
  int unsigned path_core_epoch = 0;
  int unsigned path_edges = 0;
  int unsigned path_run_edge = 0;
  int unsigned path_run_edge_worst = 0;
  bit path_run_seen = 1'b0;

  always @(negedge path_fe_rst_raw_n) begin
    path_fe_epoch++;
    path_samples_before = path_samples;
    path_samples.delete();
  end

  always @(posedge wr_clk) begin
    if (!path_fe_rst_raw_n) begin
      path_edges = 0;
      path_run_seen = 1'b0;
    end else begin
      path_edges++;
      if (path_edges >= FirstSampleEdge && path_valid) begin
        path_samples.push_back({path_q, path_i});
      end
      if (!path_run_seen && u_path_ingest.wr_running) begin
        path_run_seen = 1'b1;
        path_run_edge = path_edges;
        if (path_edges > path_run_edge_worst) begin
          path_run_edge_worst = path_edges;
        end
      end
    end
  end

  // Path monitor
  // Every word written to the ring must hold the samples of its index in
  // the count that the crossing restarted on.
  longint unsigned path_words = 0;
  longint unsigned path_drops = 0;
  longint unsigned path_lost = 0;
  longint unsigned path_first_word = 0;
  bit path_first_seen = 1'b0;
  mgb_pkg::mgb_block_t path_events[$];

  always @(posedge rd_clk) begin
    path_release_valid <= 1'b0;
    if (!path_rst_raw_n) begin
      path_events.delete();
    end else begin
      if (u_path_ingest.rd_restart) begin
        path_core_epoch = path_fe_epoch;
        path_first_seen = 1'b0;
      end
      if (path_word_valid) begin
        check_path_word(path_word);
        path_words++;
        if (!path_first_seen) begin
          path_first_seen = 1'b1;
          path_first_word = 64'(path_word.index);
        end
      end
      if (path_fifo_drop) begin
        path_drops++;
      end
      if (path_block_lost) begin
        path_lost++;
      end
      if (path_block_valid) begin
        path_events.push_back(path_block);
        if (path_block.kind == mgb_pkg::BlockReady) begin
          path_release_valid <= 1'b1;
          path_release_slot  <= path_block.slot;
        end
      end
    end
  end

  function automatic void check_path_word(mgb_pkg::mgb_word_t word);
    int unsigned first;
    logic [7:0] expected_lanes[$];
    if (path_core_epoch == path_fe_epoch) begin
      expected_lanes = path_samples;
    end else if (path_core_epoch + 1 == path_fe_epoch) begin
      expected_lanes = path_samples_before;
    end else begin
      fail($sformatf("ring word %0d from a count two resets old", word.index));
      return;
    end
    first = 8 * int'(word.index);
    if (first + 8 > expected_lanes.size()) begin
      fail($sformatf("ring word %0d holds samples that were never accepted", word.index));
      return;
    end
    for (int lane = 0; lane < 8; lane++) begin
      if (word.samples[lane] !== expected_lanes[first+lane]) begin
        fail($sformatf(
             "ring word %0d lane %0d is %h, sample %0d was %h",
             word.index,
             lane,
             word.samples[lane],
             first + lane,
             expected_lanes[first+lane]
             ));
        return;
      end
    end
  endfunction

  // Runs the path until block 0 of the count after the last restart is
  // ready, then checks the events since the mark: the expected number of
  // lost blocks, a restart marker if one is expected, and block 0 next.
  task automatic path_expect_block0(string name, int unsigned lost, bit restart,
                                    longint unsigned drops_before, longint unsigned lost_before);
    int unsigned guard = 0;
    int unsigned lost_events = 0;
    bit restart_seen = 1'b0;
    bit ready_seen = 1'b0;
    mgb_pkg::mgb_block_t event_block;
    while (!ready_seen && guard < 400_000) begin
      @(posedge rd_clk);
      guard++;
      while (path_events.size() > 0 && !ready_seen) begin
        event_block = path_events.pop_front();
        case (event_block.kind)
          mgb_pkg::BlockLost: begin
            lost_events++;
            if (restart_seen || !restart) begin
              fail($sformatf("%s: block %0d of the new count lost", name, event_block.block));
            end
          end
          mgb_pkg::BlockRestart: begin
            restart_seen = 1'b1;
          end
          default: begin
            if (restart && !restart_seen) begin
              continue;
            end
            ready_seen = 1'b1;
            if (event_block.block != 0) begin
              fail($sformatf("%s: first ready block %0d, expected block 0", name, event_block.block
                   ));
            end
          end
        endcase
      end
    end
    if (!ready_seen) begin
      fail($sformatf("%s: no ready block after the reset", name));
    end
    if (restart_seen != restart) begin
      fail($sformatf("%s: restart marker %0s", name, restart ? "missing" : "not expected"));
    end
    if (lost_events != lost || path_lost - lost_before != 64'(lost)) begin
      fail($sformatf(
           "%s: %0d block-lost events and %0d lost blocks counted, expected %0d",
           name,
           lost_events,
           path_lost - lost_before,
           lost
           ));
    end
    if (path_drops != drops_before) begin
      fail($sformatf("%s: %0d words dropped", name, path_drops - drops_before));
    end
    if (!path_first_seen || path_first_word != 0) begin
      fail($sformatf("%s: first word after the restart is word %0d", name, path_first_word));
    end
    $display("  %s: writer running at edge %0d", name, path_run_edge);
  endtask

  task automatic path_release_core_first(int unsigned delay_cycles);
    @(posedge rd_clk);
    #($urandom_range(1, 2 * rd_half_ps - 1));
    path_rst_raw_n = 1'b1;
    repeat (delay_cycles) @(posedge rd_clk);
    @(posedge wr_clk);
    #($urandom_range(1, 2 * wr_half_ps - 1));
    path_fe_rst_raw_n = 1'b1;
  endtask

  // One round of the path at the current clocks: power-up with the core
  // released first, a front-end reset alone in mid-block, and overlapping
  // resets in the given order with the core released first.
  task automatic path_round(bit core_asserted_first);
    longint unsigned drops_before;
    longint unsigned lost_before;
    // power-up
    drops_before = path_drops;
    lost_before  = path_lost;
    path_release_core_first($urandom_range(0, 30));
    path_expect_block0("power-up", 0, 1'b0, drops_before, lost_before);

    // front-end reset alone in mid-block
    repeat (64 * 8 + $urandom_range(16, 400)) @(posedge wr_clk);
    drops_before = path_drops;
    lost_before  = path_lost;
    @(posedge wr_clk);
    #($urandom_range(1, 2 * wr_half_ps - 1));
    path_fe_rst_raw_n = 1'b0;
    repeat ($urandom_range(1, 12)) @(posedge wr_clk);
    #($urandom_range(1, 2 * wr_half_ps - 1));
    path_fe_rst_raw_n = 1'b1;
    path_expect_block0("front-end reset alone", 1, 1'b1, drops_before, lost_before);

    // overlapping resets, the core released first
    repeat (64 * 8 + $urandom_range(16, 400)) @(posedge wr_clk);
    if (core_asserted_first) begin
      path_rst_raw_n = 1'b0;
      #($urandom_range(1, 4 * wr_half_ps));
      path_fe_rst_raw_n = 1'b0;
    end else begin
      path_fe_rst_raw_n = 1'b0;
      #($urandom_range(1, 4 * wr_half_ps));
      path_rst_raw_n = 1'b0;
    end
    repeat ($urandom_range(2, 6)) @(posedge wr_clk);
    drops_before = path_drops;
    lost_before  = path_lost;
    path_release_core_first($urandom_range(0, 30));
    path_expect_block0(
        core_asserted_first ? "core reset, then front-end reset" :
                           "front-end reset, then core reset",
        0, 1'b0, drops_before, lost_before);

    // leave both in reset for the next clocks
    path_rst_raw_n = 1'b0;
    path_fe_rst_raw_n = 1'b0;
    repeat (4) @(posedge wr_clk);
    wait_read_cycles(4);
  endtask

  // Watchdog
  longint unsigned rd_cycles = 0;

  always @(posedge rd_clk) begin
    rd_cycles++;
    if (rd_cycles > WatchdogCycles) begin
      $fatal(1, "watchdog expired after %0d read cycles", rd_cycles);
    end
  end

  // Test sequence
  // Pause the writer while the clocks change, so that no word is in the
  // synchronizers across the change.
  task automatic set_clocks(int unsigned wr_half, int unsigned rd_half);
    bit enable;
    enable = wr_enable;
    wr_enable = 1'b0;
    repeat (PointerStages + 4) @(posedge wr_clk);
    wait_read_cycles(PointerStages + 4);
    wr_half_ps = wr_half;
    rd_half_ps = rd_half;
    repeat (2) @(posedge wr_clk);
    wait_read_cycles(2);
    traffic_resume_ps = $time;
    wr_enable = enable;
  endtask

  task automatic run_words(int unsigned words);
    longint unsigned target;
    target = accepted_words + dropped_words + longint'(words);
    while (accepted_words + dropped_words < target) begin
      @(posedge wr_clk);
    end
  endtask

  task automatic wait_read_cycles(int unsigned cycles);
    repeat (cycles) @(posedge rd_clk);
  endtask

  task automatic wait_running();
    int unsigned guard = 0;
    while (!(wr_running && rd_running)) begin
      @(posedge rd_clk);
      guard++;
      if (guard > 10_000) begin
        fail("crossing did not start running");
        return;
      end
    end
  endtask

  // Pulse one raw reset at a random moment within a cycle of its clock.
  task automatic pulse_reset(bit write_side, int unsigned cycles);
    if (write_side) begin
      @(posedge wr_clk);
      #($urandom_range(1, 2 * wr_half_ps - 1));
      wr_rst_raw_n = 1'b0;
      repeat (cycles) @(posedge wr_clk);
      #($urandom_range(1, 2 * wr_half_ps - 1));
      wr_rst_raw_n = 1'b1;
    end else begin
      @(posedge rd_clk);
      #($urandom_range(1, 2 * rd_half_ps - 1));
      rd_rst_raw_n = 1'b0;
      repeat (cycles) @(posedge rd_clk);
      #($urandom_range(1, 2 * rd_half_ps - 1));
      rd_rst_raw_n = 1'b1;
    end
  endtask

  // Reset one side in mid-traffic, with valid and ready held high around it
  // so that the first cycle after the reset carries an access.
  task automatic reset_one_side(bit write_side);
    longint unsigned restarts_before;
    int unsigned guard = 0;
    restarts_before = restarts;
    flooding = 1'b1;
    wr_force_valid = 1'b1;
    rd_ready_percent = 100;
    pulse_reset(write_side, $urandom_range(1, 12));
    wait_read_cycles(2);
    wr_force_valid = 1'b0;
    while (restarts == restarts_before) begin
      @(posedge rd_clk);
      guard++;
      if (guard > 10_000) begin
        fail("no restart after a reset");
        return;
      end
    end
    wait_running();
    run_words(40);
    flooding = 1'b0;
    if (restarts != restarts_before + 1) begin
      fail($sformatf("%0d restarts after one reset", restarts - restarts_before));
    end
  endtask

  // Stop writing and check that exactly the held-back words remain.
  task automatic drain_and_check();
    wr_enable = 1'b0;
    rd_ready_percent = 100;
    repeat (PointerStages + 4) @(posedge wr_clk);
    wait_read_cycles(4 * PointerStages + 8);
    if (expected.size() > StartFill - 1) begin
      fail($sformatf(
           "%0d words left after draining, at most %0d may stay", expected.size(), StartFill - 1));
    end
    if (rd_running && rd_level !== LevelWidth'(expected.size())) begin
      fail($sformatf("rd_level_o %0d with %0d words in the FIFO", rd_level, expected.size()));
    end
  endtask

  task automatic regular_phase(string name, int unsigned wr_half, int unsigned rd_half,
                               int unsigned interval, int unsigned words);
    $display("[%0t] %s: write period %0d ps, read period %0d ps, one word every %0d writes", $time,
             name, 2 * wr_half, 2 * rd_half, interval);
    set_clocks(wr_half, rd_half);
    wr_traffic = TrafficRegular;
    wr_interval = interval;
    rd_ready_percent = 100;
    wr_enable = 1'b1;
    latency_checks = 1'b1;
    latency_min_cycles = '1;
    latency_max_cycles = 0;
    run_words(words);
    report_latency(2 * wr_half * interval);
  endtask

  // Measured latency against the bound in whole read cycles
  task automatic report_latency(longint unsigned word_period_ps);
    longint unsigned base;
    base = ((StartFillLong - 1) * word_period_ps) / rd_period();
    if (latency_max_cycles == 0) begin
      return;
    end
    $display("  latency %0d to %0d read cycles, bound %0d to %0d", latency_min_cycles,
             latency_max_cycles, base + PointerStagesLong, base + PointerStagesLong + 3);
    if (latency_min_cycles < base + PointerStagesLong ||
        latency_max_cycles > base + PointerStagesLong + 3) begin
      fail("latency outside its bound");
    end
    if (latency_min_cycles < total_min_cycles) begin
      total_min_cycles = latency_min_cycles;
    end
    if (latency_max_cycles > total_max_cycles) begin
      total_max_cycles = latency_max_cycles;
    end
  endtask

  int unsigned wr_half;
  int unsigned rd_half;
  int unsigned interval;

  initial begin
    // Assert every reset with an edge, then release them together. A flop
    // behind the path's two reset synchronizers may see no reset edge from
    // random initial state and clear only at the first clock edge, so
    // assertions start after a few edges of both clocks.
    $assertoff;
    #1;
    wr_rst_raw_n      = 1'b0;
    rd_rst_raw_n      = 1'b0;
    src_rst_raw_n     = 1'b0;
    dst_rst_raw_n     = 1'b0;
    path_rst_raw_n    = 1'b0;
    path_fe_rst_raw_n = 1'b0;
    fork
      repeat (3) @(posedge wr_clk);
      repeat (3) @(posedge rd_clk);
    join
    #1;
    $asserton;
    #50_000;
    wr_rst_raw_n  = 1'b1;
    rd_rst_raw_n  = 1'b1;
    src_rst_raw_n = 1'b1;
    dst_rst_raw_n = 1'b1;
    wait_running();
    handshake_enable = 1'b1;

    // Front end slower than the core, nominal rates first
    regular_phase("nominal", 12_207, 1_042, 8, 300);
    for (int i = 0; i < 3; i++) begin
      rd_half = $urandom_range(700, 1_600);
      wr_half = $urandom_range(4 * rd_half, 20 * rd_half);
      regular_phase("slow writer", wr_half, rd_half, $urandom_range(2, 8), 200);
    end

    // Front end faster than the core, word rate below the read clock
    for (int i = 0; i < 3; i++) begin
      rd_half  = $urandom_range(3_000, 6_000);
      wr_half  = $urandom_range(rd_half / 4, rd_half - 1);
      interval = (3 * rd_half) / wr_half + 1;
      regular_phase("fast writer", wr_half, rd_half, interval, 200);
    end
    drain_and_check();

    // Random traffic with back-pressure, overflow included
    latency_checks = 1'b0;
    for (int i = 0; i < 4; i++) begin
      rd_half = $urandom_range(700, 6_000);
      wr_half = $urandom_range(500, 12_000);
      $display("[%0t] random traffic: write period %0d ps, read period %0d ps", $time, 2 * wr_half,
               2 * rd_half);
      set_clocks(wr_half, rd_half);
      wr_traffic = TrafficRandom;
      wr_percent = $urandom_range(10, 100);
      rd_ready_percent = $urandom_range(5, 100);
      wr_enable = 1'b1;
      run_words(2_000);
    end
    drain_and_check();
    if (dropped_full == 0) begin
      fail("random traffic never filled the FIFO");
    end

    // Resets in mid-traffic, one side at a time
    for (int i = 0; i < 8; i++) begin
      bit write_side;
      write_side = (i % 2 == 0);
      rd_half = $urandom_range(700, 6_000);
      if (i % 4 < 2) begin
        wr_half  = $urandom_range(4 * rd_half, 12 * rd_half);
        interval = $urandom_range(2, 6);
      end else begin
        wr_half  = $urandom_range(rd_half / 4, rd_half - 1);
        interval = (3 * rd_half) / wr_half + 1;
      end
      regular_phase(write_side ? "write-side reset" : "read-side reset", wr_half, rd_half, interval,
                    40);
      reset_one_side(write_side);
      run_words(60);
    end
    drain_and_check();

    // Handshake resets, one side at a time
    for (int i = 0; i < 16; i++) begin
      rd_half = $urandom_range(700, 6_000);
      wr_half = $urandom_range(500, 12_000);
      set_clocks(wr_half, rd_half);
      repeat ($urandom_range(10, 60)) @(posedge wr_clk);
      reset_times_ps.push_back($time);
      if (i % 2 == 0) begin
        @(posedge wr_clk);
        #($urandom_range(1, 2 * wr_half_ps - 1));
        src_rst_raw_n = 1'b0;
        repeat ($urandom_range(1, 8)) @(posedge wr_clk);
        #($urandom_range(1, 2 * wr_half_ps - 1));
        src_rst_raw_n = 1'b1;
      end else begin
        @(posedge rd_clk);
        #($urandom_range(1, 2 * rd_half_ps - 1));
        dst_rst_raw_n = 1'b0;
        repeat ($urandom_range(1, 8)) @(posedge rd_clk);
        #($urandom_range(1, 2 * rd_half_ps - 1));
        dst_rst_raw_n = 1'b1;
      end
      reset_times_ps.push_back($time);
      repeat (40) @(posedge wr_clk);
    end
    handshake_enable = 1'b0;
    repeat (40) @(posedge wr_clk);
    wait_read_cycles(40);
    while (sent.size() > 0) begin
      if (!reset_near(sent_time_ps[0])) begin
        fail($sformatf("handshake never delivered transfer %0d", sent[0].sequence_number));
      end
      void'(sent.pop_front());
      void'(sent_time_ps.pop_front());
      lost_transfers++;
    end
    if (delivered < 100) begin
      fail($sformatf("handshake delivered only %0d transfers", delivered));
    end

    // Sample 0 through the front-end path, from nominal clocks to equal ones
    for (int i = 0; i < 12; i++) begin
      if (i == 0) begin
        rd_half = 1_042;
        wr_half = 12_207;
      end else begin
        rd_half = $urandom_range(700, 1_600);
        case (i % 3)
          0: wr_half = rd_half;
          1: wr_half = $urandom_range(rd_half, 2 * rd_half);
          default: wr_half = $urandom_range(2 * rd_half, 16 * rd_half);
        endcase
      end
      $display("[%0t] front-end path: write period %0d ps, read period %0d ps", $time, 2 * wr_half,
               2 * rd_half);
      set_clocks(wr_half, rd_half);
      path_enable = 1'b1;
      path_round(i % 2 == 0);
    end
    path_enable = 1'b0;
    // Word 0 is pushed at edge FirstSampleEdge + 8 at the earliest.
    if (path_run_edge_worst > FirstSampleEdge + 8) begin
      fail($sformatf("crossing writer started at edge %0d, after word 0", path_run_edge_worst));
    end

    $display(
        "crossing: %0d accepted, %0d read, %0d dropped (%0d on full), %0d lost at %0d restarts",
        accepted_words, read_words, dropped_words, dropped_full, lost_at_restart, restarts);
    $display("crossing: %0d words timed in steady traffic, %0d to %0d read cycles",
             latency_checked, total_min_cycles, total_max_cycles);
    $display("handshake: %0d delivered, %0d lost at resets", delivered, lost_transfers);
    $display("front-end path: %0d ring words checked, writer running by edge %0d at the latest",
             path_words, path_run_edge_worst);
    if (latency_checked == 0) begin
      fail("no latency measured");
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "FAIL with %0d errors", errors);
    end
  end

endmodule
