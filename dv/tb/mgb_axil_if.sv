// AXI4-Lite bus with protocol checks

interface mgb_axil_if #(
  parameter int AddrWidth = 16,
  parameter int DataWidth = 32
) (
  input logic clk,
  input logic rst_n
);
  timeunit 1ns;
  timeprecision 1ps;
  localparam int StrbWidth = DataWidth / 8;

  logic [AddrWidth-1:0] awaddr;
  logic [2:0]           awprot;
  logic                 awvalid;
  logic                 awready;
  logic [DataWidth-1:0] wdata;
  logic [StrbWidth-1:0] wstrb;
  logic                 wvalid;
  logic                 wready;
  logic [1:0]           bresp;
  logic                 bvalid;
  logic                 bready;
  logic [AddrWidth-1:0] araddr;
  logic [2:0]           arprot;
  logic                 arvalid;
  logic                 arready;
  logic [DataWidth-1:0] rdata;
  logic [1:0]           rresp;
  logic                 rvalid;
  logic                 rready;

  // handshakes since reset
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready) w_count <= w_count + 1;
      if (bvalid && bready) b_count <= b_count + 1;
      if (arvalid && arready) ar_count <= ar_count + 1;
      if (rvalid && rready) r_count <= r_count + 1;
    end
  end

  // idle in reset
  a_reset_idle: assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid && !bvalid && !rvalid)
    else $error("AXI-Lite valid asserted in reset");

  // valid held and payload stable until ready
  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable(awaddr) && $stable(awprot))
    else $error("AXI-Lite AW dropped or changed before AWREADY");
  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb))
    else $error("AXI-Lite W dropped or changed before WREADY");
  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arprot))
    else $error("AXI-Lite AR dropped or changed before ARREADY");
  a_b_stable: assert property (@(posedge clk) disable iff (!rst_n)
    bvalid && !bready |=> bvalid && $stable(bresp))
    else $error("AXI-Lite B dropped or changed before BREADY");
  a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
    else $error("AXI-Lite R dropped or changed before RREADY");

  // responses only after their requests
  a_b_after_request: assert property (@(posedge clk) disable iff (!rst_n)
    bvalid |-> aw_count > b_count && w_count > b_count)
    else $error("AXI-Lite B without a completed AW and W");
  a_r_after_request: assert property (@(posedge clk) disable iff (!rst_n)
    rvalid |-> ar_count > r_count)
    else $error("AXI-Lite R without a completed AR");

endinterface
