// Tests of the loop testbench

    // ---------------------------------------------------------------- profiles

    // coefficient words for a loop of the given noise bandwidths, from the specification's rules
    function mgb_loop_profile_t tuned_profile(int p);
      return profile_for(p);
    endfunction

    function mgb_loop_profile_t random_profile();
      mgb_loop_profile_t words;
      foreach (words.word[k]) words.word[k] = rnd();
      return legal_profile(words);
    endfunction

    function void load_tuned_profiles();
      for (int p = 0; p < NumProfiles; p++) load_profile(p, tuned_profile(p));
    endfunction

    // ---------------------------------------------------------------- visits

    function bit queued(int c);
      foreach (send_q[k]) if (int'(send_q[k].item.rec.record.header.channel) == c) return 1'b1;
      if (item_valid && int'(item.rec.record.header.channel) == c) return 1'b1;
      return 1'b0;
    endfunction

    // a channel whose next visit can be built now, -1 when none
    function int free_channel(int channels[$]);
      int start;
      int c;
      start = int'(rnd() % channels.size());
      for (int k = 0; k < channels.size(); k++) begin
        c = channels[(start + k) % channels.size()];
        if (!command_outstanding(c) && !queued(c)) return c;
      end
      return -1;
    endfunction

    typedef enum int {
      VisitNormal,
      VisitInvalid,
      VisitSaturated,
      VisitCommit,
      VisitModeChange,
      VisitMeasOnly,
      VisitRandomTaps
    } visit_e;

    int gap_max = 0;
    bit meas_often = 1'b0;
    bit events_often = 1'b0;
    bit random_tap_values = 1'b0;

    function int gap();
      if (gap_max == 0) return 0;
      return int'(rnd() % (gap_max + 1));
    endfunction

    function void push_events(int c);
      mgb_event_e codes[5] = '{
          EvCommandApplied, EvCommandStale, EvBlockLost, EvChannelError, EvLoopMode
      };
      int n;
      n = events_often ? int'(rnd_range(0, 2)) : ((rnd() % 8 == 0) ? 1 : 0);
      for (int k = 0; k < n; k++) push(event_item(c, codes[rnd() % 5]), gap());
    endfunction

    function taps_t visit_taps(int c);
      if (random_tap_values || chans[c].plant == null) return random_taps();
      return plant_taps(c);
    endfunction

    // one visit of channel c in the correlator's item order
    function void make_visit(int c, visit_e kind);
      taps_t t;
      logic [7:0] flags;
      bit first;
      first = 1'b1;
      if (!chans[c].initialized) begin
        push(init_item(c), gap(), 1'b1);
        first = 1'b0;
      end
      case (kind)
        VisitCommit: begin
          // truncated dump of the old track, then the new track's loop-init
          if (rnd() % 4 != 0) begin
            t = visit_taps(c);
            push(dump_item(c, 8'h04 | 8'(rnd() & 3), t), gap(), first);
            first = 1'b0;
          end
          chans[c].generation++;
          chans[c].profile = int'(rnd() % NumProfiles);
          if (rnd() % 3 == 0) chans[c].hw_loop = !chans[c].hw_loop;
          if (chans[c].plant != null) make_plant(c, real'(int'(rnd() % 8001) - 4000), 0.0, 0.0, 45.0);
          push(init_item(c), gap(), first);
          push(event_item(c, EvCommitApplied), gap());
        end
        VisitModeChange: begin
          chans[c].generation++;
          chans[c].hw_loop = !chans[c].hw_loop;
          if (chans[c].hw_loop) begin
            push(init_item(c), gap(), first);
            first = 1'b0;
          end
          if (rnd() % 2 == 0) begin
            t = visit_taps(c);
            push(dump_item(c, 8'h00, t), gap(), first);
            first = 1'b0;
          end
          push(event_item(c, EvLoopMode), gap(), first);
        end
        VisitMeasOnly: begin
          push(meas_item(c), gap(), first);
          push_events(c);
        end
        default: begin
          t = visit_taps(c);
          flags = 8'h00;
          if (kind == VisitInvalid) flags = 8'h01 | 8'(rnd() & 2);
          if (kind == VisitSaturated) begin
            flags = 8'h02;
            if (rnd() % 2 == 0) foreach (t[k]) t[k] = (t[k] < 0) ? -(1 << 27) : (1 << 27) - 1;
          end
          if (kind == VisitRandomTaps) t = random_taps();
          push(dump_item(c, flags, t), gap(), first);
          if (meas_often ? (rnd() % 2 == 0) : (rnd() % 6 == 0)) push(meas_item(c), gap());
          push_events(c);
        end
      endcase
    endfunction

    function visit_e random_visit();
      int r;
      r = int'(rnd() % 100);
      if (r < 60) return VisitNormal;
      if (r < 68) return VisitInvalid;
      if (r < 74) return VisitSaturated;
      if (r < 80) return VisitCommit;
      if (r < 86) return VisitModeChange;
      if (r < 92) return VisitMeasOnly;
      return VisitRandomTaps;
    endfunction

    // visits of the given channels, built only when the previous command of a channel is back
    task automatic traffic(int visits, int channels[$], bit random_kinds = 1'b1);
      int c;
      for (int v = 0; v < visits; v++) begin
        c = -1;
        while (c < 0 || send_q.size() > 3) begin
          @(posedge clk);
          c = free_channel(channels);
        end
        make_visit(c, random_kinds ? random_visit() : VisitNormal);
      end
      drain();
    endtask

    function void setup_channels(int channels[$], bit hw, bit plants);
      foreach (channels[k]) begin
        chans[channels[k]].hw_loop = hw;
        chans[channels[k]].profile = channels[k] % NumProfiles;
        chans[channels[k]].int_periods = 1;
        if (plants) begin
          make_plant(channels[k], real'(int'(rnd() % 8001) - 4000),
                     real'(int'(rnd() % 101) - 50), real'(int'(rnd() % 61) - 30) / 100.0, 45.0);
        end else begin
          chans[channels[k]].carrier_rate = rnd();
          chans[channels[k]].code_rate = 32'd107_270_000 + (rnd() % 20_000);
        end
      end
    endfunction

    // ---------------------------------------------------------------- directed tests

    task automatic test_init_dump();
      int channels[$] = '{3};
      check_profile_examples();
      load_tuned_profiles();
      for (int p = 0; p < NumProfiles; p++) begin
        chans[3].profile = p;
        setup_channels(channels, 1'b1, 1'b1);
        chans[3].profile = p;
        chans[3].initialized = 1'b0;
        traffic(24, channels, 1'b0);
      end
    endtask

    task automatic test_flags();
      int channels[$] = '{0, 1, 62, 63};
      visit_e kinds[4] = '{VisitNormal, VisitInvalid, VisitSaturated, VisitCommit};
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      chans[1].hw_loop = 1'b0;
      chans[62].hw_loop = 1'b0;
      for (int round = 0; round < 12; round++) begin
        foreach (kinds[k]) begin
          foreach (channels[j]) begin
            while (command_outstanding(channels[j]) || queued(channels[j])) @(posedge clk);
            make_visit(channels[j], kinds[k]);
            // a valid dump right after the short path
            while (command_outstanding(channels[j]) || queued(channels[j])) @(posedge clk);
            make_visit(channels[j], VisitNormal);
          end
        end
      end
      drain();
    endtask

    task automatic test_records();
      int channels[$] = '{5, 6, 7, 40};
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      chans[6].hw_loop = 1'b0;
      meas_often = 1'b1;
      events_often = 1'b1;
      traffic(120, channels);
      for (int k = 0; k < 40; k++) begin
        make_visit(channels[k % 4], VisitMeasOnly);
        drain();
      end
    endtask

    task automatic test_profiles();
      int channels[$] = '{8, 9, 10, 11, 12, 13, 14, 15};
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      traffic(240, channels, 1'b0);
      for (int p = 0; p < NumProfiles; p++) begin
        load_profile(p, random_profile());
      end
      random_tap_values = 1'b1;
      traffic(160, channels, 1'b0);
    endtask

    // dumps of distinct channels offered back to back: spacing and latency at full rate
    task automatic test_back_to_back();
      int channels[$];
      taps_t t;
      for (int c = 0; c < 16; c++) channels.push_back(c * 4 + 1);
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      foreach (channels[k]) push(init_item(channels[k]));
      for (int round = 0; round < 12; round++) begin
        foreach (channels[k]) begin
          t = plant_taps(channels[k]);
          push(dump_item(channels[k], 8'h00, t), 0, 1'b1);
        end
      end
      // mixed kinds back to back
      for (int round = 0; round < 6; round++) begin
        foreach (channels[k]) begin
          t = plant_taps(channels[k]);
          push(dump_item(channels[k], (k % 5 == 0) ? 8'h01 : 8'h00, t), 0, 1'b1);
          if (k % 3 == 0) push(meas_item(channels[k]));
          if (k % 4 == 0) push(event_item(channels[k], EvCommandStale));
        end
      end
      drain();
      if (worst_dump_spacing == 0) fail("no back-to-back dumps measured");
    endtask

    // the same channel in consecutive items: state written by one item and read by the next
    task automatic test_hazards();
      int channels[$] = '{20, 21};
      taps_t t;
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      for (int round = 0; round < 16; round++) begin
        // init then dump
        chans[20].generation++;
        push(init_item(20));
        t = plant_taps(20);
        push(dump_item(20, 8'h00, t));
        // dump then measurement of its visit
        t = plant_taps(20);
        push(dump_item(20, 8'h00, t), 0, 1'b1);
        push(meas_item(20));
        // truncated dump then the commit's init
        t = plant_taps(20);
        push(dump_item(20, 8'h04, t), 0, 1'b1);
        chans[20].generation++;
        chans[20].profile = round % NumProfiles;
        push(init_item(20));
        push(meas_item(20));
        // two inits in a row, then a dump of the other channel and one of this
        push(init_item(21), 0, 1'b1);
        chans[21].generation++;
        push(init_item(21));
        t = plant_taps(20);
        push(dump_item(20, 8'h00, t), 0, 1'b1);
        t = plant_taps(21);
        push(dump_item(21, 8'h00, t));
        drain();
      end
    endtask

    task automatic test_backpressure();
      int channels[$] = '{2, 17, 33, 50, 51};
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      chans[33].hw_loop = 1'b0;
      backpressure_permille = 300;
      meas_often = 1'b1;
      traffic(150, channels);
      backpressure_permille = 700;
      traffic(80, channels);
      backpressure_permille = 0;
    endtask

    task automatic test_random_taps();
      int channels[$] = '{4, 24, 44};
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b0);
      random_tap_values = 1'b1;
      traffic(200, channels);
    endtask

    // reset with items in flight, then an item in the first cycle after the reset
    task automatic test_reset_mid();
      int channels[$] = '{1, 2, 3, 4};
      taps_t t;
      load_tuned_profiles();
      for (int round = 0; round < 6; round++) begin
        setup_channels(channels, 1'b1, 1'b1);
        foreach (channels[k]) chans[channels[k]].initialized = 1'b0;
        backpressure_permille = (round % 2 == 0) ? 0 : 400;
        fork
          traffic(20, channels);
        join_none
        wait_cycles(int'(rnd_range(30, 600)));
        disable fork;
        // items in flight are lost with the reset, and the loop state must be set again
        rst_n <= 1'b0;
        offer_in_reset = 1'b1;
        send_q.delete();
        flush_port = 1'b1;
        @(posedge clk);
        expect_recs.delete();
        expect_cmds.delete();
        model.reset();
        foreach (chans[c]) chans[c].initialized = 1'b0;
        push(init_item(1));
        t = plant_taps(1);
        push(dump_item(1, 8'h00, t));
        wait_cycles(int'(rnd_range(1, 5)));
        rst_n <= 1'b1;
        @(posedge clk);
        offer_in_reset = 1'b0;
        backpressure_permille = 0;
        drain();
        last_accept_kind = -1;
        idle_failed = 1'b0;
      end
      traffic(40, channels);
    endtask

    // ---------------------------------------------------------------- closed loop

    real lock_phase = 0.06;      // cycles, Costas ambiguity folded
    real lock_freq = 1.0;        // Hz, mean
    real lock_code = 0.06;       // chips

    function real abs_real(real value);
      return value < 0.0 ? -value : value;
    endfunction

    function real fold_costas(real phase);
      real p;
      p = phase;
      while (p > 0.25) p -= 0.5;
      while (p < -0.25) p += 0.5;
      return p;
    endfunction

    // runs a hardware-loop channel against the plant and reports whether it ends in lock: the
    // phase and code errors stay small after the settling dumps, the mean frequency error is
    // below 1 Hz, and the engine's own status shows PLL and code lock
    // From probe_from on, every dump is followed by a measurement and every seventh dump is
    // invalid, so that short paths meet every bit position once bit sync is reached. The error
    // statistics stop there, and the lock flags are read at the end.
    task automatic closed_loop(int c, int dumps, int settle, int invalid_from = -1,
                               int invalid_to = -1, output bit locked, input int probe_from = -1);
      taps_t t;
      real phase, freq, code;
      real worst_phase, worst_code, freq_sum;
      int count;
      logic [63:0] status;
      worst_phase = 0.0;
      worst_code = 0.0;
      freq_sum = 0.0;
      for (int k = 0; k < dumps; k++) begin
        count = command_count[c];
        t = plant_taps(c);
        push(dump_item(c, ((k >= invalid_from && k < invalid_to) ||
                              (probe_from >= 0 && k >= probe_from && k % 7 == 0)) ? 8'h01 : 8'h00,
                       t));
        if (probe_from >= 0 && k >= probe_from) push(meas_item(c));
        while (command_count[c] == count) @(posedge clk);
        if (last_command[c].has_command) begin
          chans[c].carrier_rate = last_command[c].carrier_rate;
          chans[c].code_rate = last_command[c].code_rate;
          plant_nco(chans[c].plant, last_command[c].carrier_rate, last_command[c].code_rate, 2);
        end
        plant_errors(chans[c].plant, phase, freq, code);
        if (verbose && k % 50 == 0) begin
          $display("  dump %0d: phase %f cycles, frequency %f Hz, code %f chips", k, phase, freq,
                   code);
        end
        if (k >= settle && (probe_from < 0 || k < probe_from)) begin
          if (abs_real(fold_costas(phase)) > worst_phase) worst_phase = abs_real(fold_costas(phase));
          if (abs_real(code) > worst_code) worst_code = abs_real(code);
          freq_sum += freq;
        end
      end
      push(meas_item(c));
      drain();
      status = last_status[c];
      freq_sum = freq_sum / (((probe_from < 0) ? dumps : probe_from) - settle);
      locked = worst_phase < lock_phase && abs_real(freq_sum) < lock_freq && worst_code < lock_code &&
          status[16] && status[17];
      $display(
          "  channel %0d from dump %0d: worst phase %f cycles, mean frequency %f Hz, worst code %f chips, PLL lock %0d, code lock %0d, C/N0 %f dB-Hz",
          c, settle, worst_phase, freq_sum, worst_code, status[16], status[17],
          real'(status[15:0]) / 256.0);
    endtask

    task automatic test_closed_loop();
      bit locked;
      int channels[$] = '{7};
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      chans[7].profile = pull_in_profile;
      make_plant(7, 1200.0, 200.0, 0.3, 45.0);
      push(init_item(7));
      closed_loop(7, 1800, 1000, -1, -1, locked, 1500);
      if (!locked) fail("no lock from 200 Hz and 0.3 chip");
      if (!last_status[7][18]) fail("no bit sync, so the short paths met no bit edge");
    endtask

    // invalid dumps during the FLL pull-in (finding R5)
    task automatic test_overflow_pullin();
      bit locked;
      int channels[$] = '{9};
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      chans[9].profile = pull_in_profile;
      make_plant(9, -2500.0, -200.0, -0.3, 45.0);
      push(init_item(9));
      closed_loop(9, 1500, 1000, 6, 8, locked);
      if (!locked) fail("no lock with invalid dumps during pull-in");
    endtask

    // a locked channel handed over to another Doppler by a commit (finding R2)
    task automatic test_handover();
      bit locked;
      taps_t t;
      int channels[$] = '{12};
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      chans[12].profile = pull_in_profile;
      make_plant(12, 3000.0, 20.0, 0.1, 45.0);
      push(init_item(12));
      closed_loop(12, 600, 400, -1, -1, locked);
      if (!locked) fail("first track did not lock");
      t = plant_taps(12);
      push(dump_item(12, 8'h04, t));
      chans[12].generation++;
      make_plant(12, -4000.0, 150.0, -0.2, 45.0);
      push(init_item(12));
      closed_loop(12, 1500, 1000, -1, -1, locked);
      if (!locked) fail("no lock after the handover");
    endtask

    // C/N0 at 45 and 38 dB-Hz while the carrier phase wanders by a sawtooth of 12 degrees peak
    // that steps once per integration and repeats every six. The loop cannot follow it, and the
    // estimate must not count the residual phase as noise. At 1 ms a window holds 256 updates
    // and is evaluated at the update after it. The mean of 12 windows must lie within the specification's 0.3 dB plus three
    // standard errors of the mean (0.58 dB spread at these levels at most, so 0.8 dB in all) of
    // the signal's C/N0, and no window may be off by more than five spreads (2.9 dB).
    task automatic test_cn0_phase();
      int channels[$] = '{20, 21};
      real truth[2] = '{45.0, 38.0};
      real sum[2];
      real worst[2];
      real estimate;
      int windows;
      logic [63:0] status;
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      foreach (channels[k]) begin
        chans[channels[k]].profile = 0;
        make_plant(channels[k], 40.0 + 300.0 * k, 3.0, 0.05, truth[k]);
        plant_wander(chans[channels[k]].plant, 12.0 / 360.0, 6);
        push(init_item(channels[k]));
        sum[k] = 0.0;
        worst[k] = 0.0;
      end
      windows = 0;
      for (int n = 0; n <= 257 + 256 * 12; n++) begin
        foreach (channels[k]) closed_step(channels[k]);
        // the first update is not continuous, so windows are evaluated at 257 + 256 k; the
        // first one is left out while the loops settle
        if (n >= 257 + 256 && (n - 257) % 256 == 0) begin
          windows++;
          foreach (channels[k]) begin
            read_status(channels[k], status);
            estimate = real'(status[15:0]) / 256.0;
            sum[k] += estimate;
            if (abs_real(estimate - truth[k]) > worst[k]) worst[k] = abs_real(estimate - truth[k]);
            if (!status[17]) fail($sformatf("channel %0d: code lock lost", channels[k]));
          end
        end
      end
      foreach (channels[k]) begin
        $display("  channel %0d at %0.1f dB-Hz: mean C/N0 %f dB-Hz over %0d windows, worst error %f dB",
                 channels[k], truth[k], sum[k] / windows, windows, worst[k]);
        if (abs_real(sum[k] / windows - truth[k]) > 0.8) begin
          fail($sformatf("channel %0d: mean C/N0 %f dB-Hz, the signal has %0.1f", channels[k],
                         sum[k] / windows, truth[k]));
        end
        if (worst[k] > 2.9) fail($sformatf("channel %0d: a window off by %f dB", channels[k],
                                           worst[k]));
      end
    endtask

    // one closed-loop dump of a plant channel, its command applied two blocks later
    task automatic closed_step(int c);
      int count;
      count = command_count[c];
      push(dump_item(c, 8'h00, plant_taps(c)));
      while (command_count[c] == count) @(posedge clk);
      if (last_command[c].has_command) begin
        chans[c].carrier_rate = last_command[c].carrier_rate;
        chans[c].code_rate = last_command[c].code_rate;
        plant_nco(chans[c].plant, last_command[c].carrier_rate, last_command[c].code_rate, 2);
      end
    endtask

    // Bit sync and realignment for every integration length that divides a 20-period bit, with
    // the bit edges at a random offset from the first boundary. A channel with N > 1 must search
    // on one-period integrations once the PLL locks, and after sync every dump must end on a
    // multiple of N periods from a bit edge, every bit must be reported, valid, and equal to the
    // transmitted one (or all of them inverted, the Costas ambiguity).
    task automatic test_realign();
      int lengths[6] = '{1, 2, 4, 5, 10, 20};
      foreach (lengths[k]) realign_run(52 + k, lengths[k], int'(rnd() % 20));
    endtask

    // Third-order PLL on 20-period integrations and a 5 Hz/s Doppler ramp at 40 dB-Hz: the
    // edge search must keep the carrier, so the phase error stays small through the one-period
    // integrations and sync and the bits follow as in the realignment test. In the second run
    // the carrier phase steps by a quarter cycle 100 search dumps in, which clears the lock and
    // ends the search: the channel must relock on 20-period integrations and reach sync.
    task automatic test_search_ramp();
      realign_run(39, 20, int'(rnd() % 20), 1'b1, 5.0, 40.0);
      realign_run(38, 20, int'(rnd() % 20), 1'b1, 5.0, 40.0, 0, 1'b1, 0, -1, 100);
    endtask

    // The PLL lock flag during the edge search of 20-period integrations: at 40 dB-Hz with tap
    // shift 5 the one-period powers fall to a few LSB, and at 30 dB-Hz the one-period ratio is
    // under the threshold. With the test on N-period lock groups the flag must read set after
    // 95% of the one-period search dumps that end 2 N dumps with the carrier phase error within
    // 0.05 cycle, so that the last lock group saw a held carrier, and at 30 dB-Hz the search
    // must not be given up more than twice before sync.
    task automatic test_search_lock();
      realign_run(31, 20, int'(rnd() % 20), 1'b0, 0.0, 40.0, 5, 1'b0, 200);
      realign_run(32, 20, int'(rnd() % 20), 1'b0, 0.0, 30.0, 0, 1'b1, 200, 4);
      realign_run(33, 20, int'(rnd() % 20), 1'b0, 0.0, 33.0, 0, 1'b1, 200, 4);
      search_lock_scale(34);
    endtask

    // Tap shift 5 with 20-period integrations: a one-period prompt is about 120 LSB, so its
    // powers round to zero and a lock test on them passes anything. A carrier held 35 degrees
    // off (cos 2 phi = 0.34, under the lock fraction of 0.59) must clear the lock flag during
    // the search, which then gives way to 20-period integrations.
    task automatic search_lock_scale(int c);
      int channels[$];
      mgb_loop_profile_t words;
      mgb_loop_cmd_t got;
      logic [63:0] status;
      int length;
      real angle;
      int searched;
      channels.push_back(c);
      words = bit_profile(20, 8);
      words.word[4][2:0] = 3'd5;
      words.word[4][23:18] = 6'd38;
      load_profile(6, words);
      setup_channels(channels, 1'b1, 1'b0);
      chans[c].profile = 6;
      chans[c].int_periods = 20;
      push(init_item(c));
      length = 20;
      searched = 0;
      for (int k = 0; k < 500; k++) begin
        angle = (searched < 40) ? 0.0 : 35.0 * 3.14159265358979 / 180.0;
        dump_and_wait(c, 8'h00, prompt_taps(int'(3845.0 * length * $cos(angle)),
                                            int'(3845.0 * length * $sin(angle))), got);
        length = got.align ? int'(got.int_count) : 20;
        if (got.align) searched++;
      end
      read_status(c, status);
      $display("  tap shift 5, carrier 35 degrees off in the search: %0d search dumps, PLL lock %0d",
               searched, status[16]);
      if (searched < 40 || status[16] || got.align) begin
        fail("tap shift 5: the lock flag passes a carrier 35 degrees off during the search");
      end
    endtask

    task automatic realign_run(int c, int n, int offset, bit third = 1'b0, real rate = 0.0,
                               real cn0 = 45.0, int tap_shift = 0, bit need_sync = 1'b1,
                               int lock_dumps = 0, int abort_limit = -1, int dropout_at = -1);
      real phase_error, freq_error, code_error;
      real worst_search;
      int search_locked;
      int search_seen;
      int good_run;
      int aborts;
      int restore_at;
      bit stepped;
      real start_doppler;
      longint unsigned start_index;
      bit one_period;
      loop_setting_t g;
      int channels[$];
      logic [63:0] status;
      int searches;
      int after_sync;
      int bits_seen;
      int last_count;
      int dumps_since_bit;
      int polarity;
      int phase;
      bit synced;
      channels.push_back(c);
      g = tracking_setting();
      g.t = 0.001 * n;
      g.pll_bn = (n >= 10) ? 100.0 / n : 15.0;
      g.dll_bn = (n >= 10) ? 0.5 : 1.0;
      g.third_order = third;
      g.tap_shift = tap_shift;
      load_profile(3, make_profile(g));
      setup_channels(channels, 1'b1, 1'b0);
      chans[c].profile = 3;
      chans[c].int_periods = n;
      make_plant(c, -1500.0 + 500.0 * n, 2.0, 0.05, cn0);
      if (rate != 0.0) plant_truth(chans[c].plant, -1500.0 + 500.0 * n, rate, 0.0, 0.05);
      plant_periods(chans[c].plant, period_samples, 20, offset);
      start_index = chans[c].sample_index;
      worst_search = 0.0;
      search_locked = 0;
      search_seen = 0;
      good_run = 0;
      aborts = 0;
      restore_at = -1;
      stepped = 1'b0;
      start_doppler = -1500.0 + 500.0 * n;
      one_period = 1'b0;
      push(init_item(c));
      searches = 0;
      after_sync = 0;
      bits_seen = 0;
      last_count = 0;
      dumps_since_bit = 0;
      polarity = -1;
      synced = 1'b0;
      for (int k = 0; k < 3000 && bits_seen < 12 && (need_sync || (!synced && search_seen < lock_dumps));
           k++) begin
        closed_period_step(c);
        phase = plant_edge_phase(chans[c].plant);
        push(meas_item(c));
        drain();
        status = last_status[c];
        if (!synced && last_command[c].align && last_command[c].int_count == 1 && n > 1) searches++;
        if (searches > 0 && !synced && search_seen < lock_dumps) begin
          plant_errors(chans[c].plant, phase_error, freq_error, code_error);
          good_run = (abs_real(fold_costas(phase_error)) < 0.05) ? good_run + 1 : 0;
          if (one_period && good_run >= 2 * n) begin
            search_seen++;
            if (status[16]) search_locked++;
          end
        end
        if (one_period && !synced && !status[18] && !last_command[c].align) begin
          aborts++;
          if (dropout_at >= 0 && restore_at < 0) begin
            restore_at = k;
            $display("  N = %0d: search given up at dump %0d after the phase step", n, k);
          end
        end
        if (dropout_at >= 0 && searches == dropout_at && !stepped) begin
          plant_errors(chans[c].plant, phase_error, freq_error, code_error);
          plant_truth(chans[c].plant,
                      start_doppler + rate * real'(chans[c].sample_index - start_index) /
                      sample_rate, rate,
                      phase_error + 0.25, code_error);
          stepped = 1'b1;
        end
        one_period = last_command[c].align && last_command[c].int_count == 1;
        if (searches > 0 && !synced && (dropout_at < 0 || searches < dropout_at)) begin
          plant_errors(chans[c].plant, phase_error, freq_error, code_error);
          if (abs_real(fold_costas(phase_error)) > worst_search) begin
            worst_search = abs_real(fold_costas(phase_error));
          end
        end
        if (synced) begin
          after_sync++;
          dumps_since_bit++;
          if (phase % n != 0) begin
            fail($sformatf("N = %0d, dump %0d: boundary %0d periods after a bit edge", n, k,
                           phase));
          end
          if (int'(status[31:24]) != last_count) begin
            if (phase != 0) fail($sformatf("N = %0d: bit reported off the edge", n));
            if (bits_seen > 0 && dumps_since_bit != 20 / n) begin
              fail($sformatf("N = %0d: a bit after %0d dumps, expected %0d", n, dumps_since_bit,
                             20 / n));
            end
            if (!status[20]) fail($sformatf("N = %0d: bit %0d not valid", n, bits_seen));
            if (polarity < 0) polarity = int'(status[19]) ^ plant_last_bit(chans[c].plant);
            if ((int'(status[19]) ^ plant_last_bit(chans[c].plant)) != polarity) begin
              fail($sformatf("N = %0d: bit %0d is %0d, the satellite sent %0d", n, bits_seen,
                             status[19], plant_last_bit(chans[c].plant) ^ polarity));
            end
            bits_seen++;
            dumps_since_bit = 0;
            last_count = int'(status[31:24]);
          end
        end else if (status[18]) begin
          synced = 1'b1;
          last_count = int'(status[31:24]);
          $display("  N = %0d, bit edge %0d periods after the first boundary: sync after %0d dumps, %0d of them search dumps",
                   n, offset, k + 1, searches);
        end
      end
      if (lock_dumps > 0) begin
        $display("  N = %0d, %0.0f dB-Hz, tap shift %0d: PLL lock on %0d of %0d one-period search dumps after 2 N within 0.05 cycle",
                 n, cn0, tap_shift, search_locked, search_seen);
        if ((!synced && search_seen < lock_dumps) || search_locked < search_seen * 95 / 100) begin
          fail($sformatf("N = %0d at %0.0f dB-Hz: lock not held through the edge search", n, cn0));
        end
      end
      if (dropout_at >= 0 && restore_at < 0) fail($sformatf("N = %0d: the phase step did not end the search", n));
      if (abort_limit >= 0) begin
        $display("  N = %0d, %0.0f dB-Hz: the search was given up %0d times before sync", n, cn0,
                 aborts);
        if (aborts > abort_limit) fail($sformatf("N = %0d at %0.0f dB-Hz: the search restarts", n, cn0));
      end
      if (!need_sync) return;
      if (!synced) fail($sformatf("N = %0d: no bit sync", n));
      if (n > 1 && searches == 0) fail($sformatf("N = %0d: no one-period search", n));
      if (rate != 0.0) begin
        $display("  N = %0d, %0.1f Hz/s: worst phase error from the first search dump to sync %f cycles",
                 n, rate, worst_search);
        if (worst_search > 0.1) fail($sformatf("N = %0d: carrier lost in the edge search", n));
      end
      if (bits_seen < 12) fail($sformatf("N = %0d: %0d bits after sync", n, bits_seen));
    endtask

    // C/N0 windows on bit-aligned integrations. At 50 dB-Hz with N = 20 and tap shift 5 the
    // noise is 1/4000 of the envelope's square, and at 30 dB-Hz with N = 1 a window of 256
    // updates must still hold a bounded estimate. With N = 4 and a sync threshold of 15 the
    // edge search outlasts a window, so the first estimates come from its one-period
    // integrations, and no window may hold 4-period integrations that straddle a bit edge.
    // Every window must lie within four spreads of the specification's bias, and the mean of
    // the full-integration windows within 0.3 dB (0.6 dB at 30 dB-Hz) plus three standard
    // errors of the mean. At 50 dB-Hz the spread of 8 windows must also be 0.3 to 2.5 times the
    // specification's, because a noise term that collapses gives the same reading every time.
    task automatic test_cn0_windows();
      cn0_window_run(56, 20, 5, 8, 50.0, 8, -0.01, 1.13, 0.03, 0.38, 1'b0, 1'b1);
      cn0_window_run(57, 1, 0, 8, 30.0, 5, -0.18, 1.94, -0.18, 1.94, 1'b0, 1'b0);
      cn0_window_run(58, 4, 2, 15, 45.0, 3, 0.01, 0.79, -0.02, 0.40, 1'b1, 1'b0);
      // an invalid dump every 100 ms leaves the window to fill
      cn0_window_run(59, 1, 0, 8, 45.0, 3, -0.01, 0.41, -0.01, 0.41, 1'b0, 1'b0, 100);
    endtask

    task automatic cn0_window_run(int c, int n, int tap_shift, int threshold, real cn0, int windows,
                                  real bias, real spread, real search_bias, real search_spread,
                                  bit search_first, bit check_spread, int invalid_every = 0);
      loop_setting_t g;
      int channels[$];
      logic [63:0] status;
      logic [15:0] last;
      int full;
      int searched;
      real sum;
      real square;
      real error;
      real limit;
      real sample_spread;
      channels.push_back(c);
      g = tracking_setting();
      g.t = 0.001 * n;
      g.tap_shift = tap_shift;
      g.sync_threshold = threshold;
      g.pll_bn = (n >= 10) ? 100.0 / n : 15.0;
      g.dll_bn = (n >= 10) ? 0.5 : 1.0;
      load_profile(4, make_profile(g));
      setup_channels(channels, 1'b1, 1'b0);
      chans[c].profile = 4;
      chans[c].int_periods = n;
      make_plant(c, -1200.0 + 300.0 * n, 2.0, 0.05, cn0);
      plant_periods(chans[c].plant, period_samples, 20, int'(rnd() % 20));
      push(init_item(c));
      last = '0;
      full = 0;
      searched = 0;
      sum = 0.0;
      square = 0.0;
      for (int k = 0; k < 4000 && full < windows; k++) begin
        if (invalid_every > 0 && k % invalid_every == invalid_every - 1) begin
          int count;
          count = command_count[c];
          push(dump_item(c, 8'h01, plant_period_taps(c)));
          while (command_count[c] == count) @(posedge clk);
        end else begin
          closed_period_step(c);
        end
        push(meas_item(c));
        drain();
        status = last_status[c];
        if (status[15:0] == last) continue;
        last = status[15:0];
        error = real'(status[15:0]) / 256.0 - cn0;
        // before sync with N > 1 only the edge search's one-period integrations fill windows
        if (n > 1 && !status[18]) begin
          searched++;
          if (abs_real(error - search_bias) > 4.0 * search_spread) begin
            fail($sformatf("N = %0d at %0.1f dB-Hz: edge-search window off by %f dB", n, cn0, error));
          end
        end else begin
          if (search_first && searched == 0) begin
            fail($sformatf("N = %0d: no C/N0 from the edge search before sync", n));
          end
          full++;
          sum += error;
          square += error * error;
          if (abs_real(error - bias) > 4.0 * spread) begin
            fail($sformatf("N = %0d at %0.1f dB-Hz: window off by %f dB", n, cn0, error));
          end
        end
      end
      limit = (cn0 < 32.5 ? 0.6 : 0.3) + 3.0 * spread / $sqrt(real'(windows));
      $display("  N = %0d, tap shift %0d at %0.1f dB-Hz: %0d edge-search windows, mean error %f dB over %0d windows, bound %f",
               n, tap_shift, cn0, searched, full > 0 ? sum / full : 0.0, full, limit);
      if (full < windows) fail($sformatf("N = %0d: %0d C/N0 windows, expected %0d", n, full, windows));
      else if (abs_real(sum / full) > limit) fail($sformatf("N = %0d at %0.1f dB-Hz: mean C/N0 error %f dB", n, cn0, sum / full));
      if (check_spread && full > 1) begin
        sample_spread = $sqrt((square - sum * sum / full) / (full - 1));
        $display("  N = %0d at %0.1f dB-Hz: spread of the windows %f dB", n, cn0, sample_spread);
        if (sample_spread < 0.3 * spread || sample_spread > 2.5 * spread) begin
          fail($sformatf("N = %0d at %0.1f dB-Hz: spread of the windows %f dB, the specification gives %f",
                         n, cn0, sample_spread, spread));
        end
      end
    endtask

    // one closed-loop dump of a plant in period mode
    task automatic closed_period_step(int c);
      int count;
      count = command_count[c];
      push(dump_item(c, 8'h00, plant_period_taps(c)));
      while (command_count[c] == count) @(posedge clk);
      if (last_command[c].has_command) begin
        chans[c].carrier_rate = last_command[c].carrier_rate;
        chans[c].code_rate = last_command[c].code_rate;
        plant_nco(chans[c].plant, last_command[c].carrier_rate, last_command[c].code_rate, 2);
      end
    endtask

    // A dump whose period index does not follow the last one clears the bit position, the
    // histogram, sync, the edge and the data-bit fields, and sync must then start again.
    task automatic test_discontinuity();
      int channels[$] = '{47};
      mgb_loop_cmd_t got;
      logic [63:0] status;
      load_tuned_profiles();
      load_profile(6, bit_profile(4, 2));
      setup_channels(channels, 1'b1, 1'b0);
      chans[47].profile = 6;
      push(init_item(47));
      for (int k = 0; k < 11; k++) begin
        dump_and_wait(47, 8'h00, prompt_taps(early_sign(k) * 100_000, 0), got);
      end
      read_status(47, status);
      check_bits(47, "before the gap", status, 2, 1, 1'b0, 1'b1);
      // one sign change at position 3 counts in the histogram before the gap
      dump_and_wait(47, 8'h00, prompt_taps(-100_000, 0), got);
      chans[47].period_index += PeriodIndexWidth'(5);
      dump_and_wait(47, 8'h00, prompt_taps(-100_000, 0), got);
      read_status(47, status);
      if (status[18] || status[44:40] != 0 || status[36:32] != 0 || status[31:24] != 0 ||
          status[19] || status[20]) begin
        fail($sformatf("after the gap: sync %0d edge %0d position %0d bits %0d data %0d valid %0d",
                       status[18], status[44:40], status[36:32], status[31:24], status[19],
                       status[20]));
      end
      // with the histogram cleared, one more change is not enough for H = 2
      dump_and_wait(47, 8'h00, prompt_taps(100_000, 0), got);
      read_status(47, status);
      if (status[18]) fail("sync from a histogram bin that the gap should have cleared");
      if (status[36:32] != 1) fail($sformatf("position %0d one dump after the gap", status[36:32]));
    endtask

    // Pull-in from the edge of the acquisition grid (half a 500 Hz bin, a quarter chip) at
    // 40 dB-Hz with data bits, on the specification's pull-in profile (whole-cycle FLL on a window
    // of 8 pairs, gated by the PLL lock) with the second- and the third-order PLL. The PLL lock
    // must come within the specification's bound (1 s and 2.5 s), hold for 100 updates, and hold
    // after a switch to the tracking profile, which restarts the filters from the current rates.
    task automatic test_pull_in_edge();
      int channels[$] = '{60, 61, 62, 63};
      real starts[4] = '{240.0, -250.0, 250.0, -240.0};
      for (int k = 0; k < 4; k++) begin
        pull_in_run(channels[k], k >= 2, starts[k], (k % 2 == 0) ? 0.25 : -0.25);
      end
    endtask

    function mgb_loop_profile_t pull_in_edge_profile(bit third, bit pull);
      loop_setting_t g;
      mgb_loop_profile_t words;
      g = tracking_setting();
      if (third) begin
        g.pll_bn = 18.0;
        g.third_order = 1'b1;
      end
      g.fll_bn = pull ? 10.0 : 0.0;
      g.dll_bn = 2.0;
      words = make_profile(g);
      if (pull) begin
        words.word[4][24] = 1'b1;
        words.word[4][25] = 1'b1;
        words.word[4][28:26] = 3'd3;
      end
      return words;
    endfunction

    task automatic pull_in_run(int c, bit third, real start_hz, real code_error);
      int channels[$];
      logic [63:0] status;
      real phase, freq, code;
      real worst_phase, freq_sum;
      int locked_at;
      int limit;
      int held;
      channels.push_back(c);
      limit = third ? 2500 : 1000;
      load_profile(4, pull_in_edge_profile(third, 1'b1));
      load_profile(5, pull_in_edge_profile(third, 1'b0));
      setup_channels(channels, 1'b1, 1'b0);
      chans[c].profile = 4;
      make_plant(c, third ? 500.0 : 900.0, start_hz, code_error, 40.0);
      push(init_item(c));
      locked_at = -1;
      held = 0;
      for (int k = 0; k < limit + 100 && held < 100; k++) begin
        closed_step(c);
        read_status(c, status);
        plant_errors(chans[c].plant, phase, freq, code);
        if (status[16] && abs_real(fold_costas(phase)) < 0.15) begin
          if (locked_at < 0) locked_at = k;
          held++;
        end else begin
          locked_at = -1;
          held = 0;
        end
      end
      $display("  channel %0d, %s order from %0.0f Hz and %0.2f chip: lasting PLL lock from update %0d",
               c, third ? "third" : "second", start_hz, code_error, locked_at);
      if (held < 100 || locked_at > limit) begin
        fail($sformatf("channel %0d: no lasting PLL lock within %0d updates", c, limit));
        return;
      end

      // the switch to tracking restarts the filters from the rates in force
      chans[c].generation++;
      chans[c].profile = 5;
      push(init_item(c));
      worst_phase = 0.0;
      freq_sum = 0.0;
      for (int k = 0; k < 400; k++) begin
        closed_step(c);
        plant_errors(chans[c].plant, phase, freq, code);
        if (k >= 100) begin
          if (abs_real(fold_costas(phase)) > worst_phase) worst_phase = abs_real(fold_costas(phase));
          freq_sum += freq;
        end
      end
      read_status(c, status);
      $display("  channel %0d after the switch: worst phase %f cycles, mean frequency %f Hz, PLL lock %0d",
               c, worst_phase, freq_sum / 300.0, status[16]);
      if (!status[16] || worst_phase > 0.2 || abs_real(freq_sum / 300.0) > 2.0) begin
        fail($sformatf("channel %0d: lock not held after the switch to tracking", c));
      end
    endtask

    // software loops by host commands, then a switch to hardware loops from the current rates
    task automatic test_mode_switch();
      bit locked;
      taps_t t;
      int channels[$] = '{30};
      load_tuned_profiles();
      setup_channels(channels, 1'b0, 1'b1);
      chans[30].profile = pull_in_profile;
      make_plant(30, 1500.0, 3.0, 0.05, 45.0);
      push(init_item(30));
      for (int k = 0; k < 30; k++) begin
        t = plant_taps(30);
        push(dump_item(30, 8'h00, t));
      end
      drain();
      // the change to hardware loops starts the filters from the channel's current rates
      chans[30].generation++;
      chans[30].hw_loop = 1'b1;
      push(init_item(30));
      closed_loop(30, 900, 600, -1, -1, locked);
      if (!locked) fail("no lock after the switch to hardware loops");
      // a dump in flight when the mode changes back keeps its old generation
      t = plant_taps(30);
      push(dump_item(30, 8'h00, t));
      chans[30].generation++;
      chans[30].hw_loop = 1'b0;
      push(event_item(30, EvLoopMode));
      t = plant_taps(30);
      push(dump_item(30, 8'h00, t), 0, 1'b1);
      drain();
    endtask

    task automatic test_random(int unsigned seed_value);
      int channels[$];
      int n;
      n = int'(rnd_range(2, 24));
      for (int k = 0; k < n; k++) channels.push_back(int'(rnd() % Channels));
      for (int p = 0; p < NumProfiles; p++) begin
        load_profile(p, (rnd() % 3 == 0) ? random_profile() : tuned_profile(p));
      end
      setup_channels(channels, 1'b1, rnd() % 4 != 0);
      foreach (channels[k]) chans[channels[k]].hw_loop = rnd() % 4 != 0;
      gap_max = int'(rnd() % 3 == 0 ? rnd_range(1, 60) : 0);
      backpressure_permille = (rnd() % 2 == 0) ? 0 : rnd_range(50, 500);
      meas_often = rnd() % 2 == 0;
      events_often = rnd() % 2 == 0;
      traffic(long_run ? 3000 : 400, channels);
    endtask

    // ---------------------------------------------------------------- bit sync and FLL corners

    // the tracking profile with other bit fields, and a lock fraction of 0 so that the PLL lock
    // flag is set by any prompt with |I| >= |Q|
    function mgb_loop_profile_t bit_profile(int bit_period, int threshold);
      mgb_loop_profile_t words;
      words = profile_for(0);
      words.word[4][7:3] = 5'(bit_period);
      words.word[4][11:8] = 4'(threshold);
      words.word[4][23:18] = 6'd0;
      return words;
    endfunction

    function taps_t prompt_taps(int i, int q);
      taps_t t;
      foreach (t[k]) t[k] = 0;
      t[2] = i / 2;
      t[3] = q / 2;
      t[4] = i;
      t[5] = q;
      t[6] = i / 2;
      t[7] = q / 2;
      return t;
    endfunction

    // one dump, waiting for its command
    task automatic dump_and_wait(int c, logic [7:0] flags, taps_t t, output mgb_loop_cmd_t got);
      int count;
      count = command_count[c];
      push(dump_item(c, flags, t));
      while (command_count[c] == count) @(posedge clk);
      got = last_command[c];
    endtask

    // the loop status that a measurement record of the channel shows now
    task automatic read_status(int c, output logic [63:0] status);
      push(meas_item(c));
      drain();
      status = last_status[c];
    endtask

    function void check_align(int c, int k, mgb_loop_cmd_t got, bit align, int int_count);
      if (got.align != align || (align && int'(got.int_count) != int_count)) begin
        fail($sformatf("channel %0d dump %0d: align %0d int_count %0d, expected align %0d%s", c, k,
                       got.align, got.int_count, align,
                       align ? $sformatf(" int_count %0d", int_count) : ""));
      end
    endfunction

    function void check_bits(int c, string when, logic [63:0] status, int bit_edge, int bit_count,
                             bit data_bit, bit data_valid);
      if (!status[18] || int'(status[44:40]) != bit_edge || int'(status[31:24]) != bit_count ||
          status[19] != data_bit || status[20] != data_valid) begin
        fail($sformatf(
             "channel %0d %s: sync %0d edge %0d bits %0d data %0d valid %0d, expected %s",
             c, when, status[18], status[44:40], status[31:24], status[19], status[20],
             $sformatf("sync 1 edge %0d bits %0d data %0d valid %0d", bit_edge, bit_count,
                       data_bit, data_valid)));
      end
    endfunction

    // Nb = 4, N = 1 and H = 2, with the bits starting at dumps 3, 7, 11 and so on after the
    // loop-init: the first dump has position 0, the sign changes are counted at position 2,
    // and the second of them (dump 7) declares sync with the edge at 2 and int_count 1
    function int early_sign(int k);
      return (((k + 1) / 4) % 2 == 0) ? 1 : -1;
    endfunction

    // The dump that declares bit sync is the first integration of its bit, so its prompt is the
    // first term of the bit sum. Here it outweighs the other three integrations of the bit,
    // which have the other sign, so the first data bit shows whether it was counted.
    task automatic test_sync_first_term();
      int channels[$] = '{44, 45};
      mgb_loop_cmd_t got;
      logic [63:0] status;
      int sign;
      int signs[4];
      load_tuned_profiles();
      load_profile(6, bit_profile(4, 2));
      load_profile(7, bit_profile(2, 2));
      setup_channels(channels, 1'b1, 1'b0);
      chans[44].profile = 6;
      chans[45].profile = 7;
      chans[45].int_periods = 2;

      push(init_item(44));
      for (int k = 0; k < 8; k++) begin
        dump_and_wait(44, 8'h00, prompt_taps(early_sign(k) * 100_000, 0), got);
        check_align(44, k, got, k == 7, 1);
      end
      for (int k = 8; k < 11; k++) begin
        dump_and_wait(44, 8'h00, prompt_taps(-1000, 0), got);
        check_align(44, k, got, 1'b0, 0);
      end
      read_status(44, status);
      check_bits(44, "after the first bit", status, 2, 1, 1'b0, 1'b1);

      // four more bits of random sign, each complete at position 2
      foreach (signs[b]) signs[b] = (rnd() % 2 == 0) ? 1 : -1;
      for (int k = 11; k < 27; k++) begin
        sign = signs[(k - 11) / 4];
        dump_and_wait(44, 8'h00, prompt_taps(sign * int'(rnd_range(20_000, 90_000)), 0), got);
        check_align(44, k, got, 1'b0, 0);
        if ((k - 11) % 4 == 3) begin
          read_status(44, status);
          check_bits(44, $sformatf("after bit %0d", (k - 11) / 4 + 2), status, 2, (k - 11) / 4 + 2,
                     sign < 0, 1'b1);
        end
      end

      // Nb = N = 2: the lock flag is set by the first update, so the channel searches on
      // one-period integrations (align 1, int_count 1). The sign changes at the boundaries of
      // dumps 0 and 2 fill bin 0, dump 3 declares sync with the edge at 0 and, being one period
      // past the edge, realigns with int_count 1. Dump 4 ends on the edge and completes the
      // first bit from the prompts of dumps 3 and 4, and from there every dump is a whole bit.
      push(init_item(45));
      for (int k = 0; k < 4; k++) begin
        dump_and_wait(45, 8'h00, prompt_taps((k == 1 || k == 2) ? 60_000 : -60_000, 0), got);
        check_align(45, k, got, 1'b1, 1);
      end
      dump_and_wait(45, 8'h00, prompt_taps(-10_000, 0), got);
      check_align(45, 4, got, 1'b0, 0);
      read_status(45, status);
      check_bits(45, "after the bit of dumps 3 and 4", status, 0, 1, 1'b1, 1'b1);
      dump_and_wait(45, 8'h00, prompt_taps(20_000, 0), got);
      check_align(45, 5, got, 1'b0, 0);
      read_status(45, status);
      check_bits(45, "after a two-period bit", status, 0, 2, 1'b0, 1'b1);
    endtask

    // Before sync the bad mark stays zero, so short paths during the histogram count leave the
    // first bit valid. Once in sync a short path makes its bit invalid and no other.
    task automatic test_bad_before_sync();
      int channels[$] = '{46};
      mgb_loop_cmd_t got;
      logic [63:0] status;
      logic [7:0] flags;
      load_tuned_profiles();
      load_profile(6, bit_profile(4, 2));
      setup_channels(channels, 1'b1, 1'b0);
      chans[46].profile = 6;

      push(init_item(46));
      for (int k = 0; k < 11; k++) begin
        flags = 8'h00;
        if (k == 1) flags = 8'h01;
        if (k == 5) flags = 8'h03;
        dump_and_wait(46, flags, prompt_taps(((k < 7) ? early_sign(k) : 1) * 100_000, 0), got);
        check_align(46, k, got, k == 7, 1);
      end
      read_status(46, status);
      check_bits(46, "after the first bit", status, 2, 1, 1'b0, 1'b1);

      // an invalid dump in the second bit, none in the third
      for (int k = 11; k < 19; k++) begin
        dump_and_wait(46, (k == 12) ? 8'h01 : 8'h00, prompt_taps(-80_000, 0), got);
        if (k == 14) begin
          read_status(46, status);
          check_bits(46, "after the bit with a short path", status, 2, 2, 1'b1, 1'b0);
        end
      end
      read_status(46, status);
      check_bits(46, "after the next bit", status, 2, 3, 1'b1, 1'b1);
    endtask

    // FLL normalization where CROSS or DOT is exactly -2^n: the one's complement needs one bit
    // fewer than the absolute value, so the shift k and the angle differ between the two
    typedef struct {
      int i_old;
      int q_old;
      int i_new;
      int q_new;
    } prompt_pair_t;

    task automatic test_fll_normalize();
      int channels[$] = '{50};
      mgb_loop_cmd_t got;
      prompt_pair_t pairs[8] = '{
          '{512, 0, 1679, -8192},
          '{512, 0, 1199, -16384},
          '{2048, 0, -1214, -8192},
          '{8, 0, -1959, -524288},
          '{512, 0, -16384, 373},
          '{512, 0, -8192, 1259},
          '{16, 0, -524288, 551},
          '{0, 8, 1959, -524288}
      };
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b0);
      chans[50].profile = pull_in_profile;
      foreach (pairs[p]) begin
        chans[50].generation++;
        push(init_item(50));
        dump_and_wait(50, 8'h00, prompt_taps(pairs[p].i_old, pairs[p].q_old), got);
        drain();
        if (last_results[50][63:48] != 16'd0) begin
          fail($sformatf("pair %0d: FLL result on the first update", p));
        end
        dump_and_wait(50, 8'h00, prompt_taps(pairs[p].i_new, pairs[p].q_new), got);
        drain();
        if (last_results[50][63:48] == 16'd0) fail($sformatf("pair %0d: no FLL result", p));
      end
    endtask


    // ---------------------------------------------------------------- FLL window rules

    // a prompt turning by a fixed advance per integration, 0.1 cycle here
    function taps_t turning_taps(int k);
      real angle;
      angle = 2.0 * 3.14159265358979 * 0.1 * k;
      return prompt_taps(int'(1_000_000.0 * $cos(angle)), int'(1_000_000.0 * $sin(angle)));
    endfunction

    function int fll_result(int c);
      return int'($signed(last_results[c][63:48]));
    endfunction

    function mgb_loop_profile_t window_profile(int window);
      mgb_loop_profile_t words;
      words = pull_in_edge_profile(1'b0, 1'b1);
      words.word[4][28:26] = 3'(window);
      return words;
    endfunction

    // The FLL window keeps its pairs across a short path, so invalid dumps every fifth
    // integration slow the window down but let it end; a write of 1 gives windows of four
    // pairs; lowering the window while one is open ends it at the next pair.
    task automatic test_fll_windows();
      int channels[$] = '{34, 35, 36};
      mgb_loop_cmd_t got;
      int ends;
      int wrong;
      load_tuned_profiles();
      load_profile(4, window_profile(3));
      load_profile(5, window_profile(1));
      load_profile(6, window_profile(4));
      setup_channels(channels, 1'b1, 1'b0);
      chans[34].profile = 4;
      chans[35].profile = 5;
      chans[36].profile = 6;

      // one invalid dump in five: three pairs in five dumps, so a window of 8 every 13 or so
      push(init_item(34));
      ends = 0;
      wrong = 0;
      for (int k = 0; k < 60; k++) begin
        dump_and_wait(34, (k % 5 == 4) ? 8'h01 : 8'h00, turning_taps(k), got);
        drain();
        if (fll_result(34) != 0) begin
          ends++;
          if (fll_result(34) < 6454 || fll_result(34) > 6654) wrong++;
        end
      end
      $display("  one invalid dump in five: %0d FLL window ends in 60 dumps, %0d off the advance",
               ends, wrong);
      if (ends < 3 || wrong != 0) fail("the FLL window does not end under regular invalid dumps");

      // fll_window = 1: the first window ends at the fourth pair, not the second
      push(init_item(35));
      for (int k = 0; k < 9; k++) begin
        dump_and_wait(35, 8'h00, turning_taps(k), got);
        drain();
        if ((fll_result(35) != 0) != (k == 4 || k == 8)) begin
          fail($sformatf("fll_window 1, dump %0d: FLL result %0d", k, fll_result(35)));
        end
      end

      // six pairs of a window of 16, then the window lowered to 4
      push(init_item(36));
      for (int k = 0; k < 7; k++) begin
        dump_and_wait(36, 8'h00, turning_taps(k), got);
        drain();
        if (fll_result(36) != 0) fail($sformatf("window of 16, dump %0d: early FLL result", k));
      end
      load_profile(6, window_profile(2));
      dump_and_wait(36, 8'h00, turning_taps(7), got);
      drain();
      if (fll_result(36) == 0) fail("the open window did not end at the first pair after lowering");
      for (int k = 8; k < 12; k++) begin
        dump_and_wait(36, 8'h00, turning_taps(k), got);
        drain();
        if ((fll_result(36) != 0) != (k == 11)) begin
          fail($sformatf("window of 4, dump %0d: FLL result %0d", k, fll_result(36)));
        end
      end
    endtask

    // ---------------------------------------------------------------- bit profiles

    // sign of the data bit for an integration ending u periods after the first boundary, with
    // the bit edges at u = edge modulo 20 and alternating bits
    function int alternating_sign(int u, int bit_edge);
      int b;
      b = (u - 1 - bit_edge + 400) / 20;
      return (b % 2 == 0) ? 1 : -1;
    endfunction

    // N = 3 does not divide a 20-period bit, so the channel must neither search nor sync. The
    // dump that declares sync realigns even when the PLL lock flag it computes is clear, and
    // with N = 4 the bits then complete on the edge.
    task automatic test_bit_profiles();
      int channels[$] = '{37, 38};
      mgb_loop_cmd_t got;
      logic [63:0] status;
      int u;
      int declared_at;
      int bits;
      load_tuned_profiles();
      load_profile(6, bit_profile(20, 2));
      setup_channels(channels, 1'b1, 1'b0);
      chans[37].profile = 6;
      chans[37].int_periods = 3;
      chans[38].profile = 6;
      chans[38].int_periods = 4;

      push(init_item(37));
      for (int k = 0; k < 60; k++) begin
        dump_and_wait(37, 8'h00, prompt_taps(alternating_sign(3 * k, 10) * 100_000, 0), got);
        check_align(37, k, got, 1'b0, 0);
      end
      read_status(37, status);
      if (status[18] || status[31:24] != 0 || status[20]) begin
        fail($sformatf("N = 3 of a 20-period bit: sync %0d bits %0d valid %0d", status[18],
                       status[31:24], status[20]));
      end

      // edge at position 11: the sign changes are counted in bin 11 by the dumps ending at
      // u = 12 and u = 32. The second completes a lock group of four one-period integrations and
      // declares sync, with a prompt that clears the lock.
      push(init_item(38));
      u = 0;
      declared_at = -1;
      bits = 0;
      for (int k = 0; k < 60; k++) begin
        if (u == 32) begin
          dump_and_wait(38, 8'h00, prompt_taps(alternating_sign(u, 11) * 1000, 4_000_000), got);
        end else begin
          dump_and_wait(38, 8'h00, prompt_taps(alternating_sign(u, 11) * 100_000, 0), got);
        end
        read_status(38, status);
        if (u == 32) begin
          declared_at = k;
          if (!status[18] || status[16]) begin
            fail($sformatf("dump at u = 32: sync %0d PLL lock %0d, expected sync with lock clear",
                           status[18], status[16]));
          end
          check_align(38, k, got, 1'b1, 3);
        end else if (u < 32) begin
          check_align(38, k, got, 1'b1, 1);
        end else begin
          check_align(38, k, got, 1'b0, 0);
          if ((u - 11) % 20 == 0) begin
            bits++;
            check_bits(38, $sformatf("at u = %0d", u), status, 11, bits,
                       alternating_sign(u, 11) < 0, 1'b1);
          end
        end
        u += got.align ? int'(got.int_count) : 4;
      end
      if (bits < 3) fail($sformatf("N = 4 after an unlocked declaration: %0d bits", bits));
    endtask

    // ---------------------------------------------------------------- profile writes

    bit profile_writer_on = 1'b0;
    int profile_writes = 0;

    // single-word writes of random legal values to the given profiles, as the host makes them
    task automatic write_profiles(int allowed[$]);
      mgb_loop_profile_t words;
      mgb_loop_profile_t fresh;
      int p;
      int k;
      while (profile_writer_on) begin
        wait_cycles(int'(rnd_range(1, 30)));
        p = allowed[rnd() % allowed.size()];
        k = int'(rnd() % 8);
        fresh = random_profile();
        words = profiles[p];
        words.word[k] = fresh.word[k];
        load_profile(p, words);
        profile_writes++;
      end
    endtask

    // The specification leaves open when a write to a profile in use takes effect, so only
    // profiles that no hardware-loop channel uses are written here, during traffic on the
    // others. Then one channel moves to a rewritten profile with a loop-init, as a commit does.
    task automatic test_profile_writes();
      int channels[$] = '{8, 17};
      int first_writes[$] = '{2, 3, 4, 5, 6, 7};
      int later_writes[$] = '{1, 2, 3, 4, 5, 7};
      taps_t t;
      load_tuned_profiles();
      setup_channels(channels, 1'b1, 1'b1);
      profile_writes = 0;
      profile_writer_on = 1'b1;
      fork
        write_profiles(first_writes);
      join_none
      traffic(150, channels, 1'b0);
      profile_writer_on = 1'b0;
      wait fork;

      // channel 8 to profile 6 and channel 17 to profile 0, each by a truncated dump and a
      // loop-init, then writes to every profile but 0 and 6
      foreach (channels[k]) begin
        t = plant_taps(channels[k]);
        push(dump_item(channels[k], 8'h04, t), 0, 1'b1);
        chans[channels[k]].generation++;
        chans[channels[k]].profile = (k == 0) ? 6 : 0;
        push(init_item(channels[k]));
      end
      drain();
      profile_writer_on = 1'b1;
      fork
        write_profiles(later_writes);
      join_none
      traffic(150, channels, 1'b0);
      profile_writer_on = 1'b0;
      wait fork;
      if (profile_writes < 100) fail($sformatf("only %0d profile writes", profile_writes));
    endtask

    // ---------------------------------------------------------------- test list

    localparam int NumDirected = 26;
    localparam int RandomTest = 99;
    string test_names[NumDirected] = '{
        "init_dump",
        "flags",
        "records",
        "profiles",
        "back_to_back",
        "hazards",
        "backpressure",
        "random_taps",
        "reset_mid",
        "closed_loop",
        "overflow_pullin",
        "handover",
        "mode_switch",
        "sync_first_term",
        "bad_before_sync",
        "fll_normalize",
        "profile_writes",
        "cn0_phase",
        "realign",
        "discontinuity",
        "pull_in_edge",
        "fll_windows",
        "bit_profiles",
        "search_ramp",
        "search_lock",
        "cn0_windows"
    };
    string only_test = "";

    task automatic dispatch(int id, int unsigned seed_value);
      case (id)
        0: test_init_dump();
        1: test_flags();
        2: test_records();
        3: test_profiles();
        4: test_back_to_back();
        5: test_hazards();
        6: test_backpressure();
        7: test_random_taps();
        8: test_reset_mid();
        9: test_closed_loop();
        10: test_overflow_pullin();
        11: test_handover();
        12: test_mode_switch();
        13: test_sync_first_term();
        14: test_bad_before_sync();
        15: test_fll_normalize();
        16: test_profile_writes();
        17: test_cn0_phase();
        18: test_realign();
        19: test_discontinuity();
        20: test_pull_in_edge();
        21: test_fll_windows();
        22: test_bit_profiles();
        23: test_search_ramp();
        24: test_search_lock();
        25: test_cn0_windows();
        default: test_random(seed_value);
      endcase
    endtask

    function void clear_options();
      gap_max = 0;
      meas_often = 1'b0;
      events_often = 1'b0;
      random_tap_values = 1'b0;
      backpressure_permille = 0;
      offer_in_reset = 1'b0;
      worst_latency_test = 0;
      foreach (command_count[c]) command_count[c] = 0;
    endfunction

    task automatic run_test(int id, int unsigned seed_value);
      longint unsigned cycles;
      int assertion_errors;
      test_name = (id == RandomTest) ? $sformatf("random_seed%0d", seed_value) : test_names[id];
      seed(seed_value);
      clear_options();
      reset_bench();
      test_errors = 0;
      watchdog_fired = 1'b0;
      watchdog_limit = 3_000_000;
      test_start = cycle;
      records_seen = 0;
      commands_seen = 0;
      assertion_errors = tb_error_count();
      fork
        begin
          dispatch(id, seed_value);
        end
        begin
          while (cycle - test_start < watchdog_limit) @(posedge clk);
          watchdog_fired = 1'b1;
        end
      join_any
      disable fork;
      cycles = cycle - test_start;
      if (watchdog_fired) fail($sformatf("cycle watchdog expired after %0d cycles", watchdog_limit));
      assertion_errors = tb_error_count() - assertion_errors;
      if (assertion_errors != 0) fail($sformatf("%0d assertion failures", assertion_errors));
      if (records_seen == 0 && commands_seen == 0) fail("no output seen");
      if (test_errors == 0) begin
        total_passed++;
        $display("PASS %s (%0d cycles, %0d records, %0d commands, worst command latency %0d)",
                 test_name, cycles, records_seen, commands_seen, worst_latency_test);
      end else begin
        total_failed++;
        $display("FAIL %s (%0d errors, %0d cycles)", test_name, test_errors, cycles);
      end
    endtask

    task main();
      int unsigned random_seeds;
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
      $display("worst dump-to-command latency %0d cycles (limit %0d)", worst_latency, CommandLimit);
      foreach (worst_spacing[key]) $display("worst accept spacing %s: %0d cycles", key,
                                            worst_spacing[key]);
      $display("%0d passed, %0d failed", total_passed, total_failed);
      tb_exit((total_failed == 0 && total_passed > 0) ? 0 : 1);
    endtask
