// State of the correlator testbench

  import "DPI-C" function void tb_exit(int code);
  import "DPI-C" function int tb_error_count();

  mgb_model model = new();

  // ---------------------------------------------------------------- random numbers

  int unsigned rng_state = 32'h1234_5678;
  int unsigned ring_rng_state = 32'h8765_4321;
  int unsigned loop_rng_state = 32'h2468_ace1;

  // ---------------------------------------------------------------- errors

  int test_errors = 0;
  int total_passed = 0;
  int total_failed = 0;
  string test_name = "";
  bit long_run = 1'b0;
  bit verbose = 1'b0;

  // ---------------------------------------------------------------- ring model

  logic [WordWidth-1:0] ring_mem[256];
  bit slot_busy[4];
  int lost_slot_given[4];
  int unsigned ring_busy_permille = 12;
  bit ring_writing = 1'b0;
  longint unsigned release_cycles[$];

  // ---------------------------------------------------------------- loop engine stand-in

  // The harness takes items no slower than the loop engine's stated worst schedule and often
  // exactly at it.
  longint unsigned last_item_accept = 0;
  int unsigned item_gap = 4;
  int items_taken = 0;
  int loop_inits_seen = 0;
  int max_buffer_level = 0;
  int mode_fire = 0;
  int mode_rsp_count = 0;
  mgb_mode_rsp_t last_mode_rsp;

  // Hardware-loop tests run without the reference model, which has no loop modes. Their records
  // are collected here, and the stand-in answers every hardware-loop dump with a command.
  bit model_off = 1'b0;
  typedef struct {
    mgb_loop_item_t item;
    longint unsigned cycle;
  } taken_item_t;
  taken_item_t free_items[$];
  typedef struct {
    longint unsigned due;
    mgb_loop_cmd_t cmd;
  } scheduled_cmd_t;
  scheduled_cmd_t scheduled_cmds[$];
  int unsigned loop_delay_max = 48;
  bit loop_delay_fixed = 1'b0;
  // Per-channel state covers every channel number, so that a test may address channels that
  // the reduced build lacks and see them refused
  int hw_dumps_seen[MaxChannels];
  int loop_cmds_sent[MaxChannels];
  longint unsigned loop_cmd_cycle[MaxChannels];
  logic [31:0] loop_carrier_step = 32'd1000;
  logic [31:0] loop_code_step = 32'd16;
  bit loop_align[MaxChannels];
  logic [IntCountWidth-1:0] loop_align_count[MaxChannels];
  // rates a command has set, to be seen in the channel's first measurement of a later block
  // block of a commit the test has placed, whose visit discards the command instead
  longint unsigned commit_block[MaxChannels];
  bit rate_check_open[MaxChannels];
  longint unsigned rate_check_block[MaxChannels];
  logic [63:0] rate_check_rates[MaxChannels];
  int rate_checks_done = 0;
  // dump items whose rates were compared with the model's, in the running test
  int dump_rates_checked = 0;
  int truncated_rates_checked = 0;
  int align_checks_done = 0;
  bit align_check_open[MaxChannels];
  longint unsigned align_check_block[MaxChannels];
  logic [IntCountWidth-1:0] align_check_count[MaxChannels];

  // accepted commits awaiting their visit, and the configuration each channel runs on
  bit commit_waiting[MaxChannels];
  mgb_commit_req_t commit_waiting_req[MaxChannels];
  // A commit accepted while the visit of the channel's previous one is still in flight
  mgb_commit_req_t commit_next_req[MaxChannels][$];
  mgb_commit_req_t last_commit_req[MaxChannels];
  bit init_open[MaxChannels];
  bit mode_waiting[MaxChannels];
  bit mode_waiting_hw[MaxChannels];
  mgb_mode_req_t last_mode_req;
  logic [63:0] last_commit_block[MaxChannels];
  logic [GenerationWidth-1:0] init_generation[MaxChannels];
  mgb_chan_cfg_t running_cfg[MaxChannels];
  bit running_cfg_known[MaxChannels];

  // ---------------------------------------------------------------- handshake counters

  int block_fire = 0;
  int commit_fire = 0;
  int commit_rsp_count = 0;
  mgb_commit_rsp_t last_commit_rsp;
  int cmd_fire = 0;
  int cmd_rsp_count = 0;
  mgb_cmd_rsp_t last_cmd_rsp;
  int cm_fire = 0;
  int cm_rsp_count = 0;
  logic [31:0] last_cm_rdata;

  // ---------------------------------------------------------------- record checker

  int records_seen = 0;
  int optional_lost_events = 0;
  int optional_epoch_events = 0;
  int rank_of_visit[string];
  longint unsigned lost_blocks_given[longint unsigned];
  int restart_markers_given = 0;

  int error_irq_cycles = 0;

  // latest measurement seen per channel, which proves that a visit has started
  longint unsigned last_meas_index[MaxChannels];

  // ---------------------------------------------------------------- command accounting

  // host requests between their handshake and their response
  typedef struct {
    int channel;
    bit add;
    bit was_disabled;
    longint unsigned fire_cycle;
  } fired_req_t;
  fired_req_t cmd_fired[$];
  fired_req_t commit_fired[$];

  // last command answered OK per channel that no event has accounted for yet
  bit cmd_open[MaxChannels];
  longint unsigned cmd_open_fire[MaxChannels];
  longint unsigned cmd_open_response[MaxChannels];

  // block and arrival of the first dump or measurement of each channel's latest visit
  longint visit_block[MaxChannels];
  longint unsigned visit_first_cycle[MaxChannels];

  // channels that records show disabled with no commit accepted since
  bit known_disabled[MaxChannels];
  int commits_outstanding[MaxChannels];
  longint unsigned last_commit_fire[MaxChannels];

  // restart markers taken by the correlator and not yet reported
  longint unsigned restart_markers_taken[$];

  int commands_ok = 0;
  int commands_refused = 0;
  int commands_replaced = 0;
  int commands_accounted = 0;
  int restart_events_seen = 0;
  longint unsigned restart_event_cycle = 0;

  // ---------------------------------------------------------------- deferred model

  // While a command stream races a restart the model cannot know where each command landed, so
  // blocks and records are held back and replayed once the engine's events have told us.
  bit defer_model = 1'b0;
  mgb_block_tag_t deferred_tags[$];
  typedef struct {
    mgb_rec_item_t item;
    logic [CarrierRateWidth-1:0] carrier_rate;
    logic [CodeRateWidth-1:0] code_rate;
    longint unsigned cycle;
  } deferred_record_t;
  deferred_record_t deferred_records[$];
  bit race_epoch_on = 1'b0;
  longint unsigned race_epoch_next = 0;
  int unsigned race_epoch_period = 512;

  typedef struct {
    mgb_cmd_req_t req;
    bit ok;
    longint unsigned fire_cycle;
    longint unsigned response_cycle;
  } race_command_t;
  race_command_t race_log[$];
  bit race_stop = 1'b0;
  bit race_probe = 1'b0;
  int unsigned race_serial = 0;

  // ---------------------------------------------------------------- block driver

  longint unsigned next_block = 0;
  int last_kind = -1;
  longint unsigned last_block = 0;

  // sample word source per test
  typedef enum int {
    DataRandom,
    DataConstant
  } data_mode_e;
  data_mode_e data_mode = DataRandom;
  logic [7:0] constant_sample = 8'h00;

  // last commit target per channel, for requests that meet commits in flight
  longint unsigned changed_at[MaxChannels];

  // shadow of the code memory for read-back checks
  logic [31:0] code_shadow[4096];

  // ---------------------------------------------------------------- configuration helpers

  typedef int tap_set_t[NumTaps];

  // G2 initial state of a GPS C/A PRN from its G2 delay: the all-ones state stepped 1023 - delay times
  int ca_delay[32] = '{
      5,
      6,
      7,
      8,
      17,
      18,
      139,
      140,
      141,
      251,
      252,
      254,
      255,
      256,
      257,
      258,
      469,
      470,
      471,
      472,
      473,
      474,
      509,
      512,
      513,
      514,
      515,
      516,
      859,
      860,
      861,
      862
  };
  mgb_model scratch = new();

  // ---------------------------------------------------------------- test frame

  longint unsigned watchdog_limit = 0;
  longint unsigned test_start = 0;
  bit watchdog_fired = 1'b0;

  localparam logic [31:0] HalfChip = 32'h8000_0000;

  // test list
  localparam int NumDirected = 25;
  localparam int RandomTest = 99;
  string test_names[NumDirected] = '{
      "one_channel",
      "two_channels",
      "channels_64",
      "lfsr_lengths",
      "memory_codes",
      "boc",
      "fast_chip",
      "epoch_lanes",
      "commit_epoch",
      "commit_order",
      "reprogram",
      "rate_epoch",
      "lost_blocks",
      "saturation",
      "second_boundary",
      "restart",
      "continuity",
      "epoch_late",
      "stop",
      "commit_late",
      "core_reset",
      "restart_command_race",
      "hw_loops",
      "hw_loops_64",
      "lfsr_short_reload"
  };
  string only_test = "";
  int unsigned random_seeds = 3;
