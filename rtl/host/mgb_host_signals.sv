// Signal table of the host interface, eight entries in flops
module mgb_host_signals #(
    parameter int unsigned NumSignals = 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  write_i,
    input  logic                 [           2:0] write_entry_i,
    input  logic                 [           2:0] write_reg_i,
    input  logic                 [          31:0] write_data_i,
    input  logic                 [           2:0] read_entry_i,
    input  logic                 [           2:0] read_reg_i,
    output logic                 [          31:0] read_data_o,
    output mgb_pkg::mgb_signal_t [NumSignals-1:0] signals_o
);

  import mgb_pkg::*;

  mgb_signal_t [NumSignals-1:0] signal_q;
  mgb_signal_t entry;

  // Register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_q <= '0;
    end else if (write_i && 32'(write_entry_i) < NumSignals) begin
      unique case ({
        write_reg_i, 2'b00
      })
        SigCtrl[4:0]: begin
          signal_q[write_entry_i].mem_code <= write_data_i[SigMemCodeBit];
          signal_q[write_entry_i].boc_k    <= write_data_i[SigBocKShift+:BocWidth];
          signal_q[write_entry_i].boc_cos  <= write_data_i[SigBocCosBit];
        end
        SigLength[4:0]: signal_q[write_entry_i].code_length <= write_data_i[CodeIndexWidth-1:0];
        SigLfsr1Length[4:0]:
        signal_q[write_entry_i].lfsr1_length <= write_data_i[LfsrLengthWidth-1:0];
        SigLfsr1Taps[4:0]: signal_q[write_entry_i].lfsr1_taps <= write_data_i;
        SigLfsr1Reload[4:0]:
        signal_q[write_entry_i].lfsr1_reload <= write_data_i[LfsrCountWidth-1:0];
        SigLfsr2Length[4:0]:
        signal_q[write_entry_i].lfsr2_length <= write_data_i[LfsrLengthWidth-1:0];
        SigLfsr2Taps[4:0]: signal_q[write_entry_i].lfsr2_taps <= write_data_i;
        SigLfsr2Reload[4:0]:
        signal_q[write_entry_i].lfsr2_reload <= write_data_i[LfsrCountWidth-1:0];
        default: ;
      endcase
    end
  end

  assign signals_o = signal_q;

  // Register reads
  always_comb begin
    entry       = 32'(read_entry_i) < NumSignals ? signal_q[read_entry_i] : '0;
    read_data_o = '0;
    unique case ({
      read_reg_i, 2'b00
    })
      SigCtrl[4:0]: begin
        read_data_o[SigMemCodeBit]          = entry.mem_code;
        read_data_o[SigBocKShift+:BocWidth] = entry.boc_k;
        read_data_o[SigBocCosBit]           = entry.boc_cos;
      end
      SigLength[4:0]: read_data_o[CodeIndexWidth-1:0] = entry.code_length;
      SigLfsr1Length[4:0]: read_data_o[LfsrLengthWidth-1:0] = entry.lfsr1_length;
      SigLfsr1Taps[4:0]: read_data_o = entry.lfsr1_taps;
      SigLfsr1Reload[4:0]: read_data_o[LfsrCountWidth-1:0] = entry.lfsr1_reload;
      SigLfsr2Length[4:0]: read_data_o[LfsrLengthWidth-1:0] = entry.lfsr2_length;
      SigLfsr2Taps[4:0]: read_data_o = entry.lfsr2_taps;
      SigLfsr2Reload[4:0]: read_data_o[LfsrCountWidth-1:0] = entry.lfsr2_reload;
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(signals_o));
`endif

endmodule
