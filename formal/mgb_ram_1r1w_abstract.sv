// Stand-in for mgb_ram_1r1w in proofs whose properties do not depend on RAM contents
//
// Writes are ignored and every read returns a free value, held until the next
// read like the real wrapper.
module mgb_ram_1r1w #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddressWidth = (Words > 1) ? unsigned'($clog2(Words)) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    re_i,
    input  logic [AddressWidth-1:0] raddr_i,
    output logic [       Width-1:0] rdata_o,
    input  logic                    we_i,
    input  logic [AddressWidth-1:0] waddr_i,
    input  logic [       Width-1:0] wdata_i
);

  logic [Width-1:0] read_value;
  logic [Width-1:0] rdata_q;

  mgb_formal_free #(
      .Width(Width)
  ) u_read_value (
      .value_o(read_value)
  );

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= read_value;
    end
  end

  assign rdata_o = rdata_q;

  logic unused;
  assign unused = ^{rst_ni, raddr_i, we_i, waddr_i, wdata_i};

endmodule
