// Register file slave for the BFM self-test

module tb_plant_regs #(
  parameter int unsigned Seed = 7
) (
  mgb_axil_if bus
);
  timeunit 1ns;
  timeprecision 1ps;
  localparam int Registers = 16;
  localparam int ReadOnly = 15;

  int unsigned ready_percent = 100;
  int unsigned response_delay = 0;

  logic [31:0] regs[Registers];
  logic        aw_held;
  logic        w_held;
  logic [15:0] aw_addr;
  logic [31:0] w_data;
  logic [3:0]  w_strb;
  logic        b_pending;
  int unsigned b_wait;
  logic        r_pending;
  int unsigned r_wait;
  logic [15:0] ar_addr;
  int unsigned random_state = Seed;

  function automatic bit chance();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return (random_state % 100) < ready_percent;
  endfunction

  function automatic logic [1:0] decode(logic [15:0] addr, bit write);
    if (addr >= 16'(Registers * 4)) return 2'd3;
    if (write && addr[5:2] == 4'(ReadOnly)) return 2'd2;
    return 2'd0;
  endfunction

  always @(posedge bus.clk or negedge bus.rst_n) begin
    if (!bus.rst_n) begin
      foreach (regs[k]) regs[k] <= 32'(k) * 32'h0101_0101;
      aw_held <= 1'b0;
      w_held <= 1'b0;
      b_pending <= 1'b0;
      r_pending <= 1'b0;
      bus.awready <= 1'b0;
      bus.wready <= 1'b0;
      bus.bvalid <= 1'b0;
      bus.bresp <= '0;
      bus.arready <= 1'b0;
      bus.rvalid <= 1'b0;
      bus.rdata <= '0;
      bus.rresp <= '0;
    end else begin
      automatic logic aw_now = aw_held;
      automatic logic w_now = w_held;
      automatic logic [15:0] aw_addr_now = aw_addr;
      automatic logic [31:0] data_now = w_data;
      automatic logic [3:0] strb_now = w_strb;

      // write
      if (bus.awvalid && bus.awready) begin
        aw_now = 1'b1;
        aw_addr_now = bus.awaddr;
      end
      if (bus.wvalid && bus.wready) begin
        w_now = 1'b1;
        data_now = bus.wdata;
        strb_now = bus.wstrb;
      end
      if (bus.bvalid && bus.bready) begin
        bus.bvalid <= 1'b0;
        aw_now = 1'b0;
        w_now = 1'b0;
      end else if (aw_now && w_now && !b_pending && !bus.bvalid) begin
        bus.bresp <= decode(aw_addr_now, 1'b1);
        if (decode(aw_addr_now, 1'b1) == 2'd0)
          for (int b = 0; b < 4; b++) if (strb_now[b]) regs[aw_addr_now[5:2]][8*b+:8] <= data_now[8*b+:8];
        b_pending <= 1'b1;
        b_wait <= response_delay;
      end else if (b_pending) begin
        if (b_wait == 0) begin
          bus.bvalid <= 1'b1;
          b_pending <= 1'b0;
        end else begin
          b_wait <= b_wait - 1;
        end
      end
      aw_held <= aw_now;
      w_held <= w_now;
      aw_addr <= aw_addr_now;
      w_data <= data_now;
      w_strb <= strb_now;
      bus.awready <= !aw_now && chance();
      bus.wready <= !w_now && chance();

      // read
      if (bus.rvalid && bus.rready) begin
        bus.rvalid <= 1'b0;
        bus.arready <= chance();
      end else if (bus.arvalid && bus.arready) begin
        r_pending <= 1'b1;
        r_wait <= response_delay;
        ar_addr <= bus.araddr;
        bus.arready <= 1'b0;
      end else if (r_pending) begin
        if (r_wait == 0) begin
          bus.rvalid <= 1'b1;
          bus.rresp <= decode(ar_addr, 1'b0);
          bus.rdata <= decode(ar_addr, 1'b0) == 2'd0 ? regs[ar_addr[5:2]] : 32'hdead_beef;
          r_pending <= 1'b0;
        end else begin
          r_wait <= r_wait - 1;
        end
      end else if (!bus.rvalid) begin
        bus.arready <= chance();
      end
    end
  end

endmodule
