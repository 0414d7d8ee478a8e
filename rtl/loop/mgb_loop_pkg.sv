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

  // Dump program steps (cycles after the accept)
  localparam logic [StepWidth-1:0] StepReadTrack = 6'd1;
  localparam logic [StepWidth-1:0] StepReadFilter = 6'd2;
  localparam logic [StepWidth-1:0] StepReadPower = 6'd3;
  localparam logic [StepWidth-1:0] StepReadHistogram = 6'd4;
  localparam logic [StepWidth-1:0] StepWriteHistogram = 6'd38;
  localparam logic [StepWidth-1:0] StepWritePower = 6'd39;
  localparam logic [StepWidth-1:0] StepWriteTrack = 6'd40;
  localparam logic [StepWidth-1:0] StepCommand = 6'd40;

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
    logic [119:0]                  reserved;
    logic [LevelWidth-1:0]         cn0;
    logic signed [31:0]            bit_sum;
    logic [7:0]                    bit_count;
    logic                          bit_bad;
    logic                          bit_valid;
    logic                          data_bit;
    logic                          code_lock;
    logic                          pll_lock;
    logic                          bit_sync;
    logic [PositionWidth-1:0]      bit_edge;
    logic [PositionWidth-1:0]      bit_position;
    logic                          period_valid;
    logic [15:0]                   last_period;
    logic                          prompt_valid;
    logic signed [PromptWidth-1:0] prompt_q;
    logic signed [PromptWidth-1:0] prompt_i;
  } loop_track_t;

  // Word 2: lock filters and C/N0 window
  typedef struct packed {
    logic [111:0]       reserved;
    logic [7:0]         count;
    logic [39:0]        power_sum;
    logic [31:0]        amplitude_sum;
    logic signed [31:0] filtered_power;
    logic signed [31:0] filtered_difference;
  } loop_power_t;

  // Word 3: transition histogram
  typedef struct packed {
    logic [175:0]             reserved;
    logic [Bins*BinWidth-1:0] counts;
  } loop_histogram_t;

  // Gain field of a profile
  typedef struct packed {
    logic [5:0] shift;
    logic [9:0] mantissa;
  } loop_gain_t;

  // Profile fields
  typedef struct packed {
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
    fields.time_offset = profile.word[5][15:0];
    fields.cn0_threshold = profile.word[5][23:16];
    fields.cn0_hysteresis = profile.word[5][27:24];
    return fields;
  endfunction

endpackage
