// Single-port RAM
//
// A read returns its word in the next cycle, and rdata_o holds it until the
// next read. Shapes of 4,096 bits or fewer are flops. Larger shapes map to an
// ASAP7 fakeram macro in synthesis and to a behavioural model in simulation,
// and any other shape stops elaboration.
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

  localparam int unsigned FlopBits = 4096;

  // Macro shapes
  localparam bit Shape256x64 = (Words == 256) && (Width == 64);
  localparam bit Shape256x256 = (Words == 256) && (Width == 256);
  localparam bit Shape64x256 = (Words == 64) && (Width == 256);
  localparam bit Shape512x256 = (Words == 512) && (Width == 256);
  localparam bit Shape2048x32 = (Words == 2048) && (Width == 32);
  localparam bit Shape256x128 = (Words == 256) && (Width == 128);
  localparam bit Shape128x64 = (Words == 128) && (Width == 64);
  localparam bit UseFlops = (Words * Width) <= FlopBits;
  localparam bit UseMacro = Shape256x64 || Shape256x256 || Shape64x256 || Shape512x256 ||
      Shape2048x32 || Shape256x128 || Shape128x64;

`ifdef SYNTHESIS
  localparam bit BuildMacro = !UseFlops && UseMacro;
`else
  localparam bit BuildMacro = 1'b0;
`endif

  if (!UseFlops && !UseMacro) begin : gen_shape_error
    $error("mgb_ram_sp has no mapping for %0d words of %0d bits", Words, Width);
  end else if (!BuildMacro) begin : gen_model
    // Behavioural model, also the flop array
    logic [Width-1:0] memory_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macro
`ifdef SYNTHESIS
    localparam int unsigned MacroWords = Shape512x256 ? 256 : Words;
    localparam int unsigned MacroWidth = Shape2048x32 ? 39 : Width;
    localparam int unsigned Banks = Words / MacroWords;
    localparam int unsigned MacroAddressWidth = unsigned'($clog2(MacroWords));
    localparam int unsigned BankWidth = (Banks > 1) ? unsigned'($clog2(Banks)) : 1;

    logic [MacroAddressWidth-1:0] macro_address;
    logic [MacroWidth-1:0] macro_wdata;
    logic [MacroWidth-1:0] macro_rdata[Banks];
    logic [Banks-1:0] bank_enable;
    logic [BankWidth-1:0] bank;
    logic [BankWidth-1:0] bank_q;
    logic read_q;
    logic [Width-1:0] fresh_rdata;
    logic [Width-1:0] hold_q;

    assign macro_address = addr_i[MacroAddressWidth-1:0];
    assign macro_wdata   = MacroWidth'(wdata_i);

    if (Banks > 1) begin : gen_bank_select
      assign bank = addr_i[AddressWidth-1-:BankWidth];
    end else begin : gen_single_bank
      assign bank = '0;
    end

    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      assign bank_enable[b] = req_i && (bank == BankWidth'(b));

      if (Shape256x64) begin : gen_256x64
        fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_enable[b]),
            .we_in  (we_i),
            .addr_in(macro_address),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata[b])
        );
      end else if (Shape256x256 || Shape512x256) begin : gen_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_enable[b]),
            .we_in  (we_i),
            .addr_in(macro_address),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata[b])
        );
      end else if (Shape64x256) begin : gen_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_enable[b]),
            .we_in  (we_i),
            .addr_in(macro_address),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata[b])
        );
      end else if (Shape2048x32) begin : gen_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_enable[b]),
            .we_in  (we_i),
            .addr_in(macro_address),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata[b])
        );
      end else if (Shape256x128) begin : gen_256x128
        fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_enable[b]),
            .we_in  (we_i),
            .addr_in(macro_address),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata[b])
        );
      end else begin : gen_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_enable[b]),
            .we_in  (we_i),
            .addr_in(macro_address),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata[b])
        );
      end
    end

    // Output hold
    // The macro output is only defined in the cycle after a read (the
    // platform model drives X after an idle cycle and old data after a
    // write), so we keep our own copy of the last word read.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
        bank_q <= '0;
      end else begin
        read_q <= req_i && !we_i;
        if (req_i && !we_i) begin
          bank_q <= bank;
        end
      end
    end

    assign fresh_rdata = macro_rdata[bank_q][Width-1:0];

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= fresh_rdata;
      end
    end

    assign rdata_o = read_q ? fresh_rdata : hold_q;
`endif
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown({we_i, addr_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(addr_i) < Words);
`endif

endmodule
