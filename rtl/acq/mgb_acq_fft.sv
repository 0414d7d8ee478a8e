// Streaming 2,048-point FFT of the acquisition engine
//
// A radix-2^2 single-path delay feedback pipeline that takes and gives one
// point per cycle. The forward FFT takes natural order and gives bit-reversed
// order, and the inverse FFT is its mirror. Each pair of butterfly stages has
// a twiddle multiply after it (before it in the inverse), and a radix-2 stage
// of span 1 ends (or starts) the chain. Frames may follow each other with no
// gap, because every delay line runs on every cycle.
module mgb_acq_fft
  import mgb_acq_fft_pkg::*;
#(
    parameter bit  Inverse = 1'b0,
    parameter type req_t   = mgb_fft_req_t,
    parameter type rsp_t   = mgb_fft_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic in_valid_i,
    input req_t in_i,

    output logic out_valid_o,
    output rsp_t out_o
);

  localparam int unsigned Pairs = 5;
  localparam int unsigned Steps = 3 * Pairs + 1;
  localparam int unsigned TwiddleLatency = 6;
  localparam int unsigned Latency = (FftPoints - 1) + FftStages + Pairs * TwiddleLatency;

  function automatic int unsigned line_points(input int unsigned span);
    int unsigned points;
    if (span == 1024) begin
      points = 4;
    end else if (span >= 256) begin
      points = 2;
    end else begin
      points = 1;
    end
    line_points = points;
  endfunction

  logic valid[Steps+1];
  mgb_fft_beat_t beat[Steps+1];

  assign valid[0] = in_valid_i;
  always_comb begin
    beat[0] = '0;
    beat[0].first = in_i.first;
    beat[0].shift = in_i.shift;
    beat[0].point = in_i.point;
  end

  if (!Inverse) begin : gen_forward
    // Pairs from span 1,024 down, twiddle after each pair
    for (genvar k = 0; k < Pairs; k++) begin : gen_pair
      localparam int unsigned PairSpan = 1024 >> (2 * k);

      mgb_acq_fft_butterfly #(
          .Span         (PairSpan),
          .RotateBlock  (0),
          .Inverse      (1'b0),
          .ShiftBit     (2 * k),
          .PointsPerWord(line_points(PairSpan))
      ) u_first (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (valid[3*k]),
          .in_i       (beat[3*k]),
          .out_valid_o(valid[3*k+1]),
          .out_o      (beat[3*k+1])
      );

      mgb_acq_fft_butterfly #(
          .Span         (PairSpan / 2),
          .RotateBlock  (2 * PairSpan),
          .Inverse      (1'b0),
          .ShiftBit     (2 * k + 1),
          .PointsPerWord(line_points(PairSpan / 2))
      ) u_second (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (valid[3*k+1]),
          .in_i       (beat[3*k+1]),
          .out_valid_o(valid[3*k+2]),
          .out_o      (beat[3*k+2])
      );

      mgb_acq_fft_twiddle #(
          .PairSpan(PairSpan),
          .Inverse (1'b0)
      ) u_twiddle (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (valid[3*k+2]),
          .in_i       (beat[3*k+2]),
          .out_valid_o(valid[3*k+3]),
          .out_o      (beat[3*k+3])
      );
    end

    mgb_acq_fft_butterfly #(
        .Span         (1),
        .RotateBlock  (0),
        .Inverse      (1'b0),
        .ShiftBit     (FftStages - 1),
        .PointsPerWord(1)
    ) u_last (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (valid[Steps-1]),
        .in_i       (beat[Steps-1]),
        .out_valid_o(valid[Steps]),
        .out_o      (beat[Steps])
    );

  end else begin : gen_inverse
    mgb_acq_fft_butterfly #(
        .Span         (1),
        .RotateBlock  (0),
        .Inverse      (1'b1),
        .ShiftBit     (0),
        .PointsPerWord(1)
    ) u_first (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (valid[0]),
        .in_i       (beat[0]),
        .out_valid_o(valid[1]),
        .out_o      (beat[1])
    );

    // Pairs from span 4 up, twiddle before each pair
    for (genvar k = 0; k < Pairs; k++) begin : gen_pair
      localparam int unsigned PairSpan = 4 << (2 * k);

      mgb_acq_fft_twiddle #(
          .PairSpan(PairSpan),
          .Inverse (1'b1)
      ) u_twiddle (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (valid[3*k+1]),
          .in_i       (beat[3*k+1]),
          .out_valid_o(valid[3*k+2]),
          .out_o      (beat[3*k+2])
      );

      mgb_acq_fft_butterfly #(
          .Span         (PairSpan / 2),
          .RotateBlock  (0),
          .Inverse      (1'b1),
          .ShiftBit     (2 * k + 1),
          .PointsPerWord(line_points(PairSpan / 2))
      ) u_first (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (valid[3*k+2]),
          .in_i       (beat[3*k+2]),
          .out_valid_o(valid[3*k+3]),
          .out_o      (beat[3*k+3])
      );

      mgb_acq_fft_butterfly #(
          .Span         (PairSpan),
          .RotateBlock  (2 * PairSpan),
          .Inverse      (1'b1),
          .ShiftBit     (2 * k + 2),
          .PointsPerWord(line_points(PairSpan))
      ) u_second (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (valid[3*k+3]),
          .in_i       (beat[3*k+3]),
          .out_valid_o(valid[3*k+4]),
          .out_o      (beat[3*k+4])
      );
    end
  end

  assign out_valid_o = valid[Steps];
  always_comb begin
    out_o = '0;
    out_o.first = beat[Steps].first;
    out_o.last = beat[Steps].last;
    out_o.overflow = beat[Steps].overflow;
    out_o.point = beat[Steps].point;
  end

  // Input and output frame counts
  logic [FftIndexWidth-1:0] in_count_q;
  logic [FftIndexWidth-1:0] out_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (in_valid_i) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (out_valid_o) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // Frames are whole and contiguous on both sides.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> (in_i.first == (in_count_q == '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_count_q != '0 |-> in_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (out_o.first == (out_count_q == '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (out_o.last == (out_count_q == '1)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_count_q != '0 |-> out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_o.last |-> !out_o.overflow);
  // Fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.first |-> ##Latency out_valid_o && out_o.first);
`endif

endmodule
