// C/N0 window of the loop engine
//
// We keep a window of prompt envelopes for the C/N0 estimate. The window stores its first
// envelope and the sums of the later ones' deviations from it and of their squares, so the noise
// term never comes from a difference of two large sums. A full window is evaluated on the MAC
// and the logarithm unit early in the next full update, and that update opens the next window.
module mgb_loop_power
  import mgb_pkg::*;
  import mgb_loop_pkg::*;
#(
    localparam int unsigned OperandWidth  = 25,
    localparam int unsigned AccumWidth    = 64,
    localparam int unsigned EnvelopeWidth = 27
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 run_i,
    input logic [StepWidth-1:0] step_i,

    // Dump, profile and stored state
    input logic                 [EnvelopeWidth-1:0] envelope_i,
    input logic                                     short_i,
    input logic                                     continuous_i,
    input logic                                     regular_i,
    input logic                                     one_period_i,
    input logic                                     aligned_i,
    input logic                 [IntCountWidth-1:0] int_periods_i,
    input loop_profile_fields_t                     profile_i,
    input loop_power_t                              power_i,
    input logic                                     code_lock_i,
    input logic signed          [             31:0] filtered_power_i,
    input logic signed          [             31:0] filtered_difference_i,

    // MAC operands and results
    input  logic signed [  AccumWidth-1:0] mac_result_i,
    output logic signed [OperandWidth-1:0] deviation_o,
    output logic signed [OperandWidth-1:0] mean_deviation_o,
    output logic signed [OperandWidth-1:0] mean_o,
    output logic signed [  AccumWidth-1:0] mean_square_o,

    // New state
    output logic                         window_end_o,
    output logic        [LevelWidth-1:0] cn0_o,
    output logic                         code_lock_o,
    output loop_power_t                  power_o
);

  localparam int unsigned ArgumentWidth = 48;
  localparam int unsigned FirstEnvelopeWidth = 24;
  localparam int unsigned DeviationSumWidth = 35;
  localparam int unsigned SquareSumWidth = 50;
  localparam int unsigned CountWidth = 11;
  localparam int unsigned WindowShiftWidth = 4;
  localparam int unsigned LengthOffsets = $size(mgb_loop_tables_pkg::LengthOffset);

  typedef logic [7:0] tag_t;

  // Window length, extended on request by the largest e of 3 or less with 2^e L <= 8 for L periods
  logic [IntCountWidth-1:0] window_length;
  logic [WindowShiftWidth-1:0] extension;
  logic [WindowShiftWidth-1:0] window_shift;

  assign window_length = power_i.single ? IntCountWidth'(1) : int_periods_i;

  always_comb begin
    if (!profile_i.cn0_extend) begin
      extension = '0;
    end else if (window_length <= IntCountWidth'(1)) begin
      extension = WindowShiftWidth'(3);
    end else if (window_length <= IntCountWidth'(2)) begin
      extension = WindowShiftWidth'(2);
    end else if (window_length <= IntCountWidth'(4)) begin
      extension = WindowShiftWidth'(1);
    end else begin
      extension = '0;
    end
  end

  assign window_shift = WindowShiftWidth'(profile_i.cn0_window) + extension;

  // Offset of a window of one-period integrations for N periods
  logic [IntCountWidth-1:0] offset_index;
  logic [11:0] length_offset;

  always_comb begin
    if (int_periods_i > IntCountWidth'(LengthOffsets)) begin
      offset_index = IntCountWidth'(LengthOffsets - 1);
    end else if (int_periods_i == '0) begin
      offset_index = '0;
    end else begin
      offset_index = int_periods_i - IntCountWidth'(1);
    end
  end
  assign length_offset = power_i.single ? mgb_loop_tables_pkg::LengthOffset[offset_index[4:0]] : '0;

  // Evaluation of the stored window, from the sums as read
  logic signed [OperandWidth-1:0] first_value;
  logic full_q;
  logic signed [OperandWidth-1:0] mean_deviation_q;
  logic [SquareSumWidth-1:0] mean_square_q;
  logic signed [OperandWidth-1:0] mean_q;

  assign first_value = OperandWidth'($signed({1'b0, power_i.first_envelope}));

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepWindowShift) begin
      full_q <= power_i.count >= (CountWidth'(1) << window_shift);
      mean_deviation_q <= OperandWidth'(power_i.deviation_sum >>> window_shift);
      mean_square_q <= power_i.square_sum >> window_shift;
    end
    if (run_i && step_i == StepWindowMean) begin
      mean_q <= first_value + mean_deviation_q;
    end
  end

  // This update opens a window after an evaluation, into an empty one or on a change of length
  logic open;
  logic open_q;
  logic countable_q;
  logic single_q;
  logic [FirstEnvelopeWidth-1:0] first_envelope_q;
  logic signed [OperandWidth-1:0] deviation_q;
  logic [CountWidth-1:0] count_q;
  logic signed [DeviationSumWidth-1:0] deviation_sum_q;
  logic [SquareSumWidth-1:0] square_sum_q;

  logic signed [OperandWidth-1:0] envelope_value;

  assign open = full_q || power_i.count == '0 || power_i.single != one_period_i;
  assign envelope_value = OperandWidth'($signed({1'b0, envelope_i}));

  // The envelope comes straight from the CORDIC's output register
  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepWindow) begin
      open_q <= open;
      countable_q <= (regular_i || one_period_i) && aligned_i;
      single_q <= one_period_i;
      first_envelope_q <= open ? FirstEnvelopeWidth'(envelope_i) : power_i.first_envelope;
      deviation_q <= open ? '0 : envelope_value - first_value;
      count_q <= (open ? '0 : power_i.count) + CountWidth'(1);
    end
    if (run_i && step_i == StepWindowSum) begin
      deviation_sum_q <= (open_q ? '0 : power_i.deviation_sum) + DeviationSumWidth'(deviation_q);
    end
    if (run_i && step_i == StepSquare + MacLatency) begin
      square_sum_q <= (open_q ? '0 : power_i.square_sum) + SquareSumWidth'(mac_result_i);
    end
  end

  // Window operands of the MAC
  assign deviation_o = deviation_q;
  assign mean_deviation_o = mean_deviation_q;
  assign mean_o = mean_q;
  assign mean_square_o = AccumWidth'(mean_square_q);

  // Noise and signal powers go to the logarithm as they leave the MAC, clamped to one
  logic log_valid;
  logic [ArgumentWidth-1:0] log_value;
  logic log_out_valid;
  logic log_zero;
  logic [LevelWidth-1:0] log_level;
  tag_t log_tag;

  assign log_valid = run_i && (step_i == StepLogNoise || step_i == StepLogSignal);
  assign log_value = (mac_result_i <= 0) ? ArgumentWidth'(1) : ArgumentWidth'(mac_result_i);

  mgb_loop_log #(
      .tag_t(tag_t)
  ) u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (log_valid),
      .value_i    (log_value),
      .tag_i      (8'(step_i)),
      .out_valid_o(log_out_valid),
      .zero_o     (log_zero),
      .level_o    (log_level),
      .tag_o      (log_tag)
  );

  // C/N0 and code lock
  localparam int unsigned RatioWidth = LevelWidth + 2;
  localparam int unsigned CorrectionSteps = $size(mgb_loop_tables_pkg::EnvelopeCorrection);

  logic signed [RatioWidth-1:0] offset_q;
  logic signed [RatioWidth-1:0] noise_level_q;
  logic signed [RatioWidth-1:0] ratio_q;
  logic signed [RatioWidth-1:0] ratio_above;
  logic [RatioWidth-1:0] correction_index;
  logic [11:0] correction;
  logic signed [RatioWidth-1:0] cn0_raw_q;
  logic below_q;
  logic [LevelWidth-1:0] cn0_clamped;
  logic code_lock;
  logic [RatioWidth-1:0] lock_level;
  logic signed [RatioWidth-1:0] unlock_level;

  assign lock_level = RatioWidth'({profile_i.cn0_threshold, 8'd0});
  assign unlock_level = $signed(lock_level) - RatioWidth'({profile_i.cn0_hysteresis, 8'd0});

  // Envelope correction at low ratios, none past the end of the table
  assign ratio_above = ratio_q - RatioWidth'(CorrectionStart);
  assign correction_index = RatioWidth'(ratio_above) >> CorrectionStepShift;

  always_comb begin
    if (ratio_above < 0 || correction_index >= RatioWidth'(CorrectionSteps)) begin
      correction = '0;
    end else begin
      correction = mgb_loop_tables_pkg::EnvelopeCorrection[correction_index[6:0]];
    end
  end

  always_comb begin
    if (below_q || cn0_raw_q < 0) begin
      cn0_clamped = '0;
    end else if (cn0_raw_q > RatioWidth'({LevelWidth{1'b1}})) begin
      cn0_clamped = '1;
    end else begin
      cn0_clamped = LevelWidth'(cn0_raw_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepWindowShift) begin
      offset_q <= RatioWidth'($signed(profile_i.time_offset)) + RatioWidth'(length_offset) -
          RatioWidth'(mgb_loop_tables_pkg::WindowBias[window_shift]);
    end
    if (run_i && step_i == StepNoiseLevel) begin
      noise_level_q <= RatioWidth'({1'b0, log_level});
    end
    if (run_i && step_i == StepSignalLevel) begin
      ratio_q <= RatioWidth'({1'b0, log_level}) - noise_level_q;
    end
    if (run_i && step_i == StepCorrection) begin
      cn0_raw_q <= ratio_q - RatioWidth'(correction) + offset_q;
      below_q   <= ratio_above < 0;
    end
  end

  // The clamp and the code lock test feed the track word write directly
  always_comb begin
    if (RatioWidth'(cn0_clamped) >= lock_level) begin
      code_lock = 1'b1;
    end else if ($signed(RatioWidth'(cn0_clamped)) < unlock_level) begin
      code_lock = 1'b0;
    end else begin
      code_lock = code_lock_i;
    end
  end

  assign window_end_o = full_q;
  assign cn0_o = cn0_clamped;
  assign code_lock_o = code_lock;

  // New state word
  always_comb begin
    power_o = power_i;
    // A discontinuity empties the window. The short path and other updates that do not count
    // leave it as it was, unless a full update has just evaluated it.
    if (!continuous_i || (!short_i && !countable_q && full_q)) begin
      power_o.first_envelope = '0;
      power_o.deviation_sum = '0;
      power_o.square_sum = '0;
      power_o.count = '0;
      power_o.single = 1'b0;
    end else if (!short_i && countable_q) begin
      power_o.first_envelope = first_envelope_q;
      power_o.deviation_sum = deviation_sum_q;
      power_o.square_sum = square_sum_q;
      power_o.count = count_q;
      power_o.single = single_q;
    end
    if (!short_i) begin
      power_o.filtered_power = filtered_power_i;
      power_o.filtered_difference = filtered_difference_i;
    end
  end

  logic unused;
  assign unused = ^{log_out_valid, log_zero, log_tag, profile_i, offset_index[IntCountWidth-1:5]};

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepSignalLevel |->
                   log_out_valid && log_tag == 8'(StepLogSignal));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepNoiseLevel |->
                   log_out_valid && log_tag == 8'(StepLogNoise));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepWindowSum |-> count_q != '0);
  // The CORDIC gain keeps the prompt envelope below 2^24
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepWindow |->
                   envelope_i < (EnvelopeWidth'(1) << FirstEnvelopeWidth));
  // The offset is taken once a run, at the window shift step
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(run_i && step_i == StepWindowShift) |=> $stable(offset_q));
`endif

endmodule
