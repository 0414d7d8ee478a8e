// FFT twiddle multiply after a pair of butterfly stages
//
// The twiddle index follows from the point's frame position and the pair
// span. An octant table gives the twiddle, which is then mirrored and turned
// into its own quadrant. The complex product is rounded and saturated to 16
// bits. The stage is a plain six-cycle pipeline.
module mgb_acq_fft_twiddle
  import mgb_acq_fft_pkg::*;
  import mgb_acq_fft_table_pkg::*;
#(
    parameter int unsigned PairSpan = 1024,
    parameter bit Inverse = 1'b0,
    parameter type beat_t = mgb_fft_beat_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  in_valid_i,
    input beat_t in_i,

    output logic  out_valid_o,
    output beat_t out_o
);

  localparam int unsigned Depth = 5;
  localparam int unsigned PairWidth = $clog2(PairSpan);
  localparam int unsigned HalfWidth = PairWidth - 1;
  localparam int unsigned Spread = FftIndexWidth - 1 - PairWidth;
  localparam int unsigned ProductWidth = 2 * FftDataWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned RoundedWidth = SumWidth - TwiddleFraction;
  localparam logic signed [SumWidth-1:0] Half = SumWidth'(1) <<< (TwiddleFraction - 1);
  localparam logic signed [RoundedWidth-1:0] Largest = RoundedWidth'(32767);
  localparam logic signed [RoundedWidth-1:0] Smallest = -RoundedWidth'(32768);

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;

  function automatic fft_data_t round_product(input sum_t value, output logic clipped);
    rounded_t scaled;
    sum_t biased;
    fft_data_t result;
    biased  = value + Half;
    scaled  = rounded_t'(biased >>> TwiddleFraction);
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

  // Frame position
  logic [FftIndexWidth-1:0] count_q;
  logic [FftIndexWidth-1:0] position;

  assign position = in_i.first ? '0 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (in_valid_i) begin
      count_q <= position + 1'b1;
    end
  end

  // Point and marker pipeline
  logic [Depth-1:0] valid_q;
  beat_t beat_q[Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q[0] <= in_i;
    for (int unsigned k = 1; k < Depth; k++) begin
      beat_q[k] <= beat_q[k-1];
    end
  end

  // Twiddle index
  logic [1:0] quarter;
  logic [HalfWidth-1:0] offset;
  logic [HalfWidth+1:0] exponent;

  assign quarter = position[PairWidth-:2];
  assign offset  = position[HalfWidth-1:0];

  always_comb begin
    unique case (quarter)
      2'd0: exponent = '0;
      2'd1: exponent = {1'b0, offset, 1'b0};
      2'd2: exponent = {2'b00, offset};
      default: exponent = {1'b0, offset, 1'b0} + {2'b00, offset};
    endcase
  end

  // Octant of the table
  // The table holds twiddles 0 to 255 of the quarter circle. Twiddle 256 is
  // a constant, and 257 to 511 are mirrored from 512 minus their index.
  localparam logic [TwiddleIndexWidth-1:0] Diagonal = TwiddleIndexWidth'(TwiddleEntries);
  localparam logic [TwiddleIndexWidth:0] Quarter = (TwiddleIndexWidth + 1)'(2 * TwiddleEntries);
  localparam int unsigned OctantWidth = TwiddleIndexWidth - 1;

  logic [FftIndexWidth-1:0] index;
  logic [TwiddleIndexWidth-1:0] turn;
  logic [1:0] quadrant_q;
  logic mirror_q;
  logic [TwiddleIndexWidth-1:0] octant_q;

  assign index = FftIndexWidth'(exponent) << Spread;
  assign turn  = index[TwiddleIndexWidth-1:0];

  always_ff @(posedge clk_i) begin
    quadrant_q <= index[FftIndexWidth-1:TwiddleIndexWidth];
    mirror_q   <= turn > Diagonal;
    octant_q   <= (turn > Diagonal) ? TwiddleIndexWidth'(Quarter - {1'b0, turn}) : turn;
  end

  // Table
  logic [1:0] table_quadrant_q;
  fft_data_t octant_cos;
  fft_data_t octant_sin;
  fft_data_t table_cos_q;
  fft_data_t table_sin_q;

  always_comb begin
    if (octant_q == Diagonal) begin
      octant_cos = TwiddleDiagonalCosine;
      octant_sin = TwiddleDiagonalSine;
    end else begin
      octant_cos = TwiddleCosine[octant_q[OctantWidth-1:0]];
      octant_sin = TwiddleSine[octant_q[OctantWidth-1:0]];
    end
  end

  always_ff @(posedge clk_i) begin
    table_quadrant_q <= quadrant_q;
    table_cos_q <= mirror_q ? -octant_sin : octant_cos;
    table_sin_q <= mirror_q ? -octant_cos : octant_sin;
  end

  // Quadrant
  fft_data_t cos_q;
  fft_data_t sin_q;

  always_ff @(posedge clk_i) begin
    unique case (table_quadrant_q)
      2'd0: begin
        cos_q <= table_cos_q;
        sin_q <= Inverse ? -table_sin_q : table_sin_q;
      end
      2'd1: begin
        cos_q <= table_sin_q;
        sin_q <= Inverse ? table_cos_q : -table_cos_q;
      end
      default: begin
        cos_q <= -table_cos_q;
        sin_q <= Inverse ? table_sin_q : -table_sin_q;
      end
    endcase
  end

  // Products
  product_t ic_q;
  product_t qs_q;
  product_t is_q;
  product_t qc_q;

  always_ff @(posedge clk_i) begin
    ic_q <= product_t'(beat_q[2].point.i) * product_t'(cos_q);
    qs_q <= product_t'(beat_q[2].point.q) * product_t'(sin_q);
    is_q <= product_t'(beat_q[2].point.i) * product_t'(sin_q);
    qc_q <= product_t'(beat_q[2].point.q) * product_t'(cos_q);
  end

  // Sums
  sum_t real_q;
  sum_t imag_q;

  always_ff @(posedge clk_i) begin
    real_q <= sum_t'(ic_q) - sum_t'(qs_q);
    imag_q <= sum_t'(is_q) + sum_t'(qc_q);
  end

  // Rounding and saturation
  mgb_fft_point_t rounded;
  logic [1:0] clipped;
  logic any_clipped;
  logic live_q;

  always_comb begin
    rounded.i = round_product(real_q, clipped[0]);
    rounded.q = round_product(imag_q, clipped[1]);
  end

  assign any_clipped = valid_q[Depth-1] && (clipped != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else if (valid_q[Depth-1] && beat_q[Depth-1].last) begin
      live_q <= 1'b0;
    end else if (any_clipped) begin
      live_q <= 1'b1;
    end
  end

  // Output
  logic out_valid_q;
  logic out_first_q;
  logic out_last_q;
  logic out_overflow_q;
  logic [FftStages-1:0] out_shift_q;
  mgb_fft_point_t out_point_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q <= 1'b0;
      out_overflow_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q[Depth-1];
      out_first_q <= valid_q[Depth-1] && beat_q[Depth-1].first;
      out_last_q <= valid_q[Depth-1] && beat_q[Depth-1].last;
      out_overflow_q <= valid_q[Depth-1] && beat_q[Depth-1].last &&
          (beat_q[Depth-1].overflow || live_q || any_clipped);
    end
  end

  always_ff @(posedge clk_i) begin
    out_shift_q <= beat_q[Depth-1].shift;
    out_point_q <= rounded;
  end

  assign out_valid_o = out_valid_q;
  always_comb begin
    out_o = '0;
    out_o.first = out_first_q;
    out_o.last = out_last_q;
    out_o.overflow = out_overflow_q;
    out_o.shift = out_shift_q;
    out_o.point = out_point_q;
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[0] |-> quadrant_q != 2'd3);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[0] |-> octant_q <= Diagonal);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_i.first, in_i.last, in_i.point}
  ));
`endif

endmodule
