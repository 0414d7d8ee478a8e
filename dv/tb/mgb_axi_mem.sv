// AXI4 write-only memory for the record master

package mgb_axi_mem_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  localparam bit [1:0] AxiOkay = 2'd0;
  localparam bit [1:0] AxiSlvErr = 2'd2;
  localparam bit [1:0] AxiDecErr = 2'd3;

  class mgb_axi_burst;
    int unsigned     number;        // order of AW acceptance since the model started
    bit [39:0]       addr;
    bit [3:0]        id;
    bit [63:0]       data[8];
    bit [1:0]        resp;
    longint unsigned aw_cycle;
    longint unsigned last_w_cycle;
    longint unsigned b_cycle;       // cycle of the B handshake
    time             b_time;
    int unsigned     latency;       // B handshake minus the later of AW and the last W beat
    longint unsigned due;
  endclass

  typedef struct {
    bit [39:0] low;
    bit [39:0] high;
    bit [1:0]  resp;
  } mgb_axi_error_range_t;

  class mgb_axi_mem;
    virtual mgb_axi_if vif;

    // options
    int unsigned aw_ready_percent = 100;
    int unsigned w_ready_percent = 100;
    int unsigned min_latency = 1;
    int unsigned max_latency = 64;
    int unsigned latency_bound = 480;
    int unsigned max_outstanding = 16;
    bit report_bursts = 1'b1;

    mailbox #(mgb_axi_burst) done = new();
    bit [63:0] memory[bit [63:0]];

    // statistics
    longint unsigned cycle;
    int unsigned bursts_accepted;
    int unsigned bursts_done;
    int unsigned errors_returned;
    int unsigned bursts_dropped;
    int unsigned resets;
    int unsigned worst_latency;
    int unsigned late_by_bready;
    int unsigned config_errors;
    int unsigned model_errors;

    local int unsigned random_state;
    local bit [1:0] error_burst[int unsigned];
    local mgb_axi_error_range_t error_ranges[$];
    local mgb_axi_burst aw_queue[$];
    local mgb_axi_burst w_queue[$];
    local mgb_axi_burst b_queue[$];
    local bit [63:0] w_beats[$];
    local bit b_presenting;
    local bit next_awready;
    local bit next_wready;
    local bit next_bvalid;
    local bit [3:0] next_bid;
    local bit [1:0] next_bresp;
    local bit bready_stalled;

    function new(virtual mgb_axi_if vif, int unsigned seed = 1);
      this.vif = vif;
      random_state = seed | 1;
      drop_outputs();
    endfunction

    function int unsigned next_random();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    // Returns 0 and keeps the bound if asked for more than it
    function bit set_latency(int unsigned min_cycles, int unsigned max_cycles);
      if (max_cycles > latency_bound || min_cycles > max_cycles || max_cycles == 0) begin
        $display("mgb_axi_mem: latency %0d..%0d refused, the bound is %0d cycles", min_cycles, max_cycles,
               latency_bound);
        config_errors++;
        return 1'b0;
      end
      min_latency = min_cycles;
      max_latency = max_cycles;
      return 1'b1;
    endfunction

    function void error_on_burst(int unsigned number, bit [1:0] resp);
      error_burst[number] = resp;
    endfunction

    function void error_on_range(bit [39:0] low, bit [39:0] high, bit [1:0] resp);
      error_ranges.push_back('{low, high, resp});
    endfunction

    function void clear_errors();
      error_burst.delete();
      error_ranges.delete();
    endfunction

    function bit [63:0] read_word(bit [39:0] byte_addr);
      bit [63:0] key = 64'(byte_addr >> 3);
      return memory.exists(key) ? memory[key] : 64'h0;
    endfunction

    function bit has_word(bit [39:0] byte_addr);
      return memory.exists(64'(byte_addr >> 3));
    endfunction

    function void write_word(bit [39:0] byte_addr, bit [63:0] data);
      memory[64'(byte_addr >> 3)] = data;
    endfunction

    function int unsigned outstanding();
      return aw_queue.size() + b_queue.size();
    endfunction

    task automatic run();
      fork
        forever begin
          @(negedge vif.rst_n);
          drop_state();
        end
        forever begin
          @(posedge vif.clk);
          step();
        end
        forever begin
          @(negedge vif.clk);
          drive();
        end
      join
    endtask

    local function void drop_outputs();
      next_awready = 1'b0;
      next_wready = 1'b0;
      next_bvalid = 1'b0;
      vif.awready = 1'b0;
      vif.wready = 1'b0;
      vif.bvalid = 1'b0;
      vif.bid = '0;
      vif.bresp = '0;
      b_presenting = 1'b0;
    endfunction

    // Nothing from before a reset survives it, as AXI requires of ports
    // that share the reset.
    local function void drop_state();
      bursts_dropped += aw_queue.size() + b_queue.size();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      w_beats.delete();
      bready_stalled = 1'b0;
      resets++;
      drop_outputs();
    endfunction

    local function bit [1:0] injected(mgb_axi_burst burst);
      if (error_burst.exists(burst.number)) return error_burst[burst.number];
      foreach (error_ranges[k])
        if (burst.addr >= error_ranges[k].low && burst.addr <= error_ranges[k].high) return error_ranges[k].resp;
      return AxiOkay;
    endfunction

    local function void step();
      bit aw_taken;
      bit w_taken;
      bit b_taken;
      mgb_axi_burst burst;
      cycle++;
      if (!vif.rst_n) begin
        drop_outputs();
        return;
      end
      aw_taken = vif.awvalid && vif.awready;
      w_taken = vif.wvalid && vif.wready;
      b_taken = vif.bvalid && vif.bready;
      if (vif.bvalid && !vif.bready) bready_stalled = 1'b1;

      // address
      if (aw_taken) begin
        burst = new();
        burst.number = bursts_accepted++;
        burst.addr = vif.awaddr;
        burst.id = vif.awid;
        burst.aw_cycle = cycle;
        aw_queue.push_back(burst);
      end

      // data, which may lead its address
      if (w_taken) begin
        w_beats.push_back(vif.wdata);
        if (vif.wlast) begin
          burst = new();
          foreach (burst.data[k]) burst.data[k] = k < w_beats.size() ? w_beats[k] : 64'h0;
          burst.last_w_cycle = cycle;
          w_queue.push_back(burst);
          w_beats.delete();
        end
      end

      // pair and schedule the response
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        mgb_axi_burst address = aw_queue.pop_front();
        mgb_axi_burst data = w_queue.pop_front();
        int unsigned latency = pick_latency();
        address.data = data.data;
        address.last_w_cycle = data.last_w_cycle;
        address.due = start_cycle(address) + 64'(latency);
        address.resp = injected(address);
        b_queue.push_back(address);
      end

      // response taken
      if (b_taken) begin
        burst = b_queue.pop_front();
        complete(burst);
        b_presenting = 1'b0;
        if (b_queue.size() == 0) bready_stalled = 1'b0;
      end

      // next response, in order
      if (!b_presenting && b_queue.size() > 0 && b_queue[0].due <= cycle + 1) begin
        burst = b_queue[0];
        // In order, a response can only be pushed past the bound by BREADY
        // held low on an earlier one.
        if (cycle + 1 > start_cycle(burst) + 64'(latency_bound) && !bready_stalled) begin
          $error("mgb_axi_mem: B for burst %0d at 0x%0h comes %0d cycles late", burst.number, burst.addr,
                 cycle + 1 - start_cycle(burst) - 64'(latency_bound));
          model_errors++;
        end
        next_bvalid = 1'b1;
        next_bid = burst.id;
        next_bresp = burst.resp;
        b_presenting = 1'b1;
      end else if (!b_presenting) begin
        next_bvalid = 1'b0;
      end

      // readiness for the next edge
      next_awready = outstanding() < max_outstanding && chance(aw_ready_percent);
      next_wready = w_queue.size() < max_outstanding && chance(w_ready_percent);
    endfunction

    // Outputs change after the falling edge, away from the master's sampling edge
    local function void drive();
      if (!vif.rst_n) begin
        drop_outputs();
        return;
      end
      vif.awready = next_awready;
      vif.wready = next_wready;
      vif.bvalid = next_bvalid;
      vif.bid = next_bid;
      vif.bresp = next_bresp;
    endfunction

    local function longint unsigned start_cycle(mgb_axi_burst burst);
      return burst.aw_cycle > burst.last_w_cycle ? burst.aw_cycle : burst.last_w_cycle;
    endfunction

    local function bit chance(int unsigned percent);
      return (next_random() % 100) < percent;
    endfunction

    local function int unsigned pick_latency();
      int unsigned low = min_latency < 1 ? 1 : min_latency;
      int unsigned high = max_latency;
      if (high > latency_bound) begin
        if (config_errors == 0) $display("mgb_axi_mem: error: max_latency %0d over the bound %0d, clamped", high, latency_bound);
        config_errors++;
        high = latency_bound;
      end
      if (low > high) low = high;
      return low + next_random() % (high - low + 1);
    endfunction

    local function void complete(mgb_axi_burst burst);
      burst.b_cycle = cycle;
      burst.b_time = $time;
      burst.latency = int'(cycle - start_cycle(burst));
      if (burst.latency > worst_latency) worst_latency = burst.latency;
      if (burst.latency > latency_bound) begin
        $display("%t mgb_axi_mem: burst %0d took %0d cycles, over the bound because BREADY was held low", $time,
                 burst.number, burst.latency);
        late_by_bready++;
      end
      if (burst.resp == AxiOkay) begin
        foreach (burst.data[k]) write_word(burst.addr + 40'(8 * k), burst.data[k]);
      end else begin
        errors_returned++;
      end
      bursts_done++;
      if (report_bursts) void'(done.try_put(burst));
    endfunction

  endclass

endpackage
