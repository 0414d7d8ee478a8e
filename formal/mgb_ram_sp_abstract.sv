// Stand-in for mgb_ram_sp in proofs whose properties do not depend on RAM contents
//
// Writes are ignored and every read returns a free value, held until the next
// read like the real wrapper. Any property proved with it holds for every
// possible content of the RAM.
module mgb_ram_sp #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddressWidth = (Words > 1) ? unsigned'($clog2(Words)) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    req_i,
    input  logic                    we_i,
    input  logic [AddressWidth-1:0] addr_i,
    input  logic [       Width-1:0] wdata_i,
    output logic [       Width-1:0] rdata_o
);

  logic [Width-1:0] read_value;
  logic [Width-1:0] rdata_q;

  mgb_formal_free #(
      .Width(Width)
  ) u_read_value (
      .value_o(read_value)
  );

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= read_value;
    end
  end

  assign rdata_o = rdata_q;

  logic unused;
  assign unused = ^{rst_ni, addr_i, wdata_i};

endmodule
