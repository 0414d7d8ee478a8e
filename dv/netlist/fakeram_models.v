// Port models of the ASAP7 fakeram macros for netlist simulation

// Single-port RAM: a read returns its word after the clock edge, and the
// output holds until the next read. The array starts unknown.
module netlist_ram_sp #(
    parameter integer Words = 256,
    parameter integer Width = 64,
    parameter integer AddressWidth = 8
) (
    input                         clk,
    input                         ce_in,
    input                         we_in,
    input      [AddressWidth-1:0] addr_in,
    input      [       Width-1:0] wd_in,
    output reg [       Width-1:0] rd_out
);

  reg [Width-1:0] memory[0:Words-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end
  end

endmodule

module fakeram_256x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  netlist_ram_sp #(
      .Words(256),
      .Width(64),
      .AddressWidth(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  netlist_ram_sp #(
      .Words(256),
      .Width(256),
      .AddressWidth(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  netlist_ram_sp #(
      .Words(64),
      .Width(256),
      .AddressWidth(6)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);

  netlist_ram_sp #(
      .Words(2048),
      .Width(39),
      .AddressWidth(11)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x128 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [127:0] wd_in,
    output [127:0] rd_out
);

  netlist_ram_sp #(
      .Words(256),
      .Width(128),
      .AddressWidth(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 6:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  netlist_ram_sp #(
      .Words(128),
      .Width(64),
      .AddressWidth(7)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

// Register file with one read and one write port and a bit mask
module netlist_regfile #(
    parameter integer Words = 64,
    parameter integer Width = 64,
    parameter integer AddressWidth = 6
) (
    input                         rclk,
    input                         ren_in,
    input      [AddressWidth-1:0] raddr_in,
    output reg [       Width-1:0] rdata_out,
    input                         wclk,
    input                         wen_in,
    input      [AddressWidth-1:0] waddr_in,
    input      [       Width-1:0] wdata_in,
    input      [       Width-1:0] wmask_in
);

  reg [Width-1:0] memory[0:Words-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule

module fakeregfile_64x64 (
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  netlist_regfile #(
      .Words(64),
      .Width(64),
      .AddressWidth(6)
  ) u_regfile (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_128x64 (
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  netlist_regfile #(
      .Words(128),
      .Width(64),
      .AddressWidth(7)
  ) u_regfile (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
