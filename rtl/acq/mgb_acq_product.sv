// Code multiply of the acquisition engine
//
// Sits on the forward FFT output. A replica frame is written into the
// code-spectrum RAM in stream order, and a signal frame reads the same
// position and is multiplied by the conjugate of the code spectrum, rounded
// by 14 bits and passed to the inverse FFT. The one stream of the forward
// FFT owns the RAM, so a read and a write never meet.
module mgb_acq_product
  import mgb_acq_pkg::*;
  import mgb_acq_fft_pkg::*;
#(
    parameter type req_t = mgb_acq_fft_pkg::mgb_fft_req_t,
    parameter type rsp_t = mgb_acq_fft_pkg::mgb_fft_rsp_t,
    parameter type tag_t = mgb_acq_pkg::mgb_acq_tag_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic in_valid_i,
    input rsp_t in_i,
    input tag_t tag_i,

    output logic out_valid_o,
    output req_t out_o,
    output tag_t tag_o,

    output logic replica_done_o,
    output logic code_overflow_valid_o,
    output logic code_overflow_o,
    output logic idle_o
);

  localparam int unsigned SumWidth = 2 * FftDataWidth + 1;
  localparam int unsigned RoundedWidth = SumWidth - ProductShift;
  localparam logic signed [SumWidth-1:0] Half = SumWidth'(1) <<< (ProductShift - 1);
  localparam logic signed [RoundedWidth-1:0] Largest = RoundedWidth'(32767);
  localparam logic signed [RoundedWidth-1:0] Smallest = -RoundedWidth'(32768);

  localparam int unsigned LowWidth = 8;
  localparam int unsigned HighWidth = FftDataWidth - LowWidth;

  typedef logic signed [2*FftDataWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;

  // A product split at the low byte of the code value
  typedef struct packed {
    logic signed [FftDataWidth+HighWidth-1:0] high;
    logic signed [FftDataWidth+LowWidth:0]    low;
  } split_product_t;

  // Frame tag and position
  tag_t frame_tag_q;
  tag_t tag;
  logic [AcqPointWidth-1:0] position_q;
  logic [AcqPointWidth-1:0] position;

  assign tag = in_i.first ? tag_i : frame_tag_q;
  assign position = in_i.first ? '0 : position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_tag_q <= '0;
      position_q  <= '0;
    end else if (in_valid_i) begin
      frame_tag_q <= tag;
      position_q  <= position + 1'b1;
    end
  end

  // Code-spectrum RAM
  logic ram_req;
  logic ram_write;
  mgb_fft_point_t ram_rdata;

  assign ram_req   = in_valid_i;
  assign ram_write = tag.replica;

  mgb_ram_sp #(
      .Words(AcqPoints),
      .Width(FftPointWidth)
  ) u_spectrum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_write),
      .addr_i (position),
      .wdata_i(in_i.point),
      .rdata_o(ram_rdata)
  );

  assign replica_done_o = in_valid_i && in_i.last && tag.replica;

  // Stage 1: signal point meets its code point
  logic s1_valid_q;
  logic s1_first_q;
  logic s1_last_q;
  logic s1_overflow_q;
  tag_t s1_tag_q;
  mgb_fft_point_t s1_point_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_first_q    <= 1'b0;
      s1_last_q     <= 1'b0;
      s1_overflow_q <= 1'b0;
      s1_tag_q      <= '0;
      s1_point_q    <= '0;
    end else begin
      s1_valid_q    <= in_valid_i && !tag.replica;
      s1_first_q    <= in_valid_i && in_i.first;
      s1_last_q     <= in_valid_i && in_i.last;
      s1_overflow_q <= in_valid_i && in_i.overflow;
      s1_tag_q      <= tag;
      s1_point_q    <= in_i.point;
    end
  end

  // Stage 2: code point registered
  // The RAM output is registered before the multiply because its clock to
  // output delay and a 16 x 16 multiply do not fit one core period together.
  logic s2_valid_q;
  logic s2_first_q;
  logic s2_last_q;
  tag_t s2_tag_q;
  mgb_fft_point_t s2_point_q;
  mgb_fft_point_t s2_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_tag_q   <= '0;
      s2_point_q <= '0;
      s2_code_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
      s2_tag_q   <= s1_tag_q;
      s2_point_q <= s1_point_q;
      s2_code_q  <= ram_rdata;
    end
  end

  // Stage 3: partial products
  // Each 16 x 16 product is made of two 16 x 8 products, one with the signed
  // high byte of the code value and one with its unsigned low byte, which
  // are added in the next stage. A whole multiply in one cycle, or the join
  // and the conjugate sum in one cycle, kept less than 300 ps of slack
  // before placement.
  function automatic split_product_t multiply(input fft_data_t point, input fft_data_t code);
    split_product_t product;
    product.high = point * $signed(code[FftDataWidth-1:LowWidth]);
    product.low = point * $signed({1'b0, code[LowWidth-1:0]});
    multiply = product;
  endfunction

  function automatic product_t join_product(input split_product_t product);
    join_product = (product_t'(product.high) <<< LowWidth) + product_t'(product.low);
  endfunction

  logic s3_valid_q;
  logic s3_first_q;
  logic s3_last_q;
  tag_t s3_tag_q;
  split_product_t s3_ii_q;
  split_product_t s3_qq_q;
  split_product_t s3_qi_q;
  split_product_t s3_iq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_first_q <= 1'b0;
      s3_last_q  <= 1'b0;
      s3_tag_q   <= '0;
      s3_ii_q    <= '0;
      s3_qq_q    <= '0;
      s3_qi_q    <= '0;
      s3_iq_q    <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_first_q <= s2_first_q;
      s3_last_q  <= s2_last_q;
      s3_tag_q   <= s2_tag_q;
      s3_ii_q    <= multiply(s2_point_q.i, s2_code_q.i);
      s3_qq_q    <= multiply(s2_point_q.q, s2_code_q.q);
      s3_qi_q    <= multiply(s2_point_q.q, s2_code_q.i);
      s3_iq_q    <= multiply(s2_point_q.i, s2_code_q.q);
    end
  end

  // Stage 4: whole products
  logic s4_valid_q;
  logic s4_first_q;
  logic s4_last_q;
  tag_t s4_tag_q;
  product_t s4_ii_q;
  product_t s4_qq_q;
  product_t s4_qi_q;
  product_t s4_iq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_first_q <= 1'b0;
      s4_last_q  <= 1'b0;
      s4_tag_q   <= '0;
      s4_ii_q    <= '0;
      s4_qq_q    <= '0;
      s4_qi_q    <= '0;
      s4_iq_q    <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s4_first_q <= s3_first_q;
      s4_last_q  <= s3_last_q;
      s4_tag_q   <= s3_tag_q;
      s4_ii_q    <= join_product(s3_ii_q);
      s4_qq_q    <= join_product(s3_qq_q);
      s4_qi_q    <= join_product(s3_qi_q);
      s4_iq_q    <= join_product(s3_iq_q);
    end
  end

  // Stage 5: product with the conjugate
  logic s5_valid_q;
  logic s5_first_q;
  logic s5_last_q;
  tag_t s5_tag_q;
  sum_t s5_i_q;
  sum_t s5_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_first_q <= 1'b0;
      s5_last_q  <= 1'b0;
      s5_tag_q   <= '0;
      s5_i_q     <= '0;
      s5_q_q     <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s5_first_q <= s4_first_q;
      s5_last_q  <= s4_last_q;
      s5_tag_q   <= s4_tag_q;
      s5_i_q     <= sum_t'(s4_ii_q) + sum_t'(s4_qq_q);
      s5_q_q     <= sum_t'(s4_qi_q) - sum_t'(s4_iq_q);
    end
  end

  // Stage 6: rounding into the inverse FFT
  function automatic fft_data_t round_product(input sum_t value, output logic clipped);
    rounded_t scaled;
    sum_t biased;
    fft_data_t result;
    biased  = value + Half;
    scaled  = rounded_t'(biased >>> ProductShift);
    clipped = (scaled > Largest) || (scaled < Smallest);
    if (scaled > Largest) begin
      result = fft_data_t'(32767);
    end else if (scaled < Smallest) begin
      result = fft_data_t'(-32768);
    end else begin
      result = scaled[FftDataWidth-1:0];
    end
    round_product = result;
  endfunction

  fft_data_t rounded_i;
  fft_data_t rounded_q;
  logic clipped_i;
  logic clipped_q;

  always_comb begin
    rounded_i = round_product(s5_i_q, clipped_i);
    rounded_q = round_product(s5_q_q, clipped_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_o       <= '0;
      tag_o       <= '0;
    end else begin
      out_valid_o   <= s5_valid_q;
      out_o.first   <= s5_first_q;
      out_o.shift   <= InverseMask;
      out_o.point.i <= rounded_i;
      out_o.point.q <= rounded_q;
      tag_o         <= s5_tag_q;
    end
  end

  // Overflow of a code: its replica frame, its forward signal frames and its
  // products. The flag is handed on with the code's last signal frame and
  // waits there for the peak tracker, which needs it about one frame later.
  // The replica flag restarts with the first replica frame of a code, which
  // comes well after the handoff of the code before, and collects the
  // flags of every slice in a segment search.
  logic replica_overflow_q;
  logic signal_overflow_q;
  logic handoff_valid_q;
  logic handoff_q;
  logic product_clipped;
  logic handoff;

  assign product_clipped = s5_valid_q && (clipped_i || clipped_q);
  assign handoff = s5_valid_q && s5_last_q && s5_tag_q.code_last && (s5_tag_q.block == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replica_overflow_q <= 1'b0;
      signal_overflow_q  <= 1'b0;
      handoff_valid_q    <= 1'b0;
      handoff_q          <= 1'b0;
    end else begin
      if (s1_tag_q.replica && s1_last_q) begin
        replica_overflow_q <= s1_overflow_q || (replica_overflow_q && !s1_tag_q.code_first);
      end
      if (handoff) begin
        signal_overflow_q <= 1'b0;
      end else if ((s1_valid_q && s1_overflow_q) || product_clipped) begin
        signal_overflow_q <= 1'b1;
      end
      if (handoff) begin
        handoff_valid_q <= 1'b1;
        handoff_q       <= replica_overflow_q || signal_overflow_q || product_clipped;
      end
    end
  end

  assign code_overflow_valid_o = handoff_valid_q;
  assign code_overflow_o = handoff_q;
  assign idle_o = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q && !s5_valid_q &&
      !out_valid_o;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_valid_o}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_i.first |-> $past(
      in_valid_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.first |-> (position_q == '0));
`endif

endmodule
