// Free value for the formal stand-ins, a new one in every cycle
//
// read_slang ignores the anyseq attribute and reads such a variable as a
// constant X, which the optimizer then folds to fixed values. So read_slang
// takes this module as a black box (--blackboxed-module mgb_formal_free), and
// read_verilog -formal -D MGB_FREE_BODY gives it the body that yosys uses.
module mgb_formal_free #(
    parameter int unsigned Width = 1
) (
    output logic [Width-1:0] value_o
);

`ifdef MGB_FREE_BODY
  assign value_o = $anyseq(Width);
`endif

endmodule
