// Drivers, checkers and helpers of the loop testbench

    mgb_loop_model model = new();

    // ---------------------------------------------------------------- random numbers

    int unsigned rng_state = 32'h1234_5678;
    int unsigned bp_state = 32'h2468_ace1;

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

    function int unsigned bp_rnd();
      bp_state ^= bp_state << 13;
      bp_state ^= bp_state >> 17;
      bp_state ^= bp_state << 5;
      return bp_state;
    endfunction

    function void seed(int unsigned value);
      rng_state = value ^ 32'h9e37_79b9;
      if (rng_state == 0) rng_state = 1;
      bp_state = value ^ 32'h7f4a_7c15;
      if (bp_state == 0) bp_state = 1;
      void'(rnd());
    endfunction

    // ---------------------------------------------------------------- test frame

    int test_errors = 0;
    int total_passed = 0;
    int total_failed = 0;
    string test_name = "";
    bit verbose = 1'b0;
    bit long_run = 1'b0;
    longint unsigned watchdog_limit = 0;
    longint unsigned test_start = 0;
    bit watchdog_fired = 1'b0;

    function void fail(string text);
      test_errors++;
      if (test_errors <= 12 || verbose) $display("  ERROR @%0d: %s", cycle, text);
      else if (test_errors == 13)
        $display("  (further errors of this test not printed, +verbose prints all)");
    endfunction

    function string describe(mgb_record_t r);
      return $sformatf(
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
    endfunction

    function string describe_cmd(mgb_loop_cmd_t c);
      return $sformatf(
          "ch %0d gen %0d has %0d carrier %08x code %08x align %0d int_count %0d",
          c.channel,
          c.generation,
          c.has_command,
          c.carrier_rate,
          c.code_rate,
          c.align,
          c.int_count
      );
    endfunction

    // ---------------------------------------------------------------- driver

    typedef struct {
      mgb_loop_item_t item;
      int gap;        // idle cycles before it is offered
      bit interlock;  // offered only once no command of its channel is outstanding
    } send_t;

    send_t send_q[$];
    bit offer_in_reset = 1'b0;
    int unsigned backpressure_permille = 0;

    // the item on the port and when it was first offered
    longint unsigned offer_cycle = 0;

    bit flush_port = 1'b0;

    function void drive();
      bit free;
      free = !item_valid || item_ready;
      if (flush_port) begin
        item_valid <= 1'b0;
        flush_port = 1'b0;
        free = 1'b0;
      end
      if (!rst_n && !offer_in_reset) begin
        item_valid <= 1'b0;
        free = 1'b0;
      end
      if (free) begin
        item_valid <= 1'b0;
        if (send_q.size() > 0) begin
          if (send_q[0].gap > 0) begin
            send_q[0].gap--;
          end else if (!send_q[0].interlock || !command_outstanding(
                  int'(send_q[0].item.rec.record.header.channel)
              )) begin
            item_valid <= 1'b1;
            item <= send_q[0].item;
            offer_cycle = cycle + 1;
            send_q.pop_front();
          end
        end
      end
      rec_ready <= (bp_rnd() % 1000) >= backpressure_permille;
    endfunction

    function void push(mgb_loop_item_t it, int gap = 0, bit interlock = 1'b0);
      send_t s;
      s.item = it;
      s.gap = gap;
      s.interlock = interlock;
      send_q.push_back(s);
    endfunction

    // ---------------------------------------------------------------- expectations

    typedef struct {
      mgb_rec_item_t rec;
      longint unsigned cycle;
    } expect_rec_t;

    typedef struct {
      mgb_loop_cmd_t cmd;
      longint unsigned cycle;
      bit pressured;
      bit late_reported;
    } expect_cmd_t;

    expect_rec_t expect_recs[$];
    expect_cmd_t expect_cmds[$];

    int records_seen = 0;
    int commands_seen = 0;
    int worst_latency = 0;
    int worst_latency_test = 0;

    // accept spacing, kept per pair of item kinds (previous, this) while the output was free
    longint unsigned last_accept_cycle = 0;
    int last_accept_kind = -1;
    longint unsigned last_pressure_cycle = 0;
    int worst_spacing[string];
    int worst_dump_spacing = 0;

    // longest wait after an accept with rec_ready_i high: a hardware-loop dump, a loop-init,
    // any other record
    localparam int DumpSpacing = 42;
    localparam int InitSpacing = 4;
    localparam int RecordSpacing = 3;
    localparam int CommandCycles = 41;

    function int spacing_bound(int kind);
      case (kind)
        0: return InitSpacing;
        1: return DumpSpacing;
        default: return RecordSpacing;
      endcase
    endfunction

    function bit command_outstanding(int channel);
      foreach (expect_cmds[k]) if (int'(expect_cmds[k].cmd.channel) == channel) return 1'b1;
      return 1'b0;
    endfunction

    // item classes: loop-init, hardware-loop dump, software-loop dump, measurement, event
    function int kind_of(mgb_loop_item_t it);
      if (it.kind == LoopItemInit) return 0;
      case (it.rec.record.header.rec_type)
        RecDump: return it.hw_loop ? 1 : 2;
        RecMeas: return 3;
        default: return 4;
      endcase
    endfunction

    function string kind_name(int kind);
      case (kind)
        0: return "init";
        1: return "hw dump";
        2: return "sw dump";
        3: return "meas";
        4: return "event";
        default: return "none";
      endcase
    endfunction

    function void take_item(mgb_loop_item_t it);
      mgb_loop_out_t out;
      expect_rec_t er;
      expect_cmd_t ec;
      longint unsigned from;
      int spacing;
      string key;
      string warn;

      if (!rst_n) begin
        fail("item accepted while rst_ni is low");
        return;
      end

      // spacing from the later of the previous accept and this item's offer
      from = (offer_cycle > last_accept_cycle + 1) ? offer_cycle - 1 : last_accept_cycle;
      spacing = int'(cycle - from);
      if (last_accept_kind >= 0 && last_pressure_cycle + 4 < last_accept_cycle) begin
        key = {kind_name(last_accept_kind), "->", kind_name(kind_of(it))};
        if (!worst_spacing.exists(key) || worst_spacing[key] < spacing) worst_spacing[key] = spacing;
        if (last_accept_kind == 1 && kind_of(it) == 1 && spacing > worst_dump_spacing) begin
          worst_dump_spacing = spacing;
        end
        if (spacing > spacing_bound(last_accept_kind)) begin
          fail($sformatf("%s accepted %0d cycles after a %s, the specification allows %0d",
                         kind_name(kind_of(it)), spacing, kind_name(last_accept_kind),
                         spacing_bound(last_accept_kind)));
        end
      end
      last_accept_cycle = cycle;
      last_accept_kind = kind_of(it);

      out = model.item(it);
      warn = model.warnings();
      if (warn != "") fail($sformatf("model warning: %s", warn));
      if (out.has_record) begin
        er.rec = out.rec;
        er.cycle = cycle;
        expect_recs.push_back(er);
      end
      if (out.has_command) begin
        ec.cmd = out.cmd;
        ec.cycle = cycle;
        ec.pressured = 1'b0;
        ec.late_reported = 1'b0;
        expect_cmds.push_back(ec);
      end
      if (verbose) begin
        $display("  @%0d accept %s ch %0d hw %0d profile %0d periods %0d rates %08x %08x: %s", cycle,
                 kind_name(kind_of(it)), it.rec.record.header.channel, it.hw_loop, it.profile,
                 it.int_periods, it.carrier_rate, it.code_rate, describe(it.rec.record));
      end
    endfunction

    function void take_record(mgb_rec_item_t got);
      expect_rec_t head;
      records_seen++;
      if (expect_recs.size() == 0) begin
        fail($sformatf("record with none expected: %s", describe(got.record)));
        return;
      end
      head = expect_recs.pop_front();
      if (got.record.header.rec_type == RecMeas) last_status[got.record.header.channel] = got.record.beat6;
      if (got.record.header.rec_type == RecDump) begin
        last_results[got.record.header.channel] = got.record.beat7;
      end
      if (got.ring != head.rec.ring || got.record != head.rec.record) begin
        fail($sformatf("record %0d differs\n    expected ring %0d %s\n    seen     ring %0d %s",
                       records_seen, head.rec.ring, describe(head.rec.record), got.ring,
                       describe(got.record)));
      end
    endfunction

    function void take_command(mgb_loop_cmd_t got);
      int index;
      int latency;
      commands_seen++;
      index = -1;
      foreach (expect_cmds[k]) begin
        if (index < 0 && expect_cmds[k].cmd.channel == got.channel) index = k;
      end
      if (index < 0) begin
        fail($sformatf("command with none expected for its channel: %s", describe_cmd(got)));
        return;
      end
      latency = int'(cycle - expect_cmds[index].cycle);
      if (latency > worst_latency) worst_latency = latency;
      if (latency > worst_latency_test) worst_latency_test = latency;
      if (got != expect_cmds[index].cmd) begin
        fail($sformatf("command differs\n    expected %s\n    seen     %s",
                       describe_cmd(expect_cmds[index].cmd), describe_cmd(got)));
      end
      if (latency > CommandLimit && !expect_cmds[index].late_reported) begin
        fail($sformatf("command of channel %0d %0d cycles after its dump%s", got.channel, latency,
                       expect_cmds[index].pressured ? " (rec_ready_i was low meanwhile)" : ""));
      end else if (latency != CommandCycles) begin
        fail($sformatf("command of channel %0d %0d cycles after its dump, the issue schedule has %0d",
                       got.channel, latency, CommandCycles));
      end
      expect_cmds.delete(index);
      note_command(got);
    endfunction

    // hooks for the closed-loop tests
    logic [63:0] last_status[Channels];
    logic [63:0] last_results[Channels];
    mgb_loop_cmd_t last_command[Channels];
    int command_count[Channels];

    function void note_command(mgb_loop_cmd_t got);
      int c;
      c = int'(got.channel);
      if (got.generation == chans[c].generation) begin
        chans[c].next_length = (got.has_command && got.align) ? int'(got.int_count) :
            chans[c].int_periods;
      end
      last_command[got.channel] = got;
      command_count[got.channel]++;
    endfunction

    bit idle_failed = 1'b0;

    function void edge_checks();
      if (!rst_n) return;
      if (!rec_ready) begin
        last_pressure_cycle = cycle;
        foreach (expect_cmds[k]) expect_cmds[k].pressured = 1'b1;
      end
      if (idle && (expect_recs.size() > 0 || expect_cmds.size() > 0) && !idle_failed) begin
        idle_failed = 1'b1;
        fail($sformatf("idle_o high with %0d records and %0d commands in flight",
                       expect_recs.size(), expect_cmds.size()));
      end
      foreach (expect_cmds[k]) begin
        if (!expect_cmds[k].late_reported && cycle - expect_cmds[k].cycle > CommandLimit) begin
          expect_cmds[k].late_reported = 1'b1;
          fail($sformatf("no command %0d cycles after the dump of channel %0d%s", CommandLimit,
                         expect_cmds[k].cmd.channel,
                         expect_cmds[k].pressured ? " (rec_ready_i was low meanwhile)" : ""));
        end
      end
    endfunction

    // ---------------------------------------------------------------- channel state

    typedef struct {
      bit initialized;
      bit hw_loop;
      int profile;
      int int_periods;
      int next_length;
      logic [GenerationWidth-1:0] generation;
      logic [CarrierRateWidth-1:0] carrier_rate;
      logic [CodeRateWidth-1:0] code_rate;
      logic [PeriodIndexWidth-1:0] period_index;
      longint unsigned sample_index;
      chandle plant;
    } chan_t;

    chan_t chans[Channels];

    // tap offsets of the plant in chips, tap 0 to 4
    // tap offsets of the plant in chips: tap 1 early and tap 3 late, half a chip apart
    real tap_offsets[5] = '{0.5, 0.25, 0.0, -0.25, -0.5};
    real sample_rate = 40.96e6;
    int period_samples = 40960;

    function void reset_channels();
      foreach (chans[c]) begin
        chans[c].initialized = 1'b0;
        chans[c].hw_loop = 1'b0;
        chans[c].profile = 0;
        chans[c].int_periods = 1;
        chans[c].next_length = 0;
        chans[c].generation = GenerationWidth'(rnd());
        chans[c].carrier_rate = '0;
        chans[c].code_rate = '0;
        chans[c].period_index = PeriodIndexWidth'(rnd());
        chans[c].sample_index = longint'(rnd()) * 512;
      end
    endfunction

    function mgb_loop_item_t base_item(int c);
      mgb_loop_item_t it;
      it = '0;
      it.kind = LoopItemRecord;
      it.hw_loop = chans[c].hw_loop;
      it.profile = ProfileWidth'(chans[c].profile);
      it.int_periods = IntCountWidth'(chans[c].int_periods);
      it.carrier_rate = chans[c].carrier_rate;
      it.code_rate = chans[c].code_rate;
      it.rec.record.header.channel = ChannelWidth'(c);
      it.rec.record.header.generation = chans[c].generation;
      return it;
    endfunction

    function mgb_loop_item_t init_item(int c);
      mgb_loop_item_t it;
      it = base_item(c);
      it.kind = LoopItemInit;
      chans[c].initialized = 1'b1;
      chans[c].next_length = chans[c].int_periods;
      return it;
    endfunction

    function logic [63:0] tap_beat(int i, int q);
      return {32'(q), 32'(i)};
    endfunction

    // the correlator runs the length that the channel's last current command set
    function int integration_length(int c);
      return chans[c].next_length > 0 ? chans[c].next_length : chans[c].int_periods;
    endfunction

    function mgb_loop_item_t dump_item(int c, logic [7:0] flags, int taps[10]);
      mgb_loop_item_t it;
      it = base_item(c);
      chans[c].period_index += PeriodIndexWidth'(integration_length(c));
      chans[c].sample_index += longint'(integration_length(c)) * period_samples;
      it.rec.ring = RingDump;
      it.rec.record.header.rec_type = RecDump;
      it.rec.record.header.flags = flags;
      it.rec.record.beat1 = chans[c].sample_index;
      it.rec.record.beat2 = tap_beat(taps[0], taps[1]);
      it.rec.record.beat3 = tap_beat(taps[2], taps[3]);
      it.rec.record.beat4 = tap_beat(taps[4], taps[5]);
      it.rec.record.beat5 = tap_beat(taps[6], taps[7]);
      it.rec.record.beat6 = tap_beat(taps[8], taps[9]);
      it.rec.record.beat7 = {48'd0, chans[c].period_index};
      return it;
    endfunction

    function mgb_loop_item_t meas_item(int c);
      mgb_loop_item_t it;
      it = base_item(c);
      it.rec.ring = RingMeas;
      it.rec.record.header.rec_type = RecMeas;
      it.rec.record.header.flags = 8'(rnd() & 7);
      it.rec.record.beat1 = chans[c].sample_index + rnd_range(0, 40959);
      it.rec.record.beat2 = {rnd(), rnd()};
      it.rec.record.beat3 = {chans[c].code_rate, chans[c].carrier_rate};
      it.rec.record.beat4 = {8'd0, 24'(rnd()), rnd()};
      it.rec.record.beat5 = {40'd0, 8'(rnd_range(1, chans[c].int_periods)), chans[c].period_index};
      return it;
    endfunction

    function mgb_loop_item_t event_item(int c, mgb_event_e code);
      mgb_loop_item_t it;
      it = base_item(c);
      it.rec.ring = RingEvent;
      it.rec.record.header.rec_type = RecEvent;
      it.rec.record.header.flags = 8'(rnd() & 1);
      it.rec.record.beat1 = {9'd0, 55'(chans[c].sample_index / 512)};
      it.rec.record.beat2 = {56'd0, code};
      it.rec.record.beat3 = (rnd() % 2 == 0) ? 64'd0 : {rnd(), rnd()};
      return it;
    endfunction

    // ---------------------------------------------------------------- taps

    typedef int taps_t[10];

    function taps_t random_taps();
      taps_t t;
      int mode;
      mode = int'(rnd() % 4);
      foreach (t[k]) begin
        logic [31:0] v;
        v = rnd();
        case (mode)
          0: t[k] = int'({{4{v[27]}}, v[27:0]});
          1: t[k] = int'(rnd() % 2001) - 1000;
          2: t[k] = (rnd() % 2 == 0) ? -(1 << 27) : (1 << 27) - 1;
          default: t[k] = int'(rnd() % 200_001) - 100_000;
        endcase
      end
      if (rnd() % 16 == 0) foreach (t[k]) t[k] = 0;
      return t;
    endfunction

    function void make_plant(int c, real doppler, real freq_error, real code_error, real cn0);
      real chips;
      if (chans[c].plant == null) chans[c].plant = plant_new(int'(rnd()));
      plant_config(chans[c].plant, sample_rate, cn0, 3845.0, period_samples * chans[c].int_periods,
                   20 / chans[c].int_periods);
      plant_truth(chans[c].plant, doppler, 0.0, real'(rnd() % 1000) / 1000.0, code_error);
      chans[c].carrier_rate = plant_carrier_word(chans[c].plant, doppler + freq_error);
      // the starting code rate agrees with the starting carrier, as carrier aiding expects
      chips = plant_signal_code(chans[c].plant) * (1.0 + freq_error / 1575.42e6);
      chans[c].code_rate = plant_code_word(chans[c].plant, chips);
      plant_nco(chans[c].plant, chans[c].carrier_rate, chans[c].code_rate, 0);
    endfunction

    function taps_t plant_taps(int c, bit noise = 1'b1);
      taps_t t;
      real offsets[5];
      foreach (offsets[k]) offsets[k] = tap_offsets[k];
      plant_integrate(chans[c].plant, offsets, t, int'(noise));
      return t;
    endfunction

    // the next integration of a plant in period mode, as long as the correlator would run it
    function taps_t plant_period_taps(int c);
      taps_t t;
      real offsets[5];
      foreach (offsets[k]) offsets[k] = tap_offsets[k];
      plant_integrate_periods(chans[c].plant, integration_length(c), offsets, t, 1);
      return t;
    endfunction

    // ---------------------------------------------------------------- profiles

    function void load_profile(int p, mgb_loop_profile_t words);
      profiles[p] = words;
      model.set_profile(p, words);
    endfunction

    // ---------------------------------------------------------------- waits

    task automatic wait_cycles(int n);
      repeat (n) @(posedge clk);
    endtask

    function bit quiet();
      return send_q.size() == 0 && !item_valid && expect_recs.size() == 0 && expect_cmds.size() == 0;
    endfunction

    // all items taken and answered, then idle_o within a bound
    task automatic drain(int idle_bound = 200);
      int waited;
      while (!quiet()) @(posedge clk);
      waited = 0;
      while (!idle && waited < idle_bound) begin
        @(posedge clk);
        waited++;
      end
      if (!idle) fail($sformatf("idle_o still low %0d cycles after the last output", idle_bound));
    endtask

    task automatic reset_bench(int cycles = 4);
      rst_n <= 1'b0;
      repeat (cycles) @(posedge clk);
      send_q.delete();
      expect_recs.delete();
      expect_cmds.delete();
      model.reset();
      reset_channels();
      idle_failed = 1'b0;
      last_accept_kind = -1;
      rst_n <= 1'b1;
      @(posedge clk);
    endtask
