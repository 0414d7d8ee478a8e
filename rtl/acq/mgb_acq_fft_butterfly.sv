// FFT butterfly stage with a feedback delay line
//
// The first Span points of every block of 2 Span fill the delay line. Each of
// the next Span points meets the point stored Span cycles earlier, the sum
// goes out at once and the difference goes back into the line, to drain out
// while the next block fills. The optional rotation by -j (or +j in the
// inverse FFT) applies to the last quarter of every block of RotateBlock.
module mgb_acq_fft_butterfly
  import mgb_acq_fft_pkg::*;
#(
    parameter int unsigned Span = 1024,
    parameter int unsigned RotateBlock = 0,
    parameter bit Inverse = 1'b0,
    parameter int unsigned ShiftBit = 0,
    parameter int unsigned PointsPerWord = 1,
    parameter type beat_t = mgb_fft_beat_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  in_valid_i,
    input beat_t in_i,

    output logic  out_valid_o,
    output beat_t out_o
);

  localparam int unsigned SpanWidth = $clog2(Span);
  localparam int unsigned CountWidth = SpanWidth + 1;
  localparam int unsigned WideWidth = FftDataWidth + 2;
  localparam logic [FftIndexWidth-1:0] LastPosition = FftIndexWidth'(FftPoints - 1);
  localparam logic [FftIndexWidth-1:0] FirstSum = FftIndexWidth'(Span);
  localparam logic [CountWidth-1:0] SpanCount = CountWidth'(Span);

  typedef logic signed [WideWidth-1:0] wide_t;

  function automatic fft_data_t round_stage(input wide_t value, input logic shift,
                                            output logic clipped);
    wide_t scaled;
    fft_data_t result;
    scaled  = shift ? ((value + wide_t'(1)) >>> 1) : value;
    clipped = (scaled > wide_t'(32767)) || (scaled < -wide_t'(32768));
    if (scaled > wide_t'(32767)) begin
      result = fft_data_t'(32767);
    end else if (scaled < -wide_t'(32768)) begin
      result = fft_data_t'(-32768);
    end else begin
      result = scaled[FftDataWidth-1:0];
    end
    round_stage = result;
  endfunction

  // Positions come from the stage's counter, not from the last marker.
  logic unused_last;
  assign unused_last = in_i.last;

  // Frame position
  logic [FftIndexWidth-1:0] count_q;
  logic [FftIndexWidth-1:0] position;
  logic compute;
  logic block_end;
  logic frame_end;
  logic rotate;

  assign position  = in_i.first ? '0 : count_q;
  assign compute   = in_valid_i && position[SpanWidth];
  assign block_end = compute && (position[SpanWidth:0] == '1);
  assign frame_end = compute && (position == LastPosition);

  if (RotateBlock != 0) begin : gen_rotate
    localparam int unsigned RotateWidth = $clog2(RotateBlock);
    assign rotate = compute && position[RotateWidth-1] && position[RotateWidth-2];
  end else begin : gen_no_rotate
    assign rotate = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (in_valid_i) begin
      count_q <= position + 1'b1;
    end
  end

  // Shift mask of the frame
  logic [FftStages-1:0] shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
    end else if (in_valid_i && in_i.first) begin
      shift_q <= in_i.shift;
    end
  end

  // Delay line
  mgb_fft_point_t line_in;
  mgb_fft_point_t line_in_q;
  mgb_fft_point_t line_out;

  logic line_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
    end else begin
      line_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    line_in_q <= line_in;
  end

  mgb_acq_fft_delay #(
      .Delay        (Span - 1),
      .Width        (FftPointWidth),
      .PointsPerWord(PointsPerWord)
  ) u_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(line_valid_q),
      .data_i (line_in_q),
      .data_o (line_out)
  );

  // Butterfly
  // The rotation is folded into the choice of operand and sign, so -(-32768)
  // never has to fit in 16 bits.
  wide_t a_i;
  wide_t a_q;
  wide_t b_i;
  wide_t b_q;
  wide_t sum_i;
  wide_t sum_q;
  wide_t diff_i;
  wide_t diff_q;
  mgb_fft_point_t sum;
  mgb_fft_point_t diff;
  logic [3:0] clipped;

  assign a_i = wide_t'(line_out.i);
  assign a_q = wide_t'(line_out.q);

  always_comb begin
    b_i = wide_t'(in_i.point.i);
    b_q = wide_t'(in_i.point.q);
    if (rotate && !Inverse) begin
      b_i = wide_t'(in_i.point.q);
      b_q = -wide_t'(in_i.point.i);
    end else if (rotate) begin
      b_i = -wide_t'(in_i.point.q);
      b_q = wide_t'(in_i.point.i);
    end
  end

  assign sum_i  = a_i + b_i;
  assign sum_q  = a_q + b_q;
  assign diff_i = a_i - b_i;
  assign diff_q = a_q - b_q;

  always_comb begin
    sum.i  = round_stage(sum_i, shift_q[ShiftBit], clipped[0]);
    sum.q  = round_stage(sum_q, shift_q[ShiftBit], clipped[1]);
    diff.i = round_stage(diff_i, shift_q[ShiftBit], clipped[2]);
    diff.q = round_stage(diff_q, shift_q[ShiftBit], clipped[3]);
  end

  // Bubbles enter the line as zero, so an idle pipeline stops toggling.
  always_comb begin
    line_in = '0;
    if (compute) begin
      line_in = diff;
    end else if (in_valid_i) begin
      line_in = in_i.point;
    end
  end

  // Drain of the stored differences
  logic [CountWidth-1:0] drain_q;
  logic drain_last_q;
  logic drain;

  assign drain = (drain_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
      drain_last_q <= 1'b0;
    end else if (block_end) begin
      drain_q <= SpanCount;
      drain_last_q <= frame_end;
    end else if (drain) begin
      drain_q <= drain_q - 1'b1;
    end
  end

  // Saturation of the frame
  logic live_q;
  logic overflow_q;
  logic any_clipped;

  assign any_clipped = compute && (clipped != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      overflow_q <= 1'b0;
    end else if (frame_end) begin
      live_q <= 1'b0;
      overflow_q <= live_q || any_clipped || in_i.overflow;
    end else if (any_clipped) begin
      live_q <= 1'b1;
    end
  end

  // Output
  logic out_valid_q;
  logic out_first_q;
  logic out_last_q;
  logic out_overflow_q;
  mgb_fft_point_t out_point_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q <= 1'b0;
      out_overflow_q <= 1'b0;
    end else begin
      out_valid_q <= compute || drain;
      out_first_q <= compute && (position == FirstSum);
      out_last_q <= drain && drain_last_q && (drain_q == CountWidth'(1));
      out_overflow_q <= drain && drain_last_q && (drain_q == CountWidth'(1)) && overflow_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_point_q <= compute ? sum : line_out;
  end

  assign out_valid_o = out_valid_q;
  always_comb begin
    out_o = '0;
    out_o.first = out_first_q;
    out_o.last = out_last_q;
    out_o.overflow = out_overflow_q;
    out_o.shift = shift_q;
    out_o.point = out_point_q;
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(compute && drain));
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_end |-> !drain);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_i.first, in_i.point}
  ));
`endif

endmodule
