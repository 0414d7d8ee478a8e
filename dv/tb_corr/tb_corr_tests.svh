// Tests of the correlator testbench

    function int unsigned signal_length(int entry);
      return int'(signals[entry].code_length);
    endfunction

    // a random start commit for a channel on a signal entry
    function mgb_commit_req_t random_commit(int channel, longint unsigned target, int entry,
                                            int max_periods = 4);
      mgb_chan_cfg_t cfg;
      int periods;
      int unsigned length;
      logic [31:0] init1, init2;
      logic [31:0] rate;
      length  = signal_length(entry);
      periods = int'(rnd_range(1, max_periods));
      if (!signals[entry].mem_code && signals[entry].lfsr1_taps == 32'h204 &&
          signals[entry].code_length == 1023) begin
        init1 = 32'h3ff;
        init2 = ca_g2_init(int'(rnd_range(1, 32)));
      end else begin
        init1 = rnd();
        init2 = rnd();
      end
      cfg  = make_cfg(entry, periods, random_taps(), init1, init2, int'(rnd_range(0, 511)));
      rate = random_rate(length, periods);
      // chip 0 at sample 0 of the commit block is left to the directed tests
      return make_commit(
          channel,
          target,
          cfg,
          CodeIndexWidth'(rnd_range(
              1, length - 1
          )),
          rnd(),
          rate,
          rnd(),
          rnd64(),
          int'(rnd_range(
              1, periods
          )),
          int'(rnd_range(
              0, 65535))
      );
    endfunction

    task load_code_memory();
      logic [31:0] data;
      int word;
      for (int w = 0; w < 4096; w++) code_write(w, rnd());
      // byte strobes on a few words
      for (int k = 0; k < 8; k++) begin
        word = int'(rnd_range(0, 4095));
        data = rnd();
        code_write(word, data, 4'(rnd_range(1, 14)));
      end
      for (int k = 0; k < 6; k++) begin
        word = int'(rnd_range(0, 4095));
        code_read(word, data);
        if (data != model_code_word(word)) begin
          fail($sformatf(
               "code memory word %0d reads %08x, written %08x", word, data, model_code_word(word)));
        end
      end
    endtask

    // one channel, back to back, reprogrammed and stopped
    task test_one_channel();
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 700, 1300);
      commit(make_commit(
             3,
             2,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(1)
             ),
             17,
             32'h1234_5678,
             32'h7fff_0000,
             32'h0123_4567,
             64'h0,
             1,
             0
             ));
      run_blocks(14);
      commit(make_commit(
             3,
             17,
             make_cfg(
                 0, 2, random_taps(), 32'h3ff, ca_g2_init(2)
             ),
             1000,
             32'h8765_4321,
             32'h6000_0000,
             -32'sd98765,
             rnd64(),
             2,
             40
             ));
      run_blocks(10);
      commit(stop_commit(3, 26));
      run_blocks(4);
    endtask

    // two channels on back-to-back blocks with host commands and a memory-code commit
    task test_two_channels();
      set_signal(0, ca_signal());
      set_signal(1, memory_signal(2046));
      // bases 0 and 1 read bits 0 to 2301
      for (int w = 0; w < 80; w++) code_write(w, rnd());
      model.epoch_schedule(1'b1, 1024 + 33, 512);
      commit(make_commit(
             5,
             2,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(3)
             ),
             5,
             0,
             32'h9000_0000,
             32'h0010_0000,
             0,
             1,
             0
             ));
      commit(make_commit(
             6,
             2,
             make_cfg(
                 1, 1, random_taps(), 0, 0, 0
             ),
             100,
             32'h4000_0000,
             32'hc000_0000,
             -32'sd5000,
             rnd64(),
             1,
             0
             ));
      run_blocks(3);
      // commands are accepted only for enabled channels
      settle();
      for (int k = 0; k < 12; k++) begin
        command(5, rnd(), random_rate(1023, 1), next_block + 1);
        if (k % 2 == 0) command(6, rnd(), random_rate(2046, 1), next_block);
        run_blocks(2);
        if (k == 5) begin
          commit(make_commit(
                 6,
                 next_block + 1,
                 make_cfg(
                     1, 1, random_taps(), 0, 0, 1
                 ),
                 7,
                 0,
                 32'hb000_0000,
                 32'h0,
                 0,
                 1,
                 3
                 ));
        end
      end
      run_blocks(3);
    endtask

    // 64 channels, every one dumping in the same blocks; cycles per block against the budget
    task test_64_channels();
      longint unsigned intervals[$];
      longint unsigned worst;
      longint unsigned sum;
      logic [23:0] index;
      logic [31:0] frac;
      int entry;
      set_signal(0, ca_signal());
      set_signal(1, memory_signal(1023));
      set_signal(2, memory_signal(1023, 2, 1'b0));
      for (int w = 0; w < 4096; w++) code_write(w, rnd());
      model.epoch_schedule(1'b1, 5, 512);
      watchdog_limit = 1_500_000;
      run_blocks(2);
      // a full set of commits per block, all epochs landing at sample 100 of block 12
      for (int batch = 0; batch < Channels / Commits; batch++) begin
        for (int k = 0; k < Commits; k++) begin
          entry = k % 3;
          phase_for_epoch(1023, HalfChip, 512 * (12 - next_block) + 100, index, frac);
          commit(make_commit(
                 batch * Commits + k,
                 next_block,
                 make_cfg(
                     entry,
                     1,
                     random_taps(),
                     32'h3ff,
                     ca_g2_init(
                         batch * 4 % 32 + 1 + k % 4
                     ),
                     rnd_range(
                         0, 511)
                 ),
                 index,
                 frac,
                 HalfChip,
                 rnd(),
                 rnd64(),
                 1,
                 batch * Commits + k
                 ));
        end
        run_blocks(1);
        settle();
      end
      ring_busy_permille = 0;
      release_cycles.delete();
      run_blocks(16);
      settle();
      worst = 0;
      sum   = 0;
      for (int k = 4; k < release_cycles.size(); k++) begin
        intervals.push_back(release_cycles[k] - release_cycles[k-1]);
      end
      foreach (intervals[k]) begin
        sum += intervals[k];
        if (intervals[k] > worst) worst = intervals[k];
      end
      if (intervals.size() == 0) begin
        fail("no block intervals measured");
      end else begin
        $display(
            "  cycles per block with %0d channels: mean %0d, worst %0d over %0d blocks (budget %0d)",
            Channels, sum / intervals.size(), worst, intervals.size(), CycleBudget);
        if (worst > CycleBudget)
          fail($sformatf("worst block took %0d cycles, budget %0d", worst, CycleBudget));
      end
    endtask

    // LFSR signals of every register length 1..32 with reloads, eight lengths per round
    task test_lfsr_lengths();
      model.epoch_schedule(1'b1, 300, 777);
      for (int round = 0; round < 4; round++) begin
        for (int e = 0; e < 8; e++) set_signal(e, random_lfsr_signal(round * 8 + e + 1));
        for (int batch = 0; batch < 2; batch++) begin
          for (int k = 0; k < 8; k++) commit(random_commit(batch * 8 + k, next_block + 1, k, 3));
          run_blocks(2);
          settle();
        end
        run_blocks(8);
        for (int batch = 0; batch < 2; batch++) begin
          for (int k = 0; k < 8; k++) commit(stop_commit(batch * 8 + k, next_block + 1));
          run_blocks(2);
          settle();
        end
      end
    endtask

    // Reload counts of one to eight steps, so a register restarts within the
    // eight steps of one cycle, once or several times
    task test_lfsr_short_reload();
      mgb_signal_t s;
      model.epoch_schedule(1'b1, 300, 777);
      for (int e = 0; e < 8; e++) begin
        s = random_lfsr_signal(rnd_range(3, 32));
        s.lfsr1_reload = LfsrCountWidth'(e + 1);
        s.lfsr2_reload = LfsrCountWidth'(8 - e);
        set_signal(e, s);
      end
      for (int batch = 0; batch < 2; batch++) begin
        for (int k = 0; k < 8; k++) commit(random_commit(batch * 8 + k, next_block + 1, k, 3));
        run_blocks(2);
        settle();
      end
      run_blocks(8);
      for (int batch = 0; batch < 2; batch++) begin
        for (int k = 0; k < 8; k++) commit(stop_commit(batch * 8 + k, next_block + 1));
        run_blocks(2);
        settle();
      end
    endtask

    // memory codes from a loaded code memory, long codes wrapping the memory, a rebased commit
    task test_memory_codes();
      int unsigned lengths[8] = '{64, 1023, 4092, 10230, 65536, 131072, 200000, 777};
      load_code_memory();
      for (int e = 0; e < 8; e++) set_signal(e, memory_signal(lengths[e]));
      model.epoch_schedule(1'b1, 0, 1100);
      for (int k = 0; k < 8; k++) commit(random_commit(k * 3, 2, k, 2));
      run_blocks(20);
      commit(random_commit(9, next_block + 1, 3, 1));
      run_blocks(4);
      commit(random_commit(9, next_block + 1, 6, 1));
      commit(random_commit(0, next_block + 2, 2, 1));
      run_blocks(8);
    endtask

    // BOC subcarriers, every k with sine phasing and a few with cosine phasing
    task test_boc();
      for (int w = 0; w < 4096; w++) code_write(w, rnd());
      model.epoch_schedule(1'b1, 2000, 600);
      for (int round = 0; round < 2; round++) begin
        for (int e = 0; e < 8; e++) begin
          mgb_signal_t s;
          if (e % 2 == 0) s = memory_signal(rnd_range(600, 5000));
          else s = random_lfsr_signal(rnd_range(8, 32));
          s.boc_k   = BocWidth'(round * 7 + e + 1);
          s.boc_cos = (e >= 5);
          set_signal(e, s);
        end
        for (int k = 0; k < 8; k++) commit(random_commit(k, next_block + 1, k, 2));
        run_blocks(12);
        for (int k = 0; k < 8; k++) commit(stop_commit(k, next_block + 1));
        run_blocks(2);
        settle();
      end
    endtask

    // chip rate just below one chip per sample
    task test_fast_chip();
      mgb_signal_t s;
      set_signal(0, ca_signal());
      set_signal(1, memory_signal(600));
      s = random_lfsr_signal(20);
      s.code_length = 530;
      set_signal(2, s);
      for (int w = 0; w < 4096; w++) code_write(w, rnd());
      model.epoch_schedule(1'b1, 100, 512);
      commit(make_commit(
             0,
             1,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(9)
             ),
             5,
             0,
             32'hffff_ffff,
             32'h0100_0000,
             0,
             1,
             0
             ));
      commit(make_commit(
             1,
             1,
             make_cfg(
                 0, 1, random_taps(), 32'h3ff, ca_g2_init(10)
             ),
             1022,
             32'hffff_0000,
             32'hffff_fff0,
             0,
             0,
             1,
             0
             ));
      commit(make_commit(
             2, 1, make_cfg(1, 1, random_taps(), 0, 0, 7), 300, 0, 32'hfffe_0000, 0, 0, 1, 0));
      commit(make_commit(
             3, 1, make_cfg(2, 1, random_taps(), rnd(), rnd()), 100, 0, 32'hffff_fffe, 0, 0, 1, 0));
      run_blocks(24);
    endtask

    // code epochs on lane 0, between lanes and on the last sample of a block
    task test_epoch_lanes();
      int unsigned offsets[8] = '{0, 64, 259, 511, 7, 8, 1, 300};
      logic [23:0] index;
      logic [31:0] frac;
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 4 * 512 + 511, 2046);
      for (int k = 0; k < 8; k++) begin
        phase_for_epoch(1023, HalfChip, 512 * 2 + offsets[k], index, frac);
        commit(make_commit(
               k,
               2,
               make_cfg(
                   0, 1, standard_taps(), 32'h3ff, ca_g2_init(k + 1)
               ),
               index,
               frac,
               HalfChip,
               rnd(),
               rnd64(),
               1,
               0
               ));
      end
      run_blocks(30);
    endtask

    // reprogramming commits whose new epoch falls on lane 0, mid-group and the last sample
    task test_commit_epoch();
      int unsigned offsets[5] = '{0, 64, 333, 511, 200};
      logic [23:0] index;
      logic [31:0] frac;
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 6 * 512 + 333, 512);
      for (int k = 0; k < 5; k++) begin
        commit(make_commit(
               k,
               1,
               make_cfg(
                   0, 1, standard_taps(), 32'h3ff, ca_g2_init(k + 10)
               ),
               rnd_range(
                   1, 1022
               ),
               rnd(),
               HalfChip,
               rnd(),
               rnd64(),
               1,
               0
               ));
      end
      run_blocks(4);
      for (int k = 0; k < 5; k++) begin
        phase_for_epoch(1023, HalfChip, offsets[k], index, frac, 32'd9);
        // channel 4 integrates two periods, so its first epoch is no boundary
        commit(make_commit(
               k,
               6,
               make_cfg(
                   0, (k == 4) ? 2 : 1, random_taps(), 32'h3ff, ca_g2_init(k + 20)
               ),
               index,
               frac,
               HalfChip,
               rnd(),
               rnd64(),
               (k == 4) ? 2 : 1,
               1000 + k
               ));
      end
      // a fresh start whose epoch is at sample 0 of its commit block
      phase_for_epoch(1023, HalfChip, 0, index, frac, 32'd3);
      commit(make_commit(
             5,
             6,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(31)
             ),
             index,
             frac,
             HalfChip,
             0,
             0,
             1,
             0
             ));
      run_blocks(12);
    endtask

    // commits in descending channel order, busy and full refusals, a cancel
    task test_commit_order();
      bit accepted;
      int order[4] = '{12, 9, 4, 1};
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 4 * 512 + 5, 512);
      foreach (order[k]) begin
        if (k < Commits) commit(random_commit(order[k], 4, 0, 2));
      end
      send_commit(random_commit(9, 5, 0, 2), accepted);
      if (accepted) fail("second pending commit for channel 9 accepted");
      for (int c = 20; c < 16 + Commits; c++) commit(random_commit(c, 4, 0, 2));
      send_commit(random_commit(30, 4, 0, 2), accepted);
      if (accepted) fail($sformatf("commit beyond the %0d entries accepted", Commits));
      settle();
      check_status();
      cancel_commit(20);
      cancel_commit(31);
      commit(random_commit(30, 4, 0, 2));
      settle();
      check_status();
      run_blocks(6);
      commit(stop_commit(12, next_block + 1));
      commit(stop_commit(9, next_block + 1));
      run_blocks(3);
    endtask

    // commits written after their block's visit started are refused late
    task test_commit_late();
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 2 * 512 + 5, 512);
      commit(random_commit(12, 2, 0, 2));
      commit(random_commit(3, 2, 0, 2));
      run_blocks(5);
      settle();
      // target is the block just visited: channel 40 disabled, channel 12 running
      commit(random_commit(40, last_block, 0, 2));
      commit(random_commit(12, last_block, 0, 2));
      run_blocks(2);
      // a target one block behind the next visit
      present(BlockReady, next_block);
      settle();
      commit(random_commit(41, last_block - 1, 0, 2));
      commit(random_commit(3, last_block - 1, 0, 2));
      run_blocks(2);
      // while block b is visited: channel 0's visit has started, so its commit for b is late,
      // and a commit of channel 5 for b + 1 is on time
      for (int c = 0; c < 8; c++) begin
        if (c != 3) commit(random_commit(c, next_block + 1, 0, 2));
      end
      run_blocks(3);
      present(BlockReady, next_block);
      while (last_meas_index[0] < last_block * 512) @(negedge clk);
      commit(random_commit(0, last_block, 0, 2));
      commit(random_commit(5, next_block, 0, 2));
      run_blocks(3);
      // the refused commits left the channels as they were
      commit(stop_commit(12, next_block + 1));
      run_blocks(3);
    endtask

    // a PRN reprogrammed while active: old code up to the target block, the new one from it
    task test_reprogram();
      set_signal(0, ca_signal());
      set_signal(1, memory_signal(1500));
      for (int w = 0; w < 4096; w++) code_write(w, rnd());
      model.epoch_schedule(1'b1, 100, 512);
      commit(make_commit(
             10,
             2,
             make_cfg(
                 0, 1, '{-256, -128, 0, 128, 256}, 32'h3ff, ca_g2_init(5)
             ),
             500,
             0,
             32'h4ccc_cccd,
             32'h0002_0000,
             0,
             1,
             0
             ));
      run_blocks(10);
      commit(make_commit(
             10,
             10,
             make_cfg(
                 0, 2, random_taps(), 32'h3ff, ca_g2_init(17)
             ),
             3,
             rnd(),
             32'h6000_0000,
             -32'sd40000,
             rnd64(),
             1,
             77
             ));
      run_blocks(4);
      commit(make_commit(
             10,
             14,
             make_cfg(
                 1, 1, random_taps(), 0, 0, 200
             ),
             1499,
             rnd(),
             32'h7000_0000,
             32'h0,
             rnd64(),
             1,
             0
             ));
      run_blocks(1);
      // the previous commit must be applied before the channel takes another
      settle();
      commit(make_commit(
             10,
             15,
             make_cfg(
                 0, 1, '{-256, -128, 0, 128, 256}, 32'h3ff, ca_g2_init(5)
             ),
             0,
             0,
             32'h4ccc_cccd,
             32'h0002_0000,
             0,
             1,
             0
             ));
      run_blocks(5);
      commit(stop_commit(10, 20));
      run_blocks(3);
    endtask

    // rate updates in blocks that hold an epoch, late, next-visit and replaced commands
    task test_rate_epoch();
      logic [23:0] index;
      logic [31:0] frac;
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 6 * 512, 512);
      // channel 0: epoch at sample 200 of block 6
      phase_for_epoch(1023, HalfChip, 512 * 4 + 200, index, frac);
      commit(make_commit(
             0,
             2,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(1)
             ),
             index,
             frac,
             HalfChip,
             1000,
             0,
             1,
             0
             ));
      // channel 1: the old rate wraps into sample 0 of block 6, whose fraction is above the new rate
      phase_for_epoch(1023, HalfChip, 512 * 4, index, frac, 32'h6000_0000);
      commit(make_commit(
             1,
             2,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(2)
             ),
             index,
             frac,
             HalfChip,
             2000,
             0,
             1,
             0
             ));
      // channel 2: P_INT 0 at sample 0 of block 6 with a fraction below the new rate but no wrap
      phase_for_epoch(1023, 32'h4000_0000, 512 * 4, index, frac, 32'h5000_0000);
      commit(make_commit(
             2,
             2,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(3)
             ),
             index,
             frac,
             32'h4000_0000,
             3000,
             0,
             1,
             0
             ));
      // channel 3: carrier only
      commit(make_commit(
             3,
             2,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(4)
             ),
             4,
             0,
             HalfChip,
             4000,
             0,
             1,
             0
             ));
      run_blocks(4);
      settle();
      command(0, 32'h0001_0000, 32'h7000_0000, 6);
      command(1, 32'h0002_0000, 32'h4000_0000, 6);
      command(2, 32'h0003_0000, HalfChip, 6);
      command(3, 32'hfff0_0000, HalfChip, 6);
      command(3, 32'hffe0_0000, HalfChip, 6);  // replaces the pending one
      run_blocks(6);
      // late: target 9 written after block 9's visits
      settle();
      command(0, 32'h0004_0000, 32'h6000_0000, last_block);
      command(1, 32'h0005_0000, 32'h5000_0000, last_block - 1);
      run_blocks(2);
      // next visit
      settle();
      command(2, 32'h0006_0000, 32'h5555_5555, 0, 1'b1);
      command(3, 32'h0007_0000, 32'h6666_6666, next_block + 40, 1'b1);
      run_blocks(3);
      // a command waiting when its channel is reprogrammed is cancelled
      command(0, 32'h0008_0000, 32'h5000_0000, next_block + 3);
      commit(make_commit(
             0,
             next_block + 2,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(8)
             ),
             9,
             0,
             HalfChip,
             0,
             0,
             1,
             0
             ));
      run_blocks(6);
      // commands to a disabled channel are refused
      command(40, 1, 1, next_block + 1);
    endtask

    // lost blocks mid-integration, holding a boundary, at sample 0 of a boundary, at a commit
    task test_lost_blocks();
      logic [23:0] index;
      logic [31:0] frac;
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 3 * 512 + 50, 512);
      commit(make_commit(
             0,
             2,
             make_cfg(
                 0, 4, standard_taps(), 32'h3ff, ca_g2_init(1)
             ),
             1,
             5,
             HalfChip,
             100,
             0,
             1,
             0
             ));
      commit(make_commit(
             1,
             2,
             make_cfg(
                 0, 1, random_taps(), 32'h3ff, ca_g2_init(2)
             ),
             200,
             0,
             HalfChip,
             -32'sd100,
             0,
             1,
             0
             ));
      // channel 2 has its boundary at sample 0 of block 10
      phase_for_epoch(1023, HalfChip, 512 * 8, index, frac);
      commit(make_commit(
             2,
             2,
             make_cfg(
                 0, 1, random_taps(), 32'h3ff, ca_g2_init(3)
             ),
             index,
             frac,
             HalfChip,
             7,
             0,
             1,
             0
             ));
      run_blocks(3);  // 0..2
      lose_block();  // 3
      run_blocks(1);  // 4
      lose_block();  // 5
      run_blocks(4);  // 6..9
      lose_block();  // 10
      lose_block();  // 11
      run_blocks(3);  // 12..14
      commit(
          make_commit(
          3, 16, make_cfg(0, 1, standard_taps(), 32'h3ff, ca_g2_init(4)), 2, 0, HalfChip, 0, 0, 1, 0
          ));
      commit(make_commit(
             1,
             16,
             make_cfg(
                 0, 2, standard_taps(), 32'h3ff, ca_g2_init(5)
             ),
             500,
             0,
             HalfChip,
             0,
             0,
             1,
             0
             ));
      run_blocks(1);  // 15
      lose_block();  // 16, the commit block
      run_blocks(10, 200);
    endtask

    // saturation of every tap with a large constant input over a long integration
    task test_saturation();
      mgb_signal_t s;
      logic [23:0] index;
      logic [31:0] frac;
      s = '0;
      s.code_length = 1_150_000;
      s.lfsr1_length = 1;
      s.lfsr1_taps = 0;
      set_signal(0, s);
      data_mode = DataConstant;
      constant_sample = 8'h77;  // +15 on I and Q
      watchdog_limit = 4_000_000;
      // the first epoch at sample 2 of block 1, the next 2.3 million samples later
      phase_for_epoch(1_150_000, HalfChip, 2, index, frac);
      commit(make_commit(0, 1, make_cfg(0, 1, standard_taps()), index, frac, HalfChip, 0, 0, 1, 0));
      commit(make_commit(
             1,
             1,
             make_cfg(
                 0, 1, standard_taps()
             ),
             index,
             frac,
             HalfChip,
             0,
             64'h0000_0000_8000_0000,
             1,
             0
             ));
      run_blocks(4500);
      commit(stop_commit(0, next_block + 1));
      commit(stop_commit(1, next_block + 1));
      run_blocks(3);
    endtask

    // a second boundary in one visit disables the channel with an error
    task test_second_boundary();
      mgb_signal_t s;
      set_signal(0, ca_signal());
      set_signal(1, memory_signal(64));
      set_signal(2, memory_signal(200));
      for (int w = 0; w < 256; w++) code_write(w, rnd());
      model.epoch_schedule(1'b1, 100, 512);
      commit(
          make_commit(
          9, 1, make_cfg(0, 1, standard_taps(), 32'h3ff, ca_g2_init(6)), 3, 0, HalfChip, 0, 0, 1, 0
          ));
      commit(make_commit(
             8, 2, make_cfg(2, 1, standard_taps(), 0, 0, 3), 1, 0, 32'h7333_3333, 0, 0, 1, 0));
      run_blocks(2);
      commit(make_commit(
             7, 3, make_cfg(1, 1, standard_taps(), 0, 0, 1), 1, 0, 32'hc000_0000, 0, 0, 1, 0));
      run_blocks(8);
      settle();
      check_status();
      if (error_irq_cycles == 0) fail("channel error interrupt never raised");
      @(negedge clk);
      chan_error_clear[7] = 1'b1;
      @(negedge clk);
      chan_error_clear[7] = 1'b0;
      model.clear_error(7);
      repeat (4) @(negedge clk);
      check_status();
      commit(make_commit(
             7,
             next_block + 1,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(7)
             ),
             3,
             0,
             HalfChip,
             0,
             0,
             1,
             0
             ));
      run_blocks(6);
    endtask

    // front-end restart with commits, commands and the epoch schedule pending
    task test_restart();
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 100, 600);
      for (int c = 0; c < 6; c++) begin
        commit(make_commit(
               c * 7,
               2,
               make_cfg(
                   0, 1 + c % 3, random_taps(), 32'h3ff, ca_g2_init(c + 1)
               ),
               rnd_range(
                   1, 1022
               ),
               rnd(),
               random_rate(
                   1023, 1 + c % 3
               ),
               rnd(),
               rnd64(),
               1,
               0
               ));
      end
      run_blocks(6);
      settle();
      commit(random_commit(10, 40, 0, 1));
      commit(random_commit(20, 41, 0, 1));
      command(7, 32'h1000, 32'h5000_0000, 30);
      command(14, 32'h2000, 32'h5000_0000, 31, 1'b0);
      lose_block();
      present(BlockRestart, 0);
      settle();
      check_status();
      run_blocks(3);
      model.epoch_schedule(1'b1, 5 * 512 + 10, 512);
      for (int c = 0; c < 4; c++) commit(random_commit(c, 5, 0, 1));
      run_blocks(10);
    endtask

    // NCO phases over many context restores against the model's continuous phases
    task test_continuity();
      int blocks;
      blocks = long_run ? 3000 : 400;
      watchdog_limit = longint'(blocks) * 3000 + 100_000;
      set_signal(0, ca_signal());
      set_signal(1, random_lfsr_signal(25));
      model.epoch_schedule(1'b1, 700, 517);
      for (int c = 0; c < 4; c++) begin
        commit(make_commit(
               c * 16 + 3,
               1,
               make_cfg(
                   c % 2, 1 + c, random_taps(), 32'h3ff, (c % 2 == 0) ? ca_g2_init(c + 1) : rnd()
               ),
               rnd_range(
                   1, 60
               ),
               rnd(),
               random_rate(
                   signal_length(c % 2), 1 + c
               ),
               rnd(),
               rnd64(),
               1,
               0
               ));
      end
      for (int k = 0; k < blocks / 25; k++) begin
        run_blocks(25);
        command(int'(rnd_range(0, 3)) * 16 + 3, rnd(), random_rate(64, 1) + 32'h0100_0000,
                next_block + rnd_range(0, 2));
      end
    endtask

    // STOP finishes the current block, then no visit starts and no record leaves until cleared
    task test_stop();
      int seen_before;
      longint unsigned stopped_at;
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 100, 512);
      for (int c = 0; c < 4; c++) begin
        commit(make_commit(
               c * 5,
               1,
               make_cfg(
                   0, 1, random_taps(), 32'h3ff, ca_g2_init(c + 3)
               ),
               rnd_range(
                   1, 1022
               ),
               rnd(),
               random_rate(
                   1023, 1
               ),
               rnd(),
               rnd64(),
               1,
               0
               ));
      end
      run_blocks(6);
      @(negedge clk);
      stop = 1'b1;
      while (!stopped) @(negedge clk);
      stopped_at  = cycle;
      seen_before = records_seen;
      fork
        run_blocks(3);
      join_none
      repeat (3000) @(negedge clk);
      if (!stopped) fail("stopped_o fell while STOP was held");
      if (records_seen != seen_before) begin
        fail($sformatf("%0d records while stopped", records_seen - seen_before));
      end
      @(negedge clk);
      stop = 1'b0;
      wait fork;
      run_blocks(3);
    endtask

    // a core reset in the middle of a visit, then a commit offered in the first cycle after it
    task test_core_reset();
      mgb_commit_req_t req;
      int fired;
      int responses;
      set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 100, 512);
      for (int c = 0; c < 8; c++) commit(random_commit(c * 3, 1, 0, 2));
      run_blocks(5);
      present(BlockReady, next_block);
      repeat (150) @(negedge clk);
      if (!busy) fail("no visit in progress when the reset was applied");

      // the reset clears the design, the model and the bench's ring
      rst_n   = 1'b0;
      signals = '0;
      model.reset();
      model.set_option(OptChannels, Channels);
      model.set_option(OptCommitEntries, Commits);
      model.set_option(OptBlockLostEvent, 0);
      model.set_option(OptEpochOffEvent, 0);
      for (int s = 0; s < 4; s++) slot_busy[s] = 1'b0;
      foreach (changed_at[c]) changed_at[c] = 0;
      repeat (8) @(negedge clk);
      signals[0] = ca_signal();
      model.set_signal(0, ca_signal());
      model.epoch_schedule(1'b1, 40 * 512 + 7, 512);
      req = random_commit(9, 41, 0, 2);
      void'(model.commit(req));
      changed_at[9] = 41;
      fired = commit_fire;
      responses = commit_rsp_count;
      rst_n = 1'b1;
      commit_req_valid = 1'b1;
      commit_req = req;
      wait (commit_fire != fired);
      @(negedge clk);
      commit_req_valid = 1'b0;
      wait (commit_rsp_count != responses);
      if (last_commit_rsp.status != RspOk) fail("commit after the reset refused");
      check_status();
      next_block = 40;
      last_kind  = -1;
      run_blocks(8);
    endtask

    // Host commands one after another, each offered as soon as the previous response is in. While
    // race_probe is set, each command goes to a fresh probe channel whose slot is empty, because a
    // command accepted at the restart into a full slot looks the same as a replacement.
    task race_commands(int channels[$], int probes[$], int idle_channel);
      mgb_cmd_req_t req;
      race_command_t entry;
      int fired;
      int responses;
      int probe_next;
      int c;
      probe_next = 0;
      while (!race_stop) begin
        req = '0;
        c = -1;
        while (race_probe && c < 0 && probe_next < probes.size()) begin
          if (chan_status[probes[probe_next]].enabled &&
              !chan_status[probes[probe_next]].command_pending)
            c = probes[probe_next];
          probe_next++;
        end
        if (c < 0) c = (rnd() % 8 == 0) ? idle_channel : channels[rnd()%channels.size()];
        req.channel = ChannelWidth'(c);
        // the carrier rate names the command in the measurement records
        req.carrier_rate = 32'h5a00_0000 + race_serial;
        req.code_rate = random_rate(1023, 1);
        case (rnd() % 4)
          0: req.target = BlockIndexWidth'(next_block + 60);
          1: begin
            req.next_visit = 1'b1;
            req.target = BlockIndexWidth'(rnd_range(0, 100));
          end
          2: req.target = BlockIndexWidth'(next_block + rnd_range(0, 2));
          default: req.target = BlockIndexWidth'((next_block > 2) ? next_block - 2 : 0);
        endcase
        race_serial++;
        fired = cmd_fire;
        responses = cmd_rsp_count;
        cmd_req_valid = 1'b1;
        cmd_req = req;
        wait (cmd_fire != fired);
        entry.fire_cycle = cycle;
        @(negedge clk);
        cmd_req_valid = 1'b0;
        wait (cmd_rsp_count != responses);
        entry.req = req;
        entry.ok = last_cmd_rsp.status == RspOk;
        entry.response_cycle = cycle;
        race_log.push_back(entry);
        if (verbose) begin
          $display("  @%0d raced command %0d ch %0d target %0d next %b fired @%0d: %s", cycle,
                   race_serial - 1, req.channel, req.target, req.next_visit, entry.fire_cycle,
                   last_cmd_rsp.status.name());
        end
        // an odd gap now and then moves the offers against the restart's cycle
        @(negedge clk);
        if (rnd() % 4 == 0) @(negedge clk);
      end
    endtask

    // the raced command of a channel whose carrier rate a measurement reports
    function int race_command_by_rate(int channel, logic [31:0] rate);
      foreach (race_log[k]) begin
        if (race_log[k].ok && int'(race_log[k].req.channel) == channel &&
            race_log[k].req.carrier_rate == rate)
          return k;
      end
      return -1;
    endfunction

    // Tells the model what the engine reported for the raced commands, runs the held-back blocks
    // through it and then compares the held-back records.
    task replay_race();
      typedef struct {
        longint unsigned block;
        int command;
      } placed_t;
      placed_t applied[$];
      int cancelled[$];
      int last_placed[Channels];
      mgb_record_t r;
      mgb_record_t m;
      int c;
      int k;
      int found;
      int posted;
      longint unsigned b;

      foreach (last_placed[ch]) last_placed[ch] = -1;
      foreach (deferred_records[i]) begin
        if (deferred_records[i].item.ring != RingEvent) continue;
        r = deferred_records[i].item.record;
        c = int'(r.header.channel);
        if (r.beat2[7:0] == 8'(EvCommandApplied) && !r.header.flags[EventFlagFrontEnd]) begin
          // the measurement of the same visit carries the rates the command set
          b = r.beat1;
          found = -1;
          for (int j = i - 1; j >= 0 && found < 0; j--) begin
            m = deferred_records[j].item.record;
            if (deferred_records[j].item.ring == RingMeas && int'(m.header.channel) == c &&
                (m.beat1 >> 9) == b)
              found = j;
          end
          if (found < 0) begin
            fail($sformatf("command applied to channel %0d in block %0d without a measurement", c,
                           b));
            continue;
          end
          m = deferred_records[found].item.record;
          k = race_command_by_rate(c, m.beat3[31:0]);
          if (k < 0) begin
            fail($sformatf("channel %0d applied carrier rate %08x in block %0d, from no command", c,
                           m.beat3[31:0], b));
            continue;
          end
          if (k <= last_placed[c]) begin
            fail($sformatf("channel %0d applied command %0d after command %0d", c, k,
                           last_placed[c]));
          end
          if (race_log[k].response_cycle > deferred_records[i].cycle) begin
            fail($sformatf("channel %0d reported command %0d applied before its response", c, k));
          end
          if (m.beat3[63:32] != race_log[k].req.code_rate) begin
            fail($sformatf("channel %0d applied code rate %08x with command %0d, which has %08x", c,
                           m.beat3[63:32], k, race_log[k].req.code_rate));
          end
          last_placed[c] = k;
          applied.push_back('{block: b, command: k});
        end else if (r.beat2[7:0] == 8'(EvCommandCancelled) &&
                     r.header.flags[EventFlagFrontEnd]) begin
          // the restart cancelled the newest command of the channel answered before the event
          found = -1;
          foreach (race_log[j]) begin
            if (race_log[j].ok && int'(race_log[j].req.channel) == c &&
                race_log[j].response_cycle <= deferred_records[i].cycle)
              found = j;
          end
          if (found < 0 || found <= last_placed[c]) begin
            fail($sformatf("restart cancelled a command of channel %0d never accepted", c));
          end else begin
            last_placed[c] = found;
            cancelled.push_back(found);
          end
        end
      end

      // the blocks in order, each with the commands the engine applied in it
      posted = 0;
      foreach (deferred_tags[t]) begin
        if (deferred_tags[t].blk.kind == BlockRestart) begin
          foreach (cancelled[j]) begin
            if (model.command(race_log[cancelled[j]].req) != CommandOk) begin
              fail($sformatf("model refuses command %0d before the restart", cancelled[j]));
            end
          end
        end else begin
          foreach (applied[j]) begin
            if (applied[j].block != longint'(deferred_tags[t].blk.block)) continue;
            posted++;
            if (model.command_at(
                    race_log[applied[j].command].req, applied[j].block
                ) != CommandOk) begin
              fail($sformatf("model refuses command %0d for block %0d", applied[j].command,
                             applied[j].block));
            end
          end
        end
        model.block_tagged(deferred_tags[t]);
      end
      if (posted != applied.size()) begin
        fail($sformatf("%0d commands applied in blocks that were never presented",
                       applied.size() - posted));
      end

      defer_model = 1'b0;
      foreach (deferred_records[i])
        check_record(deferred_records[i].item, deferred_records[i].carrier_rate,
                     deferred_records[i].code_rate);
      $display("  race: %0d commands, %0d applied, %0d cancelled by the restart", race_log.size(),
               applied.size(), cancelled.size());
      deferred_tags.delete();
      deferred_records.delete();
    endtask

    // a command stream from a few hundred cycles before a restart marker to a few hundred after
    task race_window(int channels[$], int probes[$], int idle_channel, int round);
      int restarts_before;
      int ok_before;
      int refused_after;
      int near_restart;
      longint unsigned before_marker;
      settle();
      race_log.delete();
      defer_model = 1'b1;
      race_epoch_on = 1'b1;
      race_epoch_next = next_block * 512 + 100 + 50 * round;
      race_epoch_period = 512;
      race_stop = 1'b0;
      race_probe = 1'b0;
      restarts_before = restart_events_seen;
      fork
        race_commands(channels, probes, idle_channel);
      join_none
      repeat (20 + 7 * round) @(negedge clk);
      run_blocks(1 + round % 2);
      case (round % 4)
        0: ;  // the marker queues behind the last block's visits
        1: settle();  // the marker reaches an idle engine
        2: lose_block();  // the block being filled is lost first
        default: repeat (100 + 40 * round) @(negedge clk);  // the marker arrives mid-visit
      endcase
      before_marker = last_block;
      present(BlockRestart, 0);
      // the marker is handled once the last block's visits are done
      while (block_index != BlockIndexWidth'(before_marker) &&
             restart_events_seen == restarts_before)
        @(negedge clk);
      race_probe = 1'b1;
      while (restart_events_seen == restarts_before) @(negedge clk);
      repeat (300) @(negedge clk);
      race_stop = 1'b1;
      wait fork;
      race_probe = 1'b0;
      settle();

      // the stream must have straddled the restart
      ok_before = 0;
      refused_after = 0;
      near_restart = 0;
      foreach (race_log[k]) begin
        if (race_log[k].ok && race_log[k].response_cycle < restart_event_cycle) ok_before++;
        if (!race_log[k].ok && race_log[k].fire_cycle > restart_event_cycle) refused_after++;
        if (race_log[k].fire_cycle + 200 > restart_event_cycle &&
            race_log[k].fire_cycle < restart_event_cycle + 200)
          near_restart++;
      end
      if (ok_before == 0) fail("no raced command was accepted before the restart");
      if (refused_after == 0) fail("no raced command was offered after the restart");
      if (near_restart < 20) begin
        fail($sformatf("only %0d commands within 200 cycles of the restart", near_restart));
      end
      replay_race();
      check_status();
    endtask

    // host commands offered back to back while the correlator handles front-end restarts
    task test_restart_command_race();
      localparam int ProbeBatch = (Commits < 6) ? Commits : 6;
      int order[$];
      int channels[$];
      int probes[$];
      int idle_channel;
      race_serial = 0;
      watchdog_limit = 3_000_000;
      set_signal(0, ca_signal());
      for (int round = 0; round < 6; round++) begin
        // a different set of busy and probe channels each round
        order.delete();
        for (int j = 0; j < Channels; j++) order.push_back((round * 17 + 7 * j) % Channels);
        channels = order[0:3+round%3];
        probes = order[8:((Channels > 21) ? 19 : Channels - 2)];
        idle_channel = order[Channels-1];
        model.epoch_schedule(1'b1, 512 * (next_block + 2) + 37 + round, 512);
        // at most Commits commits can be pending
        foreach (channels[k]) begin
          commit(random_commit(channels[k], next_block + 1, 0, 2));
          if (k % Commits == Commits - 1) run_blocks(2);
        end
        run_blocks(2);
        foreach (probes[k]) begin
          commit(random_commit(probes[k], next_block + 1, 0, 2));
          if (k % ProbeBatch == ProbeBatch - 1) run_blocks(2);
        end
        run_blocks(2);
        settle();
        foreach (channels[k]) begin
          if (!chan_enable[channels[k]]) fail($sformatf("channel %0d did not start", channels[k]));
        end
        foreach (probes[k]) begin
          if (!chan_enable[probes[k]]) begin
            fail($sformatf("probe channel %0d did not start", probes[k]));
          end
        end
        race_window(channels, probes, idle_channel, round);
        // the stopped channels refuse commands
        command(channels[0], 32'h0000_1234, random_rate(1023, 1), next_block + 1);
        command(probes[0], 32'h0000_5678, random_rate(1023, 1), next_block + 1);
        run_blocks(2);
      end
      // new commits and commands after the last restart
      model.epoch_schedule(1'b1, 512 * (next_block + 2) + 99, 700);
      for (int k = 0; k < 6; k++) commit(random_commit(k * 10 + 2, next_block + 1, 0, 2));
      run_blocks(3);
      settle();
      for (int k = 0; k < 6; k++) command(k * 10 + 2, rnd(), random_rate(1023, 1), next_block + 1);
      run_blocks(4);
    endtask

    // measurement epochs that fell behind catch up one block at a time
    task test_epoch_late();
      set_signal(0, ca_signal());
      commit(make_commit(
             2,
             1,
             make_cfg(
                 0, 1, standard_taps(), 32'h3ff, ca_g2_init(2)
             ),
             6,
             0,
             HalfChip,
             123,
             0,
             1,
             0
             ));
      run_blocks(6);
      settle();
      model.epoch_schedule(1'b1, 1000, 700);
      run_blocks(12);
    endtask

    // random mix on a fixed seed
    task test_random(int unsigned seed_value);
      int channels[$];
      int c;
      int entry;
      int blocks;
      mgb_model_channel_t v;
      seed(seed_value);
      load_code_memory();
      set_signal(0, ca_signal());
      for (int e = 1; e < 4; e++) set_signal(e, random_lfsr_signal(rnd_range(1, 32)));
      set_signal(4, memory_signal(rnd_range(64, 140000)));
      set_signal(5, memory_signal(rnd_range(600, 3000)));
      set_signal(6, memory_signal(rnd_range(600, 3000), rnd_range(1, 15), rnd() % 2));
      begin
        mgb_signal_t s;
        s = random_lfsr_signal(rnd_range(1, 32));
        s.boc_k = BocWidth'(rnd_range(1, 15));
        s.boc_cos = rnd() % 2;
        set_signal(7, s);
      end
      model.epoch_schedule(1'b1, rnd_range(0, 2000), rnd_range(512, 1500));
      ring_busy_permille = rnd_range(0, 100);
      blocks = long_run ? 400 : 60;
      watchdog_limit = longint'(blocks) * 40_000 + 200_000;
      for (int k = 0; k < blocks; k++) begin
        if (k % 5 == 0) begin
          // host actions whose outcome depends on visit timing run at a quiet point
          settle();
          for (int a = 0; a < rnd_range(1, 6); a++) begin
            c = int'(rnd_range(0, 31));
            v = model.channel(c);
            case (rnd() % 8)
              0, 1, 2: commit(random_commit(c, next_block + rnd_range(0, 3), rnd_range(0, 7), 3));
              3: commit(stop_commit(c, next_block + rnd_range(0, 2)));
              4: cancel_commit(c);
              5: command(c, rnd(), random_rate(64, 1), next_block - rnd_range(1, 3));
              6: command(c, rnd(), random_rate(64, 1), 0, 1'b1);
              default: command(c, rnd(), random_rate(64, 1), next_block + rnd_range(0, 4));
            endcase
          end
        end else if (rnd() % 3 == 0) begin
          c = int'(rnd_range(0, 31));
          command(c, rnd(), random_rate(64, 1), next_block + rnd_range(1, 3));
        end
        run_blocks(1, 60);
      end
    endtask

    // ---------------------------------------------------------------- hardware loops

    // a commit straight to the ports, for the tests without the model
    task raw_commit(mgb_commit_req_t req, output bit accepted);
      int fired;
      int responses;
      fired = commit_fire;
      responses = commit_rsp_count;
      @(negedge clk);
      commit_req_valid = 1'b1;
      commit_req = req;
      wait (commit_fire != fired);
      @(negedge clk);
      commit_req_valid = 1'b0;
      wait (commit_rsp_count != responses);
      accepted = last_commit_rsp.status == RspOk;
    endtask

    task mode_change(int channel, bit hw, output bit accepted);
      int fired;
      int responses;
      fired = mode_fire;
      responses = mode_rsp_count;
      @(negedge clk);
      mode_req_valid = 1'b1;
      mode_req.channel = ChannelWidth'(channel);
      mode_req.hw_loop = hw;
      wait (mode_fire != fired);
      @(negedge clk);
      mode_req_valid = 1'b0;
      wait (mode_rsp_count != responses);
      accepted = last_mode_rsp.status == RspOk;
    endtask

    // index of the first taken item at or after 'from' that is an event of the code and channel
    function int find_event(mgb_event_e code, int channel, int from = 0);
      mgb_record_t r;
      for (int k = from; k < free_items.size(); k++) begin
        r = free_items[k].item.rec.record;
        if (free_items[k].item.kind == LoopItemRecord && free_items[k].item.rec.ring == RingEvent &&
            r.beat2[7:0] == code && int'(r.header.channel) == channel)
          return k;
      end
      return -1;
    endfunction

    function int find_init(int channel, int from = 0);
      for (int k = from; k < free_items.size(); k++) begin
        if (free_items[k].item.kind == LoopItemInit &&
            int'(free_items[k].item.rec.record.header.channel) == channel)
          return k;
      end
      return -1;
    endfunction

    // last measurement of a channel among the taken items
    function int last_meas(int channel);
      for (int k = free_items.size() - 1; k >= 0; k--) begin
        if (free_items[k].item.kind == LoopItemRecord && free_items[k].item.rec.ring == RingMeas &&
            int'(free_items[k].item.rec.record.header.channel) == channel)
          return k;
      end
      return -1;
    endfunction

    // Hardware loops on one channel with blocks back to back, so every command must hold the
    // channel's next visit; then realignment, mode changes both ways, a handover with a dump in
    // flight, a stale command and a front-end restart with a mode change pending.
    task test_hw_loops();
      mgb_chan_cfg_t cfg;
      mgb_commit_req_t req;
      bit ok;
      int k;
      int mark;
      int init_index;
      mgb_loop_item_t it;
      mgb_record_t r;
      logic [31:0] rate;
      logic [GenerationWidth-1:0] generation;

      model_off = 1'b1;
      loop_delay_fixed = 1'b1;
      set_signal(0, memory_signal(64));
      model.epoch_schedule(1'b1, 512, 512);
      rate = safe_rate(64, 1);

      // refused: not enabled
      mode_change(6, 1'b1, ok);
      if (ok) fail("mode change of a disabled channel accepted");

      cfg = make_cfg(0, 1, standard_taps(), 0, 0, 3);
      cfg.loop_mode = 1'b1;
      req = make_commit(6, 2, cfg, 5, 32'h4000_0000, rate, 32'h0100_0000, 0, 1, 0);
      raw_commit(req, ok);
      if (!ok) fail("hardware-loop commit refused");
      run_blocks(24);
      settle();
      if (!chan_status[6].hw_loop) fail("CHAN_STATUS hw_loop clear on a hardware-loop channel");
      if (hw_dumps_seen[6] < 15 || rate_checks_done < 14)
        fail($sformatf("only %0d hardware-loop dumps and %0d rate checks", hw_dumps_seen[6],
                       rate_checks_done));

      // realignment of a three-period integration
      cfg.int_periods = 3;
      req = make_commit(6, next_block + 1, cfg, 9, 32'h1000_0000, rate * 3 / 2, 32'h0200_0000, 0,
                        3, 0);
      commit_block[6] = req.target;
      raw_commit(req, ok);
      if (!ok) fail("three-period commit refused");
      run_blocks(4);
      settle();
      loop_align[6] = 1'b1;
      loop_align_count[6] = 2;
      run_blocks(12);
      settle();
      if (align_checks_done != 1) fail("the realignment was never measured");

      // to software loops: event, no loop-init, no more commands
      mark = free_items.size();
      generation = chan_status[6].generation;
      mode_change(6, 1'b0, ok);
      if (!ok) fail("mode change to software loops refused");
      mode_change(6, 1'b1, ok);
      if (ok) fail("second pending mode change accepted");
      run_blocks(6);
      settle();
      k = find_event(EvLoopMode, 6, mark);
      if (k < 0) begin
        fail("no loop-mode event for the change to software loops");
      end else begin
        r = free_items[k].item.rec.record;
        if (r.beat3 != 0 || r.header.generation != generation + 1'b1 || r.header.flags != 0)
          fail($sformatf("loop-mode event fields: %s", describe(r)));
      end
      if (find_init(6, mark) >= 0) fail("loop-init item on a change to software loops");
      if (chan_status[6].hw_loop) fail("CHAN_STATUS hw_loop set after the change to software loops");
      for (int j = k + 1; j < free_items.size(); j++) begin
        if (free_items[j].item.hw_loop) fail("item with hw_loop after the change to software loops");
      end

      // back to hardware loops: loop-init with the rates in force, ahead of the visit's dump
      mark = free_items.size();
      k = last_meas(6);
      generation = chan_status[6].generation;
      mode_change(6, 1'b1, ok);
      if (!ok) fail("mode change to hardware loops refused");
      run_blocks(8);
      settle();
      init_index = find_init(6, mark);
      if (init_index < 0 || k < 0) begin
        fail("no loop-init item on the change to hardware loops");
      end else begin
        // software loops changed no rate since the last measurement before the request
        it = free_items[init_index].item;
        r  = free_items[k].item.rec.record;
        if (!it.hw_loop || it.rec.record.header.generation != generation + 1'b1 ||
            it.int_periods != 3 || it.profile != req.cfg.loop_profile ||
            {it.code_rate, it.carrier_rate} != r.beat3)
          fail($sformatf(
               "loop-init after the mode change: hw %b gen %0d periods %0d profile %0d rates %08x %08x",
               it.hw_loop, it.rec.record.header.generation, it.int_periods, it.profile,
               it.carrier_rate, it.code_rate));
        if (find_event(EvLoopMode, 6, mark) < init_index)
          fail("loop-mode event ahead of its loop-init item");
        for (int j = mark; j < init_index; j++) begin
          if (free_items[j].item.rec.ring == RingDump &&
              int'(free_items[j].item.rec.record.header.channel) == 6 &&
              free_items[j].item.kind == LoopItemRecord &&
              free_items[j].item.rec.record.header.generation == generation + 1'b1)
            fail("dump of the new generation ahead of its loop-init item");
        end
      end

      // handover with the last dump in flight: its truncated dump is answered with no command
      mark = free_items.size();
      req = make_commit(6, next_block + 1, cfg, 30, 32'h0800_0000, rate, 32'hff00_0000, 0, 2, 7);
      commit_block[6] = req.target;
      raw_commit(req, ok);
      if (!ok) fail("handover commit refused");
      run_blocks(5);
      settle();
      k = -1;
      for (int j = mark; j < free_items.size(); j++) begin
        r = free_items[j].item.rec.record;
        if (free_items[j].item.rec.ring == RingDump && r.header.flags[DumpFlagTruncated]) k = j;
      end
      if (k < 0) fail("no truncated dump at the handover");
      else if (!free_items[k].item.hw_loop) fail("truncated dump of a hardware-loop channel without hw_loop");

      // a stale command with rates is dropped and reported
      mark = free_items.size();
      generation = chan_status[6].generation;
      begin
        scheduled_cmd_t entry;
        entry.due = cycle + 2;
        entry.cmd = '0;
        entry.cmd.channel = 6;
        entry.cmd.generation = generation - 1'b1;
        entry.cmd.has_command = 1'b1;
        entry.cmd.carrier_rate = 32'h7777_7777;
        entry.cmd.code_rate = rate;
        scheduled_cmds.push_back(entry);
      end
      repeat (200) @(negedge clk);
      run_blocks(2);
      settle();
      if (find_event(EvCommandStale, 6, mark) < 0) fail("no stale event for an old-generation command");
      if (free_items[last_meas(6)].item.rec.record.beat3[31:0] == 32'h7777_7777)
        fail("a stale command's rates were applied");

      // a front-end restart cancels a pending mode change and reports it
      mark = free_items.size();
      mode_change(6, 1'b0, ok);
      if (!ok) fail("mode change before the restart refused");
      present(BlockRestart, 0);
      settle();
      k = find_event(EvLoopMode, 6, mark);
      if (k < 0) begin
        fail("no loop-mode cancel event on the front-end restart");
      end else begin
        r = free_items[k].item.rec.record;
        if (r.header.flags != 8'(1 << EventFlagFrontEnd) || r.beat3 != 0 || r.beat1 != 0)
          fail($sformatf("loop-mode cancel fields: %s", describe(r)));
        if (find_event(EvFrontEndRestart, 0, mark) < k)
          fail("restart event ahead of the loop-mode cancel");
      end
      if (!chan_status[6].hw_loop) fail("a cancelled mode change took effect");
      if (chan_enable[6]) fail("channel still enabled after the restart");
      if (scheduled_cmds.size() != 0) fail("loop commands still scheduled at the end");
    endtask

    // 64 hardware-loop channels dumping in nearly every block: every command in time for the
    // next block, and cycles per block against the budget with the loop engine's hold
    task test_hw_loops_64();
      mgb_chan_cfg_t cfg;
      mgb_commit_req_t req;
      bit ok;
      longint unsigned worst;
      longint unsigned sum;
      int intervals;
      logic [31:0] rate;
      model_off = 1'b1;
      watchdog_limit = 1_500_000;
      set_signal(0, memory_signal(64));
      for (int w = 0; w < 64; w++) code_write(w, rnd());
      model.epoch_schedule(1'b1, 512, 512);
      rate = safe_rate(64, 1);
      for (int batch = 0; batch < Channels / Commits; batch++) begin
        for (int k = 0; k < Commits; k++) begin
          cfg = make_cfg(0, 1, random_taps(), 0, 0, 0);
          cfg.loop_mode = 1'b1;
          req = make_commit(batch * Commits + k, next_block + 1, cfg,
                            CodeIndexWidth'(rnd_range(0, 63)), rnd(), rate - rnd_range(0, 1000),
                            rnd(), rnd64(), 1, 0);
          raw_commit(req, ok);
          if (!ok) fail($sformatf("commit of channel %0d refused", batch * Commits + k));
        end
        run_blocks(2);
        settle();
      end
      ring_busy_permille = 0;
      release_cycles.delete();
      rate_checks_done = 0;
      run_blocks(16);
      settle();
      worst = 0;
      sum = 0;
      intervals = 0;
      for (int k = 4; k < release_cycles.size(); k++) begin
        sum += release_cycles[k] - release_cycles[k-1];
        if (release_cycles[k] - release_cycles[k-1] > worst)
          worst = release_cycles[k] - release_cycles[k-1];
        intervals++;
      end
      if (intervals == 0) begin
        fail("no block intervals measured");
      end else begin
        $display(
            "  cycles per block with %0d hardware-loop channels: mean %0d, worst %0d over %0d blocks (budget %0d)",
            Channels, sum / intervals, worst, intervals, CycleBudget);
        if (worst > CycleBudget)
          fail($sformatf("worst block took %0d cycles, budget %0d", worst, CycleBudget));
      end
      if (rate_checks_done < Channels * 12)
        fail($sformatf("only %0d commands checked in the next block", rate_checks_done));
    endtask

    task dispatch(int id, int unsigned seed_value);
      case (id)
        0: test_one_channel();
        1: test_two_channels();
        2: test_64_channels();
        3: test_lfsr_lengths();
        4: test_memory_codes();
        5: test_boc();
        6: test_fast_chip();
        7: test_epoch_lanes();
        8: test_commit_epoch();
        9: test_commit_order();
        10: test_reprogram();
        11: test_rate_epoch();
        12: test_lost_blocks();
        13: test_saturation();
        14: test_second_boundary();
        15: test_restart();
        16: test_continuity();
        17: test_epoch_late();
        18: test_stop();
        19: test_commit_late();
        20: test_core_reset();
        21: test_restart_command_race();
        22: test_hw_loops();
        23: test_hw_loops_64();
        24: test_lfsr_short_reload();
        default: test_random(seed_value);
      endcase
    endtask

    task run_test(int id, int unsigned seed_value);
      longint unsigned cycles;
      int assertion_errors;
      test_name = (id == RandomTest) ? $sformatf("random_seed%0d", seed_value) : test_names[id];
      seed(seed_value);
      reset_bench();
      test_errors = 0;
      watchdog_fired = 1'b0;
      watchdog_limit = 600_000;
      test_start = cycle;
      assertion_errors = tb_error_count();
      fork
        begin
          dispatch(id, seed_value);
          finish_test();
        end
        begin
          while (cycle - test_start < watchdog_limit) @(posedge clk);
          watchdog_fired = 1'b1;
        end
      join_any
      disable fork;
      cycles = cycle - test_start;
      if (watchdog_fired)
        fail($sformatf("cycle watchdog expired after %0d cycles", watchdog_limit));
      assertion_errors = tb_error_count() - assertion_errors;
      if (assertion_errors != 0) fail($sformatf("%0d RTL assertion failures", assertion_errors));
      if (test_errors == 0) begin
        total_passed++;
        $display("PASS %s (%0d cycles, %0d records, %0d loop-init items, rates of %0d dump items checked, %0d truncated)",
                 test_name, cycles, records_seen, loop_inits_seen, dump_rates_checked,
                 truncated_rates_checked);
      end else begin
        total_failed++;
        $display("FAIL %s (%0d errors, %0d cycles)", test_name, test_errors, cycles);
      end
      records_seen = 0;
      loop_inits_seen = 0;
      dump_rates_checked = 0;
      truncated_rates_checked = 0;
    endtask

    task main();
      long_run = $test$plusargs("long");
      verbose  = $test$plusargs("verbose");
      if (!$value$plusargs("test=%s", only_test)) only_test = "";
      random_seeds = long_run ? 12 : 3;
      for (int k = 0; k < NumDirected; k++) begin
        if (only_test == "" || only_test == test_names[k]) run_test(k, 100 + k);
      end
      for (int s = 1; s <= random_seeds; s++) begin
        if (only_test == "" || only_test == "random") run_test(RandomTest, s);
      end
      if (optional_lost_events == 0) $display("note: no block-lost events seen at this unit");
      if (optional_epoch_events == 0) $display("note: no epoch-off events seen at this unit");
      $display("item buffer: at most %0d of %0d entries used", max_buffer_level,
               `TB_CORR_CORE.ItemBufferDepth);
      $display("%0d passed, %0d failed", total_passed, total_failed);
      tb_exit((total_failed == 0 && total_passed > 0) ? 0 : 1);
    endtask
