// Reset and register access of the synthesized mgb_top netlist
//
// Every flop and RAM word of the netlist starts unknown. We hold both
// resets, release them, and then require every control output to be known
// on every core clock edge to the end. Two AXI4-Lite accesses follow: a read
// of ID and a write and read back of IRQ_ENABLE, with values from the
// register map.
`timescale 1ps / 1ps

module tb_netlist;

  localparam int CorePeriod = 2083;
  localparam int FrontEndPeriod = 24414;
  localparam int ResetCycles = 20;
  localparam int QuietCycles = 200;
  localparam int TimeoutCycles = 200;

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegIrqEnable = 16'h0024;
  localparam logic [31:0] IdValue = 32'h4D474201;
  localparam logic [31:0] IrqEnableValue = 32'h0000000F;

  logic clk = 1'b0;
  logic fe_clk = 1'b0;
  logic rst_n = 1'b0;
  logic fe_rst_n = 1'b0;

  always #(CorePeriod / 2) clk = !clk;
  always #(FrontEndPeriod / 2) fe_clk = !fe_clk;

  // Host side
  logic [15:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic [31:0] wdata = '0;
  logic wvalid = 1'b0;
  logic bready = 1'b0;
  logic [15:0] araddr = '0;
  logic arvalid = 1'b0;
  logic rready = 1'b0;

  // Outputs
  logic pulse;
  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic [3:0] m_awid;
  logic [39:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic m_awvalid;
  logic [63:0] m_wdata;
  logic [7:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_bready;
  logic [3:0] irq;

  mgb_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fe_clk_i        (fe_clk),
      .fe_rst_ni       (fe_rst_n),
      .fe_valid_i      (1'b0),
      .fe_i_i          (4'd0),
      .fe_q_i          (4'd0),
      .time_mark_i     (1'b0),
      .pulse_o         (pulse),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awprot_i (3'd0),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (4'hf),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arprot_i (3'd0),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .m_axi_awid_o    (m_awid),
      .m_axi_awaddr_o  (m_awaddr),
      .m_axi_awlen_o   (m_awlen),
      .m_axi_awsize_o  (m_awsize),
      .m_axi_awburst_o (m_awburst),
      .m_axi_awcache_o (m_awcache),
      .m_axi_awprot_o  (m_awprot),
      .m_axi_awvalid_o (m_awvalid),
      .m_axi_awready_i (1'b1),
      .m_axi_wdata_o   (m_wdata),
      .m_axi_wstrb_o   (m_wstrb),
      .m_axi_wlast_o   (m_wlast),
      .m_axi_wvalid_o  (m_wvalid),
      .m_axi_wready_i  (1'b1),
      .m_axi_bid_i     (4'd0),
      .m_axi_bresp_i   (2'd0),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (m_bready),
      .irq_o           (irq)
  );

  // Control outputs
  logic [15:0] control;
  assign control = {
    awready, wready, bvalid, arready, rvalid, m_awvalid, m_wvalid, m_bready, irq, pulse, m_wlast,
    bresp[1], rresp[1]
  };

  int errors = 0;
  bit checking = 1'b0;
  int checked = 0;

  always @(posedge clk) begin
    if (checking) begin
      checked++;
      if ($isunknown(control)) begin
        errors++;
        if (errors <= 10) begin
          $display("FAIL control outputs unknown at %0t: %b", $time, control);
        end
      end
      if (m_awvalid || m_wvalid) begin
        errors++;
        $display("FAIL memory write with no records at %0t", $time);
      end
    end
  end

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] value);
    int cycles;
    @(negedge clk);
    awaddr  = address;
    awvalid = 1'b1;
    wdata   = value;
    wvalid  = 1'b1;
    bready  = 1'b1;
    cycles  = 0;
    while (awvalid || wvalid) begin
      @(posedge clk);
      if (awready) awvalid = 1'b0;
      if (wready) wvalid = 1'b0;
      @(negedge clk);
      if (++cycles > TimeoutCycles) begin
        $display("FAIL write of 0x%04h not accepted", address);
        errors++;
        return;
      end
    end
    while (!bvalid) begin
      @(negedge clk);
      if (++cycles > TimeoutCycles) begin
        $display("FAIL no write response for 0x%04h", address);
        errors++;
        return;
      end
    end
    if (bresp !== 2'b00) begin
      $display("FAIL write of 0x%04h answered %b", address, bresp);
      errors++;
    end
    @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] value);
    int cycles;
    @(negedge clk);
    araddr  = address;
    arvalid = 1'b1;
    rready  = 1'b1;
    cycles  = 0;
    value   = 'x;
    while (arvalid) begin
      @(posedge clk);
      if (arready) arvalid = 1'b0;
      @(negedge clk);
      if (++cycles > TimeoutCycles) begin
        $display("FAIL read of 0x%04h not accepted", address);
        errors++;
        return;
      end
    end
    while (!rvalid) begin
      @(negedge clk);
      if (++cycles > TimeoutCycles) begin
        $display("FAIL no read data for 0x%04h", address);
        errors++;
        return;
      end
    end
    value = rdata;
    if (rresp !== 2'b00) begin
      $display("FAIL read of 0x%04h answered %b", address, rresp);
      errors++;
    end
    @(posedge clk);
    @(negedge clk);
    rready = 1'b0;
  endtask

  logic [31:0] value;

  initial begin
    // Reset from unknown state
    wait_cycles(ResetCycles);
    @(negedge fe_clk);
    fe_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    checking = 1'b1;
    wait_cycles(QuietCycles);
    $display("control outputs known on %0d edges after reset", checked);

    // Register access
    read_register(RegId, value);
    if (value !== IdValue) begin
      $display("FAIL ID read 0x%08h, expected 0x%08h", value, IdValue);
      errors++;
    end
    write_register(RegIrqEnable, IrqEnableValue);
    read_register(RegIrqEnable, value);
    if (value !== IrqEnableValue) begin
      $display("FAIL IRQ_ENABLE read 0x%08h, expected 0x%08h", value, IrqEnableValue);
      errors++;
    end
    wait_cycles(10);

    if (errors == 0 && checked > QuietCycles) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
