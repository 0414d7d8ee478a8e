// Loop engine state words, profile fields and program steps
package mgb_loop_pkg;

  localparam int unsigned StepWidth = 6;
  localparam int unsigned PromptWidth = 23;
  localparam int unsigned PositionWidth = 5;
  localparam int unsigned Bins = 20;
  localparam int unsigned BinWidth = 4;
  localparam int unsigned LevelWidth = 16;
  localparam int unsigned StateWords = 4;
  localparam int unsigned StateWordWidth = 256;
  localparam int unsigned FllSumWidth = 50;
  localparam int unsigned FllCountWidth = 5;
  localparam int unsigned GroupSumWidth = 28;
  localparam int unsigned GroupLengthWidth = 5;

  // Unit latencies
  localparam logic [StepWidth-1:0] CordicLatency = 6'd17;
  localparam logic [StepWidth-1:0] MacLatency = 6'd4;
  localparam logic [StepWidth-1:0] RecipLatency = 6'd3;
  localparam logic [StepWidth-1:0] LogLatency = 6'd6;

  // Dump program, in cycles after the accept. Each unit operation is named at its issue step,
  // and its result is picked up at the issue step plus the unit latency.

  // State reads, data in the next cycle
  localparam logic [StepWidth-1:0] StepReadTrack = 6'd1;
  localparam logic [StepWidth-1:0] StepReadFilter = 6'd2;
  localparam logic [StepWidth-1:0] StepReadPower = 6'd3;
  localparam logic [StepWidth-1:0] StepReadHistogram = 6'd4;

  // Taps and CORDIC
  localparam logic [StepWidth-1:0] StepScale = 6'd1;
  localparam logic [StepWidth-1:0] StepCordicEarly = 6'd2;
  localparam logic [StepWidth-1:0] StepCordicLate = 6'd3;
  localparam logic [StepWidth-1:0] StepCordicPrompt = 6'd4;
  localparam logic [StepWidth-1:0] StepNormalize = 6'd13;
  localparam logic [StepWidth-1:0] StepShift = 6'd14;
  localparam logic [StepWidth-1:0] StepCordicFrequency = 6'd15;
  localparam logic [StepWidth-1:0] StepRecip = 6'd21;

  // MAC issue
  localparam logic [StepWidth-1:0] StepCross1 = 6'd3;
  localparam logic [StepWidth-1:0] StepDot1 = 6'd4;
  localparam logic [StepWidth-1:0] StepCross = 6'd7;
  localparam logic [StepWidth-1:0] StepDot = 6'd8;
  localparam logic [StepWidth-1:0] StepNoise = 6'd11;
  localparam logic [StepWidth-1:0] StepVariance = 6'd12;
  localparam logic [StepWidth-1:0] StepLockSquareI = 6'd13;
  localparam logic [StepWidth-1:0] StepLockSquareQ = 6'd14;
  localparam logic [StepWidth-1:0] StepSignal = 6'd16;
  localparam logic [StepWidth-1:0] StepLock = 6'd21;
  localparam logic [StepWidth-1:0] StepCarrier = 6'd22;
  localparam logic [StepWidth-1:0] StepSquare = 6'd23;
  localparam logic [StepWidth-1:0] StepAcceleration = 6'd24;
  localparam logic [StepWidth-1:0] StepNewton = 6'd25;
  localparam logic [StepWidth-1:0] StepQuotient = 6'd26;
  localparam logic [StepWidth-1:0] StepIntegral = 6'd27;
  localparam logic [StepWidth-1:0] StepAidLow = 6'd28;
  localparam logic [StepWidth-1:0] StepDiscriminator = 6'd31;
  localparam logic [StepWidth-1:0] StepAidHigh = 6'd32;
  localparam logic [StepWidth-1:0] StepVelocity = 6'd34;
  localparam logic [StepWidth-1:0] StepCode = 6'd36;
  localparam logic [StepWidth-1:0] StepBase = 6'd37;

  // Register steps between unit operations
  localparam logic [StepWidth-1:0] StepContinuity = 6'd3;
  localparam logic [StepWidth-1:0] StepShortGains = 6'd4;
  localparam logic [StepWidth-1:0] StepFllWindow = 6'd4;
  localparam logic [StepWidth-1:0] StepVelocityLow = 6'd4;
  localparam logic [StepWidth-1:0] StepVelocityHigh = 6'd5;
  localparam logic [StepWidth-1:0] StepWindowShift = 6'd5;
  localparam logic [StepWidth-1:0] StepLockGroup = 6'd6;
  localparam logic [StepWidth-1:0] StepWindowMean = 6'd6;
  localparam logic [StepWidth-1:0] StepLockOperands = 6'd7;
  localparam logic [StepWidth-1:0] StepLockFilter = 6'd19;
  localparam logic [StepWidth-1:0] StepWindow = 6'd21;
  localparam logic [StepWidth-1:0] StepWindowSum = 6'd22;
  localparam logic [StepWidth-1:0] StepRescale = 6'd38;

  // Bit synchronization
  localparam logic [StepWidth-1:0] StepBitsPeriod = 6'd4;
  localparam logic [StepWidth-1:0] StepBitsOn = 6'd5;
  localparam logic [StepWidth-1:0] StepPosition = 6'd6;
  localparam logic [StepWidth-1:0] StepDecide = 6'd7;
  localparam logic [StepWidth-1:0] StepBits = 6'd8;
  localparam logic [StepWidth-1:0] StepRealign = 6'd9;
  localparam logic [StepWidth-1:0] StepRealignCount = 6'd10;
  localparam logic [StepWidth-1:0] StepRealignFinal = 6'd11;

  // Logarithms, straight from the MAC results
  localparam logic [StepWidth-1:0] StepLogNoise = StepNoise + MacLatency;
  localparam logic [StepWidth-1:0] StepLogSignal = StepSignal + MacLatency;
  localparam logic [StepWidth-1:0] StepNoiseLevel = StepLogNoise + LogLatency;
  localparam logic [StepWidth-1:0] StepSignalLevel = StepLogSignal + LogLatency;
  localparam logic [StepWidth-1:0] StepCorrection = StepSignalLevel + 6'd1;

  // State writes and the command
  localparam logic [StepWidth-1:0] StepWriteHistogram = 6'd38;
  localparam logic [StepWidth-1:0] StepWritePower = 6'd39;
  localparam logic [StepWidth-1:0] StepCommand = 6'd40;
  localparam logic [StepWidth-1:0] StepWriteFilter = 6'd41;
  localparam logic [StepWidth-1:0] StepWriteTrack = 6'd42;
  localparam logic [StepWidth-1:0] StepDumpEmit = 6'd41;
  localparam logic [StepWidth-1:0] StepDumpLast = 6'd42;

  // Other items
  localparam logic [StepWidth-1:0] StepPassEmit = 6'd2;
  localparam logic [StepWidth-1:0] StepPassLast = 6'd3;
  localparam logic [StepWidth-1:0] StepInitTrack = 6'd1;
  localparam logic [StepWidth-1:0] StepInitPower = 6'd2;
  localparam logic [StepWidth-1:0] StepInitHistogram = 6'd3;
  localparam logic [StepWidth-1:0] StepInitLast = 6'd4;

  // C/N0 constants: the ratio where the envelope correction table starts and the log2 of its
  // step, in 1/256 dB
  localparam int unsigned CorrectionStart = 320;
  localparam int unsigned CorrectionStepShift = 5;

  // State word indices
  localparam logic [1:0] WordFilter = 2'd0;
  localparam logic [1:0] WordTrack = 2'd1;
  localparam logic [1:0] WordPower = 2'd2;
  localparam logic [1:0] WordHistogram = 2'd3;

  // Word 0: filter integrators
  typedef struct packed {
    logic [31:0]        reserved;
    logic signed [31:0] carrier_reference;
    logic signed [63:0] code_base;
    logic signed [63:0] acceleration;
    logic signed [63:0] velocity;
  } loop_filter_t;

  // Word 1: tracking status
  typedef struct packed {
    logic [6:0]                        reserved;
    logic [FllCountWidth-1:0]          fll_count;
    logic signed [FllSumWidth-1:0]     dot_sum;
    logic signed [FllSumWidth-1:0]     cross_sum;
    logic [mgb_pkg::IntCountWidth-1:0] next_length;
    logic [LevelWidth-1:0]             cn0;
    logic signed [31:0]                bit_sum;
    logic [7:0]                        bit_count;
    logic                              bit_bad;
    logic                              bit_valid;
    logic                              data_bit;
    logic                              code_lock;
    logic                              pll_lock;
    logic                              bit_sync;
    logic [PositionWidth-1:0]          bit_edge;
    logic [PositionWidth-1:0]          bit_position;
    logic                              period_valid;
    logic [15:0]                       last_period;
    logic                              prompt_valid;
    logic signed [PromptWidth-1:0]     prompt_q;
    logic signed [PromptWidth-1:0]     prompt_i;
  } loop_track_t;

  // Word 2: lock filters and C/N0 window
  typedef struct packed {
    logic [70:0]        reserved;
    logic               single;
    logic [10:0]        count;
    logic [49:0]        square_sum;
    logic signed [34:0] deviation_sum;
    logic [23:0]        first_envelope;
    logic signed [31:0] filtered_power;
    logic signed [31:0] filtered_difference;
  } loop_power_t;

  // Word 3: transition histogram and lock group
  typedef struct packed {
    logic [114:0]                    reserved;
    logic [GroupLengthWidth-1:0]     group_length;
    logic signed [GroupSumWidth-1:0] group_q;
    logic signed [GroupSumWidth-1:0] group_i;
    logic [Bins*BinWidth-1:0]        counts;
  } loop_histogram_t;

  // Gain field of a profile
  typedef struct packed {
    logic [5:0] shift;
    logic [9:0] mantissa;
  } loop_gain_t;

  // Profile fields
  typedef struct packed {
    logic        cn0_extend;
    logic [2:0]  fll_window;
    logic        fll_gate;
    logic        fll_wide;
    logic [3:0]  cn0_hysteresis;
    logic [7:0]  cn0_threshold;
    logic [15:0] time_offset;
    logic [5:0]  lock_fraction;
    logic [2:0]  lock_shift;
    logic [2:0]  cn0_window;
    logic [3:0]  sync_threshold;
    logic [4:0]  bit_period;
    logic [2:0]  tap_shift;
    logic [5:0]  ratio_shift;
    logic [23:0] ratio;
    loop_gain_t  dll_integral;
    loop_gain_t  dll_proportional;
    loop_gain_t  fll;
    loop_gain_t  pll_acceleration;
    loop_gain_t  pll_integral;
    loop_gain_t  pll_proportional;
  } loop_profile_fields_t;

  function automatic loop_profile_fields_t decode_profile(
      input mgb_pkg::mgb_loop_profile_t profile);
    loop_profile_fields_t fields;
    fields.pll_proportional = profile.word[0][15:0];
    fields.pll_integral = profile.word[0][31:16];
    fields.pll_acceleration = profile.word[1][15:0];
    fields.fll = profile.word[1][31:16];
    fields.dll_proportional = profile.word[2][15:0];
    fields.dll_integral = profile.word[2][31:16];
    fields.ratio = profile.word[3][23:0];
    fields.ratio_shift = profile.word[3][29:24];
    fields.tap_shift = profile.word[4][2:0];
    fields.bit_period = profile.word[4][7:3];
    fields.sync_threshold = profile.word[4][11:8];
    fields.cn0_window = profile.word[4][14:12];
    fields.lock_shift = profile.word[4][17:15];
    fields.lock_fraction = profile.word[4][23:18];
    fields.fll_wide = profile.word[4][24];
    fields.fll_gate = profile.word[4][25];
    fields.fll_window = profile.word[4][28:26];
    fields.cn0_extend = profile.word[4][29];
    fields.time_offset = profile.word[5][15:0];
    fields.cn0_threshold = profile.word[5][23:16];
    fields.cn0_hysteresis = profile.word[5][27:24];
    decode_profile = fields;
  endfunction

endpackage
