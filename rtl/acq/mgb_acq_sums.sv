// Squared magnitude and noncoherent sums of the acquisition engine
//
// Each inverse FFT output gives (ZI^2 + ZQ^2) >> 2, which is added cell by
// cell over the four blocks of a bin in two one-port banks. Block 0 writes
// bank 0, block 1 reads bank 0 and writes bank 1, block 2 reads bank 1 and
// writes bank 0, and block 3 reads bank 0 and sends the cell to the peak
// tracker. The read data is registered before the adder, and a write lands
// three cycles after the read of the same cell, so the last three lags of a
// block go to flops instead of the bank, which would otherwise see those
// writes in the cycles the next block reads it. In a
// segment search only lags 0 to 1,024 reach the tracker, each as hypothesis
// 1,025 s + 1,024 - t of its segment s.
module mgb_acq_sums
  import mgb_acq_pkg::*;
  import mgb_acq_fft_pkg::*;
#(
    parameter type rsp_t  = mgb_acq_fft_pkg::mgb_fft_rsp_t,
    parameter type tag_t  = mgb_acq_pkg::mgb_acq_tag_t,
    parameter type cell_t = mgb_acq_pkg::mgb_acq_cell_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic in_valid_i,
    input rsp_t in_i,
    input tag_t tag_i,

    output logic  cell_valid_o,
    output cell_t cell_o,

    output logic frame_done_o,
    output logic overflow_o,
    output logic idle_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned TailLags = 3;
  localparam int unsigned TailIndexWidth = $clog2(TailLags);
  localparam int unsigned SquareWidth = 2 * FftDataWidth;
  localparam logic [AcqPointWidth-1:0] FirstTailLag = AcqPointWidth'(AcqPoints - TailLags);
  localparam logic [TailIndexWidth-1:0] FirstTailIndex = FirstTailLag[TailIndexWidth-1:0];
  localparam logic [AcqBlockWidth-1:0] LastBlock = '1;
  localparam logic [AcqPointWidth-1:0] LastSegmentLag = AcqPointWidth'(SegmentPoints);

  typedef logic [CellWidth-1:0] cell_value_t;

  // Frame tag and lag
  tag_t frame_tag_q;
  tag_t tag;
  logic [AcqPointWidth-1:0] lag_q;
  logic [AcqPointWidth-1:0] lag;

  assign tag = in_i.first ? tag_i : frame_tag_q;
  assign lag = in_i.first ? '0 : lag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_tag_q <= '0;
      lag_q       <= '0;
    end else if (in_valid_i) begin
      frame_tag_q <= tag;
      lag_q       <= lag + 1'b1;
    end
  end

  assign overflow_o = in_valid_i && in_i.last && in_i.overflow;

  // Stage 1: squares, and the read of the running sum
  logic s1_valid_q;
  logic s1_last_q;
  tag_t s1_tag_q;
  logic [AcqPointWidth-1:0] s1_lag_q;
  logic [SquareWidth-1:0] s1_square_i_q;
  logic [SquareWidth-1:0] s1_square_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_last_q     <= 1'b0;
      s1_tag_q      <= '0;
      s1_lag_q      <= '0;
      s1_square_i_q <= '0;
      s1_square_q_q <= '0;
    end else begin
      s1_valid_q    <= in_valid_i;
      s1_last_q     <= in_valid_i && in_i.last;
      s1_tag_q      <= tag;
      s1_lag_q      <= lag;
      s1_square_i_q <= SquareWidth'(in_i.point.i * in_i.point.i);
      s1_square_q_q <= SquareWidth'(in_i.point.q * in_i.point.q);
    end
  end

  logic s1_tail;
  logic s1_read;
  logic s1_read_bank;

  assign s1_tail = (s1_lag_q >= FirstTailLag);
  assign s1_read = s1_valid_q && (s1_tag_q.block != '0) && !s1_tail;
  assign s1_read_bank = (s1_tag_q.block == 2'd2);

  // Stage 2: magnitude plus the sum so far
  logic s2_valid_q;
  logic s2_last_q;
  tag_t s2_tag_q;
  logic [AcqPointWidth-1:0] s2_lag_q;
  logic s2_read_bank_q;
  cell_value_t s2_magnitude_q;
  cell_value_t tail_q[TailLags];
  cell_value_t bank_rdata[Banks];
  cell_value_t addend;
  logic [TailIndexWidth-1:0] s2_tail_index;
  logic [SquareWidth:0] square_sum;

  assign square_sum = {1'b0, s1_square_i_q} + {1'b0, s1_square_q_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q     <= 1'b0;
      s2_last_q      <= 1'b0;
      s2_tag_q       <= '0;
      s2_lag_q       <= '0;
      s2_read_bank_q <= 1'b0;
      s2_magnitude_q <= '0;
    end else begin
      s2_valid_q     <= s1_valid_q;
      s2_last_q      <= s1_last_q;
      s2_tag_q       <= s1_tag_q;
      s2_lag_q       <= s1_lag_q;
      s2_read_bank_q <= s1_read_bank;
      s2_magnitude_q <= CellWidth'(square_sum >> MagnitudeShift);
    end
  end

  assign s2_tail_index = s2_lag_q[TailIndexWidth-1:0] - FirstTailIndex;

  always_comb begin
    if (s2_tag_q.block == '0) begin
      addend = '0;
    end else if (s2_lag_q >= FirstTailLag) begin
      addend = tail_q[s2_tail_index];
    end else begin
      addend = bank_rdata[s2_read_bank_q];
    end
  end

  // Stage 3: the sum so far, registered. The bank read into the adder had
  // too little slack for layout in one cycle.
  logic s3_valid_q;
  logic s3_last_q;
  tag_t s3_tag_q;
  logic [AcqPointWidth-1:0] s3_lag_q;
  cell_value_t s3_magnitude_q;
  cell_value_t s3_addend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q     <= 1'b0;
      s3_last_q      <= 1'b0;
      s3_tag_q       <= '0;
      s3_lag_q       <= '0;
      s3_magnitude_q <= '0;
      s3_addend_q    <= '0;
    end else begin
      s3_valid_q     <= s2_valid_q;
      s3_last_q      <= s2_last_q;
      s3_tag_q       <= s2_tag_q;
      s3_lag_q       <= s2_lag_q;
      s3_magnitude_q <= s2_magnitude_q;
      s3_addend_q    <= addend;
    end
  end

  // Stage 4: write back, or hand the cell to the tracker
  logic s4_valid_q;
  logic s4_last_q;
  tag_t s4_tag_q;
  logic [AcqPointWidth-1:0] s4_lag_q;
  cell_value_t s4_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_last_q  <= 1'b0;
      s4_tag_q   <= '0;
      s4_lag_q   <= '0;
      s4_sum_q   <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s4_last_q  <= s3_last_q;
      s4_tag_q   <= s3_tag_q;
      s4_lag_q   <= s3_lag_q;
      s4_sum_q   <= s3_magnitude_q + s3_addend_q;
    end
  end

  logic s4_tail;
  logic s4_write;
  logic s4_write_bank;
  logic [TailIndexWidth-1:0] s4_tail_index;

  assign s4_tail = (s4_lag_q >= FirstTailLag);
  assign s4_write = s4_valid_q && (s4_tag_q.block != LastBlock) && !s4_tail;
  assign s4_write_bank = (s4_tag_q.block == 2'd1);
  assign s4_tail_index = s4_lag_q[TailIndexWidth-1:0] - FirstTailIndex;

  always_ff @(posedge clk_i) begin
    if (s4_valid_q && (s4_tag_q.block != LastBlock) && s4_tail) begin
      tail_q[s4_tail_index] <= s4_sum_q;
    end
  end

  // Banks
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = s1_read && (s1_read_bank == 1'(b));
    assign bank_write = s4_write && (s4_write_bank == 1'(b));

    mgb_ram_sp #(
        .Words(AcqPoints),
        .Width(CellWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_read || bank_write),
        .we_i   (bank_write),
        .addr_i (bank_write ? s4_lag_q : s1_lag_q),
        .wdata_i(s4_sum_q),
        .rdata_o(bank_rdata[b])
    );

`ifndef SYNTHESIS
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(bank_read && bank_write));
`endif
  end

  // Cells of the last block
  logic s4_counted;
  logic [LagWidth-1:0] segment_base;
  logic [LagWidth-1:0] hypothesis;

  assign s4_counted = !s4_tag_q.segmented || (s4_lag_q <= LastSegmentLag);
  assign segment_base = ((LagWidth'(s4_tag_q.segment) + 1'b1) << $clog2(
      SegmentPoints
  )) | LagWidth'(s4_tag_q.segment);
  assign hypothesis = segment_base - LagWidth'(s4_lag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_o <= 1'b0;
      cell_o       <= '0;
      frame_done_o <= 1'b0;
    end else begin
      cell_valid_o <= s4_valid_q && (s4_tag_q.block == LastBlock) && s4_counted;
      cell_o.segmented <= s4_tag_q.segmented;
      cell_o.value <= s4_sum_q;
      cell_o.lag <= s4_tag_q.segmented ? hypothesis : LagWidth'(s4_lag_q);
      cell_o.bin <= s4_tag_q.bin;
      cell_o.code <= s4_tag_q.code;
      cell_o.code_first <= s4_tag_q.code_first && (s4_lag_q == '0);
      cell_o.code_last  <= s4_tag_q.code_last &&
          (s4_tag_q.segmented ? (s4_lag_q == LastSegmentLag) : (s4_lag_q == '1));
      frame_done_o <= s4_last_q;
    end
  end

  logic unused_tag;
  assign unused_tag = s4_tag_q.replica;

  assign idle_o = !in_valid_i && !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q &&
      !cell_valid_o && !frame_done_o;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, cell_valid_o}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_i.first |-> $past(
      in_valid_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> !$isunknown(
      s2_magnitude_q + addend
  ));
`endif

endmodule
