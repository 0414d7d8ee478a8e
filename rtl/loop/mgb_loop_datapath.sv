// Loop engine datapath: the dump microprogram
//
// One hardware-loop dump runs a fixed schedule. The discriminators come from
// mgb_loop_discriminator, and we issue the MAC for them and for the lock test and the
// FLL-assisted PLL and DLL filters, then form the new state words and the NCO command. Every
// operand and result sits in a register that is loaded at one step of the program, so the
// schedule in the specification reads straight off the case statements. The short path runs the
// same steps and only changes what is kept.
module mgb_loop_datapath
  import mgb_pkg::*;
  import mgb_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,
    input logic [StepWidth-1:0] step_i,

    // Dump
    input logic                 [             63:0] early_i,
    input logic                 [             63:0] prompt_i,
    input logic                 [             63:0] late_i,
    input logic                 [             15:0] period_index_i,
    input logic                                     short_i,
    input logic                 [IntCountWidth-1:0] int_periods_i,
    input loop_profile_fields_t                     profile_i,

    // State words, read data of the RAM in the cycle after each read
    input logic [StateWordWidth-1:0] rdata_i,

    // New state, loop results and command
    output logic [  StateWordWidth-1:0] filter_o,
    output logic [  StateWordWidth-1:0] track_o,
    output logic [  StateWordWidth-1:0] power_o,
    output logic [  StateWordWidth-1:0] histogram_o,
    output logic [                47:0] results_o,
    output logic                        has_command_o,
    output logic [CarrierRateWidth-1:0] carrier_rate_o,
    output logic [   CodeRateWidth-1:0] code_rate_o,
    output logic                        align_o,
    output logic [   IntCountWidth-1:0] int_count_o
);

  localparam int unsigned OperandWidth = 25;
  localparam int unsigned AngleWidth = 16;
  localparam int unsigned AccumWidth = 64;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned RateFraction = 16;
  localparam int unsigned EnvelopeWidth = 27;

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

  function automatic operand_t gain_operand(input logic signed [AngleWidth-1:0] value);
    operand_t operand;
    operand = operand_t'($signed({value, 8'd0}));
    gain_operand = operand;
  endfunction

  logic active;
  assign active = run_i;

  // State words
  loop_track_t track_q;
  loop_filter_t filter_q;
  loop_power_t power_q;
  loop_histogram_t histogram_q;

  always_ff @(posedge clk_i) begin
    if (active && step_is(step_i, StepReadTrack + 6'd1)) begin
      track_q <= rdata_i;
    end
    if (active && step_is(step_i, StepReadFilter + 6'd1)) begin
      filter_q <= rdata_i;
    end
    if (active && step_is(step_i, StepReadPower + 6'd1)) begin
      power_q <= rdata_i;
    end
    if (active && step_is(step_i, StepReadHistogram + 6'd1)) begin
      histogram_q <= rdata_i;
    end
  end

  // Continuity, against the length the last command set
  logic [15:0] period_step;
  logic continuous_q;
  logic measured_q;
  logic regular_q;
  logic one_period_q;
  logic short_length_q;

  assign period_step = period_index_i - track_q.last_period;

  always_ff @(posedge clk_i) begin
    if (active && step_is(step_i, StepContinuity)) begin
      continuous_q <= track_q.period_valid && (period_step == 16'(track_q.next_length));
      measured_q <= track_q.period_valid && (period_step == 16'(track_q.next_length)) &&
          track_q.prompt_valid;
      regular_q <= track_q.period_valid && (period_step == 16'(track_q.next_length)) &&
          (track_q.next_length == int_periods_i);
      one_period_q <= track_q.period_valid && (period_step == 16'(track_q.next_length)) &&
          (track_q.next_length == IntCountWidth'(1));
      short_length_q <= track_q.period_valid && (period_step == 16'(track_q.next_length)) &&
          (track_q.next_length < int_periods_i);
    end
  end

  // Integrator gain shifts of a short integration, divided by the power of two nearest N
  localparam int unsigned MaxShift = 63;

  logic [IntCountWidth:0] length_scale;
  logic [ ShiftWidth-1:0] length_shift;
  logic [ ShiftWidth-1:0] integral_shift_q;
  logic [ ShiftWidth-1:0] acceleration_shift_q;
  logic [ ShiftWidth-1:0] base_shift_q;

  assign length_scale = (IntCountWidth + 1)'(int_periods_i) + (IntCountWidth + 1)'(int_periods_i >> 1);

  always_comb begin
    length_shift = '0;
    for (int i = 1; i <= IntCountWidth; i++) begin
      if (length_scale[i]) begin
        length_shift = ShiftWidth'(i);
      end
    end
  end

  function automatic logic [ShiftWidth-1:0] add_shift(input logic [ShiftWidth-1:0] shift,
                                                      input logic [ShiftWidth:0] extra);
    logic [ShiftWidth+1:0] total;
    total = (ShiftWidth + 2)'(shift) + (ShiftWidth + 2)'(extra);
    add_shift = (total > (ShiftWidth + 2)'(MaxShift)) ? ShiftWidth'(MaxShift) : ShiftWidth'(total);
  endfunction

  always_ff @(posedge clk_i) begin
    if (active && step_is(step_i, StepShortGains)) begin
      integral_shift_q <= add_shift(
          profile_i.pll_integral.shift, short_length_q ? (ShiftWidth + 1)'(length_shift) : '0
      );
      acceleration_shift_q <= add_shift(
          profile_i.pll_acceleration.shift, short_length_q ? {length_shift, 1'b0} : '0
      );
      base_shift_q <= add_shift(
          profile_i.dll_integral.shift, short_length_q ? (ShiftWidth + 1)'(length_shift) : '0
      );
    end
  end

  // FLL window, and its gain once per window
  localparam int unsigned FllWindowWidth = 3;
  localparam logic [FllWindowWidth-1:0] FllWindowLargest = 3'd4;

  logic [FllWindowWidth-1:0] fll_window;
  logic [FllCountWidth-1:0] fll_count_q;
  logic fll_end_q;
  logic [ShiftWidth-1:0] velocity_shift_q;
  logic fll_gated;

  // A window of two pairs cancels on one bit change, so a write of 1 takes four pairs
  always_comb begin
    if (profile_i.fll_window == 3'd1) begin
      fll_window = 3'd2;
    end else if (profile_i.fll_window > FllWindowLargest) begin
      fll_window = FllWindowLargest;
    end else begin
      fll_window = profile_i.fll_window;
    end
  end

  // The window ends on J' >= M, so that lowering the field closes an open window
  always_ff @(posedge clk_i) begin
    if (active && step_is(step_i, StepFllWindow)) begin
      fll_count_q <= measured_q ? track_q.fll_count + 1'b1 : '0;
      fll_end_q <= measured_q &&
          ((FllCountWidth + 1)'(track_q.fll_count) + 1'b1 >=
           (FllCountWidth + 1)'(1) << fll_window);
      velocity_shift_q <= (profile_i.fll.shift > ShiftWidth'(fll_window)) ?
          profile_i.fll.shift - ShiftWidth'(fll_window) : '0;
    end
  end

  // Integrator sum, split over two steps
  logic [32:0] velocity_low_q;
  accum_t velocity_acceleration_q;

  always_ff @(posedge clk_i) begin
    if (active && step_is(step_i, StepVelocityLow)) begin
      velocity_low_q <= {1'b0, filter_q.velocity[31:0]} + {1'b0, filter_q.acceleration[31:0]};
    end
    if (active && step_is(step_i, StepVelocityHigh)) begin
      velocity_acceleration_q <= {
        filter_q.velocity[63:32] + filter_q.acceleration[63:32] + 32'(velocity_low_q[32]),
        velocity_low_q[31:0]
      };
    end
  end

  // Discriminators
  prompt_t scaled_prompt_i;
  prompt_t scaled_prompt_q;
  logic signed [AngleWidth-1:0] phase_error;
  logic signed [AngleWidth-1:0] frequency_error;
  logic signed [AngleWidth-1:0] code_error;
  operand_t magnitude_difference;
  logic [ShiftWidth-1:0] recip_position;
  logic [15:0] recip_seed;
  accum_t newton;
  accum_t fll_cross;
  accum_t fll_dot;

  // MAC
  logic mac_valid;
  operand_t next_a;
  operand_t next_b;
  logic [ShiftWidth-1:0] next_shift;
  prompt_t read_prompt_i;
  logic signed [AngleWidth-1:0] phase_error_next;
  logic signed [AngleWidth-1:0] code_error_next;
  logic [16:0] recip_mantissa_next;
  logic [15:0] recip_seed_next;
  operand_t deviation;
  operand_t mean_deviation;
  operand_t mean;
  accum_t mean_square;
  operand_t mac_a;
  operand_t mac_b;
  accum_t mac_c;
  logic [ShiftWidth-1:0] mac_shift;
  logic mac_out_valid;
  accum_t mac_result;
  tag_t mac_tag;

  // Filter results
  logic [CarrierRateWidth-1:0] carrier_rate_q;
  logic signed [CarrierRateWidth:0] carrier_change_q;
  accum_t integral_q;
  accum_t acceleration_q;
  accum_t velocity_q;

  // Lock detectors and C/N0
  logic [EnvelopeWidth-1:0] envelope;
  logic cn0_aligned;
  logic signed [31:0] filtered_power_q;
  logic signed [31:0] filtered_difference_q;
  logic pll_lock_q;
  logic window_end_q;
  logic [LevelWidth-1:0] cn0_q;
  logic code_lock_q;

  mgb_loop_power u_power (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .run_i                (active),
      .step_i               (step_i),
      .envelope_i           (envelope),
      .short_i              (short_i),
      .continuous_i         (continuous_q),
      .regular_i            (regular_q),
      .one_period_i         (one_period_q),
      .aligned_i            (cn0_aligned),
      .int_periods_i        (int_periods_i),
      .profile_i            (profile_i),
      .power_i              (power_q),
      .code_lock_i          (track_q.code_lock),
      .filtered_power_i     (filtered_power_q),
      .filtered_difference_i(filtered_difference_q),
      .mac_result_i         (mac_result),
      .deviation_o          (deviation),
      .mean_deviation_o     (mean_deviation),
      .mean_o               (mean),
      .mean_square_o        (mean_square),
      .window_end_o         (window_end_q),
      .cn0_o                (cn0_q),
      .code_lock_o          (code_lock_q),
      .power_o              (power_o)
  );

  // PLL lock, on N periods also during the edge search
  prompt_t lock_operand_i;
  prompt_t lock_operand_q;
  logic signed [GroupSumWidth-1:0] group_i;
  logic signed [GroupSumWidth-1:0] group_q;
  logic [GroupLengthWidth-1:0] group_length;

  mgb_loop_lock u_lock (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .run_i                (active),
      .step_i               (step_i),
      .short_i              (short_i),
      .short_length_i       (short_length_q),
      .length_i             (track_q.next_length),
      .int_periods_i        (int_periods_i),
      .prompt_i_i           (scaled_prompt_i),
      .prompt_q_i           (scaled_prompt_q),
      .group_i_i            (histogram_q.group_i),
      .group_q_i            (histogram_q.group_q),
      .group_length_i       (histogram_q.group_length),
      .filtered_power_i     (power_q.filtered_power),
      .filtered_difference_i(power_q.filtered_difference),
      .pll_lock_i           (track_q.pll_lock),
      .lock_shift_i         (profile_i.lock_shift),
      .mac_result_i         (mac_result),
      .operand_i_o          (lock_operand_i),
      .operand_q_o          (lock_operand_q),
      .filtered_power_o     (filtered_power_q),
      .filtered_difference_o(filtered_difference_q),
      .pll_lock_o           (pll_lock_q),
      .group_i_o            (group_i),
      .group_q_o            (group_q),
      .group_length_o       (group_length)
  );

  // The FLL term is dropped in lock when the profile gates it
  assign fll_gated = profile_i.fll_gate && pll_lock_q;

  // The stored prompt straight from the RAM, in the step before the first MAC operation
  assign read_prompt_i = rdata_i[PromptWidth-1:0];

  // MAC issue. The multiplier operands and the shift are selected one step ahead into registers,
  // so that no selection sits in front of the partial products. Operands that a unit delivers
  // in that same step are taken from the unit's output.
  always_comb begin
    mac_valid = 1'b0;
    mac_c = '0;
    if (active) begin
      unique case (step_i)
        StepCross1: begin
          mac_valid = 1'b1;
          mac_c = accum_t'(track_q.cross_sum);
        end
        StepDot1: begin
          mac_valid = 1'b1;
          mac_c = accum_t'(track_q.dot_sum);
        end
        StepCross: begin
          mac_valid = 1'b1;
          mac_c = mac_result;
        end
        StepDot: begin
          mac_valid = 1'b1;
          mac_c = mac_result;
        end
        StepLockSquareI: begin
          mac_valid = 1'b1;
        end
        StepLockSquareQ: begin
          mac_valid = 1'b1;
        end
        StepLock: begin
          mac_valid = 1'b1;
          mac_c = (accum_t'(filtered_difference_q) >>> 5) <<< 6;
        end
        StepCarrier: begin
          mac_valid = 1'b1;
          mac_c = filter_q.velocity;
        end
        StepSquare: begin
          mac_valid = 1'b1;
        end
        StepIntegral: begin
          mac_valid = 1'b1;
          mac_c = velocity_acceleration_q;
        end
        StepAcceleration: begin
          mac_valid = 1'b1;
          mac_c = filter_q.acceleration;
        end
        StepNewton: begin
          mac_valid = 1'b1;
          mac_c = accum_t'(1) <<< 24;
        end
        StepQuotient: begin
          mac_valid = 1'b1;
        end
        StepNoise: begin
          mac_valid = 1'b1;
          mac_c = mean_square <<< 1;
        end
        StepVariance: begin
          mac_valid = 1'b1;
          mac_c = mean_square;
        end
        StepSignal: begin
          mac_valid = 1'b1;
          mac_c = -mac_result;
        end
        StepAidLow: begin
          mac_valid = 1'b1;
          mac_c = filter_q.code_base;
        end
        StepDiscriminator: begin
          mac_valid = 1'b1;
        end
        StepAidHigh: begin
          mac_valid = 1'b1;
          mac_c = mac_result;
        end
        StepVelocity: begin
          mac_valid = 1'b1;
          mac_c = integral_q;
        end
        StepCode: begin
          mac_valid = 1'b1;
          mac_c = mac_result;
        end
        StepBase: begin
          mac_valid = 1'b1;
          mac_c = filter_q.code_base;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    next_a = '0;
    next_b = '0;
    next_shift = '0;
    if (active) begin
      unique case (step_i)
        StepCross1 - 6'd1: begin
          next_a = operand_t'(read_prompt_i);
          next_b = operand_t'(scaled_prompt_q);
        end
        StepDot1 - 6'd1: begin
          next_a = operand_t'($signed(track_q.prompt_i));
          next_b = operand_t'(scaled_prompt_i);
        end
        StepCross - 6'd1: begin
          next_a = -operand_t'($signed(track_q.prompt_q));
          next_b = operand_t'(scaled_prompt_i);
        end
        StepDot - 6'd1: begin
          next_a = operand_t'($signed(track_q.prompt_q));
          next_b = operand_t'(scaled_prompt_q);
        end
        StepLockSquareI - 6'd1: begin
          next_a = operand_t'(lock_operand_i);
          next_b = operand_t'(lock_operand_i);
          next_shift = 6'd16;
        end
        StepLockSquareQ - 6'd1: begin
          next_a = operand_t'(lock_operand_q);
          next_b = operand_t'(lock_operand_q);
          next_shift = 6'd16;
        end
        StepLock - 6'd1: begin
          next_a = operand_t'({1'b0, profile_i.lock_fraction});
          next_b = -operand_t'(filtered_power_q >>> 5);
        end
        StepCarrier - 6'd1: begin
          next_a = operand_t'({1'b0, profile_i.pll_proportional.mantissa});
          next_b = gain_operand(phase_error_next);
          next_shift = profile_i.pll_proportional.shift;
        end
        StepSquare - 6'd1: begin
          next_a = deviation;
          next_b = deviation;
          next_shift = 6'd8;
        end
        StepIntegral - 6'd1: begin
          next_a = operand_t'({1'b0, profile_i.pll_integral.mantissa});
          next_b = gain_operand(phase_error);
          next_shift = integral_shift_q;
        end
        StepAcceleration - 6'd1: begin
          next_a = operand_t'({1'b0, profile_i.pll_acceleration.mantissa});
          next_b = gain_operand(phase_error);
          next_shift = acceleration_shift_q;
        end
        StepNewton - 6'd1: begin
          next_a = operand_t'(recip_mantissa_next);
          next_b = -operand_t'(recip_seed_next);
          next_shift = 6'd8;
        end
        StepQuotient - 6'd1: begin
          next_a = magnitude_difference;
          next_b = operand_t'(recip_seed);
          next_shift = 6'd15;
        end
        StepNoise - 6'd1: begin
          next_a = mean_deviation;
          next_b = -mean_deviation;
          next_shift = 6'd7;
        end
        StepVariance - 6'd1: begin
          next_a = mean_deviation;
          next_b = -mean_deviation;
          next_shift = 6'd8;
        end
        StepSignal - 6'd1: begin
          next_a = mean;
          next_b = mean;
          next_shift = 6'd8;
        end
        StepAidLow - 6'd1: begin
          next_a = operand_t'(profile_i.ratio);
          next_b = operand_t'(carrier_change_q[7:0]);
          next_shift = profile_i.ratio_shift;
        end
        StepDiscriminator - 6'd1: begin
          next_a = operand_t'(mac_result);
          next_b = operand_t'(newton);
          next_shift = recip_position + 6'd9;
        end
        StepAidHigh - 6'd1: begin
          next_a = operand_t'(profile_i.ratio);
          next_b = operand_t'(carrier_change_q >>> 8);
          next_shift = profile_i.ratio_shift - 6'd8;
        end
        StepVelocity - 6'd1: begin
          next_a = operand_t'({1'b0, profile_i.fll.mantissa});
          next_b = gain_operand(fll_gated ? '0 : frequency_error);
          next_shift = velocity_shift_q;
        end
        StepCode - 6'd1: begin
          next_a = operand_t'({1'b0, profile_i.dll_proportional.mantissa});
          next_b = gain_operand(code_error_next);
          next_shift = profile_i.dll_proportional.shift;
        end
        StepBase - 6'd1: begin
          next_a = operand_t'({1'b0, profile_i.dll_integral.mantissa});
          next_b = gain_operand(code_error);
          next_shift = base_shift_q;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    mac_a <= next_a;
    mac_b <= next_b;
    mac_shift <= next_shift;
  end

  mgb_loop_mac #(
      .tag_t(tag_t)
  ) u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mac_valid),
      .a_i        (mac_a),
      .b_i        (mac_b),
      .c_i        (mac_c),
      .shift_i    (mac_shift),
      .tag_i      (8'(step_i)),
      .out_valid_o(mac_out_valid),
      .result_o   (mac_result),
      .tag_o      (mac_tag)
  );

  mgb_loop_discriminator u_discriminator (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .run_i                 (active),
      .step_i                (step_i),
      .early_i               (early_i),
      .prompt_i              (prompt_i),
      .late_i                (late_i),
      .tap_shift_i           (profile_i.tap_shift),
      .fll_wide_i            (profile_i.fll_wide),
      .fll_end_i             (fll_end_q),
      .mac_result_i          (mac_result),
      .prompt_i_o            (scaled_prompt_i),
      .prompt_q_o            (scaled_prompt_q),
      .envelope_o            (envelope),
      .phase_error_o         (phase_error),
      .phase_error_next_o    (phase_error_next),
      .code_error_next_o     (code_error_next),
      .recip_mantissa_next_o (recip_mantissa_next),
      .recip_seed_next_o     (recip_seed_next),
      .frequency_error_o     (frequency_error),
      .code_error_o          (code_error),
      .magnitude_difference_o(magnitude_difference),
      .recip_position_o      (recip_position),
      .recip_seed_o          (recip_seed),
      .newton_o              (newton),
      .cross_o               (fll_cross),
      .dot_o                 (fll_dot)
  );

  // Result capture, each at its issue step plus the unit latency
  always_ff @(posedge clk_i) begin
    if (active) begin
      unique case (step_i)
        StepCarrier + MacLatency: begin
          carrier_rate_q <= mac_result[RateFraction+:CarrierRateWidth];
          carrier_change_q <= (CarrierRateWidth + 1)'($signed(
              mac_result[RateFraction+:CarrierRateWidth]
          )) - (CarrierRateWidth + 1)'($signed(
              filter_q.carrier_reference
          ));
        end
        StepAcceleration + MacLatency: acceleration_q <= mac_result;
        StepIntegral + MacLatency: integral_q <= mac_result;
        StepVelocity + MacLatency: velocity_q <= mac_result;
        default: ;
      endcase
    end
  end

  // Bit synchronization
  logic [PositionWidth-1:0] bit_position;
  logic [PositionWidth-1:0] bit_edge;
  logic bit_sync;
  logic data_bit;
  logic bit_valid;
  logic bit_bad;
  logic [7:0] bit_count;
  logic signed [31:0] bit_sum;
  logic [Bins*BinWidth-1:0] counts;
  logic align;
  logic [IntCountWidth-1:0] align_count;
  logic search_enabled;

  mgb_loop_bitsync u_bitsync (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (active),
      .step_i         (step_i),
      .short_i        (short_i),
      .continuous_i   (continuous_q),
      .prompt_valid_i (track_q.prompt_valid),
      .pll_lock_i     (track_q.pll_lock),
      .prompt_i       (scaled_prompt_i),
      .stored_prompt_i(track_q.prompt_i),
      .int_periods_i  (int_periods_i),
      .advance_i      (track_q.next_length),
      .bit_period_i   (profile_i.bit_period),
      .threshold_i    (profile_i.sync_threshold),
      .position_i     (track_q.bit_position),
      .edge_i         (track_q.bit_edge),
      .sync_i         (track_q.bit_sync),
      .data_bit_i     (track_q.data_bit),
      .bit_valid_i    (track_q.bit_valid),
      .bad_i          (track_q.bit_bad),
      .bit_count_i    (track_q.bit_count),
      .sum_i          (track_q.bit_sum),
      .histogram_i    (histogram_q.counts),
      .position_o     (bit_position),
      .edge_o         (bit_edge),
      .sync_o         (bit_sync),
      .data_bit_o     (data_bit),
      .bit_valid_o    (bit_valid),
      .bad_o          (bit_bad),
      .bit_count_o    (bit_count),
      .sum_o          (bit_sum),
      .histogram_o    (counts),
      .align_o        (align),
      .int_count_o    (align_count),
      .search_o       (search_enabled)
  );

  // A locked channel searches the bit edge on one-period integrations until sync
  logic search;
  logic command_align;
  logic [IntCountWidth-1:0] command_count;

  assign search = search_enabled && pll_lock_q && !bit_sync;

  // A C/N0 window takes N-period integrations only once they are on the bit edges
  assign cn0_aligned = one_period_q || !search_enabled || track_q.bit_sync;
  assign command_align = align || search;
  assign command_count = align ? align_count : search ? IntCountWidth'(1) : '0;

  // ACC in the scale of the next integration, short or N periods, set once the command is known
  accum_t acceleration_rescaled_q;
  accum_t acceleration_new;
  logic   next_short;

  assign acceleration_new = short_i ? filter_q.acceleration : acceleration_q;
  assign next_short = !short_i && command_align &&
      (IntCountWidth + 1)'(command_count) < (IntCountWidth + 1)'(int_periods_i);

  always_ff @(posedge clk_i) begin
    if (active && step_is(step_i, StepRescale)) begin
      if (short_length_q && !next_short) begin
        acceleration_rescaled_q <= acceleration_new << length_shift;
      end else if (!short_length_q && next_short) begin
        acceleration_rescaled_q <= acceleration_new >>> length_shift;
      end else begin
        acceleration_rescaled_q <= acceleration_new;
      end
    end
  end

  // New state words
  loop_filter_t filter_next;
  loop_track_t track_next;
  loop_histogram_t histogram_next;

  always_comb begin
    filter_next = filter_q;
    filter_next.acceleration = acceleration_rescaled_q;
    if (!short_i) begin
      filter_next.velocity  = velocity_q;
      filter_next.code_base = mac_result;
    end

    track_next = track_q;
    track_next.last_period = period_index_i;
    track_next.period_valid = 1'b1;
    track_next.next_length = (!short_i && command_align) ? command_count : int_periods_i;
    track_next.bit_position = bit_position;
    track_next.bit_edge = bit_edge;
    track_next.bit_sync = bit_sync;
    track_next.data_bit = data_bit;
    track_next.bit_valid = bit_valid;
    track_next.bit_bad = bit_bad;
    track_next.bit_count = bit_count;
    track_next.bit_sum = bit_sum;
    // An invalid integration drops its pairs and keeps the FLL window
    if (!continuous_q || (!short_i && measured_q && fll_end_q)) begin
      track_next.cross_sum = '0;
      track_next.dot_sum   = '0;
      track_next.fll_count = '0;
    end else if (!short_i && measured_q) begin
      track_next.cross_sum = FllSumWidth'(fll_cross);
      track_next.dot_sum   = FllSumWidth'(fll_dot);
      track_next.fll_count = fll_count_q;
    end
    if (short_i) begin
      track_next.prompt_valid = 1'b0;
    end else begin
      track_next.prompt_i = scaled_prompt_i;
      track_next.prompt_q = scaled_prompt_q;
      track_next.prompt_valid = 1'b1;
      track_next.pll_lock = pll_lock_q;
      if (window_end_q) begin
        track_next.cn0 = cn0_q;
        track_next.code_lock = code_lock_q;
      end
    end

    histogram_next = '0;
    histogram_next.counts = counts;
    histogram_next.group_i = group_i;
    histogram_next.group_q = group_q;
    histogram_next.group_length = group_length;
  end

  assign filter_o = filter_next;
  assign track_o = track_next;
  assign histogram_o = histogram_next;

  // Loop results and command
  assign results_o = short_i ? '0 : {frequency_error, code_error, phase_error};
  assign has_command_o = !short_i;
  assign carrier_rate_o = short_i ? '0 : carrier_rate_q;
  // The code rate leaves the MAC in the step the command is loaded
  assign code_rate_o = short_i ? '0 : mac_result[RateFraction+:CodeRateWidth];
  assign align_o = !short_i && command_align;
  assign int_count_o = short_i ? '0 : command_count;

  logic unused;
  assign unused = ^{mac_out_valid, mac_tag, fll_cross[AccumWidth-1:FllSumWidth],
                    fll_dot[AccumWidth-1:FllSumWidth],                     newton[AccumWidth-1:OperandWidth], histogram_q.reserved};

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepCross + MacLatency |->
                   mac_out_valid && mac_tag == 8'(StepCross));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepSquare + MacLatency |->
                   mac_out_valid && mac_tag == 8'(StepSquare));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepNoise + MacLatency |->
                   mac_out_valid && mac_tag == 8'(StepNoise));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepSignal |->
                   mac_out_valid && mac_tag == 8'(StepVariance));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepSignal + MacLatency |->
                   mac_out_valid && mac_tag == 8'(StepSignal));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepCommand |-> mac_out_valid && mac_tag == 8'(StepCode));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && step_i == StepBase + MacLatency |->
                   mac_out_valid && mac_tag == 8'(StepBase));
`endif

endmodule
