// Lock detectors and C/N0 window of the loop engine
//
// We low-pass the prompt's narrowband difference and power for the PLL lock test, and sum the
// prompt amplitude and power over a window of full updates for the C/N0 estimate, which goes
// through the logarithm unit at the window end. The squares, the lock product and the window's
// signal and noise powers are computed on the shared MAC, which this block feeds with operands
// and whose results it picks up at fixed steps.
module mgb_loop_power
  import mgb_pkg::*;
  import mgb_loop_pkg::*;
#(
    localparam int unsigned OperandWidth = 25,
    localparam int unsigned AccumWidth   = 64
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 run_i,
    input logic [StepWidth-1:0] step_i,

    // Dump, profile and stored state
    input logic signed          [PromptWidth-1:0] prompt_i,
    input logic                                   short_i,
    input logic                                   measured_i,
    input loop_profile_fields_t                   profile_i,
    input loop_power_t                            power_i,
    input logic                                   code_lock_i,

    // MAC operands and results
    input  logic signed [  AccumWidth-1:0] mac_result_i,
    output logic signed [OperandWidth-1:0] average_o,
    output logic signed [  AccumWidth-1:0] power_average_o,
    output logic signed [            31:0] filtered_power_o,
    output logic signed [            31:0] filtered_difference_o,

    // New state
    output logic                         pll_lock_o,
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

  // Steps
  localparam logic [StepWidth-1:0] StepAmplitude = 6'd2;
  localparam logic [StepWidth-1:0] StepWindow = 6'd5;
  localparam logic [StepWidth-1:0] StepAverage = 6'd6;
  localparam logic [StepWidth-1:0] StepPowerResult = 6'd13;
  localparam logic [StepWidth-1:0] StepDifferenceResult = 6'd14;
  localparam logic [StepWidth-1:0] StepSignalResult = 6'd15;
  localparam logic [StepWidth-1:0] StepLockFilter = 6'd16;
  localparam logic [StepWidth-1:0] StepNoiseResult = 6'd19;
  localparam logic [StepWidth-1:0] StepLockResult = 6'd21;
  localparam logic [StepWidth-1:0] StepLogSignal = 6'd16;
  localparam logic [StepWidth-1:0] StepLogNoise = 6'd20;
  localparam logic [StepWidth-1:0] StepSignalLevel = 6'd22;
  localparam logic [StepWidth-1:0] StepNoiseLevel = 6'd26;
  localparam logic [StepWidth-1:0] StepClamp = 6'd27;
  localparam logic [StepWidth-1:0] StepCodeLock = 6'd28;

  // Window sums
  logic restart;
  logic [PromptWidth-1:0] amplitude;
  logic [SumWidth-1:0] amplitude_sum_q;
  logic [CountWidth-1:0] count_q;
  logic window_end_q;
  logic signed [OperandWidth-1:0] average_q;
  logic [PowerSumWidth-1:0] power_sum_q;

  assign restart   = !measured_i;
  assign amplitude = prompt_i[PromptWidth-1] ? PromptWidth'(-prompt_i) : PromptWidth'(prompt_i);

  // The magnitude is taken early to keep one adder per stage
  logic [PromptWidth-1:0] amplitude_q;

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepAmplitude) begin
      amplitude_q <= amplitude;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepWindow) begin
      amplitude_sum_q <= (restart ? '0 : power_i.amplitude_sum) + SumWidth'(amplitude_q);
      count_q <= (restart ? '0 : power_i.count) + 1'b1;
    end
    if (run_i && step_i == StepAverage) begin
      window_end_q <= count_q == (CountWidth'(1) << profile_i.cn0_window);
      average_q <= OperandWidth'(amplitude_sum_q >> profile_i.cn0_window);
    end
  end

  // Lock filters
  logic signed [AccumWidth-1:0] power_q;
  logic signed [AccumWidth-1:0] difference_q;
  logic signed [32:0] power_change_q;
  logic signed [32:0] difference_change_q;
  logic signed [31:0] filtered_power_q;
  logic signed [31:0] filtered_difference_q;

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepPowerResult) begin
      power_q <= mac_result_i;
    end
    if (run_i && step_i == StepDifferenceResult) begin
      difference_q <= mac_result_i;
      power_change_q <= 33'($signed(power_q[31:0])) - 33'($signed(power_i.filtered_power));
      power_sum_q <= (restart ? '0 : power_i.power_sum) + PowerSumWidth'(power_q[31:0]);
    end
    if (run_i && step_i == StepSignalResult) begin
      filtered_power_q <= power_i.filtered_power + 32'(power_change_q >>> profile_i.lock_shift);
      difference_change_q <= 33'($signed(
          difference_q[31:0]
      )) - 33'($signed(
          power_i.filtered_difference
      ));
    end
    if (run_i && step_i == StepLockFilter) begin
      filtered_difference_q <= power_i.filtered_difference +
          32'(difference_change_q >>> profile_i.lock_shift);
    end
  end

  assign average_o = average_q;
  assign power_average_o = AccumWidth'(power_sum_q) >> profile_i.cn0_window;
  assign filtered_power_o = filtered_power_q;
  assign filtered_difference_o = filtered_difference_q;

  // Signal and noise powers, clamped to one for the logarithm
  logic signed [AccumWidth-1:0] signal_q;
  logic signed [AccumWidth-1:0] noise_q;
  logic pll_lock_q;

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepSignalResult) begin
      signal_q <= mac_result_i;
    end
    if (run_i && step_i == StepNoiseResult) begin
      noise_q <= mac_result_i;
    end
    if (run_i && step_i == StepLockResult) begin
      pll_lock_q <= !mac_result_i[AccumWidth-1];
    end
  end

  logic log_valid;
  logic [ArgumentWidth-1:0] log_value;
  logic log_out_valid;
  logic log_zero;
  logic [LevelWidth-1:0] log_level;
  tag_t log_tag;

  always_comb begin
    log_valid = 1'b0;
    log_value = '0;
    if (run_i && step_i == StepLogSignal) begin
      log_valid = 1'b1;
      log_value = (signal_q <= 0) ? ArgumentWidth'(1) : ArgumentWidth'(signal_q);
    end else if (run_i && step_i == StepLogNoise) begin
      log_valid = 1'b1;
      log_value = (noise_q <= 0) ? ArgumentWidth'(1) : ArgumentWidth'(noise_q);
    end
  end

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
  logic signed [LevelWidth:0] signal_level_q;
  logic signed [LevelWidth+1:0] cn0_raw_q;
  logic [LevelWidth-1:0] cn0_q;
  logic code_lock_q;
  logic signed [LevelWidth+1:0] lock_level;
  logic signed [LevelWidth+1:0] unlock_level;

  assign lock_level   = (LevelWidth + 2)'({profile_i.cn0_threshold, 8'd0});
  assign unlock_level = lock_level - (LevelWidth + 2)'({profile_i.cn0_hysteresis, 8'd0});

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepSignalLevel) begin
      signal_level_q <= $signed({1'b0, log_level}) + $signed(profile_i.time_offset);
    end
    if (run_i && step_i == StepNoiseLevel) begin
      cn0_raw_q <= (LevelWidth + 2)'(signal_level_q) - (LevelWidth + 2)'({1'b0, log_level});
    end
    if (run_i && step_i == StepClamp) begin
      if (cn0_raw_q < 0) begin
        cn0_q <= '0;
      end else if (cn0_raw_q > (LevelWidth + 2)'({LevelWidth{1'b1}})) begin
        cn0_q <= '1;
      end else begin
        cn0_q <= LevelWidth'(cn0_raw_q);
      end
    end
    if (run_i && step_i == StepCodeLock) begin
      if ($signed({2'b00, cn0_q}) >= lock_level) begin
        code_lock_q <= 1'b1;
      end else if ($signed({2'b00, cn0_q}) < unlock_level) begin
        code_lock_q <= 1'b0;
      end else begin
        code_lock_q <= code_lock_i;
      end
    end
  end

  assign pll_lock_o = pll_lock_q;
  assign window_end_o = window_end_q;
  assign cn0_o = cn0_q;
  assign code_lock_o = code_lock_q;

  // New state word
  always_comb begin
    power_o = power_i;
    if (short_i) begin
      power_o.amplitude_sum = '0;
      power_o.power_sum = '0;
      power_o.count = '0;
    end else begin
      power_o.filtered_power = filtered_power_q;
      power_o.filtered_difference = filtered_difference_q;
      power_o.amplitude_sum = window_end_q ? '0 : amplitude_sum_q;
      power_o.power_sum = window_end_q ? '0 : power_sum_q;
      power_o.count = window_end_q ? '0 : count_q;
    end
  end

  logic unused;
  assign unused = ^{log_out_valid, log_zero, log_tag, profile_i, power_q[AccumWidth-1:32],
                    difference_q[AccumWidth-1:32], signal_q[AccumWidth-1:ArgumentWidth],
                    noise_q[AccumWidth-1:ArgumentWidth]};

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
                   run_i && step_i == StepDifferenceResult |->
                   power_q >= 0 && power_q < (64'sd1 <<< 31));
`endif

endmodule
