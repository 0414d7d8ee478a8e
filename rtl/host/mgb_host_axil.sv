// AXI4-Lite slave channels of the host interface
//
// We hold one write and one read. AW and W are taken separately, in either
// order, and the write starts once both are held. The read path runs beside
// it. Every output comes from a flop, and every ready and valid is low in
// reset.
module mgb_host_axil #(
    parameter type axil_req_t = mgb_pkg::mgb_axil_req_t,
    parameter type axil_rsp_t = mgb_pkg::mgb_axil_rsp_t
) (
    input  logic             clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  axil_req_t        axil_req_i,
    output axil_rsp_t        axil_rsp_o,
    output logic             wr_start_o,
    output logic      [15:2] wr_addr_o,
    output logic      [31:0] wr_data_o,
    output logic      [ 3:0] wr_strb_o,
    input  logic             wr_done_i,
    input  logic      [ 1:0] wr_resp_i,
    output logic             rd_start_o,
    output logic      [15:2] rd_addr_o,
    input  logic             rd_done_i,
    input  logic      [31:0] rd_data_i,
    input  logic      [ 1:0] rd_resp_i
);

  // Handshakes
  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  logic ar_handshake;
  logic r_handshake;

  logic awready_q;
  logic wready_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic arready_q;
  logic rvalid_q;
  logic [31:0] rdata_q;
  logic [1:0] rresp_q;

  assign aw_handshake = axil_req_i.awvalid && awready_q;
  assign w_handshake  = axil_req_i.wvalid && wready_q;
  assign b_handshake  = bvalid_q && axil_req_i.bready;
  assign ar_handshake = axil_req_i.arvalid && arready_q;
  assign r_handshake  = rvalid_q && axil_req_i.rready;

  // Write channels
  logic aw_held_q;
  logic aw_held_d;
  logic w_held_q;
  logic w_held_d;
  logic wr_started_q;
  logic [15:2] wr_addr_q;
  logic [31:0] wr_data_q;
  logic [3:0] wr_strb_q;

  always_comb begin
    aw_held_d = aw_held_q;
    w_held_d  = w_held_q;
    if (aw_handshake) aw_held_d = 1'b1;
    if (w_handshake) w_held_d = 1'b1;
    if (b_handshake) begin
      aw_held_d = 1'b0;
      w_held_d  = 1'b0;
    end
  end

  assign wr_start_o = aw_held_q && w_held_q && !wr_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q    <= 1'b0;
      w_held_q     <= 1'b0;
      awready_q    <= 1'b0;
      wready_q     <= 1'b0;
      wr_started_q <= 1'b0;
      wr_addr_q    <= '0;
      wr_data_q    <= '0;
      wr_strb_q    <= '0;
      bvalid_q     <= 1'b0;
      bresp_q      <= mgb_pkg::AxiOkay;
    end else begin
      aw_held_q <= aw_held_d;
      w_held_q  <= w_held_d;
      awready_q <= !aw_held_d;
      wready_q  <= !w_held_d;
      if (aw_handshake) wr_addr_q <= axil_req_i.awaddr[15:2];
      if (w_handshake) begin
        wr_data_q <= axil_req_i.wdata;
        wr_strb_q <= axil_req_i.wstrb;
      end
      if (wr_start_o) begin
        wr_started_q <= 1'b1;
      end else if (b_handshake) begin
        wr_started_q <= 1'b0;
      end
      if (wr_done_i) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_resp_i;
      end else if (b_handshake) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign wr_addr_o = wr_addr_q;
  assign wr_data_o = wr_data_q;
  assign wr_strb_o = wr_strb_q;

  // Read channels
  logic ar_held_q;
  logic ar_held_d;
  logic rd_started_q;
  logic [15:2] rd_addr_q;

  always_comb begin
    ar_held_d = ar_held_q;
    if (ar_handshake) ar_held_d = 1'b1;
    if (r_handshake) ar_held_d = 1'b0;
  end

  assign rd_start_o = ar_held_q && !rd_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q    <= 1'b0;
      arready_q    <= 1'b0;
      rd_started_q <= 1'b0;
      rd_addr_q    <= '0;
      rvalid_q     <= 1'b0;
      rdata_q      <= '0;
      rresp_q      <= mgb_pkg::AxiOkay;
    end else begin
      ar_held_q <= ar_held_d;
      arready_q <= !ar_held_d;
      if (ar_handshake) rd_addr_q <= axil_req_i.araddr[15:2];
      if (rd_start_o) begin
        rd_started_q <= 1'b1;
      end else if (r_handshake) begin
        rd_started_q <= 1'b0;
      end
      if (rd_done_i) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rd_data_i;
        rresp_q  <= rd_resp_i;
      end else if (r_handshake) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign rd_addr_o = rd_addr_q;

  // Response struct
  always_comb begin
    axil_rsp_o         = '0;
    axil_rsp_o.awready = awready_q;
    axil_rsp_o.wready  = wready_q;
    axil_rsp_o.bvalid  = bvalid_q;
    axil_rsp_o.bresp   = bresp_q;
    axil_rsp_o.arready = arready_q;
    axil_rsp_o.rvalid  = rvalid_q;
    axil_rsp_o.rdata   = rdata_q;
    axil_rsp_o.rresp   = rresp_q;
  end

`ifndef SYNTHESIS
  // Handshake counts for the ordering checks
  int unsigned aw_count_q;
  int unsigned w_count_q;
  int unsigned b_count_q;
  int unsigned ar_count_q;
  int unsigned r_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= 0;
      w_count_q  <= 0;
      b_count_q  <= 0;
      ar_count_q <= 0;
      r_count_q  <= 0;
    end else begin
      if (aw_handshake) aw_count_q <= aw_count_q + 1;
      if (w_handshake) w_count_q <= w_count_q + 1;
      if (b_handshake) b_count_q <= b_count_q + 1;
      if (ar_handshake) ar_count_q <= ar_count_q + 1;
      if (r_handshake) r_count_q <= r_count_q + 1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Master side: valid held until ready, payload stable
  assert property (axil_req_i.awvalid && !awready_q |=> axil_req_i.awvalid);
  assert property (axil_req_i.awvalid && !awready_q |=> $stable(axil_req_i.awaddr));
  assert property (axil_req_i.wvalid && !wready_q |=> axil_req_i.wvalid);
  assert property (axil_req_i.wvalid && !wready_q |=> $stable(axil_req_i.wdata));
  assert property (axil_req_i.wvalid && !wready_q |=> $stable(axil_req_i.wstrb));
  assert property (axil_req_i.arvalid && !arready_q |=> axil_req_i.arvalid);
  assert property (axil_req_i.arvalid && !arready_q |=> $stable(axil_req_i.araddr));

  // Slave side: valid held until ready, payload stable
  assert property (bvalid_q && !axil_req_i.bready |=> bvalid_q && $stable(bresp_q));
  assert property (rvalid_q && !axil_req_i.rready |=> rvalid_q && $stable(rdata_q));
  assert property (rvalid_q && !axil_req_i.rready |=> $stable(rresp_q));

  // One write and one read in progress
  assert property (aw_count_q - b_count_q <= 1);
  assert property (w_count_q - b_count_q <= 1);
  assert property (ar_count_q - r_count_q <= 1);
  assert property (awready_q |-> aw_count_q == b_count_q);
  assert property (wready_q |-> w_count_q == b_count_q);
  assert property (arready_q |-> ar_count_q == r_count_q && !rvalid_q);

  // A response only after both AW and W, and a read response after AR
  assert property (bvalid_q |-> aw_count_q == b_count_q + 1 && w_count_q == b_count_q + 1);
  assert property (rvalid_q |-> ar_count_q == r_count_q + 1);
  assert property (wr_done_i |-> wr_started_q && !bvalid_q);
  assert property (rd_done_i |-> rd_started_q && !rvalid_q);

  // Response codes
  assert property (bvalid_q |-> bresp_q != 2'b01);
  assert property (rvalid_q |-> rresp_q != 2'b01);
`endif

endmodule
