// AXI4 write bus with protocol checks for the record master

interface mgb_axi_if #(
  parameter int AddrWidth = 40,
  parameter int DataWidth = 64,
  parameter int IdWidth   = 4
) (
  input logic clk,
  input logic rst_n
);
  timeunit 1ns;
  timeprecision 1ps;
  localparam int StrbWidth = DataWidth / 8;
  localparam int BurstBeats = 8;
  localparam int BurstBytes = BurstBeats * StrbWidth;

  logic [IdWidth-1:0]   awid;
  logic [AddrWidth-1:0] awaddr;
  logic [7:0]           awlen;
  logic [2:0]           awsize;
  logic [1:0]           awburst;
  logic [3:0]           awcache;
  logic [2:0]           awprot;
  logic                 awvalid;
  logic                 awready;
  logic [DataWidth-1:0] wdata;
  logic [StrbWidth-1:0] wstrb;
  logic                 wlast;
  logic                 wvalid;
  logic                 wready;
  logic [IdWidth-1:0]   bid;
  logic [1:0]           bresp;
  logic                 bvalid;
  logic                 bready;

  // handshakes since reset
  int unsigned aw_count;
  int unsigned last_count;
  int unsigned b_count;
  int unsigned w_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count   <= 0;
      last_count <= 0;
      b_count    <= 0;
      w_beat     <= 0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (bvalid && bready) b_count <= b_count + 1;
      if (wvalid && wready) begin
        w_beat <= wlast ? 0 : w_beat + 1;
        if (wlast) last_count <= last_count + 1;
      end
    end
  end

  // idle in reset
  a_reset_idle: assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !bvalid)
    else $error("AXI valid asserted in reset");

  // valid held and payload stable until ready
  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
    else $error("AXI AW dropped or changed before AWREADY");
  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
    else $error("AXI W dropped or changed before WREADY");
  a_b_stable: assert property (@(posedge clk) disable iff (!rst_n)
    bvalid && !bready |=> bvalid && $stable({bid, bresp}))
    else $error("AXI B dropped or changed before BREADY");

  // record burst shape: eight 8-byte beats, INCR, 64-byte aligned
  a_aw_shape: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awlen == 8'(BurstBeats - 1) && awsize == 3'($clog2(StrbWidth)) && awburst == 2'b01)
    else $error("AXI AW not an eight-beat INCR burst of full words");
  a_aw_aligned: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awaddr[$clog2(BurstBytes)-1:0] == '0)
    else $error("AXI AW address 0x%0h not 64-byte aligned", awaddr);
  a_aw_page: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> 13'(awaddr[11:0]) + 13'(BurstBytes) <= 13'h1000)
    else $error("AXI AW burst crosses a 4 KB boundary");
  a_w_strobe: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid |-> &wstrb)
    else $error("AXI WSTRB not all ones");
  a_w_last: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid |-> wlast == (w_beat == BurstBeats - 1))
    else $error("AXI WLAST not on beat eight (beat %0d, wlast %0d)", w_beat, wlast);

  // responses only after AW and the last W beat
  a_b_after_request: assert property (@(posedge clk) disable iff (!rst_n)
    bvalid |-> aw_count > b_count && last_count > b_count)
    else $error("AXI B before its AW and last W beat");

endinterface
