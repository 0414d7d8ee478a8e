// One tracking run of mgb_top through its ports only
//
// The same testbench runs on the RTL (Verilator) and on the synthesized
// netlist (Icarus). It replays the samples and register writes that
// netlist_case.cpp made from the front-end model, holds the record rings in
// its own memory model, and compares every record with the reference model.
`timescale 1ps / 1ps

module tb_netlist_top;

  localparam int CorePeriod = 2083;
  // The front end runs fast against the core so that a block takes about a
  // thousand core cycles, as in the few-channel top-level tests.
  localparam int FrontEndPeriod = 4166;
  localparam int MaxBlocks = 20;
  localparam int MaxSamples = MaxBlocks * 512;
  localparam int MaxWrites = 64;
  localparam int Rings = 3;
  localparam int RingRecords = 64;
  localparam int RingWords = RingRecords * 8;
  localparam int ExpectWords = 1 + Rings + Rings * RingWords;
  localparam int TimeoutCycles = 400;
  localparam int WatchdogCycles = 200000;

  localparam logic [39:0] RingBase = 40'h10_0000_0000;
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegChanErrorLo = 16'h000C;
  localparam logic [15:0] RegChanErrorHi = 16'h0010;
  localparam logic [15:0] RegChanEnableLo = 16'h0014;
  localparam logic [15:0] RegBlockIndexLo = 16'h0038;
  localparam logic [15:0] RegBlockIndexHi = 16'h003C;
  localparam logic [15:0] RegFifoDrops = 16'h0040;
  localparam logic [15:0] RegBlocksLost = 16'h0044;
  localparam logic [15:0] RegSlotBusy = 16'h0048;
  localparam logic [15:0] RegQueueDrops = 16'h0050;
  localparam logic [15:0] RegCommit = 16'h0258;
  localparam logic [15:0] RegRingBase = 16'h0300;
  localparam logic [15:0] RingStride = 16'h0020;
  localparam logic [15:0] RingBaseLo = 16'h0000;
  localparam logic [15:0] RingBaseHi = 16'h0004;
  localparam logic [15:0] RingSize = 16'h0008;
  localparam logic [15:0] RingReadIndex = 16'h000C;
  localparam logic [15:0] RingWriteIndex = 16'h0010;
  localparam logic [15:0] RingCtrl = 16'h0014;
  localparam logic [15:0] RingDrops = 16'h0018;
  localparam logic [31:0] IdValue = 32'h4D474201;

  logic clk = 1'b0;
  logic fe_clk = 1'b0;
  logic rst_n = 1'b1;
  logic fe_rst_n = 1'b1;

  // Both resets fall after time zero, so every asynchronous reset sees an
  // edge before the first clock edge
  initial begin
    #100;
    rst_n = 1'b0;
    fe_rst_n = 1'b0;
  end

`ifdef VERILATOR
  // From random initial state a flop behind a reset synchronizer that
  // already reads reset sees no edge and is cleared only at the first clock
  // edge, so the design's assertions start after a few edges of each clock.
  initial begin
    $assertoff;
    fork
      repeat (3) @(posedge clk);
      repeat (3) @(posedge fe_clk);
    join
    #100;
    $asserton;
  end
`endif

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
  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;

  // Memory side
  logic [3:0] m_awid;
  logic [39:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic m_awvalid;
  logic m_awready = 1'b0;
  logic [63:0] m_wdata;
  logic [7:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready = 1'b0;
  logic m_bvalid = 1'b0;
  logic m_bready;

  // Front end and the rest
  logic fe_valid = 1'b0;
  logic [3:0] fe_i = '0;
  logic [3:0] fe_q = '0;
  logic pulse;
  logic [3:0] irq;

  mgb_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fe_clk_i        (fe_clk),
      .fe_rst_ni       (fe_rst_n),
      .fe_valid_i      (fe_valid),
      .fe_i_i          (fe_i),
      .fe_q_i          (fe_q),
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
      .m_axi_awready_i (m_awready),
      .m_axi_wdata_o   (m_wdata),
      .m_axi_wstrb_o   (m_wstrb),
      .m_axi_wlast_o   (m_wlast),
      .m_axi_wvalid_o  (m_wvalid),
      .m_axi_wready_i  (m_wready),
      .m_axi_bid_i     (4'd0),
      .m_axi_bresp_i   (2'd0),
      .m_axi_bvalid_i  (m_bvalid),
      .m_axi_bready_o  (m_bready),
      .irq_o           (irq)
  );

  int errors = 0;
  int core_cycle = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("FAIL at %0t ps: %s", $time, text);
  endtask

  // Case files
  string case_dir;
  string case_files[3] = '{"samples.hex", "writes.hex", "expect.hex"};
  logic [7:0] samples[0:MaxSamples-1];
  int blocks = 0;
  int sample_count = 0;
  logic [47:0] writes[0:MaxWrites-1];
  logic [63:0] expected[0:ExpectWords-1];

  // Control outputs, known on every edge once the core is out of reset
  logic [11:0] control;
  assign control = {
    awready, wready, bvalid, arready, rvalid, m_awvalid, m_wvalid, m_bready, irq
  };

  // The testbench drives the engine's inputs at the falling edge and reads
  // its outputs a little later, when they have settled. Read at the rising
  // edge, a zero-delay netlist's flops could already show their new values.
  localparam int Settle = 10;

  always @(posedge clk) begin
    core_cycle++;
    if (core_cycle == WatchdogCycles) begin
      $display("FAIL watchdog: %0d core cycles", core_cycle);
      $finish;
    end
  end

  always @(negedge clk) begin
    #Settle;
    if (rst_n && $isunknown(control)) fail($sformatf("control outputs unknown: %b", control));
  end

  // ---------------------------------------------------------------- front end
  // Samples are presented after the falling edge and taken at the rising one
  logic streaming = 1'b0;
  int sample_index = 0;

  // The crossing keeps three words back until more arrive, so eight words
  // of zeros follow the case to carry its last block through. They start a
  // block that never completes.
  localparam int Padding = 64;

  always @(negedge fe_clk) begin
    if (streaming && sample_index < sample_count) begin
      fe_valid <= 1'b1;
      fe_i <= samples[sample_index][7:4];
      fe_q <= samples[sample_index][3:0];
      sample_index <= sample_index + 1;
    end else if (streaming && sample_index < sample_count + Padding) begin
      fe_valid <= 1'b1;
      fe_i <= '0;
      fe_q <= '0;
      sample_index <= sample_index + 1;
    end else begin
      fe_valid <= 1'b0;
      fe_i <= '0;
      fe_q <= '0;
    end
  end

  // ---------------------------------------------------------------- memory model
  // A transfer happens at a rising edge where valid and ready both stand at
  // the sample point before it. W beats are accepted only once their
  // address is in.
  logic [63:0] memory[0:Rings*RingWords-1];
  logic [39:0] burst_address[0:15];
  logic [3:0] burst_head = '0;
  logic [3:0] burst_tail = '0;
  int bursts_open = 0;
  int beat = 0;
  int responses_owed = 0;
  int beats_written = 0;
  logic next_awready = 1'b0;
  logic next_wready = 1'b0;
  logic next_bvalid = 1'b0;

  always @(negedge clk) begin
    logic [39:0] address;
    logic [39:0] offset;
    m_awready = next_awready;
    m_wready  = next_wready;
    m_bvalid  = next_bvalid;
    #Settle;
    if (m_bvalid && m_bready === 1'b1) responses_owed--;
    if (m_awvalid === 1'b1 && m_awready) begin
      if (m_awlen !== 8'd7 || m_awsize !== 3'd3 || m_awburst !== 2'b01 || m_awid !== 4'd0)
        fail($sformatf("burst at 0x%010h with len %0d size %0d burst %0d id %0d", m_awaddr,
                       m_awlen, m_awsize, m_awburst, m_awid));
      burst_address[burst_tail] = m_awaddr;
      burst_tail = burst_tail + 4'd1;
    end
    if (m_wvalid === 1'b1 && m_wready) begin
      address = burst_address[burst_head] + 40'(8 * beat);
      offset = address - RingBase;
      if ($isunknown(m_wdata) || m_wstrb !== 8'hff)
        fail($sformatf("beat to 0x%010h with data %h strobes %b", address, m_wdata, m_wstrb));
      if (address < RingBase || offset[17:16] >= Rings || offset[15:0] >= 16'(8 * RingWords) ||
          offset[39:18] != '0 || offset[2:0] != '0)
        fail($sformatf("beat to 0x%010h outside the rings", address));
      else memory[32'(offset[17:16])*RingWords+32'(offset[15:3])] = m_wdata;
      beats_written++;
      if (m_wlast !== (beat == 7)) fail($sformatf("WLAST %b on beat %0d", m_wlast, beat));
      if (beat == 7) begin
        beat = 0;
        burst_head = burst_head + 4'd1;
        responses_owed++;
      end else begin
        beat++;
      end
    end
    bursts_open  = 32'(burst_tail - burst_head);
    next_awready = bursts_open < 15;
    next_wready  = bursts_open > 0;
    next_bvalid  = responses_owed > 0;
  end

  // ---------------------------------------------------------------- host
  task automatic write_register(input logic [15:0] address, input logic [31:0] value);
    int cycles;
    logic address_taken;
    logic data_taken;
    @(negedge clk);
    awaddr  = address;
    awvalid = 1'b1;
    wdata   = value;
    wvalid  = 1'b1;
    bready  = 1'b1;
    cycles  = 0;
    while (awvalid || wvalid) begin
      #Settle;
      address_taken = awvalid && awready === 1'b1;
      data_taken = wvalid && wready === 1'b1;
      @(negedge clk);
      if (address_taken) awvalid = 1'b0;
      if (data_taken) wvalid = 1'b0;
      if (++cycles > TimeoutCycles) begin
        fail($sformatf("write of 0x%04h not accepted", address));
        awvalid = 1'b0;
        wvalid  = 1'b0;
        bready  = 1'b0;
        return;
      end
    end
    #Settle;
    while (bvalid !== 1'b1) begin
      @(negedge clk);
      #Settle;
      if (++cycles > TimeoutCycles) begin
        fail($sformatf("no write response for 0x%04h", address));
        bready = 1'b0;
        return;
      end
    end
    if (bresp !== 2'b00) fail($sformatf("write of 0x%04h = 0x%08h answered %b", address, value, bresp));
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] value);
    int cycles;
    logic address_taken;
    @(negedge clk);
    araddr  = address;
    arvalid = 1'b1;
    rready  = 1'b1;
    cycles  = 0;
    value   = 'x;
    while (arvalid) begin
      #Settle;
      address_taken = arready === 1'b1;
      @(negedge clk);
      if (address_taken) arvalid = 1'b0;
      if (++cycles > TimeoutCycles) begin
        fail($sformatf("read of 0x%04h not accepted", address));
        arvalid = 1'b0;
        rready  = 1'b0;
        return;
      end
    end
    #Settle;
    while (rvalid !== 1'b1) begin
      @(negedge clk);
      #Settle;
      if (++cycles > TimeoutCycles) begin
        fail($sformatf("no read data for 0x%04h", address));
        rready = 1'b0;
        return;
      end
    end
    value = rdata;
    if (rresp !== 2'b00) fail($sformatf("read of 0x%04h answered %b", address, rresp));
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_register(input logic [15:0] address, input logic [31:0] want,
                                 input string name);
    logic [31:0] value;
    read_register(address, value);
    if (value !== want) fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, value, want));
  endtask

  function automatic logic [15:0] ring_register(input int ring, input logic [15:0] offset);
    return RegRingBase + 16'(ring) * RingStride + offset;
  endfunction

  // ---------------------------------------------------------------- checks
  task automatic compare_rings();
    logic [31:0] value;
    int first = 1 + Rings;
    for (int ring = 0; ring < Rings; ring++) begin
      int count;
      count = int'(expected[1+ring]);
      read_register(ring_register(ring, RingWriteIndex), value);
      if (value !== 32'(count))
        fail($sformatf("ring %0d WRITE_INDEX %0d, the model wrote %0d records", ring, value, count));
      expect_register(ring_register(ring, RingDrops), 32'd0, $sformatf("ring %0d DROPS", ring));
      for (int record = 0; record < count; record++) begin
        for (int word = 0; word < 8; word++) begin
          logic [63:0] want;
          logic [63:0] seen;
          want = expected[first+8*record+word];
          seen = memory[ring*RingWords+8*record+word];
          // The model leaves the sequence number at zero
          if (word == 0) want[63:32] = 32'(record);
          if (seen !== want)
            fail($sformatf("ring %0d record %0d beat %0d is %h, expected %h", ring, record, word,
                           seen, want));
        end
      end
      first += 8 * count;
    end
    $display("records compared: %0d dumps, %0d measurements, %0d events, %0d beats written",
             expected[1], expected[2], expected[3], beats_written);
  endtask

  // ---------------------------------------------------------------- test
  initial begin
    logic [31:0] value;
    logic [31:0] high;
    int writes_used;
    int tries;
    logic [31:0] enables;

    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("FAIL no +case=DIR given");
      $finish;
    end
    foreach (case_files[k]) begin
      int file;
      file = $fopen({case_dir, "/", case_files[k]}, "r");
      if (file == 0) begin
        $display("FAIL no %s in %s", case_files[k], case_dir);
        $finish;
      end
      $fclose(file);
    end
    $readmemh({case_dir, "/samples.hex"}, samples);
    $readmemh({case_dir, "/writes.hex"}, writes);
    $readmemh({case_dir, "/expect.hex"}, expected);
    blocks = int'(expected[0]);
    sample_count = 512 * blocks;
    if ($isunknown(expected[0]) || blocks < 8 || blocks > MaxBlocks ||
        $isunknown(samples[sample_count-1]) || $isunknown(writes[0]) || writes[0] == '0 ||
        writes[0] >= 48'(MaxWrites)) begin
      $display("FAIL case files missing or unreadable in %s", case_dir);
      $finish;
    end
    writes_used = int'(writes[0]);
    enables = '0;
    for (int k = 1; k <= writes_used; k++)
      if (writes[k][47:32] == RegCommit && writes[k][8]) enables[writes[k][4:0]] = 1'b1;

    // Core first, then the front end, so the crossing's first start is the
    // unreported one after the core reset
    repeat (20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    @(negedge fe_clk);
    fe_rst_n = 1'b1;

    tries = 0;
    do begin
      read_register(RegStatus, value);
      tries++;
    end while (value[1] !== 1'b1 && tries < 100);
    if (value[1] !== 1'b1) fail("STATUS never shows FE_RUNNING");
    expect_register(RegId, IdValue, "ID");

    // Rings of 64 records from RingBase, 64 KiB apart
    for (int ring = 0; ring < Rings; ring++) begin
      logic [39:0] base;
      base = RingBase + 40'(ring) * 40'h1_0000;
      write_register(ring_register(ring, RingBaseLo), base[31:0]);
      write_register(ring_register(ring, RingBaseHi), 32'(base[39:32]));
      write_register(ring_register(ring, RingSize), RingRecords);
      expect_register(ring_register(ring, RingWriteIndex), 32'd0, "WRITE_INDEX");
      write_register(ring_register(ring, RingReadIndex), 32'd0);
      write_register(ring_register(ring, RingCtrl), 32'd1);
    end

    // Signal, epochs, staging and commit from the case
    for (int k = 1; k <= writes_used; k++) write_register(writes[k][47:32], writes[k][31:0]);
    $display("%0d register writes done at core cycle %0d", writes_used, core_cycle);

    streaming = 1'b1;
    wait (sample_index == sample_count + Padding);

    // Every block visited, then every record landed
    tries = 0;
    do begin
      repeat (200) @(posedge clk);
      read_register(RegBlockIndexLo, value);
      read_register(RegBlockIndexHi, high);
      tries++;
    end while (!(value === 32'(blocks - 1) && high === 32'd0) && tries < 100);
    if (!(value === 32'(blocks - 1) && high === 32'd0))
      fail($sformatf("BLOCK_INDEX %h_%h, expected %0d", high, value, blocks - 1));
    repeat (2000) @(posedge clk);
    if (bursts_open != 0 || responses_owed != 0) fail("bursts still open at the end");

    compare_rings();
    expect_register(RegFifoDrops, 32'd0, "FIFO_DROPS");
    expect_register(RegBlocksLost, 32'd0, "BLOCKS_LOST");
    expect_register(RegSlotBusy, 32'd0, "SLOT_BUSY");
    expect_register(RegQueueDrops, 32'd0, "QUEUE_DROPS");
    expect_register(RegChanErrorLo, 32'd0, "CHAN_ERROR_LO");
    expect_register(RegChanErrorHi, 32'd0, "CHAN_ERROR_HI");
    expect_register(RegChanEnableLo, enables, "CHAN_ENABLE_LO");

    $display("%0d core cycles", core_cycle);
    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
