// AXI4-Lite host BFM

package mgb_axil_bfm_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  typedef enum int {
    AxilOkay    = 0,
    AxilExOkay  = 1,
    AxilSlvErr  = 2,
    AxilDecErr  = 3,
    AxilAborted = 4,
    AxilTimeout = 5
  } mgb_axil_resp_e;

  typedef enum int {
    AxilTogether,
    AxilAwFirst,
    AxilWFirst,
    AxilRandomOrder
  } mgb_axil_order_e;

  class mgb_axil_bfm;
    virtual mgb_axil_if vif;

    // options
    mgb_axil_order_e order = AxilTogether;
    int unsigned max_delay = 0;
    int unsigned ready_percent = 100;
    int unsigned order_wait = 16;
    int unsigned timeout_cycles = 10000;

    // statistics
    int unsigned writes;
    int unsigned reads;
    int unsigned aborted;

    local int unsigned random_state;
    local semaphore write_lock;
    local semaphore read_lock;
    local bit aw_done;
    local bit w_done;

    function new(virtual mgb_axil_if vif, int unsigned seed = 1);
      this.vif = vif;
      random_state = seed | 1;
      write_lock = new(1);
      read_lock = new(1);
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.bready = 1'b0;
      vif.arvalid = 1'b0;
      vif.rready = 1'b0;
      vif.awaddr = '0;
      vif.awprot = '0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.araddr = '0;
      vif.arprot = '0;
    endfunction

    function int unsigned next_random();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    local function int unsigned delay();
      return max_delay == 0 ? 0 : next_random() % (max_delay + 1);
    endfunction

    local function bit chance(int unsigned percent);
      return (next_random() % 100) < percent;
    endfunction

    // Drives change after a falling edge and samples are taken at the rising
    // edge, so no drive races the slave's sampling edge.
    local task automatic drive_point();
      @(negedge vif.clk);
    endtask

    local task automatic sample_point();
      @(posedge vif.clk);
    endtask

    // An access called in reset waits for its end. One in flight when the
    // reset asserts is dropped at once and returns AxilAborted.
    task automatic write(input bit [31:0] addr, input bit [31:0] data, input bit [3:0] strb,
                         output mgb_axil_resp_e resp);
      mgb_axil_resp_e result = AxilAborted;
      write_lock.get();
      wait (vif.rst_n);
      fork
        begin
          fork
            write_body(addr, data, strb, result);
            begin
              @(negedge vif.rst_n);
              result = AxilAborted;
            end
          join_any
          disable fork;
        end
      join
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.bready = 1'b0;
      if (result == AxilAborted) aborted++;
      writes++;
      write_lock.put();
      resp = result;
    endtask

    task automatic read(input bit [31:0] addr, output bit [31:0] data, output mgb_axil_resp_e resp);
      mgb_axil_resp_e result = AxilAborted;
      bit [31:0] value = '0;
      read_lock.get();
      wait (vif.rst_n);
      fork
        begin
          fork
            read_body(addr, value, result);
            begin
              @(negedge vif.rst_n);
              result = AxilAborted;
            end
          join_any
          disable fork;
        end
      join
      vif.arvalid = 1'b0;
      vif.rready = 1'b0;
      if (result == AxilAborted) aborted++;
      reads++;
      read_lock.put();
      data = value;
      resp = result;
    endtask

    local task automatic write_body(bit [31:0] addr, bit [31:0] data, bit [3:0] strb,
                                    output mgb_axil_resp_e resp);
      mgb_axil_order_e mode = order;
      int unsigned common = delay();
      bit aw_ok;
      bit w_ok;
      bit b_ok;
      bit [1:0] bresp;
      if (mode == AxilRandomOrder) mode = mgb_axil_order_e'(next_random() % 3);
      aw_done = 1'b0;
      w_done = 1'b0;
      fork
        begin
          if (mode == AxilWFirst) wait_other(1'b1);
          send_aw(addr, mode == AxilTogether ? common : delay(), aw_ok);
        end
        begin
          if (mode == AxilAwFirst) wait_other(1'b0);
          send_w(data, strb, mode == AxilTogether ? common : delay(), w_ok);
        end
        take_b(bresp, b_ok);
      join
      resp = aw_ok && w_ok && b_ok ? mgb_axil_resp_e'(bresp) : AxilTimeout;
    endtask

    // Holds one channel back until the other has handshaken, or for at most
    // order_wait cycles, because a slave may wait for both valids.
    local task automatic wait_other(bit wait_for_w);
      for (int unsigned n = 0; n < order_wait; n++) begin
        if (wait_for_w ? w_done : aw_done) break;
        sample_point();
      end
    endtask

    local task automatic send_aw(bit [31:0] addr, int unsigned cycles, output bit ok);
      int unsigned n = 0;
      repeat (cycles + 1) drive_point();
      vif.awaddr = addr[$bits(vif.awaddr)-1:0];
      vif.awprot = '0;
      vif.awvalid = 1'b1;
      do begin
        sample_point();
        n++;
      end while (!vif.awready && n < timeout_cycles);
      drive_point();
      vif.awvalid = 1'b0;
      ok = n < timeout_cycles || vif.awready;
      aw_done = 1'b1;
      if (!ok) $display("%t mgb_axil_bfm: AWREADY timeout at 0x%0h", $time, addr);
    endtask

    local task automatic send_w(bit [31:0] data, bit [3:0] strb, int unsigned cycles, output bit ok);
      int unsigned n = 0;
      repeat (cycles + 1) drive_point();
      vif.wdata = data;
      vif.wstrb = strb;
      vif.wvalid = 1'b1;
      do begin
        sample_point();
        n++;
      end while (!vif.wready && n < timeout_cycles);
      drive_point();
      vif.wvalid = 1'b0;
      ok = n < timeout_cycles || vif.wready;
      w_done = 1'b1;
      if (!ok) $display("%t mgb_axil_bfm: WREADY timeout", $time);
    endtask

    local task automatic take_b(output bit [1:0] bresp, output bit ok);
      int unsigned n = 0;
      bit ready;
      ok = 1'b0;
      while (n < timeout_cycles) begin
        drive_point();
        ready = chance(ready_percent);
        vif.bready = ready;
        sample_point();
        n++;
        if (ready && vif.bvalid) begin
          ok = 1'b1;
          break;
        end
      end
      bresp = vif.bresp;
      drive_point();
      vif.bready = 1'b0;
      if (!ok) $display("%t mgb_axil_bfm: no B response", $time);
    endtask

    local task automatic read_body(bit [31:0] addr, output bit [31:0] data, output mgb_axil_resp_e resp);
      int unsigned n = 0;
      bit ready;
      bit ok = 1'b0;
      bit address_taken = 1'b0;
      repeat (delay() + 1) drive_point();
      vif.araddr = addr[$bits(vif.araddr)-1:0];
      vif.arprot = '0;
      vif.arvalid = 1'b1;
      while (n < timeout_cycles) begin
        ready = chance(ready_percent);
        vif.rready = ready;
        sample_point();
        n++;
        if (vif.arvalid && vif.arready) address_taken = 1'b1;
        if (ready && vif.rvalid) begin
          ok = 1'b1;
          break;
        end
        drive_point();
        if (address_taken) vif.arvalid = 1'b0;
      end
      data = vif.rdata;
      resp = ok ? mgb_axil_resp_e'(vif.rresp) : AxilTimeout;
      drive_point();
      vif.arvalid = 1'b0;
      vif.rready = 1'b0;
      if (!ok) $display("%t mgb_axil_bfm: no R response at 0x%0h", $time, addr);
    endtask

  endclass

endpackage
