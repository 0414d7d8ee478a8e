// C/N0 window of the loop engine
//
// We sum the prompt envelope and power over a window of regular full updates for the C/N0
// estimate, which goes through the logarithm unit at the window end. The squares and the
// window's signal and noise powers are computed on the shared MAC, which this block feeds with
// operands and whose results it picks up at fixed steps.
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
    input logic                                     regular_i,
    input loop_profile_fields_t                     profile_i,
    input loop_power_t                              power_i,
    input logic                                     code_lock_i,
    input logic signed          [             31:0] filtered_power_i,
    input logic signed          [             31:0] filtered_difference_i,

    // MAC operands and results
    input  logic signed [  AccumWidth-1:0] mac_result_i,
    output logic signed [OperandWidth-1:0] average_o,
    output logic signed [  AccumWidth-1:0] twice_power_o,

    // New state
    output logic                         window_end_o,
    output logic        [LevelWidth-1:0] cn0_o,
    output logic                         code_lock_o,
    output loop_power_t                  power_o
);

  localparam int unsigned ArgumentWidth = 48;
  localparam int unsigned SumWidth = 32;
  localparam int unsigned PowerSumWidth = 40;
  localparam int unsigned CountWidth = 8;

  typedef logic [7:0] tag_t;

  // Window sums
  logic restart;
  logic [SumWidth-1:0] amplitude_sum_q;
  logic [CountWidth-1:0] count_q;
  logic window_end_q;
  logic [PowerSumWidth-1:0] power_sum_q;
  logic [PowerSumWidth:0] twice_power_q;

  assign restart = !regular_i;

  // The envelope comes straight from the CORDIC's output register
  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepWindow) begin
      amplitude_sum_q <= (restart ? '0 : power_i.amplitude_sum) + SumWidth'(envelope_i);
      count_q <= (restart ? '0 : power_i.count) + 1'b1;
    end
    if (run_i && step_i == StepAverage) begin
      window_end_q  <= !short_i && regular_i && count_q == (CountWidth'(1) << profile_i.cn0_window);
      twice_power_q <= {power_sum_q, 1'b0} >> profile_i.cn0_window;
    end
  end

  // Prompt power
  logic signed [AccumWidth-1:0] power_q;

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepPower + MacLatency) begin
      power_q <= mac_result_i;
    end
    if (run_i && step_i == StepDifference + MacLatency) begin
      power_sum_q <= (restart ? '0 : power_i.power_sum) + PowerSumWidth'(power_q[31:0]);
    end
  end

  // The mean envelope goes to the MAC's operand register in the step it is formed
  assign average_o = OperandWidth'(amplitude_sum_q >> profile_i.cn0_window);
  assign twice_power_o = AccumWidth'(twice_power_q);

  // Signal and noise powers go to the logarithm as they leave the MAC, clamped to one
  logic log_valid;
  logic [ArgumentWidth-1:0] log_value;
  logic log_out_valid;
  logic log_zero;
  logic [LevelWidth-1:0] log_level;
  tag_t log_tag;

  assign log_valid = run_i && (step_i == StepLogSignal || step_i == StepLogNoise);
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
  logic signed [RatioWidth-1:0] signal_level_q;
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
    if (run_i && step_i == StepAverage) begin
      offset_q <= RatioWidth'($signed(profile_i.time_offset)) -
          RatioWidth'(WindowBias[profile_i.cn0_window]);
    end
    if (run_i && step_i == StepSignalLevel) begin
      signal_level_q <= RatioWidth'({1'b0, log_level});
    end
    if (run_i && step_i == StepNoiseLevel) begin
      ratio_q <= signal_level_q - RatioWidth'({1'b0, log_level});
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

  assign window_end_o = window_end_q;
  assign cn0_o = cn0_clamped;
  assign code_lock_o = code_lock;

  // New state word
  always_comb begin
    power_o = power_i;
    if (short_i) begin
      power_o.amplitude_sum = '0;
      power_o.power_sum = '0;
      power_o.count = '0;
    end else begin
      power_o.filtered_power = filtered_power_i;
      power_o.filtered_difference = filtered_difference_i;
      power_o.amplitude_sum = (restart || window_end_q) ? '0 : amplitude_sum_q;
      power_o.power_sum = (restart || window_end_q) ? '0 : power_sum_q;
      power_o.count = (restart || window_end_q) ? '0 : count_q;
    end
  end

  logic unused;
  assign unused = ^{log_out_valid, log_zero, log_tag, profile_i, power_q[AccumWidth-1:32]};

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepSignalLevel |->
                   log_out_valid && log_tag == 8'(StepLogSignal));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepNoiseLevel |->
                   log_out_valid && log_tag == 8'(StepLogNoise));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepAverage |-> count_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepDifference + MacLatency |->
                   power_q >= 0 && power_q < (64'sd1 <<< 31));
  // The offset is taken once a run, at the average step
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(run_i && step_i == StepAverage) |=> $stable(offset_q));
`endif

endmodule
