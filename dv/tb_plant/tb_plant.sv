// Self-test of the plant models and bus functional models

module tb_plant;
  timeunit 1ns;
  timeprecision 1ps;
  import mgb_fe_pkg::*;
  import mgb_axil_bfm_pkg::*;
  import mgb_axi_mem_pkg::*;

  localparam real CorePeriod = 2.084;
  localparam real FrontEndPeriod = 10.0;
  localparam real FeRate = 2.048e6;
  localparam int LatencyBound = 480;
  localparam longint WatchdogCycles = 64'd20_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fe_clk = 1'b0;
  logic fe_rst_n = 1'b0;
  always #(CorePeriod / 2) clk = ~clk;
  always #(FrontEndPeriod / 2) fe_clk = ~fe_clk;

  // checks per group
  string groups[$];
  int unsigned passed[string];
  int unsigned failed[string];

  function automatic void check(string group, bit ok, string what);
    if (!passed.exists(group)) begin
      groups.push_back(group);
      passed[group] = 0;
      failed[group] = 0;
    end
    if (ok) passed[group]++;
    else begin
      failed[group]++;
      $display("%t FAIL [%s] %s", $time, group, what);
    end
  endfunction

  // cycle watchdog
  longint unsigned core_cycle;
  always @(posedge clk) begin
    core_cycle++;
    if (core_cycle > WatchdogCycles) $fatal(1, "watchdog: %0d core cycles", core_cycle);
  end

  // ---------------------------------------------------------------- buses
  mgb_axil_if axil (.clk(clk), .rst_n(rst_n));
  mgb_axi_if axi (.clk(clk), .rst_n(rst_n));
  tb_plant_regs u_regs (.bus(axil));

  mgb_axil_bfm host;
  mgb_axi_mem memory;

  // ---------------------------------------------------------------- front ends
  logic       fe_valid;
  logic [3:0] fe_i;
  logic [3:0] fe_q;
  logic       twin_valid;
  logic [3:0] twin_i;
  logic [3:0] twin_q;

  mgb_fe_model #(.SampleRateHz(FeRate), .Seed(11)) u_fe (
    .fe_clk_i(fe_clk),
    .fe_rst_ni(fe_rst_n),
    .fe_valid_o(fe_valid),
    .fe_i_o(fe_i),
    .fe_q_o(fe_q)
  );

  mgb_fe_model #(.SampleRateHz(FeRate), .Seed(12)) u_twin (
    .fe_clk_i(fe_clk),
    .fe_rst_ni(fe_rst_n),
    .fe_valid_o(twin_valid),
    .fe_i_o(twin_i),
    .fe_q_o(twin_q)
  );

  // Sample monitor with the port's counting rule
  logic [7:0] seen[$];
  logic [7:0] twin_seen[$];
  int unsigned monitor_settle;
  always @(negedge fe_rst_n) begin
    seen.delete();
    twin_seen.delete();
    monitor_settle = 0;
  end
  always @(posedge fe_clk) begin
    if (!fe_rst_n) monitor_settle = 0;
    else if (monitor_settle < u_fe.release_cycles) monitor_settle++;
    else begin
      if (fe_valid) seen.push_back({fe_i, fe_q});
      if (twin_valid) twin_seen.push_back({twin_i, twin_q});
    end
  end

  // ---------------------------------------------------------------- AXI4 monitor
  longint unsigned aw_cycles[$];
  longint unsigned last_w_cycles[$];
  longint unsigned b_present_cycles[$];
  longint unsigned b_take_cycles[$];
  logic [1:0]      b_resps[$];
  logic [3:0]      b_ids[$];
  bit              b_shown;
  longint unsigned b_shown_cycle;
  int unsigned     peak_outstanding;

  task automatic clear_axi_monitor();
    aw_cycles.delete();
    last_w_cycles.delete();
    b_present_cycles.delete();
    b_take_cycles.delete();
    b_resps.delete();
    b_ids.delete();
    peak_outstanding = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) b_shown = 1'b0;
    else begin
      if (axi.awvalid && axi.awready) aw_cycles.push_back(core_cycle);
      if (axi.wvalid && axi.wready && axi.wlast) last_w_cycles.push_back(core_cycle);
      if (axi.bvalid && !b_shown) begin
        b_shown = 1'b1;
        b_shown_cycle = core_cycle;
      end
      if (axi.bvalid && axi.bready) begin
        b_present_cycles.push_back(b_shown_cycle);
        b_take_cycles.push_back(core_cycle);
        b_resps.push_back(axi.bresp);
        b_ids.push_back(axi.bid);
        b_shown = 1'b0;
      end
      if (aw_cycles.size() - b_take_cycles.size() > peak_outstanding)
        peak_outstanding = aw_cycles.size() - b_take_cycles.size();
    end
  end

  // ---------------------------------------------------------------- AXI4 burst master
  typedef struct {
    bit [39:0] addr;
    bit [3:0]  id;
    bit [63:0] data[8];
  } burst_t;

  burst_t      sent[$];
  int unsigned master_limit = 32;
  int unsigned master_bready = 100;
  int unsigned master_gap = 3;
  bit          master_w_first;
  int unsigned aw_sent;
  int unsigned w_sent;
  int unsigned b_taken;
  int unsigned master_random = 32'h1234_5678;

  function automatic int unsigned master_rand();
    master_random ^= master_random << 13;
    master_random ^= master_random >> 17;
    master_random ^= master_random << 5;
    return master_random;
  endfunction

  // The master drives after the falling edge and samples at the rising edge
  task automatic master_aw(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      @(negedge clk);
      while (aw_sent - b_taken >= master_limit || (master_w_first && w_sent <= aw_sent)) @(negedge clk);
      repeat (master_rand() % (master_gap + 1)) @(negedge clk);
      axi.awid = sent[aw_sent].id;
      axi.awaddr = sent[aw_sent].addr;
      axi.awvalid = 1'b1;
      do @(posedge clk); while (!axi.awready);
      @(negedge clk);
      axi.awvalid = 1'b0;
      aw_sent++;
    end
  endtask

  task automatic master_w(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      @(negedge clk);
      while (w_sent - b_taken >= master_limit) @(negedge clk);
      for (int beat = 0; beat < 8; beat++) begin
        repeat (master_rand() % (master_gap + 1)) @(negedge clk);
        axi.wdata = sent[w_sent].data[beat];
        axi.wlast = beat == 7;
        axi.wvalid = 1'b1;
        do @(posedge clk); while (!axi.wready);
        @(negedge clk);
        axi.wvalid = 1'b0;
      end
      w_sent++;
    end
  endtask

  task automatic master_b(int unsigned count);
    bit ready;
    while (b_taken < count) begin
      @(negedge clk);
      ready = (master_rand() % 100) < master_bready;
      axi.bready = ready;
      @(posedge clk);
      if (ready && axi.bvalid) b_taken++;
    end
    @(negedge clk);
    axi.bready = 1'b0;
  endtask

  task automatic master_idle();
    axi.awvalid = 1'b0;
    axi.wvalid = 1'b0;
    axi.bready = 1'b0;
    axi.wlast = 1'b0;
    axi.wstrb = '1;
    axi.awlen = 8'd7;
    axi.awsize = 3'd3;
    axi.awburst = 2'b01;
    axi.awcache = 4'b0011;
    axi.awprot = 3'b000;
  endtask

  // Queues count bursts and returns after all their responses, or at reset
  task automatic master_run(int unsigned count, output bit reset_hit);
    bit hit = 1'b0;
    int unsigned first = sent.size();
    for (int unsigned k = 0; k < count; k++) begin
      burst_t burst;
      burst.addr = {24'h00_0100, 4'(master_rand()), 6'(master_rand()), 6'h0};
      burst.id = 4'(master_rand());
      foreach (burst.data[b]) burst.data[b] = {master_rand(), master_rand()};
      sent.push_back(burst);
    end
    fork
      begin
        fork
          begin
            fork
              master_aw(count);
              master_w(count);
              master_b(first + count);
            join
          end
          begin
            @(negedge rst_n);
            hit = 1'b1;
          end
        join_any
        disable fork;
      end
    join
    master_idle();
    reset_hit = hit;
  endtask

  task automatic master_restart();
    sent.delete();
    aw_sent = 0;
    w_sent = 0;
    b_taken = 0;
  endtask

  // ---------------------------------------------------------------- AXI4-Lite tests
  // Port connections settle after a delta, so wait for the buses to see it
  task automatic release_core();
    rst_n = 1'b1;
    wait (axil.rst_n && axi.rst_n);
  endtask

  task automatic core_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    #(CorePeriod / 4) release_core();
  endtask

  task automatic test_axil();
    logic [31:0] shadow[16];
    mgb_axil_resp_e resp;
    bit [31:0] data;
    string mode;
    foreach (shadow[k]) shadow[k] = 32'(k) * 32'h0101_0101;

    // random traffic in every order, with and without delays and backpressure
    for (int pass = 0; pass < 8; pass++) begin
      host.order = mgb_axil_order_e'(pass % 4);
      host.max_delay = pass >= 4 ? 4 : 0;
      host.ready_percent = pass >= 4 ? 40 : 100;
      u_regs.ready_percent = pass >= 4 ? 50 : 100;
      u_regs.response_delay = pass >= 4 ? 3 : 0;
      mode = $sformatf("%s delay %0d", host.order.name(), host.max_delay);
      for (int n = 0; n < 40; n++) begin
        int unsigned index = host.next_random() % 15;
        bit [31:0] value = host.next_random();
        bit [3:0] strb = 4'(host.next_random());
        host.write(32'(index * 4), value, strb, resp);
        check("axil", resp == AxilOkay, $sformatf("%s write resp %s", mode, resp.name()));
        for (int b = 0; b < 4; b++) if (strb[b]) shadow[index][8*b+:8] = value[8*b+:8];
        index = host.next_random() % 15;
        host.read(32'(index * 4), data, resp);
        check("axil", resp == AxilOkay && data == shadow[index],
              $sformatf("%s read reg %0d got %h resp %s, want %h", mode, index, data, resp.name(), shadow[index]));
      end
    end

    // a write and a read in flight together
    host.order = AxilRandomOrder;
    for (int n = 0; n < 20; n++) begin
      bit [31:0] value = host.next_random();
      mgb_axil_resp_e write_resp;
      fork
        host.write(32'h10, value, 4'hf, write_resp);
        host.read(32'h14, data, resp);
      join
      shadow[4] = value;
      check("axil", write_resp == AxilOkay && resp == AxilOkay && data == shadow[5], "concurrent write and read");
      host.read(32'h10, data, resp);
      check("axil", data == value, "concurrent write landed");
    end

    // error responses
    host.write(32'h3c, 32'h1, 4'hf, resp);
    check("axil", resp == AxilSlvErr, $sformatf("read-only write gives %s", resp.name()));
    host.write(32'h100, 32'h1, 4'hf, resp);
    check("axil", resp == AxilDecErr, $sformatf("unmapped write gives %s", resp.name()));
    host.read(32'h200, data, resp);
    check("axil", resp == AxilDecErr, $sformatf("unmapped read gives %s", resp.name()));

    // reset in mid-write and mid-read, with the request or the response pending
    host.max_delay = 0;
    for (int pending_response = 0; pending_response < 2; pending_response++) begin
      realtime returned;
      realtime released;
      u_regs.response_delay = pending_response != 0 ? 30 : 0;
      u_regs.ready_percent = pending_response != 0 ? 100 : 0;
      fork
        begin
          host.write(32'h8, 32'hcafe_f00d, 4'hf, resp);
          returned = $realtime;
        end
        begin
          repeat (10) @(posedge clk);
          core_reset(3);
          released = $realtime;
        end
      join
      check("axil", resp == AxilAborted, $sformatf("write under reset gives %s", resp.name()));
      check("axil", returned < released, "write abort reported during the reset");
      check("axil", !axil.awvalid && !axil.wvalid && !axil.bready, "write valids dropped");
      fork
        begin
          host.read(32'h8, data, resp);
          returned = $realtime;
        end
        begin
          repeat (5) @(posedge clk);
          core_reset(3);
          released = $realtime;
        end
      join
      check("axil", resp == AxilAborted, $sformatf("read under reset gives %s", resp.name()));
      check("axil", returned < released, "read abort reported during the reset");
    end
    u_regs.ready_percent = 100;

    // an access called in reset goes out on the first edge after it
    u_regs.response_delay = 0;
    host.order = AxilTogether;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    fork
      host.write(32'h8, 32'h1234_5678, 4'hf, resp);
      begin
        repeat (3) @(posedge clk);
        check("axil", !axil.awvalid && !axil.wvalid, "no valids in reset");
        #(CorePeriod / 4) release_core();
        @(posedge clk);
        check("axil", axil.awvalid && axil.wvalid, "valids on the first edge after reset");
      end
    join
    check("axil", host.aborted == 4, $sformatf("abort count %0d", host.aborted));
    check("axil", resp == AxilOkay, "first write after reset");
    host.read(32'h8, data, resp);
    check("axil", resp == AxilOkay && data == 32'h1234_5678, "first write after reset landed");
    host.read(32'h4, data, resp);
    check("axil", data == 32'h0101_0101, "registers reset");
  endtask

  // ---------------------------------------------------------------- AXI4 memory tests
  task automatic check_bursts(string what, int unsigned first, int unsigned count, bit bound_check);
    mgb_axi_burst done;
    int unsigned worst = 0;
    for (int unsigned k = first; k < first + count; k++) begin
      longint unsigned start = aw_cycles[k] > last_w_cycles[k] ? aw_cycles[k] : last_w_cycles[k];
      bit got = memory.done.try_get(done) != 0;
      check("axi", got, $sformatf("%s burst %0d reported", what, k));
      if (!got) return;
      check("axi", done.addr == sent[k].addr && done.id == sent[k].id && done.data == sent[k].data,
            $sformatf("%s burst %0d content", what, k));
      check("axi", b_ids[k] == sent[k].id, $sformatf("%s burst %0d BID", what, k));
      check("axi", done.b_cycle == b_take_cycles[k] && done.resp == b_resps[k],
            $sformatf("%s burst %0d report cycle %0d want %0d", what, k, done.b_cycle, b_take_cycles[k]));
      check("axi", b_present_cycles[k] > start, $sformatf("%s burst %0d B before its request", what, k));
      if (bound_check)
        check("axi", b_present_cycles[k] - start <= 64'(LatencyBound),
              $sformatf("%s burst %0d B after %0d cycles", what, k, b_present_cycles[k] - start));
      if (b_present_cycles[k] - start > 64'(worst)) worst = int'(b_present_cycles[k] - start);
    end
    $display("%s: %0d bursts, worst B latency %0d cycles, peak outstanding %0d", what, count, worst,
             peak_outstanding);
  endtask

  task automatic test_axi_mem();
    bit reset_hit;
    bit [63:0] expected[bit [63:0]];
    int unsigned errors = 0;
    mgb_axi_burst done;

    // bound enforced at configuration
    check("axi", !memory.set_latency(1, LatencyBound + 1), "latency over the bound refused");
    check("axi", memory.max_latency <= LatencyBound, "refused latency not applied");
    check("axi", memory.set_latency(1, LatencyBound), "latency up to the bound accepted");

    // full readiness on the master side, random latency up to the bound
    memory.aw_ready_percent = 70;
    memory.w_ready_percent = 70;
    master_limit = 32;
    master_gap = 1;
    clear_axi_monitor();
    master_restart();
    master_run(300, reset_hit);
    check("axi", !reset_hit && b_taken == 300, $sformatf("all B responses (%0d)", b_taken));
    check_bursts("ready master", 0, 300, 1'b1);
    check("axi", peak_outstanding == 16, $sformatf("outstanding peaks at 16 (%0d)", peak_outstanding));
    check("axi", memory.worst_latency > LatencyBound / 2, "latency spread reaches the upper half");

    // memory content, last writer wins
    foreach (sent[k]) foreach (sent[k].data[b]) expected[64'(sent[k].addr >> 3) + 64'(b)] = sent[k].data[b];
    foreach (expected[key]) if (memory.read_word(40'(key << 3)) != expected[key]) errors++;
    check("axi", errors == 0 && memory.memory.size() == expected.size(),
          $sformatf("memory content, %0d wrong words", errors));

    // W ahead of AW, BREADY backpressure, error injection
    memory.error_on_burst(memory.bursts_accepted + 5, AxiSlvErr);
    memory.error_on_range(40'h00_0100_0000, 40'h00_0100_3fff, AxiDecErr);
    void'(memory.set_latency(20, 200));
    master_w_first = 1'b1;
    master_bready = 40;
    master_gap = 2;
    clear_axi_monitor();
    master_restart();
    master_run(200, reset_hit);
    check("axi", !reset_hit && b_taken == 200, $sformatf("all B responses with W first (%0d)", b_taken));
    check_bursts("W first", 0, 200, 1'b0);
    errors = 0;
    foreach (b_resps[k]) begin
      logic [1:0] want = k == 5 ? AxiSlvErr : sent[k].addr <= 40'h00_0100_3fff ? AxiDecErr : AxiOkay;
      if (b_resps[k] != want) errors++;
      if (want != AxiOkay && memory.has_word(sent[k].addr)
          && memory.read_word(sent[k].addr) == sent[k].data[0]) errors++;
    end
    check("axi", errors == 0, $sformatf("injected errors, %0d wrong", errors));
    check("axi", memory.errors_returned > 20, $sformatf("range errors seen (%0d)", memory.errors_returned));
    memory.clear_errors();
    master_w_first = 1'b0;
    master_bready = 100;

    // core reset with bursts in flight, then traffic again
    clear_axi_monitor();
    master_restart();
    void'(memory.set_latency(100, 400));
    fork
      master_run(64, reset_hit);
      begin
        wait (aw_sent >= 20);
        repeat (3) @(posedge clk);
        core_reset(5);
      end
    join
    check("axi", reset_hit && memory.bursts_dropped > 0, $sformatf("reset dropped %0d bursts", memory.bursts_dropped));
    while (memory.done.try_get(done) != 0) ;
    repeat (LatencyBound + 50) @(posedge clk);
    check("axi", b_take_cycles.size() == b_taken && !axi.bvalid, "no B after the reset for old bursts");
    check("axi", memory.done.num() == 0, "no report after the reset for old bursts");
    clear_axi_monitor();
    master_restart();
    master_run(40, reset_hit);
    check("axi", !reset_hit && b_taken == 40, "traffic after reset");
    check_bursts("after reset", 0, 40, 1'b1);
    check("axi", memory.model_errors == 0, "model self-checks");
  endtask

  // ---------------------------------------------------------------- front-end tests
  localparam int CaFirstChips[32] = '{
    'o1440, 'o1620, 'o1710, 'o1744, 'o1133, 'o1455, 'o1131, 'o1454, 'o1626, 'o1504, 'o1642, 'o1750, 'o1764,
    'o1772, 'o1775, 'o1776, 'o1156, 'o1467, 'o1633, 'o1715, 'o1746, 'o1763, 'o1063, 'o1706, 'o1743, 'o1761,
    'o1770, 'o1774, 'o1127, 'o1453, 'o1625, 'o1712};

  task automatic test_codes();
    int h = u_fe.handle;
    for (int prn = 1; prn <= 32; prn++) begin
      int first = 0;
      int ones = 0;
      int diff = 0;
      void'(mgb_fe_sat_ca(h, 0, prn));
      void'(mgb_fe_sat_ca_init(h, 1, mgb_fe_ca_g2_init(prn)));
      void'(mgb_fe_sat_lfsr(h, 2, 10, 32'h204, 32'h3ff, 0, 10, 32'h3a6, 32'(mgb_fe_ca_g2_init(prn)), 0, 1023));
      for (int c = 0; c < 10; c++) first = (first << 1) | mgb_fe_code_bit(h, 0, c);
      for (int c = 0; c < 1023; c++) begin
        ones += mgb_fe_code_bit(h, 0, c);
        if (mgb_fe_code_bit(h, 1, c) != mgb_fe_code_bit(h, 0, c)) diff++;
        if (mgb_fe_code_bit(h, 2, c) != mgb_fe_code_bit(h, 0, c)) diff++;
      end
      check("codes", first == CaFirstChips[prn-1], $sformatf("PRN %0d first chips %o", prn, first));
      check("codes", ones == 512, $sformatf("PRN %0d has %0d ones", prn, ones));
      check("codes", diff == 0, $sformatf("PRN %0d G2 initial state code differs in %0d chips", prn, diff));
    end
    check("codes", mgb_fe_code_length(h, 0) == 1023, "C/A length");

    // memory code and a short-cycled register
    void'(mgb_fe_sat_memory(h, 3, 40));
    void'(mgb_fe_sat_memory_word(h, 3, 0, 32'hf0f0_1234));
    void'(mgb_fe_sat_memory_word(h, 3, 1, 32'h0000_00a5));
    begin
      bit [39:0] want = {8'ha5, 32'hf0f0_1234};
      int diff = 0;
      for (int c = 0; c < 40; c++) if (mgb_fe_code_bit(h, 3, c) != int'(want[c])) diff++;
      check("codes", diff == 0 && mgb_fe_code_bit(h, 3, 40) == -1, "memory code bits");
    end
    void'(mgb_fe_sat_lfsr(h, 4, 4, 32'h9, 32'h1, 5, 0, 0, 0, 0, 15));
    begin
      int diff = 0;
      for (int c = 0; c < 15; c++) if (mgb_fe_code_bit(h, 4, c) != mgb_fe_code_bit(h, 4, c % 5)) diff++;
      check("codes", diff == 0, "reload after five steps");
    end
    check("codes", mgb_fe_sat_lfsr(h, 4, 33, 1, 1, 0, 0, 0, 0, 0, 15) == -1, "bad LFSR length refused");
    for (int sat = 0; sat < 5; sat++) void'(mgb_fe_sat_enable(h, sat, 0));
  endtask

  // Gaussian tail probability P(X > x) for unit variance
  function automatic real tail(real x);
    real t = 1.0 / (1.0 + 0.3275911 * (x < 0 ? -x : x) / $sqrt(2.0));
    real y = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 + t * 1.061405429))));
    real erfc = y * $exp(-x * x / 2.0);
    return x >= 0 ? erfc / 2.0 : 1.0 - erfc / 2.0;
  endfunction

  task automatic fe_reset(int unsigned cycles);
    fe_rst_n <= 1'b0;
    repeat (cycles) @(posedge fe_clk);
    #(FrontEndPeriod / 4) fe_rst_n = 1'b1;
    wait (u_fe.fe_rst_ni);
  endtask

  task automatic wait_samples(int unsigned count);
    while (seen.size() < count) @(posedge fe_clk);
  endtask

  // Stream indices and recording, with gaps and front-end resets
  task automatic test_fe_stream();
    int h = u_fe.handle;
    int errors;
    u_fe.enable = 1'b0;
    mgb_fe_set_pattern(h, 1, 77);
    mgb_fe_set_pattern(u_twin.handle, 1, 77);
    u_twin.gap_percent = 25;
    u_fe.gap_percent = 25;
    fe_reset(3);
    u_fe.enable = 1'b1;
    wait_samples(70000);
    u_fe.enable = 1'b0;
    repeat (3) @(posedge fe_clk);
    errors = 0;
    foreach (seen[k]) if (k >= seen.size() - 65536 && mgb_fe_get_sample(h, longint'(k)) != int'(seen[k])) errors++;
    check("fe", mgb_fe_count(h) == longint'(seen.size()), $sformatf("count %0d, monitor %0d", mgb_fe_count(h), seen.size()));
    check("fe", errors == 0, $sformatf("recorded samples, %0d wrong", errors));
    check("fe", mgb_fe_get_sample(h, 0) == -1 && mgb_fe_get_sample(h, longint'(seen.size())) == -1,
          "samples outside the record refused");

    // same seed gives the same stream, here under different gaps
    errors = 0;
    for (int k = 0; k < 4000; k++) if (twin_seen[k] != seen[k]) errors++;
    check("fe", twin_seen.size() > 4000 && errors == 0, $sformatf("pattern reproducible, %0d differ", errors));
    u_twin.enable = 1'b0;
    begin
      int same = mgb_fe_create(FeRate, 98);
      int other = mgb_fe_create(FeRate, 99);
      int counts[16];
      real chi2 = 0.0;
      mgb_fe_set_pattern(same, 1, 77);
      errors = 0;
      foreach (seen[k]) if (mgb_fe_next(same) != int'(seen[k])) errors++;
      check("fe", errors == 0, $sformatf("pattern from a fresh model, %0d differ", errors));
      mgb_fe_set_pattern(other, 1, 78);
      errors = 0;
      for (int k = 0; k < 4000; k++) if (mgb_fe_next(other) == int'(seen[k])) errors++;
      check("fe", errors < 4000 / 256 * 3, $sformatf("other seed differs, %0d equal", errors));
      foreach (seen[k]) counts[seen[k][7:4]]++;
      foreach (counts[c]) chi2 += (counts[c] - seen.size() / 16.0) ** 2 / (seen.size() / 16.0);
      check("fe", chi2 < 40.0, $sformatf("pattern codes uniform, chi2 %f", chi2));
    end

    // periodic gaps and a reset with samples offered during it
    u_fe.gap_percent = 0;
    u_fe.set_gap_periodic(2, 3);
    u_fe.reset_valid = 1'b1;
    u_fe.release_cycles = 0;
    fe_reset(4);
    u_fe.enable = 1'b1;
    wait_samples(3000);
    fe_reset(2);
    wait_samples(500);
    u_fe.enable = 1'b0;
    repeat (3) @(posedge fe_clk);
    errors = 0;
    foreach (seen[k]) if (mgb_fe_get_sample(h, longint'(k)) != int'(seen[k])) errors++;
    check("fe", mgb_fe_count(h) == longint'(seen.size()) && errors == 0, $sformatf("restart after reset, %0d wrong", errors));
    u_fe.set_gap_periodic(1, 1);
    u_fe.reset_valid = 1'b0;
    u_fe.release_cycles = 4;
    mgb_fe_set_pattern(h, 0, 0);
  endtask

  // Quantizer: noise histogram and a noiseless exact check
  task automatic test_fe_quantizer();
    int h = u_fe.handle;
    int counts[16];
    int errors = 0;
    int clipped = 0;
    real sigma = 6.0;
    mgb_fe_set_levels(h, sigma, 1.0, 1);
    fe_reset(3);
    u_fe.enable = 1'b1;
    wait_samples(40000);
    u_fe.enable = 1'b0;
    foreach (seen[k]) begin
      counts[seen[k][7:4]]++;
      counts[seen[k][3:0]]++;
    end
    for (int c = -8; c <= 7; c++) begin
      real low = c == -8 ? -1.0e9 : 2.0 * c;
      real high = c == 7 ? 1.0e9 : 2.0 * c + 2.0;
      real p = tail(low / sigma) - tail(high / sigma);
      real n = 2.0 * seen.size();
      real got = counts[c & 15];
      real spread = 5.0 * $sqrt(n * p * (1.0 - p)) + 1.0;
      check("quantizer", got > n * p - spread && got < n * p + spread,
            $sformatf("code %0d: %0d against %f", c, counts[c & 15], n * p));
    end

    // noiseless, one satellite: every sample from the truth
    void'(mgb_fe_sat_ca(h, 0, 7));
    void'(mgb_fe_sat_signal(h, 0, 68.0, CaChipRate, 100.25, 0.3, 1, 1000));
    void'(mgb_fe_sat_dynamics(h, 0, 3000.0, -50.0, 0.0, -1));
    mgb_fe_set_levels(h, sigma, 1.5, 0);
    fe_reset(3);
    u_fe.enable = 1'b1;
    wait_samples(20000);
    u_fe.enable = 1'b0;
    foreach (seen[k]) begin
      real code_phase, chips, phase, doppler, rate;
      int data;
      real amplitude, x[2];
      void'(mgb_fe_truth(h, 0, longint'(k), code_phase, chips, phase, doppler, rate, data));
      amplitude = 1.5 * mgb_fe_sat_amplitude(h, 0) * (mgb_fe_code_bit(h, 0, int'($floor(code_phase))) != 0 ? -1.0 : 1.0)
                  * (data != 0 ? -1.0 : 1.0);
      x[0] = amplitude * $cos(2.0 * 3.14159265358979 * phase);
      x[1] = amplitude * $sin(2.0 * 3.14159265358979 * phase);
      for (int part = 0; part < 2; part++) begin
        int code = int'($floor(x[part] / 2.0));
        logic signed [3:0] got = part == 0 ? seen[k][7:4] : seen[k][3:0];
        real margin = x[part] / 2.0 - $floor(x[part] / 2.0 + 0.5);
        code = code < -8 ? -8 : code > 7 ? 7 : code;
        if (code == -8 || code == 7) clipped++;
        if (int'(got) != code && (margin > 1e-6 || margin < -1e-6)) errors++;
      end
    end
    check("quantizer", errors == 0, $sformatf("noiseless samples against truth, %0d wrong", errors));
    check("quantizer", clipped > 100, $sformatf("clipping reached (%0d)", clipped));
    void'(mgb_fe_sat_enable(h, 0, 0));
  endtask

  // C/N0 by correlation against the truth, plus truth self-consistency
  task automatic test_fe_signal();
    int h = u_fe.handle;
    real cn0[2] = '{50.0, 44.0};
    int prn[2] = '{3, 17};
    int block = int'(FeRate / 1000.0);
    int blocks = 80;
    real ppm = 2.5;
    mgb_fe_set_levels(h, 6.0, 1.0, 1);
    mgb_fe_set_clock(h, ppm);
    for (int s = 0; s < 2; s++) begin
      void'(mgb_fe_sat_ca(h, s, prn[s]));
      void'(mgb_fe_sat_signal(h, s, cn0[s], CaChipRate, 300.0 * s + 7.5, 0.1 * s, 1, CaChipsPerBit));
      void'(mgb_fe_sat_dynamics(h, s, s == 0 ? 1234.5 : -2750.0, s == 0 ? 40.0 : -15.0, s == 0 ? 5.0 : 0.0, -1));
    end
    fe_reset(3);
    u_fe.enable = 1'b1;
    wait_samples(block * blocks);
    u_fe.enable = 1'b0;
    for (int s = 0; s < 2; s++) begin
      real sum_signal = 0.0, sum_power = 0.0, sum_quadrature = 0.0, estimate;
      int transitions = 0, last_data = -1;
      for (int b = 0; b < blocks; b++) begin
        real re = 0.0, im = 0.0;
        for (int n = b * block; n < (b + 1) * block; n++) begin
          real code_phase, chips, phase, doppler, rate, sign, si, sq;
          int data;
          logic signed [3:0] ci, cq;
          void'(mgb_fe_truth(h, s, longint'(n), code_phase, chips, phase, doppler, rate, data));
          {ci, cq} = seen[n];
          si = 2.0 * ci + 1.0;
          sq = 2.0 * cq + 1.0;
          sign = (mgb_fe_code_bit(h, s, int'($floor(code_phase))) != 0 ? -1.0 : 1.0) * (data != 0 ? -1.0 : 1.0);
          re += sign * (si * $cos(6.283185307179586 * phase) + sq * $sin(6.283185307179586 * phase));
          im += sign * (sq * $cos(6.283185307179586 * phase) - si * $sin(6.283185307179586 * phase));
          sum_power += si * si + sq * sq;
          if (data != last_data) transitions++;
          last_data = data;
        end
        sum_signal += re;
        sum_quadrature += im;
      end
      begin
        real amplitude = sum_signal / (block * blocks);
        real noise = sum_power / (block * blocks) - amplitude * amplitude;
        estimate = 10.0 * $log10(amplitude * amplitude * FeRate / noise);
      end
      $display("satellite %0d: C/N0 set %.1f, estimated %.2f dB-Hz, %0d data bits", s, cn0[s], estimate, transitions);
      check("signal", estimate > cn0[s] - 0.5 && estimate < cn0[s] + 0.4,
            $sformatf("satellite %0d C/N0 %f against %f", s, estimate, cn0[s]));
      check("signal", sum_quadrature / sum_signal < 0.1 && sum_quadrature / sum_signal > -0.1,
            "residual phase near zero");
      check("signal", transitions > 1, "data bits change");
    end

    // truth: coherent code Doppler, clock offset, finite differences
    begin
      real p0, c0, f0, d0, r0, p1, c1, f1, d1, r1, pm, cm, fm, dm, rm;
      int data;
      longint n0 = 1000;
      longint span = 2048;
      real seconds = span / FeRate;
      real eps = ppm * 1e-6;
      void'(mgb_fe_truth(h, 0, 0, p0, c0, f0, d0, r0, data));
      check("signal", d0 > (1234.5 - eps * 1575.42e6) / (1.0 + eps) - 1e-6
                      && d0 < (1234.5 - eps * 1575.42e6) / (1.0 + eps) + 1e-6,
            $sformatf("Doppler with the clock offset %f", d0));
      void'(mgb_fe_truth(h, 0, n0, p0, c0, f0, d0, r0, data));
      void'(mgb_fe_truth(h, 0, n0 + span / 2, pm, cm, fm, dm, rm, data));
      void'(mgb_fe_truth(h, 0, n0 + span, p1, c1, f1, d1, r1, data));
      check("signal", (r0 / CaChipRate - 1.0) - d0 / 1575.42e6 < 1e-12
                      && (r0 / CaChipRate - 1.0) - d0 / 1575.42e6 > -1e-12, "code Doppler coherent with carrier");
      check("signal", (f1 - f0) / seconds - dm < 1e-3 && (f1 - f0) / seconds - dm > -1e-3,
            $sformatf("carrier phase slope %f against Doppler %f", (f1 - f0) / seconds, dm));
      check("signal", (c1 - c0) / seconds - rm < 1e-3 && (c1 - c0) / seconds - rm > -1e-3,
            $sformatf("code phase slope %f against rate %f", (c1 - c0) / seconds, rm));
      check("signal", d1 > d0, "Doppler rate applied");
    end

    // a change of dynamics at a future index keeps the phases continuous
    begin
      real p0, c0, f0, d0, r0, p1, c1, f1, d1, r1;
      int data;
      longint at = mgb_fe_count(h) + 1000;
      real want = (500.0 - ppm * 1e-6 * 1575.42e6) / (1.0 + ppm * 1e-6);
      void'(mgb_fe_truth(h, 0, at, p0, c0, f0, d0, r0, data));
      check("signal", mgb_fe_sat_dynamics(h, 0, 500.0, 0.0, 0.0, at) == 0, "future dynamics accepted");
      check("signal", mgb_fe_sat_dynamics(h, 0, 500.0, 0.0, 0.0, 10) == -1, "past dynamics refused");
      void'(mgb_fe_truth(h, 0, at, p1, c1, f1, d1, r1, data));
      check("signal", f1 == f0 && c1 == c0, "phases continuous at the change");
      check("signal", d1 > want - 1e-6 && d1 < want + 1e-6, $sformatf("new Doppler %f", d1));
      void'(mgb_fe_truth(h, 0, at + 2048, p1, c1, f1, d0, r1, data));
      check("signal", (f1 - f0) * FeRate / 2048.0 > want - 1e-3 && (f1 - f0) * FeRate / 2048.0 < want + 1e-3,
            "new Doppler drives the phase");
    end
    check("signal", mgb_fe_sat_ca(h, 11, 1) == 0 && mgb_fe_sat_ca(h, 12, 1) == -1, "twelve satellites");
    for (int s = 0; s < 12; s++) void'(mgb_fe_sat_enable(h, s, 0));
    mgb_fe_set_clock(h, 0.0);
  endtask

  // ---------------------------------------------------------------- protocol faults
  // Each case breaks one rule on purpose and must be stopped by its assertion
  task automatic violate(string what);
    memory.aw_ready_percent = 0;
    memory.w_ready_percent = 0;
    u_regs.ready_percent = 0;
    @(negedge clk);
    case (what)
      "axil_aw_hold": begin
        axil.awvalid = 1'b1;
        repeat (2) @(negedge clk);
        axil.awvalid = 1'b0;
      end
      "axil_reset_valid": begin
        rst_n = 1'b0;
        @(negedge clk);
        axil.arvalid = 1'b1;
      end
      "axi_shape": begin
        axi.awlen = 8'd3;
        axi.awvalid = 1'b1;
      end
      "axi_align": begin
        axi.awaddr = 40'h10_0000_0020;
        axi.awvalid = 1'b1;
      end
      "axi_strobe": begin
        axi.wstrb = 8'h7f;
        axi.wvalid = 1'b1;
      end
      "axi_w_hold": begin
        axi.wdata = 64'h1;
        axi.wvalid = 1'b1;
        repeat (2) @(negedge clk);
        axi.wdata = 64'h2;
      end
      "axi_wlast": begin
        memory.w_ready_percent = 100;
        for (int beat = 0; beat < 4; beat++) begin
          axi.wlast = beat == 3;
          axi.wvalid = 1'b1;
          @(negedge clk);
        end
      end
      default: $fatal(1, "unknown violation %s", what);
    endcase
    repeat (10) @(posedge clk);
    $display("violation %s not caught", what);
    $finish;
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    automatic int unsigned failures = 0;
    automatic int unsigned total = 0;
    string violation;
    host = new(axil, 5);
    memory = new(axi, 9);
    master_idle();
    fork
      memory.run();
    join_none
    repeat (5) @(posedge clk);
    #(CorePeriod / 4) release_core();
    if ($value$plusargs("violate=%s", violation)) violate(violation);

    fork
      begin
        test_axil();
        test_axi_mem();
      end
      begin
        test_codes();
        test_fe_stream();
        test_fe_quantizer();
        test_fe_signal();
      end
    join

    foreach (groups[g]) begin
      $display("%s: %0d passed, %0d failed", groups[g], passed[groups[g]], failed[groups[g]]);
      failures += failed[groups[g]];
      total += passed[groups[g]];
    end
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("%0d passed, %0d failed", total, failures);
    $finish;
  end

endmodule
