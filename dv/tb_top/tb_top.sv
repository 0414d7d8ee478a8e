// Top-level testbench of mgb_top

module tb_top;
  timeunit 1ns;
  timeprecision 1ps;
  import mgb_pkg::*;
  import mgb_fe_pkg::*;
  import mgb_axil_bfm_pkg::*;
  import mgb_axi_mem_pkg::*;
  import mgb_model_pkg::*;
  import tb_top_pkg::*;

  // Nominal rates: the core near 480 MHz, the front end at 40.96 MHz.
  // Few-channel tests run the front end faster and model a lower sample rate.
  localparam real FullRateHz = 40.96e6;
  localparam real FastRateHz = 2.048e6;
  localparam real CoreHalfNs = 1.0417;
  localparam real FullFeHalfNs = 12.207;
  localparam real FastFeHalfNs = 2.0833;

  // First rising edge of fe_clk_i after the release of fe_rst_ni that may
  // take a sample (interface, "Clocks and resets"). The front-end models
  // present their first sample at this edge.
  localparam int unsigned FeFirstSampleEdge = 32;

  // ---------------------------------------------------------------- clocks
  real core_half = CoreHalfNs;
  real fe_half = FullFeHalfNs;
  bit  core_gate = 1'b0;
  bit  fast_fe = 1'b0;

  logic clk = 1'b0;
  logic fe_clk = 1'b0;
  logic rst_n = 1'b1;
  logic fe_rst_n = 1'b1;

  // Resets fall just after time zero. From random initial state a flop
  // behind a reset synchronizer that already reads reset sees no edge and
  // is cleared only at the first clock edge, so assertions start after a
  // few edges of both clocks, when every sampled history holds reset.
  initial begin
    $assertoff;
    #(0.1);
    rst_n = 1'b0;
    fe_rst_n = 1'b0;
    fork
      repeat (3) @(posedge clk);
      repeat (3) @(posedge fe_clk);
    join
    #(0.1);
    $asserton;
  end

  // A gated core clock finishes its high phase and then stays low
  initial forever begin
    #(core_half);
    if (!core_gate || clk) clk = ~clk;
  end

  initial forever begin
    #(fe_half);
    fe_clk = ~fe_clk;
  end

  // ---------------------------------------------------------------- cycle watchdog
  longint unsigned core_cycle;
  longint unsigned fe_cycle;
  longint unsigned watchdog_core = 64'd6_000_000;
  longint unsigned watchdog_fe = 64'd3_000_000;

  always @(posedge clk) begin
    core_cycle++;
    if (core_cycle == watchdog_core) begin
      $display("%t FAIL watchdog: %0d core cycles", $time, core_cycle);
      $display("FAIL %s", test_name);
      $finish;
    end
  end

  always @(posedge fe_clk) begin
    fe_cycle++;
    if (fe_cycle == watchdog_fe) begin
      $display("%t FAIL watchdog: %0d front-end cycles", $time, fe_cycle);
      $display("FAIL %s", test_name);
      $finish;
    end
  end

  // ---------------------------------------------------------------- front ends
  logic       full_valid;
  logic [3:0] full_i;
  logic [3:0] full_q;
  logic       fast_valid;
  logic [3:0] fast_i;
  logic [3:0] fast_q;
  logic       fe_valid;
  logic [3:0] fe_i;
  logic [3:0] fe_q;

  mgb_fe_model #(
    .SampleRateHz(FullRateHz),
    .Seed(21)
  ) u_fe_full (
    .fe_clk_i(fe_clk),
    .fe_rst_ni(fe_rst_n),
    .fe_valid_o(full_valid),
    .fe_i_o(full_i),
    .fe_q_o(full_q)
  );

  mgb_fe_model #(
    .SampleRateHz(FastRateHz),
    .Seed(22)
  ) u_fe_fast (
    .fe_clk_i(fe_clk),
    .fe_rst_ni(fe_rst_n),
    .fe_valid_o(fast_valid),
    .fe_i_o(fast_i),
    .fe_q_o(fast_q)
  );

  assign fe_valid = fast_fe ? fast_valid : full_valid;
  assign fe_i = fast_fe ? fast_i : full_i;
  assign fe_q = fast_fe ? fast_q : full_q;

  int fe_handle;

  // ---------------------------------------------------------------- buses and engine
  mgb_axil_if axil (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mgb_axi_if axi (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic       time_mark = 1'b0;
  logic       pulse;
  logic [3:0] irq;

  mgb_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .fe_clk_i        (fe_clk),
    .fe_rst_ni       (fe_rst_n),
    .fe_valid_i      (fe_valid),
    .fe_i_i          (fe_i),
    .fe_q_i          (fe_q),
    .time_mark_i     (time_mark),
    .pulse_o         (pulse),
    .s_axil_awaddr_i (axil.awaddr),
    .s_axil_awprot_i (axil.awprot),
    .s_axil_awvalid_i(axil.awvalid),
    .s_axil_awready_o(axil.awready),
    .s_axil_wdata_i  (axil.wdata),
    .s_axil_wstrb_i  (axil.wstrb),
    .s_axil_wvalid_i (axil.wvalid),
    .s_axil_wready_o (axil.wready),
    .s_axil_bresp_o  (axil.bresp),
    .s_axil_bvalid_o (axil.bvalid),
    .s_axil_bready_i (axil.bready),
    .s_axil_araddr_i (axil.araddr),
    .s_axil_arprot_i (axil.arprot),
    .s_axil_arvalid_i(axil.arvalid),
    .s_axil_arready_o(axil.arready),
    .s_axil_rdata_o  (axil.rdata),
    .s_axil_rresp_o  (axil.rresp),
    .s_axil_rvalid_o (axil.rvalid),
    .s_axil_rready_i (axil.rready),
    .m_axi_awid_o    (axi.awid),
    .m_axi_awaddr_o  (axi.awaddr),
    .m_axi_awlen_o   (axi.awlen),
    .m_axi_awsize_o  (axi.awsize),
    .m_axi_awburst_o (axi.awburst),
    .m_axi_awcache_o (axi.awcache),
    .m_axi_awprot_o  (axi.awprot),
    .m_axi_awvalid_o (axi.awvalid),
    .m_axi_awready_i (axi.awready),
    .m_axi_wdata_o   (axi.wdata),
    .m_axi_wstrb_o   (axi.wstrb),
    .m_axi_wlast_o   (axi.wlast),
    .m_axi_wvalid_o  (axi.wvalid),
    .m_axi_wready_i  (axi.wready),
    .m_axi_bid_i     (axi.bid),
    .m_axi_bresp_i   (axi.bresp),
    .m_axi_bvalid_i  (axi.bvalid),
    .m_axi_bready_o  (axi.bready),
    .irq_o           (irq)
  );

  // Fixed master signals of the record port
  a_axi_fixed: assert property (@(posedge clk) disable iff (!rst_n)
    axi.awvalid |-> axi.awid == '0 && axi.awcache == 4'b0011 && axi.awprot == 3'b000)
    else $error("AXI4 AW fixed fields wrong");

  // Outstanding bursts never exceed 16
  a_axi_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    axi.aw_count - axi.b_count <= 16)
    else $error("AXI4 more than 16 bursts outstanding");

  // W beats never lead their address
  a_axi_w_after_aw: assert property (@(posedge clk) disable iff (!rst_n)
    axi.wvalid |-> axi.aw_count > axi.last_count)
    else $error("AXI4 W beat before its AW");

  // Ports in reset
  a_axil_reset_ready: assert property (@(posedge clk)
    !rst_n |-> !axil.awready && !axil.wready && !axil.arready)
    else $error("AXI4-Lite ready while rst_ni is low");

  mgb_axil_bfm host;
  mgb_axi_mem  mem;
  mgb_model    model;
  tb_regs      regs;

  string test_name;

  `include "tb_top_host.svh"
  `include "tb_top_check.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_tests2.svh"
  `include "tb_top_tests3.svh"
  `include "tb_top_tests_record.svh"
  `include "tb_top_tests_host.svh"
  `include "tb_top_tests_status.svh"
  `include "tb_top_tests_acq.svh"
  `include "tb_top_tests_dump.svh"
  `include "tb_top_tests_segment.svh"
  `include "tb_top_tests_acqmut.svh"
  `include "tb_top_tests_loop.svh"
  `include "tb_top_tests_handover.svh"
  `include "tb_top_tests_cn0.svh"
  `include "tb_top_tests_acq_stress.svh"
  `include "tb_top_tests_cover.svh"
  `include "tb_top_tests_restart.svh"
  `include "tb_top_tests_restart_owed.svh"
  `include "tb_top_tests_capture.svh"
  `include "tb_top_run.svh"

  // ---------------------------------------------------------------- test selection
  initial begin
    longint unsigned value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    if ($value$plusargs("watchdog=%d", value)) watchdog_core = value;
    if (!$value$plusargs("long=%d", long_factor)) long_factor = 1;
    if (!$value$plusargs("blocks=%d", blocks_arg)) blocks_arg = 0;
    host = new(axil, 32'h1234);
    regs = new(host);
    regs.test_name = test_name;
    mem = new(axi, 32'h5678);
    model = new();
    u_fe_full.release_cycles = FeFirstSampleEdge - 1;
    u_fe_fast.release_cycles = FeFirstSampleEdge - 1;
    fe_handle = u_fe_full.handle;
    fork
      mem.run();
      collect_b_times();
      service_loop();
    join_none
    if (is_loop_test(test_name)) run_loop_test(test_name);
    else run_test(test_name);
    finish_test();
  end

endmodule
