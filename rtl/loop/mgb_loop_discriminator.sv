// Loop engine discriminators
//
// We scale the three taps, run early, late, prompt and the FLL cross-dot pair through the
// CORDIC, and normalize early minus late with the reciprocal seed and the Newton and quotient
// products that the MAC returns. Each result register is loaded at one step of the dump
// program, and the filters read them at the steps the specification gives.
module mgb_loop_discriminator
  import mgb_pkg::*;
  import mgb_loop_pkg::*;
#(
    localparam int unsigned OperandWidth = 25,
    localparam int unsigned AccumWidth = 64,
    localparam int unsigned AngleWidth = 16,
    localparam int unsigned ShiftWidth = 6,
    localparam int unsigned MagnitudeWidth = 27
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,
    input logic [StepWidth-1:0] step_i,

    // Dump taps and continuity
    input logic [63:0] early_i,
    input logic [63:0] prompt_i,
    input logic [63:0] late_i,
    input logic [ 2:0] tap_shift_i,
    input logic        fll_wide_i,
    input logic        fll_end_i,

    // MAC results
    input logic signed [AccumWidth-1:0] mac_result_i,

    // Scaled prompt
    output logic signed [PromptWidth-1:0] prompt_i_o,
    output logic signed [PromptWidth-1:0] prompt_q_o,
    output logic [MagnitudeWidth-1:0] envelope_o,

    // Discriminators and the normalization operands
    output logic signed [AngleWidth-1:0] phase_error_o,
    output logic signed [AngleWidth-1:0] phase_error_next_o,
    output logic signed [AngleWidth-1:0] code_error_next_o,
    output logic [16:0] recip_mantissa_next_o,
    output logic [15:0] recip_seed_next_o,
    output logic signed [AngleWidth-1:0] frequency_error_o,
    output logic signed [AngleWidth-1:0] code_error_o,
    output logic signed [OperandWidth-1:0] magnitude_difference_o,
    output logic [ShiftWidth-1:0] recip_position_o,
    output logic [15:0] recip_seed_o,
    output logic signed [AccumWidth-1:0] newton_o,
    output logic signed [AccumWidth-1:0] cross_o,
    output logic signed [AccumWidth-1:0] dot_o
);

  localparam int unsigned CordicWidth = 24;
  localparam int unsigned ArgumentWidth = 48;
  localparam int unsigned NormLimit = 22;

  typedef logic signed [PromptWidth-1:0] prompt_t;
  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [AccumWidth-1:0] accum_t;
  typedef logic [7:0] tag_t;

  function automatic logic step_is(input logic [StepWidth-1:0] step,
                                   input logic [StepWidth-1:0] target);
    logic matched;
    matched = step == target;
    step_is = matched;
  endfunction

  function automatic prompt_t scale_tap(input logic [31:0] value, input logic [2:0] shift);
    logic signed [31:0] shifted;
    localparam logic signed [31:0] Limit = 32'sd4194303;
    prompt_t scaled;
    shifted = $signed(value) >>> shift;
    if (shifted > Limit) begin
      scaled = prompt_t'(Limit);
    end else if (shifted < -Limit) begin
      scaled = prompt_t'(-Limit);
    end else begin
      scaled = prompt_t'(shifted);
    end
    scale_tap = scaled;
  endfunction

  logic active;
  assign active = run_i;

  // Scaled taps
  prompt_t early_i_q, early_q_q, prompt_i_q, prompt_q_q, late_i_q, late_q_q;
  logic prompt_zero_q;

  always_ff @(posedge clk_i) begin
    if (active && step_is(step_i, StepScale)) begin
      early_i_q <= scale_tap(early_i[31:0], tap_shift_i);
      early_q_q <= scale_tap(early_i[63:32], tap_shift_i);
      prompt_i_q <= scale_tap(prompt_i[31:0], tap_shift_i);
      prompt_q_q <= scale_tap(prompt_i[63:32], tap_shift_i);
      late_i_q <= scale_tap(late_i[31:0], tap_shift_i);
      late_q_q <= scale_tap(late_i[63:32], tap_shift_i);
      prompt_zero_q <= (scale_tap(
          prompt_i[31:0], tap_shift_i
      ) == '0) && (scale_tap(
          prompt_i[63:32], tap_shift_i
      ) == '0);
    end
  end

  assign prompt_i_o = prompt_i_q;
  assign prompt_q_o = prompt_q_q;

  // FLL operands
  accum_t cross_q;
  accum_t dot_q;
  logic [ShiftWidth-1:0] norm_shift_q;
  logic [CordicWidth-1:0] frequency_x_q;
  logic [CordicWidth-1:0] frequency_y_q;
  logic frequency_zero_q;
  logic [AccumWidth-1:0] ones;
  logic [ShiftWidth-1:0] ones_length;

  assign ones = (cross_q ^ {AccumWidth{cross_q[AccumWidth-1]}}) |
      (dot_q ^ {AccumWidth{dot_q[AccumWidth-1]}});

  always_comb begin
    ones_length = '0;
    for (int i = 0; i < AccumWidth; i++) begin
      if (ones[i]) begin
        ones_length = ShiftWidth'(i + 1);
      end
    end
  end

  logic [ShiftWidth-1:0] norm_shift;

  assign norm_shift = (ones_length > ShiftWidth'(NormLimit)) ? ones_length - ShiftWidth'(NormLimit) :
      '0;

  always_ff @(posedge clk_i) begin
    if (active && step_is(step_i, StepNormalize)) begin
      norm_shift_q <= norm_shift;
      frequency_zero_q <= (cross_q == '0) && (dot_q == '0);
    end
    if (active && step_is(step_i, StepShift)) begin
      frequency_x_q <= CordicWidth'(dot_q >>> norm_shift_q);
      frequency_y_q <= CordicWidth'(cross_q >>> norm_shift_q);
    end
  end

  // CORDIC issue
  logic cordic_valid;
  logic [CordicWidth-1:0] cordic_x;
  logic [CordicWidth-1:0] cordic_y;
  logic cordic_out_valid;
  logic [AngleWidth-1:0] cordic_angle;
  logic [MagnitudeWidth-1:0] cordic_magnitude;
  tag_t cordic_tag;

  always_comb begin
    cordic_valid = 1'b0;
    cordic_x = '0;
    cordic_y = '0;
    if (active) begin
      unique case (step_i)
        StepCordicEarly: begin
          cordic_valid = 1'b1;
          cordic_x = CordicWidth'(early_i_q);
          cordic_y = CordicWidth'(early_q_q);
        end
        StepCordicLate: begin
          cordic_valid = 1'b1;
          cordic_x = CordicWidth'(late_i_q);
          cordic_y = CordicWidth'(late_q_q);
        end
        StepCordicPrompt: begin
          cordic_valid = 1'b1;
          cordic_x = CordicWidth'(prompt_i_q);
          cordic_y = CordicWidth'(prompt_q_q);
        end
        StepCordicFrequency: begin
          cordic_valid = 1'b1;
          cordic_x = frequency_x_q;
          cordic_y = frequency_y_q;
        end
        default: ;
      endcase
    end
  end

  mgb_loop_cordic #(
      .tag_t(tag_t)
  ) u_cordic (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (cordic_valid),
      .x_i            (cordic_x),
      .y_i            (cordic_y),
      .four_quadrant_i(fll_wide_i && step_i == StepCordicFrequency),
      .tag_i          (8'(step_i)),
      .out_valid_o    (cordic_out_valid),
      .angle_o        (cordic_angle),
      .magnitude_o    (cordic_magnitude),
      .tag_o          (cordic_tag)
  );

  // Reciprocal seed of the magnitude sum
  logic [MagnitudeWidth-1:0] early_magnitude_q;
  logic [MagnitudeWidth:0] magnitude_sum_q;
  operand_t magnitude_difference_q;
  logic recip_out_valid;
  logic recip_zero;
  logic [ShiftWidth-1:0] recip_position;
  logic [16:0] recip_mantissa;
  logic [15:0] recip_seed;
  tag_t recip_tag;

  mgb_loop_recip #(
      .tag_t(tag_t)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (active && step_is(step_i, StepRecip)),
      .operand_i  (ArgumentWidth'(magnitude_sum_q)),
      .tag_i      (8'(step_i)),
      .out_valid_o(recip_out_valid),
      .zero_o     (recip_zero),
      .position_o (recip_position),
      .mantissa_o (recip_mantissa),
      .seed_o     (recip_seed),
      .tag_o      (recip_tag)
  );

  // Result capture, each at its issue step plus the unit latency
  logic signed [AngleWidth-1:0] phase_error_q;
  logic signed [AngleWidth-1:0] frequency_error_q;
  logic signed [AngleWidth-1:0] code_error_q;
  logic recip_zero_q;
  logic [ShiftWidth-1:0] recip_position_q;
  logic [15:0] recip_seed_q;
  accum_t newton_q;

  always_ff @(posedge clk_i) begin
    if (active) begin
      unique case (step_i)
        StepCross + MacLatency: cross_q <= mac_result_i;
        StepDot + MacLatency: dot_q <= mac_result_i;
        StepCordicEarly + CordicLatency: early_magnitude_q <= cordic_magnitude;
        StepCordicLate + CordicLatency: begin
          magnitude_sum_q <= (MagnitudeWidth + 1)'(early_magnitude_q) +
              (MagnitudeWidth + 1)'(cordic_magnitude);
          magnitude_difference_q <= operand_t'((MagnitudeWidth + 1)'(early_magnitude_q) -
                                               (MagnitudeWidth + 1)'(cordic_magnitude));
        end
        StepCordicPrompt + CordicLatency: phase_error_q <= prompt_zero_q ? '0 : cordic_angle;
        StepRecip + RecipLatency: begin
          recip_zero_q <= recip_zero;
          recip_position_q <= recip_position;
          recip_seed_q <= recip_seed;
        end
        StepNewton + MacLatency: newton_q <= mac_result_i;
        StepCordicFrequency + CordicLatency: begin
          frequency_error_q <= (frequency_zero_q || !fll_end_i) ? '0 : cordic_angle;
        end
        StepDiscriminator + MacLatency: begin
          code_error_q <= recip_zero_q ? '0 : mac_result_i[AngleWidth-1:0];
        end
        default: ;
      endcase
    end
  end

  assign envelope_o = cordic_magnitude;
  assign cross_o = cross_q;
  assign dot_o = dot_q;
  assign phase_error_o = phase_error_q;

  // The same results in the step they leave their units, for the MAC's operand registers
  assign phase_error_next_o = prompt_zero_q ? '0 : cordic_angle;
  assign code_error_next_o = recip_zero_q ? '0 : mac_result_i[AngleWidth-1:0];
  assign recip_mantissa_next_o = recip_mantissa;
  assign recip_seed_next_o = recip_seed;
  assign frequency_error_o = frequency_error_q;
  assign code_error_o = code_error_q;
  assign magnitude_difference_o = magnitude_difference_q;
  assign recip_position_o = recip_position_q;
  assign recip_seed_o = recip_seed_q;
  assign newton_o = newton_q;

  logic unused;
  assign unused = ^{cordic_out_valid, cordic_tag, recip_out_valid, recip_tag};

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepCordicPrompt + CordicLatency |-> cordic_out_valid &&
                   cordic_tag == 8'(StepCordicPrompt));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepCordicFrequency + CordicLatency |-> cordic_out_valid &&
                   cordic_tag == 8'(StepCordicFrequency));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepRecip + RecipLatency |->
                   recip_out_valid && recip_tag == 8'(StepRecip));
  assert property (@(posedge clk_i) disable iff (!rst_ni) active && step_i == StepShift |-> $signed(
      dot_q >>> norm_shift_q
  ) >= -(64'sd1 <<< 22) && $signed(
      dot_q >>> norm_shift_q
  ) < (64'sd1 <<< 22));
  // Only the four vectoring steps issue to the CORDIC
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cordic_out_valid |-> cordic_tag inside {8'(StepCordicEarly), 8'(StepCordicLate),
                                                           8'(StepCordicPrompt),
                                                           8'(StepCordicFrequency)});
`endif

endmodule
