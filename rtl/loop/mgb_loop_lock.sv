// PLL lock detector of the loop engine
//
// We low-pass the narrowband power and difference of the lock operands and compare their ratio
// with the profile's threshold. The lock operands are the prompt of an N-period update, or during
// the edge search the sum of a group of short integrations that spans N periods, so that the
// test sees the energy of N periods at either length. While a group fills, the filters and the
// flag hold. The squares and the threshold product run on the shared MAC.
module mgb_loop_lock
  import mgb_pkg::*;
  import mgb_loop_pkg::*;
#(
    localparam int unsigned AccumWidth = 64
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 run_i,
    input logic [StepWidth-1:0] step_i,

    // Dump, profile and stored state
    input logic                               short_i,
    input logic                               short_length_i,
    input logic        [   IntCountWidth-1:0] length_i,
    input logic        [   IntCountWidth-1:0] int_periods_i,
    input logic signed [     PromptWidth-1:0] prompt_i_i,
    input logic signed [     PromptWidth-1:0] prompt_q_i,
    input logic signed [   GroupSumWidth-1:0] group_i_i,
    input logic signed [   GroupSumWidth-1:0] group_q_i,
    input logic        [GroupLengthWidth-1:0] group_length_i,
    input logic signed [                31:0] filtered_power_i,
    input logic signed [                31:0] filtered_difference_i,
    input logic                               pll_lock_i,
    input logic        [                 2:0] lock_shift_i,

    // MAC operands and results
    input  logic signed [ AccumWidth-1:0] mac_result_i,
    output logic signed [PromptWidth-1:0] operand_i_o,
    output logic signed [PromptWidth-1:0] operand_q_o,

    // New state
    output logic signed [                31:0] filtered_power_o,
    output logic signed [                31:0] filtered_difference_o,
    output logic                               pll_lock_o,
    output logic signed [   GroupSumWidth-1:0] group_i_o,
    output logic signed [   GroupSumWidth-1:0] group_q_o,
    output logic        [GroupLengthWidth-1:0] group_length_o
);

  localparam logic signed [GroupSumWidth-1:0] Limit = GroupSumWidth'(4194303);

  function automatic logic signed [PromptWidth-1:0] clamp(
      input logic signed [GroupSumWidth-1:0] value);
    logic signed [PromptWidth-1:0] clamped;
    if (value > Limit) begin
      clamped = PromptWidth'(Limit);
    end else if (value < -Limit) begin
      clamped = PromptWidth'(-Limit);
    end else begin
      clamped = PromptWidth'(value);
    end
    clamp = clamped;
  endfunction

  // Lock group
  logic signed [GroupSumWidth-1:0] sum_i_q;
  logic signed [GroupSumWidth-1:0] sum_q_q;
  logic [IntCountWidth:0] sum_length_q;
  logic complete;
  logic test_q;
  logic keep_group_q;
  logic signed [PromptWidth-1:0] operand_i_q;
  logic signed [PromptWidth-1:0] operand_q_q;

  assign complete = !short_length_i || (sum_length_q >= (IntCountWidth + 1)'(int_periods_i));

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepLockGroup) begin
      sum_i_q <= group_i_i + GroupSumWidth'(prompt_i_i);
      sum_q_q <= group_q_i + GroupSumWidth'(prompt_q_i);
      sum_length_q <= (IntCountWidth + 1)'(group_length_i) + (IntCountWidth + 1)'(length_i);
    end
    if (run_i && step_i == StepLockOperands) begin
      test_q <= complete;
      keep_group_q <= !complete;
      operand_i_q <= short_length_i ? clamp(sum_i_q) : prompt_i_i;
      operand_q_q <= short_length_i ? clamp(sum_q_q) : prompt_q_i;
    end
  end

  assign operand_i_o = operand_i_q;
  assign operand_q_o = operand_q_q;

  // Lock filters, on the squares of the lock operands
  logic [31:0] square_i_q;
  logic [31:0] lock_power;
  logic [31:0] lock_difference;
  logic signed [32:0] power_change_q;
  logic signed [32:0] difference_change_q;
  logic signed [31:0] filtered_power_q;
  logic signed [31:0] filtered_difference_q;

  assign lock_power = square_i_q + mac_result_i[31:0];
  assign lock_difference = square_i_q - mac_result_i[31:0];

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepLockSquareI + MacLatency) begin
      square_i_q <= mac_result_i[31:0];
    end
    if (run_i && step_i == StepLockSquareQ + MacLatency) begin
      power_change_q <= 33'($signed(lock_power)) - 33'(filtered_power_i);
      difference_change_q <= 33'($signed(lock_difference)) - 33'(filtered_difference_i);
    end
    if (run_i && step_i == StepLockFilter) begin
      filtered_power_q <= filtered_power_i + 32'(power_change_q >>> lock_shift_i);
      filtered_difference_q <= filtered_difference_i + 32'(difference_change_q >>> lock_shift_i);
    end
  end

  // PLL lock, held while a group fills
  logic pll_lock_q;

  always_ff @(posedge clk_i) begin
    if (run_i && step_i == StepLock + MacLatency) begin
      pll_lock_q <= test_q ? !mac_result_i[AccumWidth-1] : pll_lock_i;
    end
  end

  assign filtered_power_o = test_q ? filtered_power_q : filtered_power_i;
  assign filtered_difference_o = test_q ? filtered_difference_q : filtered_difference_i;
  assign pll_lock_o = pll_lock_q;

  // New lock group, kept only by a short integration that leaves it incomplete
  assign group_i_o = (!short_i && keep_group_q) ? sum_i_q : '0;
  assign group_q_o = (!short_i && keep_group_q) ? sum_q_q : '0;
  assign group_length_o = (!short_i && keep_group_q) ? GroupLengthWidth'(sum_length_q) : '0;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepLockOperands && short_length_i |->
                   sum_length_q > (IntCountWidth + 1)'(group_length_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepLockOperands && !complete |->
                   sum_length_q < (IntCountWidth + 1)'(Bins));
  // A stored group is shorter than N
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_i && step_i == StepLockGroup |->
                   group_length_i == '0 ||
                   (IntCountWidth + 1)'(group_length_i) < (IntCountWidth + 1)'(int_periods_i));
`endif

endmodule
