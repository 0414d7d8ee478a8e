// Drivers, record checker and helpers of the correlator testbench

    function int unsigned rnd();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 17;
      rng_state ^= rng_state << 5;
      return rng_state;
    endfunction

    function int unsigned rnd_range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + (rnd() % (high - low + 1));
    endfunction

    function longint unsigned rnd64();
      return {rnd(), rnd()};
    endfunction

    function void seed(int unsigned value);
      rng_state = value ^ 32'h9e37_79b9;
      if (rng_state == 0) rng_state = 1;
      ring_rng_state = value ^ 32'h7f4a_7c15;
      if (ring_rng_state == 0) ring_rng_state = 1;
      loop_rng_state = value ^ 32'h5bd1_e995;
      if (loop_rng_state == 0) loop_rng_state = 1;
      void'(rnd());
    endfunction

    function void fail(string text);
      test_errors++;
      if (test_errors <= 12 || verbose) $display("  ERROR @%0d: %s", cycle, text);
      else if (test_errors == 13)
        $display("  (further errors of this test not printed, +verbose prints all)");
    endfunction

    function int unsigned loop_rnd();
      loop_rng_state ^= loop_rng_state << 13;
      loop_rng_state ^= loop_rng_state >> 17;
      loop_rng_state ^= loop_rng_state << 5;
      return loop_rng_state;
    endfunction

    // ---------------------------------------------------------------- loop items

    // Loop-init items must match the accepted commit of their channel, come once per applied
    // commit and ahead of its commit-applied event, and every record item carries the loop
    // fields of the configuration its channel runs on.
    function void check_item(mgb_loop_item_t it);
      mgb_record_t r;
      mgb_chan_cfg_t cfg;
      mgb_event_e code;
      int c;
      r = it.rec.record;
      c = int'(r.header.channel);
      if (it.kind == LoopItemInit) begin
        loop_inits_seen++;
        if (verbose)
          $display("  @%0d loop-init ch %0d gen %0d hw %b profile %0d periods %0d rates %08x %08x",
                   cycle, c, r.header.generation, it.hw_loop, it.profile, it.int_periods,
                   it.carrier_rate, it.code_rate);
        if (init_open[c]) fail($sformatf("second loop-init of channel %0d in one visit", c));
        init_open[c] = 1'b1;
        init_generation[c] = r.header.generation;
        if (r.beat1 != 0 || r.beat2 != 0 || r.beat3 != 0 || r.beat7 != 0 || r.header.flags != 0)
          fail($sformatf("loop-init of channel %0d carries record fields: %s", c, describe(r)));
        if (!commit_waiting[c] && mode_waiting[c] && mode_waiting_hw[c]) begin
          // a change to hardware loops; its rates are checked by the test
          if (!it.hw_loop || !running_cfg_known[c] ||
              it.profile !== running_cfg[c].loop_profile ||
              it.int_periods !== running_cfg[c].int_periods)
            fail($sformatf("loop-init of channel %0d on a mode change: hw %b profile %0d periods %0d",
                           c, it.hw_loop, it.profile, it.int_periods));
          return;
        end
        if (!commit_waiting[c]) begin
          fail($sformatf("loop-init of channel %0d without an accepted commit or mode change", c));
          return;
        end
        cfg = commit_waiting_req[c].cfg;
        if (mode_waiting[c]) cfg.loop_mode = mode_waiting_hw[c];
        if (it.hw_loop !== cfg.loop_mode || it.profile !== cfg.loop_profile ||
            it.int_periods !== cfg.int_periods ||
            it.carrier_rate !== commit_waiting_req[c].track.carrier_rate ||
            it.code_rate !== commit_waiting_req[c].track.code_rate) begin
          fail($sformatf(
               "loop-init of channel %0d: hw %b profile %0d periods %0d rates %08x %08x, commit has %b %0d %0d %08x %08x",
               c, it.hw_loop, it.profile, it.int_periods, it.carrier_rate, it.code_rate,
               cfg.loop_mode, cfg.loop_profile, cfg.int_periods,
               commit_waiting_req[c].track.carrier_rate, commit_waiting_req[c].track.code_rate));
        end
        return;
      end

      if (it.rec.ring == RingDump || it.rec.ring == RingMeas) begin
        // the items of a commit's visit after its truncated dump run on the committed configuration
        if (init_open[c] && !(it.rec.ring == RingDump && r.header.flags[DumpFlagTruncated]))
          cfg = commit_waiting_req[c].cfg;
        else if (running_cfg_known[c]) cfg = running_cfg[c];
        else return;
        // the mode of the visit that applies a pending change is settled by its event
        if (mode_waiting[c]) cfg.loop_mode = it.hw_loop;
        if (it.hw_loop !== cfg.loop_mode || it.profile !== cfg.loop_profile ||
            it.int_periods !== cfg.int_periods) begin
          fail($sformatf("%s item of channel %0d: hw %b profile %0d periods %0d, configured %b %0d %0d",
                         it.rec.ring.name(), c, it.hw_loop, it.profile, it.int_periods,
                         cfg.loop_mode, cfg.loop_profile, cfg.int_periods));
        end
        if (it.rec.ring == RingMeas && {it.code_rate, it.carrier_rate} !== r.beat3) begin
          fail($sformatf("measurement item of channel %0d: rates %08x %08x, record %016x", c,
                         it.carrier_rate, it.code_rate, r.beat3));
        end
        return;
      end

      code = mgb_event_e'(r.beat2[7:0]);
      case (code)
        EvCommitApplied: begin
          last_commit_block[c] = r.beat1;
          if (!init_open[c]) begin
            fail($sformatf("commit of channel %0d applied without a loop-init item", c));
          end else if (init_generation[c] != r.header.generation && !mode_waiting[c]) begin
            fail($sformatf("loop-init of channel %0d has generation %0d, commit applied with %0d",
                           c, init_generation[c], r.header.generation));
          end
          init_open[c] = 1'b0;
          if (commit_waiting[c]) begin
            running_cfg[c] = commit_waiting_req[c].cfg;
            running_cfg_known[c] = 1'b1;
          end
          next_commit(c);
        end
        EvCommitLate, EvCommitCancelled: next_commit(c);
        EvLoopMode: begin
          if (!mode_waiting[c]) fail($sformatf("loop-mode event of channel %0d with no change pending", c));
          mode_waiting[c] = 1'b0;
          if (!r.header.flags[EventFlagFrontEnd]) begin
            if (running_cfg_known[c]) running_cfg[c].loop_mode = r.beat3[0];
            if (r.beat3[0] && init_open[c]) begin
              if (init_generation[c] != r.header.generation)
                fail($sformatf("loop-init of channel %0d has generation %0d, mode changed with %0d",
                               c, init_generation[c], r.header.generation));
              init_open[c] = 1'b0;
            end else if (r.beat3[0] && last_commit_block[c] != r.beat1) begin
              fail($sformatf("change of channel %0d to hardware loops without a loop-init item", c));
            end
          end
        end
        default: ;
      endcase
    endfunction

    // Stand-in for the loop engine in the tests without the model: every dump item with hw_loop
    // set gets one command within loop_delay_max cycles, with new rates after a valid dump and
    // none after an invalid or truncated one.
    function void loop_stand_in(mgb_loop_item_t it);
      mgb_record_t r;
      scheduled_cmd_t entry;
      int c;
      int unsigned delay;
      taken_item_t held;
      held.item  = it;
      held.cycle = cycle;
      free_items.push_back(held);
      r = it.rec.record;
      c = int'(r.header.channel);
      if (it.kind == LoopItemRecord && it.rec.ring == RingMeas) begin
        check_free_rates(c, r.beat1 >> BlockOffsetWidth, r.beat3);
        check_free_meas(c, r);
      end
      if (it.kind == LoopItemRecord && it.rec.ring == RingDump &&
          !r.header.flags[DumpFlagTruncated])
        check_free_rates(c, r.beat1 >> BlockOffsetWidth, {it.code_rate, it.carrier_rate});
      if (it.kind != LoopItemRecord || it.rec.ring != RingDump || !it.hw_loop) return;
      hw_dumps_seen[c]++;
      delay = loop_delay_fixed ? loop_delay_max : 1 + loop_rnd() % loop_delay_max;
      entry.due = cycle + delay;
      entry.cmd = '0;
      entry.cmd.channel = ChannelWidth'(c);
      entry.cmd.generation = r.header.generation;
      entry.cmd.has_command = !r.header.flags[DumpFlagInvalid] && !r.header.flags[DumpFlagTruncated];
      if (entry.cmd.has_command) begin
        loop_cmds_sent[c]++;
        entry.cmd.carrier_rate = it.carrier_rate + loop_carrier_step;
        entry.cmd.code_rate = it.code_rate + loop_code_step;
        entry.cmd.align = loop_align[c];
        entry.cmd.int_count = loop_align_count[c];
        rate_check_block[c] = r.beat1 >> BlockOffsetWidth;
        rate_check_open[c] = (rate_check_block[c] + 1 != commit_block[c]);
        rate_check_rates[c] = {entry.cmd.code_rate, entry.cmd.carrier_rate};
        if (loop_align[c]) begin
          align_check_open[c] = 1'b1;
          align_check_block[c] = rate_check_block[c];
          align_check_count[c] = loop_align_count[c];
          loop_align[c] = 1'b0;
        end
      end
      scheduled_cmds.push_back(entry);
    endfunction

    // A command applies from the first block after its dump, and a realignment sets int_count
    // from that block's first sample, which the measurements at offset 0 show.
    function void check_free_rates(int c, longint unsigned block, logic [63:0] rates);
      if (rate_check_open[c] && block > rate_check_block[c]) begin
        rate_check_open[c] = 1'b0;
        rate_checks_done++;
        if (block != rate_check_block[c] + 1)
          fail($sformatf("channel %0d seen first in block %0d after its dump in block %0d", c,
                         block, rate_check_block[c]));
        if (rates != rate_check_rates[c])
          fail($sformatf("channel %0d block %0d runs at rates %016x, its command set %016x", c,
                         block, rates, rate_check_rates[c]));
      end
    endfunction

    function void check_free_meas(int c, mgb_record_t r);
      longint unsigned block;
      block = r.beat1 >> BlockOffsetWidth;
      if (align_check_open[c] && block > align_check_block[c]) begin
        align_check_open[c] = 1'b0;
        if (r.beat1[BlockOffsetWidth-1:0] != 0) begin
          fail("realignment check needs measurements on sample 0");
        end else if (r.beat5[23:16] != align_check_count[c] &&
                     r.beat5[23:16] != ((align_check_count[c] == 1) ? 8'd3 :
                                        align_check_count[c] - 1'b1)) begin
          // an epoch on sample 0 itself may have counted once already
          fail($sformatf("channel %0d block %0d measures int_count %0d after a realignment to %0d",
                         c, block, r.beat5[23:16], align_check_count[c]));
        end else begin
          align_checks_done++;
        end
      end
    endfunction

    function void check_items_end();
      for (int c = 0; c < Channels; c++) begin
        if (init_open[c]) fail($sformatf("loop-init of channel %0d never followed by its commit", c));
      end
    endfunction

    function int unsigned ring_rnd();
      ring_rng_state ^= ring_rng_state << 13;
      ring_rng_state ^= ring_rng_state >> 17;
      ring_rng_state ^= ring_rng_state << 5;
      return ring_rng_state;
    endfunction

    function string describe(mgb_record_t r);
      string text;
      text = $sformatf(
          "type %0d ch %0d flags %02x gen %0d | %016x %016x %016x %016x %016x %016x %016x",
          r.header.rec_type,
          r.header.channel,
          r.header.flags,
          r.header.generation,
          r.beat1,
          r.beat2,
          r.beat3,
          r.beat4,
          r.beat5,
          r.beat6,
          r.beat7
      );
      return text;
    endfunction

    function int rank_of(mgb_ring_e ring);
      case (ring)
        RingDump: return 0;
        RingMeas: return 1;
        default:  return 2;
      endcase
    endfunction

    function void note_visit(mgb_ring_e ring, mgb_expect_t item);
      string key;
      if (item.channel < 0) return;
      key = $sformatf("%0d/%0d", item.group, item.channel);
      if (rank_of_visit.exists(key) && rank_of_visit[key] > rank_of(ring)) begin
        fail($sformatf(
             "record order within the visit of channel %0d: %s after a later kind",
             item.channel,
             ring.name()
             ));
      end
      if (!rank_of_visit.exists(key) || rank_of_visit[key] < rank_of(ring)) begin
        rank_of_visit[key] = rank_of(ring);
      end
    endfunction

    // events that another unit may own are checked for content, not required
    function bit optional_event(mgb_record_t got);
      mgb_event_e code;
      code = mgb_event_e'(got.beat2[7:0]);
      if (code == EvBlockLost) begin
        optional_lost_events++;
        if (!lost_blocks_given.exists(
                got.beat1
            ) || got.header.channel != 0 || got.header.flags != 0 || got.beat3 != 0) begin
          fail($sformatf("block-lost event does not match a lost block: %s", describe(got)));
        end
        return 1;
      end
      if (code == EvEpochCancelled) begin
        optional_epoch_events++;
        if (restart_markers_given == 0 || got.beat1 != 0 || got.header.flags != 8'h02) begin
          fail($sformatf("epoch-off event without a restart or with wrong fields: %s", describe(got)
               ));
        end
        return 1;
      end
      return 0;
    endfunction

    // carrier_rate and code_rate are the loop fields of the record's item
    function void check_record(mgb_rec_item_t item, logic [CarrierRateWidth-1:0] carrier_rate,
                               logic [CodeRateWidth-1:0] code_rate);
      mgb_record_t got;
      mgb_expect_t expected;
      mgb_expect_t head;
      bit found;
      int position;

      records_seen++;
      got = item.record;
      if (verbose) $display("  @%0d rec %s: %s", cycle, item.ring.name(), describe(got));
      got.header.sequence_number = '0;

      if ((item.ring == RingDump && got.header.rec_type != RecDump) ||
          (item.ring == RingMeas && got.header.rec_type != RecMeas) ||
          (item.ring == RingEvent && got.header.rec_type != RecEvent)) begin
        fail($sformatf("record type %0d on ring %s", got.header.rec_type, item.ring.name()));
      end

      if (item.ring == RingMeas) last_meas_index[got.header.channel] = got.beat1;
      if (item.ring == RingDump || item.ring == RingMeas) begin
        if (!model.pop(item.ring, expected)) begin
          fail($sformatf("unexpected %s record: %s", item.ring.name(), describe(got)));
          return;
        end
        if (expected.record != got) begin
          fail($sformatf(
               "%s record differs\n    expected %s\n    seen     %s",
               item.ring.name(),
               describe(
                   expected.record
               ),
               describe(
                   got
               )
               ));
        end else begin
          note_visit(item.ring, expected);
        end
        // a truncated dump carries the rates in force before its commit, any other dump the
        // visit's rates
        if (expected.rates_known) begin
          dump_rates_checked++;
          if (got.header.flags[DumpFlagTruncated]) truncated_rates_checked++;
        end
        if (expected.rates_known &&
            (carrier_rate !== expected.carrier_rate || code_rate !== expected.code_rate)) begin
          fail($sformatf(
               "%s dump item of channel %0d: rates %08x %08x, expected %08x %08x",
               got.header.flags[DumpFlagTruncated] ? "truncated" : "boundary",
               got.header.channel, carrier_rate, code_rate, expected.carrier_rate,
               expected.code_rate));
        end
        return;
      end

      if (item.ring != RingEvent) begin
        fail($sformatf("record on unknown ring %0d", item.ring));
        return;
      end
      if (optional_event(got)) return;

      // events of one block step may come in any order
      if (!model.peek(RingEvent, 0, head)) begin
        fail($sformatf("unexpected event: %s", describe(got)));
        return;
      end
      found = 1'b0;
      position = 0;
      while (!found && model.peek(
          RingEvent, position, expected
      ) && expected.group == head.group) begin
        if (expected.record == got) found = 1'b1;
        else position++;
      end
      if (!found) begin
        // report against the event of the same code and channel, and consume it, so one
        // wrong field does not shift every later comparison
        position = 0;
        while (!found && model.peek(
            RingEvent, position, expected
        ) && expected.group == head.group) begin
          if (expected.record.beat2 == got.beat2 && expected.record.header.channel == got.header.channel) begin
            found = 1'b1;
          end else begin
            position++;
          end
        end
        if (found) begin
          fail($sformatf(
               "event differs\n    expected %s\n    seen     %s",
               describe(
                   expected.record
               ),
               describe(
                   got
               )
               ));
        end else begin
          fail($sformatf(
               "unexpected event\n    next expected %s\n    seen          %s",
               describe(
                   head.record
               ),
               describe(
                   got
               )
               ));
          return;
        end
      end
      void'(model.remove(RingEvent, position));
      note_visit(RingEvent, expected);
    endfunction

    // records wait for the model's replay while it is deferred
    function void take_record(mgb_rec_item_t item, logic [CarrierRateWidth-1:0] carrier_rate,
                              logic [CodeRateWidth-1:0] code_rate);
      deferred_record_t held;
      if (model_off) begin
        records_seen++;
        if (verbose) $display("  @%0d rec %s: %s", cycle, item.ring.name(), describe(item.record));
        return;
      end
      if (defer_model) begin
        held.item = item;
        held.carrier_rate = carrier_rate;
        held.code_rate = code_rate;
        held.cycle = cycle;
        deferred_records.push_back(held);
      end else begin
        check_record(item, carrier_rate, code_rate);
      end
    endfunction

    // ---------------------------------------------------------------- command accounting

    // Every command answered OK must be applied, dropped stale, cancelled or replaced by a newer
    // OK of its channel. An event is credited to the open command unless a record of the same
    // visit came out before that command was accepted, because the visit had then already read
    // the pending slot and the event belongs to the older command.
    function void accounting_reset();
      cmd_fired.delete();
      commit_fired.delete();
      restart_markers_taken.delete();
      for (int c = 0; c < MaxChannels; c++) begin
        last_commit_fire[c] = 0;
        cmd_open[c] = 1'b0;
        visit_block[c] = -1;
        known_disabled[c] = 1'b1;
        commits_outstanding[c] = 0;
        commit_waiting[c] = 1'b0;
        commit_next_req[c].delete();
        init_open[c] = 1'b0;
        running_cfg_known[c] = 1'b0;
        mode_waiting[c] = 1'b0;
        last_commit_block[c] = '1;
      end
    endfunction

    function void note_commit_fire(mgb_commit_req_t req);
      fired_req_t entry;
      entry.channel = int'(req.channel);
      entry.add = req.op == CommitAdd;
      entry.was_disabled = known_disabled[entry.channel];
      entry.fire_cycle = cycle;
      if (entry.add) begin
        known_disabled[entry.channel] = 1'b0;
        last_commit_fire[entry.channel] = cycle;
        last_commit_req[entry.channel] = req;
      end
      commit_fired.push_back(entry);
    endfunction

    // The channel's commit is settled, and the next accepted one, if any, waits
    function void next_commit(int c);
      commit_waiting[c] = commit_next_req[c].size() != 0;
      if (commit_waiting[c]) commit_waiting_req[c] = commit_next_req[c].pop_front();
    endfunction

    function void note_commit_response(mgb_commit_rsp_t rsp);
      fired_req_t entry;
      if (commit_fired.size() == 0) begin
        fail("commit response without a request");
        return;
      end
      entry = commit_fired.pop_front();
      if (!entry.add) return;
      if (rsp.status == RspOk) begin
        if (commit_waiting[entry.channel]) begin
          commit_next_req[entry.channel].push_back(last_commit_req[entry.channel]);
        end else begin
          commit_waiting[entry.channel] = 1'b1;
          commit_waiting_req[entry.channel] = last_commit_req[entry.channel];
        end
      end
      if (rsp.status == RspOk) commits_outstanding[entry.channel]++;
      else if (commits_outstanding[entry.channel] == 0)
        known_disabled[entry.channel] = entry.was_disabled;
    endfunction

    function void note_command_fire(mgb_cmd_req_t req);
      fired_req_t entry;
      entry.channel = int'(req.channel);
      entry.add = 1'b0;
      entry.was_disabled = known_disabled[entry.channel];
      entry.fire_cycle = cycle;
      cmd_fired.push_back(entry);
    endfunction

    function void note_command_response(mgb_cmd_rsp_t rsp);
      fired_req_t entry;
      int c;
      if (cmd_fired.size() == 0) begin
        fail("command response without a request");
        return;
      end
      entry = cmd_fired.pop_front();
      c = entry.channel;
      if (rsp.status != RspOk) begin
        commands_refused++;
        return;
      end
      commands_ok++;
      if (known_disabled[c] && entry.was_disabled) begin
        fail($sformatf("command to channel %0d accepted at cycle %0d answered OK while disabled",
                       c, entry.fire_cycle));
      end
      if (cmd_open[c]) commands_replaced++;
      cmd_open[c] = 1'b1;
      cmd_open_fire[c] = entry.fire_cycle;
      cmd_open_response[c] = cycle;
    endfunction

    function void release_commit(int c);
      if (commits_outstanding[c] > 0) commits_outstanding[c]--;
    endfunction

    function void account_record(mgb_rec_item_t item);
      mgb_record_t r;
      mgb_event_e code;
      longint unsigned marker;
      int c;
      r = item.record;
      c = int'(r.header.channel);

      // visits
      if (item.ring == RingDump || item.ring == RingMeas) begin
        if (visit_block[c] != longint'(r.beat1 >> 9)) begin
          visit_block[c] = longint'(r.beat1 >> 9);
          visit_first_cycle[c] = cycle;
        end
        return;
      end
      if (item.ring != RingEvent) return;

      code = mgb_event_e'(r.beat2[7:0]);
      case (code)
        EvCommandApplied, EvCommandStale, EvCommandCancelled: begin
          if (!cmd_open[c]) return;
          if (!r.header.flags[EventFlagFrontEnd] && visit_block[c] == longint'(r.beat1) &&
              visit_first_cycle[c] <= cmd_open_fire[c])
            return;
          cmd_open[c] = 1'b0;
          commands_accounted++;
        end
        EvCommitApplied: begin
          release_commit(c);
          if (r.beat3[0]) known_disabled[c] = 1'b0;
          else if (commits_outstanding[c] == 0) known_disabled[c] = 1'b1;
        end
        EvCommitLate, EvCommitCancelled: release_commit(c);
        EvChannelError: begin
          if (commits_outstanding[c] == 0) known_disabled[c] = 1'b1;
        end
        EvFrontEndRestart: begin
          restart_events_seen++;
          restart_event_cycle = cycle;
          if (restart_markers_taken.size() == 0) begin
            fail("restart event without a restart marker");
            marker = cycle;
          end else begin
            marker = restart_markers_taken.pop_front();
          end
          for (int k = 0; k < Channels; k++) begin
            // records trail the engine, so a commit taken after the marker may already have
            // restarted the channel and let a new command in
            if (last_commit_fire[k] > marker) begin
              known_disabled[k] = 1'b0;
              commits_outstanding[k] = 1;
              visit_block[k] = -1;
              continue;
            end
            if (cmd_open[k]) begin
              fail($sformatf(
                   "command of channel %0d answered OK at cycle %0d outlived the restart",
                   k,
                   cmd_open_response[k]
                   ));
            end
            cmd_open[k] = 1'b0;
            visit_block[k] = -1;
            known_disabled[k] = 1'b1;
            commits_outstanding[k] = 0;
          end
        end
        default: ;
      endcase
    endfunction

    // a command still unaccounted at the end must still be waiting in its slot
    function void check_accounting_end();
      for (int c = 0; c < Channels; c++) begin
        if (cmd_open[c] && !chan_status[c].command_pending) begin
          fail($sformatf(
               "command of channel %0d answered OK at cycle %0d vanished unreported",
               c,
               cmd_open_response[c]
               ));
        end
      end
      if (cmd_fired.size() != 0) fail("a command never got its response");
      if (commit_fired.size() != 0) fail("a commit never got its response");
    endfunction

    // the epoch tag the model would give while the model is deferred
    function mgb_block_tag_t race_tag(mgb_block_t blk);
      mgb_block_tag_t tag;
      longint unsigned first;
      tag = '0;
      tag.blk = blk;
      if (blk.kind == BlockRestart) begin
        race_epoch_on = 1'b0;
        return tag;
      end
      if (!race_epoch_on) return tag;
      first = longint'(blk.block) * 512;
      if (race_epoch_next >= first && race_epoch_next < first + 512) begin
        tag.epoch = 1'b1;
        tag.epoch_offset = BlockOffsetWidth'(race_epoch_next - first);
        race_epoch_next += race_epoch_period;
      end else if (race_epoch_next < first) begin
        tag.epoch = 1'b1;
        tag.epoch_late = 1'b1;
        race_epoch_next += race_epoch_period;
      end
      return tag;
    endfunction

    function logic [63:0] make_word();
      if (data_mode == DataConstant) return {8{constant_sample}};
      return {rnd(), rnd()};
    endfunction

    task present(mgb_block_kind_e kind, longint unsigned index);
      mgb_block_t blk;
      mgb_block_tag_t tag;
      int fired;
      int slot;
      logic [63:0] word;

      slot = int'(index % 4);
      blk.kind = kind;
      blk.block = BlockIndexWidth'(index);
      blk.slot = SlotWidth'(slot);
      if (kind == BlockRestart) begin
        blk.block = '0;
        blk.slot  = '0;
      end

      if (kind == BlockReady && data_mode == DataConstant) begin
        // constant data needs no write cycles, which keeps long runs short
        while (slot_busy[slot]) @(negedge clk);
        for (int w = 0; w < 64; w++) begin
          word = make_word();
          ring_mem[slot*64+w] = word;
          model.put_word(index * 64 + longint'(w), word);
        end
        slot_busy[slot] = 1'b1;
      end else if (kind == BlockReady) begin
        while (slot_busy[slot]) @(negedge clk);
        for (int w = 0; w < 64; w++) begin
          @(negedge clk);
          ring_writing = 1'b1;
          word = make_word();
          ring_mem[slot*64+w] = word;
          model.put_word(index * 64 + longint'(w), word);
        end
        @(negedge clk);
        ring_writing = 1'b0;
        slot_busy[slot] = 1'b1;
      end else if (kind == BlockLost) begin
        lost_slot_given[slot]++;
        lost_blocks_given[index] = 1;
      end else begin
        restart_markers_given++;
      end

      if (defer_model) begin
        tag = race_tag(blk);
        deferred_tags.push_back(tag);
      end else begin
        tag = model.block(blk);
      end
      if (verbose) begin
        $display("  @%0d block %s %0d epoch %b late %b offset %0d", cycle, kind.name(), index,
                 tag.epoch, tag.epoch_late, tag.epoch_offset);
      end
      fired = block_fire;
      @(negedge clk);
      block_valid = 1'b1;
      block_tag   = tag;
      wait (block_fire != fired);
      @(negedge clk);
      block_valid = 1'b0;
      last_kind   = int'(kind);
      last_block  = index;
      next_block  = (kind == BlockRestart) ? 0 : index + 1;
    endtask

    task run_blocks(int count, int lost_permille = 0);
      for (int k = 0; k < count; k++) begin
        if (lost_permille > 0 && (rnd() % 1000) < lost_permille) present(BlockLost, next_block);
        else present(BlockReady, next_block);
      end
    endtask

    task lose_block();
      present(BlockLost, next_block);
    endtask

    // waits until every presented block has been visited and its records are out
    task settle();
      int quiet;
      quiet = 0;
      while (quiet < 48) begin
        @(negedge clk);
        if (busy || block_valid) quiet = 0;
        else quiet++;
      end
      if (last_kind == int'(BlockReady) || last_kind == int'(BlockLost)) begin
        if (block_index != BlockIndexWidth'(last_block)) begin
          fail($sformatf("block_index_o %0d after block %0d completed", block_index, last_block));
        end
      end
    endtask

    // signal table, driven to the code generator and posted to the model
    task set_signal(int entry, mgb_signal_t s);
      @(negedge clk);
      signals[entry] = s;
      model.set_signal(entry, s);
    endtask

    // The model consumes a commit when its block is presented, the design when the block is
    // visited, so a request that depends on the pending entries waits until both agree.
    task sync_commits(int channel);
      int used;
      int pending;
      mgb_model_channel_t v;
      for (int wait_cycles = 0;; wait_cycles++) begin
        v = model.channel(channel);
        pending = 0;
        for (int c = 0; c < Channels; c++) pending += int'(model.channel(c).commit_pending);
        used = 0;
        for (int e = 0; e < Commits; e++) used += int'(commit_used[e]);
        if (used == pending &&
            (channel >= Channels || chan_status[channel].commit_pending == v.commit_pending))
          break;
        if (wait_cycles == 50_000) begin
          fail($sformatf(
               "pending commits never agree: %0d entries in use, model %0d; channel %0d %b, model %b",
               used,
               pending,
               channel,
               chan_status[channel].commit_pending,
               v.commit_pending
               ));
          break;
        end
        @(negedge clk);
      end
    endtask

    // a command's outcome depends on the channel's enable and pending command, which change only
    // at visits of blocks that carry a commit of the channel or apply its command
    task sync_command(int channel);
      mgb_model_channel_t v;
      for (int wait_cycles = 0;; wait_cycles++) begin
        v = model.channel(channel);
        // a commit of the channel is in flight when its block is presented but not yet visited
        if ((channel >= Channels || chan_status[channel].command_pending == v.command_pending) &&
            (changed_at[channel] == 0 || changed_at[channel] >= next_block ||
             longint'(block_index) >= longint'(changed_at[channel]) ||
             last_kind == int'(BlockRestart)))
          break;
        if (wait_cycles == 50_000) begin
          fail($sformatf(
               "channel %0d command pending %b never agrees with the model's %b",
               channel,
               chan_status[channel].command_pending,
               v.command_pending
               ));
          break;
        end
        @(negedge clk);
      end
    endtask

    task send_commit(mgb_commit_req_t req, output bit accepted);
      int fired;
      int responses;
      int status;
      sync_commits(int'(req.channel));
      fired = commit_fire;
      responses = commit_rsp_count;
      // a cancel may report at once, so the model goes first
      status = model.commit(req);
      if (req.op == CommitAdd && req.target > changed_at[req.channel])
        changed_at[req.channel] = req.target;
      @(negedge clk);
      commit_req_valid = 1'b1;
      commit_req = req;
      wait (commit_fire != fired);
      @(negedge clk);
      commit_req_valid = 1'b0;
      wait (commit_rsp_count != responses);
      accepted = last_commit_rsp.status == RspOk;
      if (verbose) begin
        $display("  @%0d commit op %s ch %0d start %b target %0d: RTL %s model %0d", cycle,
                 req.op.name(), req.channel, req.start, req.target, last_commit_rsp.status.name(),
                 status);
      end
      if (req.op == CommitAdd && accepted != (status == CommitOk)) begin
        fail($sformatf(
             "commit of channel %0d: model status %0d, RTL %s",
             req.channel,
             status,
             last_commit_rsp.status.name()
             ));
      end
    endtask

    task commit(mgb_commit_req_t req);
      bit accepted;
      send_commit(req, accepted);
    endtask

    task cancel_commit(int channel);
      mgb_commit_req_t req;
      bit accepted;
      req = '0;
      req.op = CommitCancel;
      req.channel = ChannelWidth'(channel);
      send_commit(req, accepted);
    endtask

    task command(int channel, logic [31:0] carrier_rate, logic [31:0] code_rate,
                 longint unsigned target, bit next_visit = 1'b0);
      mgb_cmd_req_t req;
      int fired;
      int responses;
      int status;
      req.channel = ChannelWidth'(channel);
      req.carrier_rate = carrier_rate;
      req.code_rate = code_rate;
      req.target = BlockIndexWidth'(target);
      req.next_visit = next_visit;
      sync_command(channel);
      fired = cmd_fire;
      responses = cmd_rsp_count;
      @(negedge clk);
      cmd_req_valid = 1'b1;
      cmd_req = req;
      wait (cmd_fire != fired);
      @(negedge clk);
      cmd_req_valid = 1'b0;
      wait (cmd_rsp_count != responses);
      status = model.command(req);
      if (verbose) begin
        $display("  @%0d command ch %0d target %0d next %b rates %08x %08x: RTL %s model %0d",
                 cycle, channel, target, next_visit, carrier_rate, code_rate,
                 last_cmd_rsp.status.name(), status);
      end
      if ((last_cmd_rsp.status == RspOk) != (status == CommandOk)) begin
        fail($sformatf(
             "command to channel %0d: model status %0d, RTL %s",
             channel,
             status,
             last_cmd_rsp.status.name()
             ));
      end
    endtask

    task code_write(int word, logic [31:0] data, logic [3:0] strobes = 4'hf);
      int fired;
      fired = cm_fire;
      @(negedge clk);
      cm_host_req_valid = 1'b1;
      cm_host_req.we = 1'b1;
      cm_host_req.addr = CodeMemHostAddrWidth'(word);
      cm_host_req.wdata = data;
      cm_host_req.wstrb = strobes;
      wait (cm_fire != fired);
      @(negedge clk);
      cm_host_req_valid = 1'b0;
      model.code_write(word, data, strobes);
    endtask

    function logic [31:0] model_code_word(int word);
      return code_shadow[word];
    endfunction

    task code_read(int word, output logic [31:0] data);
      int fired;
      int responses;
      repeat (16) @(negedge clk);
      fired = cm_fire;
      responses = cm_rsp_count;
      @(negedge clk);
      cm_host_req_valid = 1'b1;
      cm_host_req.we = 1'b0;
      cm_host_req.addr = CodeMemHostAddrWidth'(word);
      cm_host_req.wstrb = '0;
      wait (cm_fire != fired);
      @(negedge clk);
      cm_host_req_valid = 1'b0;
      wait (cm_rsp_count != responses);
      data = last_cm_rdata;
    endtask

    function mgb_chan_cfg_t make_cfg(int signal, int periods, tap_set_t taps,
                                     logic [31:0] init1 = 0, logic [31:0] init2 = 0,
                                     int mem_base = 0);
      mgb_chan_cfg_t cfg;
      cfg = '0;
      cfg.signal = SignalWidth'(signal);
      cfg.int_periods = IntCountWidth'(periods);
      for (int t = 0; t < NumTaps; t++) cfg.tap_offset[t] = tap_offset_t'(taps[t]);
      cfg.lfsr1_init = init1;
      cfg.lfsr2_init = init2;
      cfg.mem_base   = CodeMemAddrWidth'(mem_base);
      return cfg;
    endfunction

    function tap_set_t standard_taps();
      tap_set_t taps;
      taps = '{-128, -64, 0, 64, 128};
      return taps;
    endfunction

    function tap_set_t random_taps();
      tap_set_t taps;
      for (int t = 0; t < NumTaps; t++) begin
        case (rnd() % 6)
          0: taps[t] = -256;
          1: taps[t] = 256;
          2: taps[t] = 0;
          default: taps[t] = int'(rnd_range(0, 512)) - 256;
        endcase
      end
      return taps;
    endfunction

    // a start commit; the LFSR fields come from the model's helper
    function mgb_commit_req_t make_commit(
        int channel, longint unsigned target, mgb_chan_cfg_t cfg, logic [23:0] code_index,
        logic [31:0] code_frac, logic [31:0] code_rate, logic [31:0] carrier_rate = 0,
        logic [63:0] carrier_phase = 0, int int_count = 1, int period_index = 0, bit start = 1'b1);
      mgb_commit_req_t req;
      req = '0;
      req.op = CommitAdd;
      req.channel = ChannelWidth'(channel);
      req.start = start;
      req.target = BlockIndexWidth'(target);
      req.cfg = cfg;
      req.track.code_index = code_index;
      req.track.code_frac = code_frac;
      req.track.code_rate = code_rate;
      req.track.carrier_rate = carrier_rate;
      req.track.carrier_phase = carrier_phase;
      req.track.int_count = IntCountWidth'(int_count);
      req.track.period_index = PeriodIndexWidth'(period_index);
      // the profile only travels to the loop engine, so it varies without drawing a number
      req.cfg.loop_profile = ProfileWidth'(channel + int'(target));
      model.fill_lfsr(req);
      return req;
    endfunction

    function mgb_commit_req_t stop_commit(int channel, longint unsigned target);
      mgb_commit_req_t req;
      mgb_chan_cfg_t   cfg;
      cfg = make_cfg(0, 1, standard_taps());
      req = make_commit(channel, target, cfg, 0, 0, 0, 0, 0, 1, 0, 1'b0);
      return req;
    endfunction

    // code phase at the commit block's sample 0 that puts an epoch on sample 'offset' counted
    // from the commit block's sample 0, with the wrapped fraction 'extra' (below the rate); an
    // offset of 0 gives P_INT 0 with a fraction below the rate
    function void phase_for_epoch(int unsigned length, logic [31:0] rate, longint unsigned offset,
                                  output logic [23:0] index, output logic [31:0] frac,
                                  input logic [31:0] extra = 1);
      logic [63:0] period;
      logic [63:0] advance;
      logic [63:0] total;
      if (extra >= rate) extra = 0;
      period  = 64'(length) << 32;
      advance = (64'(offset) * 64'(rate) - 64'(extra)) % period;
      total   = (advance == 0) ? 64'(extra) : period - advance;
      if (offset == 0) total = 64'(extra);
      index = total[55:32];
      frac  = total[31:0];
    endfunction

    // largest rate that keeps every integration above 520 samples
    function logic [31:0] safe_rate(int unsigned length, int periods);
      logic [63:0] limit;
      limit = ((64'(length) * 64'(periods)) << 32) / 520;
      if (limit > 64'hffff_ffff) return 32'hffff_ffff;
      return limit[31:0];
    endfunction

    function logic [31:0] random_rate(int unsigned length, int periods);
      logic [31:0] limit;
      limit = safe_rate(length, periods);
      case (rnd() % 4)
        0: return limit;
        1: return limit - rnd_range(0, 1000);
        default: return rnd_range(limit / 8, limit);
      endcase
    endfunction

    function mgb_signal_t ca_signal();
      mgb_signal_t s;
      s = '0;
      s.code_length = 1023;
      s.lfsr1_length = 10;
      s.lfsr1_taps = 32'h204;
      s.lfsr2_length = 10;
      s.lfsr2_taps = 32'h3a6;
      return s;
    endfunction

    function mgb_signal_t memory_signal(int unsigned length, int boc_k = 0, bit boc_cos = 0);
      mgb_signal_t s;
      s = '0;
      s.mem_code = 1'b1;
      s.code_length = CodeIndexWidth'(length);
      s.boc_k = BocWidth'(boc_k);
      s.boc_cos = boc_cos;
      return s;
    endfunction

    function mgb_signal_t random_lfsr_signal(int length1);
      mgb_signal_t s;
      s = '0;
      s.code_length = CodeIndexWidth'(rnd_range(64, 2500));
      s.lfsr1_length = LfsrLengthWidth'(length1);
      s.lfsr1_taps = rnd();
      s.lfsr1_reload = (rnd() % 3 == 0) ? LfsrCountWidth'(rnd_range(1, 4000)) : '0;
      s.lfsr2_length = LfsrLengthWidth'(rnd_range(0, 32));
      s.lfsr2_taps = rnd();
      s.lfsr2_reload = (rnd() % 3 == 0) ? LfsrCountWidth'(rnd_range(1, 4000)) : '0;
      return s;
    endfunction

    function logic [31:0] ca_g2_init(int prn);
      mgb_signal_t g2;
      logic [31:0] s1, s2;
      logic [23:0] c1, c2;
      g2 = '0;
      g2.code_length = 1024;
      g2.lfsr1_length = 10;
      g2.lfsr1_taps = 32'h3a6;
      scratch.set_signal(0, g2);
      scratch.lfsr_for_chip(0, 32'h3ff, 0, 1023 - ca_delay[prn-1], s1, s2, c1, c2);
      return s1;
    endfunction

    task check_status();
      mgb_model_channel_t v;
      int used;
      int pending;
      used = 0;
      pending = 0;
      for (int c = 0; c < Channels; c++) begin
        v = model.channel(c);
        if (chan_enable[c] !== v.enabled || chan_status[c].enabled !== v.enabled) begin
          fail($sformatf("channel %0d enable %b, model %b", c, chan_enable[c], v.enabled));
        end
        if (chan_error[c] !== v.error || chan_status[c].error !== v.error) begin
          fail($sformatf("channel %0d error %b, model %b", c, chan_error[c], v.error));
        end
        if (chan_status[c].generation !== v.generation) begin
          fail($sformatf(
               "channel %0d generation %0d, model %0d", c, chan_status[c].generation, v.generation
               ));
        end
        if (chan_status[c].commit_pending !== v.commit_pending) begin
          fail($sformatf(
               "channel %0d commit pending %b, model %b",
               c,
               chan_status[c].commit_pending,
               v.commit_pending
               ));
        end
        if (chan_status[c].command_pending !== v.command_pending) begin
          fail($sformatf(
               "channel %0d command pending %b, model %b",
               c,
               chan_status[c].command_pending,
               v.command_pending
               ));
        end
        pending += int'(v.commit_pending);
      end
      for (int e = 0; e < Commits; e++) used += int'(commit_used[e]);
      if (used != pending)
        fail($sformatf("%0d commit entries in use, model %0d pending", used, pending));
    endtask

    task reset_bench();
      @(negedge clk);
      rst_n = 1'b0;
      block_valid = 1'b0;
      commit_req_valid = 1'b0;
      cmd_req_valid = 1'b0;
      mode_req_valid = 1'b0;
      model_off = 1'b0;
      free_items.delete();
      scheduled_cmds.delete();
      loop_delay_max = 48;
      loop_delay_fixed = 1'b0;
      rate_checks_done = 0;
      align_checks_done = 0;
      foreach (hw_dumps_seen[c]) begin
        hw_dumps_seen[c] = 0;
        loop_cmds_sent[c] = 0;
        loop_align[c] = 1'b0;
        rate_check_open[c] = 1'b0;
        align_check_open[c] = 1'b0;
        commit_block[c] = 0;
      end
      cm_host_req_valid = 1'b0;
      stop = 1'b0;
      chan_error_clear = '0;
      signals = '0;
      ring_writing = 1'b0;
      ring_busy_permille = 12;
      data_mode = DataRandom;
      for (int s = 0; s < 4; s++) begin
        slot_busy[s] = 1'b0;
        lost_slot_given[s] = 0;
      end
      lost_blocks_given.delete();
      restart_markers_given = 0;
      rank_of_visit.delete();
      error_irq_cycles = 0;
      foreach (changed_at[c]) changed_at[c] = 0;
      foreach (last_meas_index[c]) last_meas_index[c] = 0;
      release_cycles.delete();
      defer_model = 1'b0;
      deferred_tags.delete();
      deferred_records.delete();
      race_log.delete();
      race_epoch_on = 1'b0;
      commands_ok = 0;
      commands_refused = 0;
      commands_replaced = 0;
      commands_accounted = 0;
      restart_events_seen = 0;
      next_block = 0;
      last_kind  = -1;
      model.reset();
      model.set_option(OptChannels, Channels);
      model.set_option(OptCommitEntries, Commits);
      // block-lost events and the restart marker's schedule bit are checked at the top level
      model.set_option(OptBlockLostEvent, 0);
      model.set_option(OptEpochOffEvent, 0);
      repeat (8) @(negedge clk);
      rst_n = 1'b1;
      repeat (4) @(negedge clk);
    endtask

    // drains the design, then every expected record must have been seen
    task finish_test();
      mgb_expect_t item;
      mgb_ring_e ring;
      string warnings;
      settle();
      check_items_end();
      if (model_off) return;
      check_status();
      check_accounting_end();
      for (int r = 0; r < 3; r++) begin
        ring = mgb_ring_e'(r);
        while (model.pop(
            ring, item
        )) begin
          fail($sformatf("missing %s record: %s", ring.name(), describe(item.record)));
        end
      end
      warnings = model.warnings();
      if (warnings.len() != 0) fail($sformatf("model warnings:\n%s", warnings));
    endtask
