// Ring registers of the host interface
module mgb_host_rings (
    input  logic                                              clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                              write_i,
    input  logic                                              write_ring_i,
    input  logic                      [                  1:0] write_index_i,
    input  logic                      [                  4:0] write_reg_i,
    input  logic                      [                 31:0] write_data_i,
    input  logic                                              read_ring_i,
    input  logic                      [                  1:0] read_index_i,
    input  logic                      [                  4:0] read_reg_i,
    output logic                      [                 31:0] read_data_o,
    output logic                      [mgb_pkg::NumRings-1:0] enable_o,
    output mgb_pkg::mgb_ring_cfg_t    [mgb_pkg::NumRings-1:0] ring_cfg_o,
    input  mgb_pkg::mgb_ring_status_t [mgb_pkg::NumRings-1:0] ring_status_i,
    input  logic                      [mgb_pkg::NumRings-1:0] ring_halt_i,
    output logic                      [mgb_pkg::NumRings-1:0] drops_clear_o
);

  import mgb_pkg::*;
  import mgb_host_pkg::*;

  logic [NumRings-1:0] enable_q;
  logic [MemAddrWidth-1:RingBaseLoShift] base_q[NumRings];
  logic [RingIndexWidth:0] size_q[NumRings];
  logic [RingIndexWidth-1:0] read_q[NumRings];
  logic [NumRings-1:0] drops_clear_q;

  // Register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= '0;
      base_q        <= '{default: '0};
      size_q        <= '{default: '0};
      read_q        <= '{default: '0};
      drops_clear_q <= '0;
    end else begin
      drops_clear_q <= '0;
      if (write_i && write_ring_i) begin
        unique case (write_reg_i)
          RingBaseLo[4:0]:
          base_q[write_index_i][31:RingBaseLoShift] <= write_data_i[31:RingBaseLoShift];
          RingBaseHi[4:0]:
          base_q[write_index_i][MemAddrWidth-1:32] <= write_data_i[RingBaseHiWidth-1:0];
          RingSize[4:0]: size_q[write_index_i] <= write_data_i[RingIndexWidth:0];
          RingReadIndex[4:0]: read_q[write_index_i] <= write_data_i[RingIndexWidth-1:0];
          RingCtrl[4:0]: enable_q[write_index_i] <= write_data_i[RingEnableBit];
          RingDrops[4:0]: drops_clear_q[write_index_i] <= 1'b1;
          default: ;
        endcase
      end

      // A ring that halts drops its enable, so software can restart it
      for (int r = 0; r < NumRings; r++) begin
        if (ring_halt_i[r]) enable_q[r] <= 1'b0;
      end
    end
  end

  // Register reads
  always_comb begin
    read_data_o = '0;
    if (read_ring_i) begin
      unique case (read_reg_i)
        RingBaseLo[4:0]:
        read_data_o = {base_q[read_index_i][31:RingBaseLoShift], {RingBaseLoShift{1'b0}}};
        RingBaseHi[4:0]: read_data_o = 32'(base_q[read_index_i][MemAddrWidth-1:32]);
        RingSize[4:0]: read_data_o = 32'(size_q[read_index_i]);
        RingReadIndex[4:0]: read_data_o = 32'(read_q[read_index_i]);
        RingWriteIndex[4:0]: read_data_o = 32'(ring_status_i[read_index_i].write_index);
        RingCtrl[4:0]: begin
          read_data_o[RingEnableBit] = enable_q[read_index_i];
          read_data_o[RingHaltedBit] = ring_status_i[read_index_i].halted;
        end
        RingDrops[4:0]: read_data_o = ring_status_i[read_index_i].drops;
        RingSequence[4:0]: read_data_o = ring_status_i[read_index_i].next_sequence;
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      ring_cfg_o[r]            = '0;
      ring_cfg_o[r].enable     = enable_q[r];
      ring_cfg_o[r].base       = {base_q[r], {RingBaseLoShift{1'b0}}};
      ring_cfg_o[r].size       = size_q[r];
      ring_cfg_o[r].read_index = read_q[r];
    end
  end

  assign enable_o      = enable_q;
  assign drops_clear_o = drops_clear_q;

`ifndef SYNTHESIS
  // A halt wins over an enable written in the same cycle
  for (genvar r = 0; r < NumRings; r++) begin : gen_halt_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_halt_i[r] |=> !enable_q[r]);
  end

  // A DROPS write clears one ring for one cycle
  logic drops_write;

  assign drops_write = write_i && write_ring_i && write_reg_i == RingDrops[4:0];

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drops_clear_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !drops_write |=> drops_clear_o == '0);
`endif

endmodule
