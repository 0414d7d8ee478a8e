// RAM with one read port and one write port
//
// A read returns its word in the next cycle, and rdata_o holds it until the
// next read. A read and a write to the same address in one cycle return the
// old word. The 64 x 64 and 128 x 64 shapes map to ASAP7 fakeregfile macros in
// synthesis, other shapes of 4,096 bits or fewer are flops, and any other
// shape stops elaboration.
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

  localparam int unsigned FlopBits = 4096;

  // Macro shapes
  localparam bit Shape64x64 = (Words == 64) && (Width == 64);
  localparam bit Shape128x64 = (Words == 128) && (Width == 64);
  localparam bit UseMacro = Shape64x64 || Shape128x64;
  localparam bit UseFlops = !UseMacro && ((Words * Width) <= FlopBits);

`ifdef SYNTHESIS
  localparam bit BuildMacro = UseMacro;
`else
  localparam bit BuildMacro = 1'b0;
`endif

  if (!UseFlops && !UseMacro) begin : gen_shape_error
    $error("mgb_ram_1r1w has no mapping for %0d words of %0d bits", Words, Width);
  end else if (!BuildMacro) begin : gen_model
    // Behavioural model, also the flop array
    logic [Width-1:0] memory_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= memory_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macro
`ifdef SYNTHESIS
    logic [Width-1:0] macro_rdata;
    logic read_q;
    logic [Width-1:0] hold_q;

    if (Shape64x64) begin : gen_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(macro_rdata),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({Width{1'b1}})
      );
    end else begin : gen_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(macro_rdata),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({Width{1'b1}})
      );
    end

    // Output hold
    // The macro output is only relied on in the cycle after a read, so we
    // keep our own copy of the last word read.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= re_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;
`endif
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({re_i, we_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> !$isunknown(raddr_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(waddr_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Words);
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Words);
`endif

endmodule
