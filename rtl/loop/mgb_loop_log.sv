// Decibel logarithm for the loop engine
//
// The value is split into the position of its leading one and a 16-bit
// mantissa fraction, whose log2 comes from a 64-segment table with linear
// interpolation. The sum is log2 of the value, which a constant multiply
// turns into 1/256 dB. Six stages: leading one, normalization, table,
// interpolation, partial products and the rounded sum.
module mgb_loop_log #(
    parameter type tag_t = logic [7:0],
    localparam int unsigned ValueWidth = 48,
    localparam int unsigned LevelWidth = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    input  logic [ValueWidth-1:0] value_i,
    input  tag_t                  tag_i,
    output logic                  out_valid_o,
    output logic                  zero_o,
    output logic [LevelWidth-1:0] level_o,
    output tag_t                  tag_o
);

  import mgb_loop_tables_pkg::LogBase;
  import mgb_loop_tables_pkg::LogSlope;
  import mgb_loop_tables_pkg::LogScale;

  localparam int unsigned Latency = 6;
  localparam int unsigned PositionWidth = 6;
  localparam int unsigned FractionWidth = 16;
  localparam int unsigned IndexWidth = 6;
  localparam int unsigned RestWidth = FractionWidth - IndexWidth;
  localparam int unsigned SlopeWidth = 11;
  localparam int unsigned ScaleWidth = 20;
  localparam int unsigned ScaleLowWidth = 10;
  localparam int unsigned ScaleHighWidth = ScaleWidth - ScaleLowWidth;
  localparam int unsigned ScaleShift = 26;
  localparam int unsigned StepWidth = SlopeWidth + RestWidth;
  localparam int unsigned PositionProductWidth = PositionWidth + ScaleWidth;
  localparam int unsigned FractionProductWidth = FractionWidth + ScaleHighWidth;
  localparam int unsigned SumWidth = PositionWidth + FractionWidth + ScaleWidth;
  localparam logic [ScaleHighWidth-1:0] ScaleHigh = LogScale[ScaleWidth-1:ScaleLowWidth];
  localparam logic [ScaleLowWidth-1:0] ScaleLow = LogScale[ScaleLowWidth-1:0];
  localparam logic [StepWidth-1:0] StepHalf = StepWidth'(1) << (RestWidth - 1);
  localparam logic [SumWidth-1:0] SumHalf = SumWidth'(1) << (ScaleShift - 1);

  logic [Latency-1:0] stage_valid;

  // Leading one and normalization
  logic s2_valid;
  logic s2_zero;
  logic [PositionWidth-1:0] s2_position;
  logic [FractionWidth-1:0] s2_fraction;

  mgb_normalize #(
      .ValueWidth   (ValueWidth),
      .PositionWidth(PositionWidth),
      .FractionWidth(FractionWidth)
  ) u_normalize (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .value_i    (value_i),
      .out_valid_o(s2_valid),
      .zero_o     (s2_zero),
      .position_o (s2_position),
      .fraction_o (s2_fraction)
  );

  // Table
  logic [IndexWidth-1:0] index;
  logic s3_zero_q;
  logic [PositionWidth-1:0] s3_position_q;
  logic [FractionWidth-1:0] s3_base_q;
  logic [SlopeWidth-1:0] s3_slope_q;
  logic [RestWidth-1:0] s3_rest_q;

  assign index = s2_fraction[FractionWidth-1-:IndexWidth];

  always_ff @(posedge clk_i) begin
    if (s2_valid) begin
      s3_zero_q <= s2_zero;
      s3_position_q <= s2_position;
      s3_base_q <= LogBase[index];
      s3_slope_q <= LogSlope[index];
      s3_rest_q <= s2_fraction[RestWidth-1:0];
    end
  end

  // Interpolation
  logic [SlopeWidth-1:0] step;
  logic s4_zero_q;
  logic [PositionWidth-1:0] s4_position_q;
  logic [FractionWidth-1:0] s4_log_fraction_q;

  assign step = SlopeWidth'((StepWidth'(s3_slope_q) * StepWidth'(s3_rest_q) + StepHalf) >> RestWidth);

  always_ff @(posedge clk_i) begin
    if (stage_valid[2]) begin
      s4_zero_q <= s3_zero_q;
      s4_position_q <= s3_position_q;
      s4_log_fraction_q <= s3_base_q + FractionWidth'(step);
    end
  end

  // Partial products
  logic s5_zero_q;
  logic [PositionProductWidth-1:0] s5_position_product_q;
  logic [FractionProductWidth-1:0] s5_high_product_q;
  logic [FractionProductWidth-1:0] s5_low_product_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid[3]) begin
      s5_zero_q <= s4_zero_q;
      s5_position_product_q <= PositionProductWidth'(s4_position_q) *
          PositionProductWidth'(LogScale);
      s5_high_product_q <= FractionProductWidth'(s4_log_fraction_q) *
          FractionProductWidth'(ScaleHigh);
      s5_low_product_q <= FractionProductWidth'(s4_log_fraction_q) *
          FractionProductWidth'(ScaleLow);
    end
  end

  // Rounded sum
  logic [LevelWidth-1:0] level;
  logic s6_zero_q;
  logic [LevelWidth-1:0] s6_level_q;

  assign level = LevelWidth'(((SumWidth'(s5_position_product_q) << FractionWidth) +
      (SumWidth'(s5_high_product_q) << ScaleLowWidth) + SumWidth'(s5_low_product_q) + SumHalf) >>
      ScaleShift);

  always_ff @(posedge clk_i) begin
    if (stage_valid[4]) begin
      s6_zero_q  <= s5_zero_q;
      s6_level_q <= level;
    end
  end

  // Valid and tag
  mgb_tag_pipe #(
      .tag_t  (tag_t),
      .Latency(Latency)
  ) u_tag_pipe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(in_valid_i),
      .tag_i     (tag_i),
      .valid_o   (stage_valid),
      .tag_o     (tag_o)
  );

  assign out_valid_o = stage_valid[Latency-1];
  assign zero_o = s6_zero_q;
  assign level_o = s6_level_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid[2] |->
                   (FractionWidth + 1)'(s3_base_q) + (FractionWidth + 1)'(step) <
                   (FractionWidth + 1)'(1) << FractionWidth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid == stage_valid[1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));
`endif

endmodule
