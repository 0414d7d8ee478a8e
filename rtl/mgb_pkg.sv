// Shared definitions of the Melbourne-GNSS engine
package mgb_pkg;

  // Configuration
  typedef struct packed {
    int unsigned NumChannels;
    int unsigned NumCommits;
    int unsigned RingSlots;
    int unsigned CdcDepth;
    int unsigned RecordQueueDepth;
    int unsigned MaxBursts;
    int unsigned CodeMemWords;
    int unsigned NumSignals;
    int unsigned BlockWords;
  } mgb_cfg_t;

  localparam mgb_cfg_t MgbDefaultCfg = '{
      NumChannels: 64,
      NumCommits: 8,
      RingSlots: 4,
      CdcDepth: 8,
      RecordQueueDepth: 128,
      MaxBursts: 16,
      CodeMemWords: 512,
      NumSignals: 8,
      BlockWords: 64
  };

  // Fixed formats
  localparam int unsigned MaxChannels = 64;
  localparam int unsigned ChannelWidth = 6;
  localparam int unsigned NumTaps = 5;
  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneWidth = 3;
  localparam int unsigned BlockSamples = 512;
  localparam int unsigned BlockOffsetWidth = 9;
  localparam int unsigned BlockGroups = 64;
  localparam int unsigned GroupWidth = 6;
  localparam int unsigned SampleIndexWidth = 64;
  localparam int unsigned WordIndexWidth = 61;
  localparam int unsigned BlockIndexWidth = 55;
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned RingAddrWidth = 8;
  localparam int unsigned SampleCodeWidth = 4;
  localparam int unsigned WordWidth = 64;

  // First fe_clk_i edge after a front-end reset that can accept sample 0
  localparam int unsigned FirstSampleEdge = 32;

  localparam int unsigned AccWidth = 28;
  localparam int unsigned CarrierPhaseWidth = 64;
  localparam int unsigned CarrierRateWidth = 32;
  localparam int unsigned CodeIndexWidth = 24;
  localparam int unsigned CodeFracWidth = 32;
  localparam int unsigned CodeRateWidth = 32;
  localparam int unsigned LfsrWidth = 32;
  localparam int unsigned LfsrLengthWidth = 6;
  localparam int unsigned LfsrCountWidth = 24;
  localparam int unsigned TapOffsetWidth = 10;
  localparam int unsigned GenerationWidth = 8;
  localparam int unsigned PeriodIndexWidth = 16;
  localparam int unsigned IntCountWidth = 8;
  localparam int unsigned SignalWidth = 3;
  localparam int unsigned BocWidth = 4;
  localparam int unsigned ProfileWidth = 3;

  localparam int unsigned CodeMemWordWidth = 256;
  localparam int unsigned CodeMemAddrWidth = 9;
  localparam int unsigned CodeMemHostAddrWidth = 12;

  localparam int unsigned RecordWidth = 512;
  localparam int unsigned RecordBeats = 8;
  localparam int unsigned MemAddrWidth = 40;
  localparam int unsigned MemDataWidth = 64;
  localparam int unsigned RingIndexWidth = 16;
  localparam int unsigned NumRings = 4;

  // Samples and words
  typedef logic [SampleCodeWidth-1:0] sample_code_t;

  typedef struct packed {
    sample_code_t q;
    sample_code_t i;
  } mgb_sample_t;

  typedef struct packed {
    logic [WordIndexWidth-1:0] index;
    mgb_sample_t [Lanes-1:0]   samples;
  } mgb_word_t;

  // Block events from ingest, tagged by the timebase
  typedef enum logic [1:0] {
    BlockReady   = 2'd0,
    BlockLost    = 2'd1,
    BlockRestart = 2'd2
  } mgb_block_kind_e;

  typedef struct packed {
    mgb_block_kind_e            kind;
    logic [BlockIndexWidth-1:0] block;
    logic [SlotWidth-1:0]       slot;
  } mgb_block_t;

  typedef struct packed {
    mgb_block_t                  blk;
    logic                        epoch;
    logic                        epoch_late;
    logic [BlockOffsetWidth-1:0] epoch_offset;
  } mgb_block_tag_t;

  // Ring read port
  typedef struct packed {logic [RingAddrWidth-1:0] addr;} mgb_ring_req_t;

  typedef struct packed {mgb_sample_t [Lanes-1:0] samples;} mgb_ring_rsp_t;

  // Signal table entry
  typedef struct packed {
    logic                       mem_code;
    logic [BocWidth-1:0]        boc_k;
    logic                       boc_cos;
    logic [CodeIndexWidth-1:0]  code_length;
    logic [LfsrLengthWidth-1:0] lfsr1_length;
    logic [LfsrWidth-1:0]       lfsr1_taps;
    logic [LfsrCountWidth-1:0]  lfsr1_reload;
    logic [LfsrLengthWidth-1:0] lfsr2_length;
    logic [LfsrWidth-1:0]       lfsr2_taps;
    logic [LfsrCountWidth-1:0]  lfsr2_reload;
  } mgb_signal_t;

  // Channel configuration word (one word of the configuration RAM)
  typedef logic signed [TapOffsetWidth-1:0] tap_offset_t;

  typedef struct packed {
    logic [117:0]                reserved;
    logic                        loop_mode;
    logic [ProfileWidth-1:0]     loop_profile;
    logic [CodeMemAddrWidth-1:0] mem_base;
    logic [LfsrWidth-1:0]        lfsr2_init;
    logic [LfsrWidth-1:0]        lfsr1_init;
    tap_offset_t [NumTaps-1:0]   tap_offset;
    logic [IntCountWidth-1:0]    int_periods;
    logic [SignalWidth-1:0]      signal;
  } mgb_chan_cfg_t;

  // Track state carried by a commit
  typedef struct packed {
    logic [PeriodIndexWidth-1:0]  period_index;
    logic [IntCountWidth-1:0]     int_count;
    logic [LfsrCountWidth-1:0]    lfsr2_count;
    logic [LfsrCountWidth-1:0]    lfsr1_count;
    logic [LfsrWidth-1:0]         lfsr2_state;
    logic [LfsrWidth-1:0]         lfsr1_state;
    logic [CarrierPhaseWidth-1:0] carrier_phase;
    logic [CarrierRateWidth-1:0]  carrier_rate;
    logic [CodeRateWidth-1:0]     code_rate;
    logic [CodeFracWidth-1:0]     code_frac;
    logic [CodeIndexWidth-1:0]    code_index;
  } mgb_track_t;

  // Code generator context, one field of the channel context
  typedef struct packed {
    logic [23:0]               spare;
    logic [7:0]                window_fill;
    logic [63:0]               window;
    logic [LfsrCountWidth-1:0] lfsr2_count;
    logic [LfsrCountWidth-1:0] lfsr1_count;
    logic [LfsrWidth-1:0]      lfsr2_state;
    logic [LfsrWidth-1:0]      lfsr1_state;
    logic [CodeIndexWidth-1:0] gen_index;
    logic [CodeRateWidth-1:0]  code_rate;
    logic [CodeFracWidth-1:0]  code_frac;
    logic [CodeIndexWidth-1:0] code_index;
  } mgb_code_ctx_t;

  typedef logic signed [AccWidth-1:0] acc_t;

  typedef struct packed {
    acc_t q;
    acc_t i;
  } mgb_tap_acc_t;

  // Channel context, four words of the context RAM
  typedef struct packed {
    logic [263:0]                 spare;
    mgb_tap_acc_t [NumTaps-1:0]   acc;
    logic [31:0]                  ctl_spare;
    logic                         int_saturated;
    logic                         int_invalid;
    logic                         accumulating;
    logic [4:0]                   ctl_reserved;
    logic [PeriodIndexWidth-1:0]  period_index;
    logic [IntCountWidth-1:0]     int_count;
    logic [CarrierRateWidth-1:0]  carrier_rate;
    logic [CarrierPhaseWidth-1:0] carrier_phase;
    mgb_code_ctx_t                code;
  } mgb_chan_ctx_t;

  localparam int unsigned ContextWidth = 256;
  localparam int unsigned ContextWords = 4;

  // Code generator visit interface
  typedef struct packed {
    logic [ChannelWidth-1:0]     channel;
    mgb_chan_cfg_t               cfg;
    mgb_code_ctx_t               ctx;
    logic                        fresh;
    logic                        latch;
    logic [BlockOffsetWidth-1:0] latch_offset;
  } mgb_cg_load_t;

  typedef struct packed {
    logic [NumTaps-1:0][Lanes-1:0] replica;
    logic                          epoch;
    logic [LaneWidth-1:0]          epoch_lane;
    logic                          latch;
    logic [CodeIndexWidth-1:0]     latch_code_index;
    logic [CodeFracWidth-1:0]      latch_code_frac;
    logic                          last;
  } mgb_cg_group_t;

  // Code memory ports
  typedef struct packed {
    logic                            we;
    logic [CodeMemHostAddrWidth-1:0] addr;
    logic [31:0]                     wdata;
    logic [3:0]                      wstrb;
  } mgb_cm_host_req_t;

  typedef struct packed {logic [31:0] rdata;} mgb_cm_host_rsp_t;

  typedef struct packed {logic [CodeMemAddrWidth-1:0] addr;} mgb_cm_acq_req_t;

  typedef struct packed {logic [CodeMemWordWidth-1:0] rdata;} mgb_cm_acq_rsp_t;

  // Host requests to the correlator
  typedef enum logic [1:0] {
    CommitAdd    = 2'd0,
    CommitCancel = 2'd1
  } mgb_commit_op_e;

  typedef struct packed {
    mgb_commit_op_e             op;
    logic [ChannelWidth-1:0]    channel;
    logic                       start;
    logic [BlockIndexWidth-1:0] target;
    mgb_chan_cfg_t              cfg;
    mgb_track_t                 track;
  } mgb_commit_req_t;

  typedef enum logic [1:0] {
    RspOk      = 2'd0,
    RspRefused = 2'd1
  } mgb_rsp_status_e;

  typedef struct packed {mgb_rsp_status_e status;} mgb_commit_rsp_t;

  typedef struct packed {
    logic [ChannelWidth-1:0]     channel;
    logic [CarrierRateWidth-1:0] carrier_rate;
    logic [CodeRateWidth-1:0]    code_rate;
    logic [BlockIndexWidth-1:0]  target;
    logic                        next_visit;
  } mgb_cmd_req_t;

  typedef struct packed {mgb_rsp_status_e status;} mgb_cmd_rsp_t;

  // Loop engine command return (interlock release)
  typedef struct packed {
    logic [ChannelWidth-1:0]     channel;
    logic [GenerationWidth-1:0]  generation;
    logic                        has_command;
    logic [CarrierRateWidth-1:0] carrier_rate;
    logic [CodeRateWidth-1:0]    code_rate;
    logic                        align;
    logic [IntCountWidth-1:0]    int_count;
  } mgb_loop_cmd_t;

  // Host request to change a channel's loop mode at its next visit
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic                    hw_loop;
  } mgb_mode_req_t;

  typedef struct packed {mgb_rsp_status_e status;} mgb_mode_rsp_t;

  // Channel status seen by the host
  typedef struct packed {
    logic                       hw_loop;
    logic                       enabled;
    logic                       error;
    logic                       commit_pending;
    logic                       command_pending;
    logic [GenerationWidth-1:0] generation;
  } mgb_chan_status_t;

  // Records
  typedef enum logic [7:0] {
    RecDump  = 8'd1,
    RecMeas  = 8'd2,
    RecEvent = 8'd3
  } mgb_rec_type_e;

  typedef enum logic [1:0] {
    RingDump     = 2'd0,
    RingMeas     = 2'd1,
    RingEvent    = 2'd2,
    RingSnapshot = 2'd3
  } mgb_ring_e;

  typedef enum logic [7:0] {
    EvCommitApplied    = 8'd1,
    EvCommitLate       = 8'd2,
    EvCommitCancelled  = 8'd3,
    EvCommandApplied   = 8'd4,
    EvCommandStale     = 8'd5,
    EvCommandCancelled = 8'd6,
    EvBlockLost        = 8'd7,
    EvChannelError     = 8'd8,
    EvFrontEndRestart  = 8'd9,
    EvEpochCancelled   = 8'd10,
    EvLoopMode         = 8'd11,
    EvAcqResult        = 8'd12,
    EvAcqSearchEnd     = 8'd13,
    EvCaptureAborted   = 8'd14,
    EvCaptureLate      = 8'd15,
    EvCaptureCancelled = 8'd16,
    EvSnapshotDumped   = 8'd17
  } mgb_event_e;

  // Dump flags
  localparam int unsigned DumpFlagInvalid = 0;
  localparam int unsigned DumpFlagSaturated = 1;
  localparam int unsigned DumpFlagTruncated = 2;

  // Measurement flags
  localparam int unsigned MeasFlagLate = 0;
  localparam int unsigned MeasFlagLost = 1;
  localparam int unsigned MeasFlagAccumulating = 2;

  // Event flags
  localparam int unsigned EventFlagLate = 0;
  localparam int unsigned EventFlagFrontEnd = 1;

  typedef struct packed {
    logic [31:0]             sequence_number;
    logic [7:0]              generation;
    logic [7:0]              flags;
    logic [1:0]              reserved;
    logic [ChannelWidth-1:0] channel;
    mgb_rec_type_e           rec_type;
  } mgb_rec_header_t;

  typedef struct packed {
    logic [63:0]     beat7;
    logic [63:0]     beat6;
    logic [63:0]     beat5;
    logic [63:0]     beat4;
    logic [63:0]     beat3;
    logic [63:0]     beat2;
    logic [63:0]     beat1;
    mgb_rec_header_t header;
  } mgb_record_t;

  typedef struct packed {
    mgb_ring_e   ring;
    mgb_record_t record;
  } mgb_rec_item_t;

  // Answer of the record writer for snapshot records, counted per cycle
  typedef struct packed {
    logic       written;
    logic [1:0] failed;
  } mgb_rec_answer_t;

  // Loop engine profiles, eight words each as the host wrote them
  localparam int unsigned NumProfiles = 8;
  localparam int unsigned ProfileWords = 8;

  typedef struct packed {logic [ProfileWords-1:0][31:0] word;} mgb_loop_profile_t;

  // Items on the dump path from the correlator to the loop engine. A record item carries one
  // correlator record. A loop-init item makes no record, and its header gives the channel and
  // the new generation.
  typedef enum logic {
    LoopItemRecord = 1'b0,
    LoopItemInit   = 1'b1
  } mgb_loop_item_kind_e;

  typedef struct packed {
    mgb_loop_item_kind_e         kind;
    logic                        hw_loop;
    logic [ProfileWidth-1:0]     profile;
    logic [IntCountWidth-1:0]    int_periods;
    logic [CarrierRateWidth-1:0] carrier_rate;
    logic [CodeRateWidth-1:0]    code_rate;
    mgb_rec_item_t               rec;
  } mgb_loop_item_t;

  // Acquisition engine register window, forwarded by the host
  localparam logic [15:0] RegAcqBase = 16'h0B00;
  localparam logic [15:0] RegAcqLast = 16'h0BFF;
  localparam int unsigned AcqRegAddrWidth = 8;

  typedef struct packed {
    logic                       write;
    logic [AcqRegAddrWidth-1:0] addr;
    logic [31:0]                wdata;
  } mgb_acq_reg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic [1:0]  resp;
  } mgb_acq_reg_rsp_t;

  // Ring descriptors and status
  typedef struct packed {
    logic                      enable;
    logic [MemAddrWidth-1:0]   base;
    logic [RingIndexWidth:0]   size;
    logic [RingIndexWidth-1:0] read_index;
  } mgb_ring_cfg_t;

  typedef struct packed {
    logic                      halted;
    logic [RingIndexWidth-1:0] write_index;
    logic [31:0]               drops;
    logic [31:0]               next_sequence;
  } mgb_ring_status_t;


  // Timebase
  typedef struct packed {
    logic                        enable;
    logic [SampleIndexWidth-1:0] target;
    logic [31:0]                 width;
    logic [31:0]                 period;
  } mgb_pulse_cfg_t;

  typedef struct packed {
    logic [SampleIndexWidth-1:0] index;
    logic [7:0]                  overruns;
  } mgb_mark_t;

  typedef struct packed {
    logic [SampleIndexWidth-1:0] start;
    logic [31:0]                 period;
  } mgb_epoch_cfg_t;

  // AXI4-Lite slave
  typedef struct packed {
    logic [15:0] awaddr;
    logic        awvalid;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
    logic        wvalid;
    logic        bready;
    logic [15:0] araddr;
    logic        arvalid;
    logic        rready;
  } mgb_axil_req_t;

  typedef struct packed {
    logic        awready;
    logic        wready;
    logic [1:0]  bresp;
    logic        bvalid;
    logic        arready;
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic        rvalid;
  } mgb_axil_rsp_t;

  // AXI4 master, write channels
  typedef struct packed {
    logic [3:0]              awid;
    logic [MemAddrWidth-1:0] awaddr;
    logic [7:0]              awlen;
    logic [2:0]              awsize;
    logic [1:0]              awburst;
    logic [3:0]              awcache;
    logic [2:0]              awprot;
    logic                    awvalid;
    logic [MemDataWidth-1:0] wdata;
    logic [7:0]              wstrb;
    logic                    wlast;
    logic                    wvalid;
    logic                    bready;
  } mgb_axi_req_t;

  typedef struct packed {
    logic       awready;
    logic       wready;
    logic [3:0] bid;
    logic [1:0] bresp;
    logic       bvalid;
  } mgb_axi_rsp_t;

  // Record packing
  function automatic logic [63:0] sext_acc(input acc_t value);
    return {{(64 - AccWidth) {value[AccWidth-1]}}, value};
  endfunction

  function automatic mgb_record_t pack_dump(
      input logic [ChannelWidth-1:0] channel, input logic [7:0] flags,
      input logic [GenerationWidth-1:0] generation, input logic [SampleIndexWidth-1:0] epoch_index,
      input mgb_tap_acc_t [NumTaps-1:0] taps, input logic [PeriodIndexWidth-1:0] period_index);
    mgb_record_t rec;
    rec = '0;
    rec.header.rec_type = RecDump;
    rec.header.channel = channel;
    rec.header.flags = flags;
    rec.header.generation = generation;
    rec.beat1 = epoch_index;
    rec.beat2 = {sext_acc(taps[0].q) [31:0], sext_acc(taps[0].i) [31:0]};
    rec.beat3 = {sext_acc(taps[1].q) [31:0], sext_acc(taps[1].i) [31:0]};
    rec.beat4 = {sext_acc(taps[2].q) [31:0], sext_acc(taps[2].i) [31:0]};
    rec.beat5 = {sext_acc(taps[3].q) [31:0], sext_acc(taps[3].i) [31:0]};
    rec.beat6 = {sext_acc(taps[4].q) [31:0], sext_acc(taps[4].i) [31:0]};
    rec.beat7 = {48'd0, period_index};
    return rec;
  endfunction

  function automatic mgb_record_t pack_meas(
      input logic [ChannelWidth-1:0] channel, input logic [7:0] flags,
      input logic [GenerationWidth-1:0] generation, input logic [SampleIndexWidth-1:0] latch_index,
      input logic [CarrierPhaseWidth-1:0] carrier_phase,
      input logic [CarrierRateWidth-1:0] carrier_rate, input logic [CodeRateWidth-1:0] code_rate,
      input logic [CodeIndexWidth-1:0] code_index, input logic [CodeFracWidth-1:0] code_frac,
      input logic [PeriodIndexWidth-1:0] period_index, input logic [IntCountWidth-1:0] int_count);
    mgb_record_t rec;
    rec = '0;
    rec.header.rec_type = RecMeas;
    rec.header.channel = channel;
    rec.header.flags = flags;
    rec.header.generation = generation;
    rec.beat1 = latch_index;
    rec.beat2 = carrier_phase;
    rec.beat3 = {code_rate, carrier_rate};
    rec.beat4 = {8'd0, code_index, code_frac};
    rec.beat5 = {40'd0, int_count, period_index};
    return rec;
  endfunction

  function automatic mgb_record_t pack_event(
      input mgb_event_e code, input logic [ChannelWidth-1:0] channel, input logic [7:0] flags,
      input logic [GenerationWidth-1:0] generation, input logic [BlockIndexWidth-1:0] block,
      input logic [63:0] detail);
    mgb_record_t rec;
    rec = '0;
    rec.header.rec_type = RecEvent;
    rec.header.channel = channel;
    rec.header.flags = flags;
    rec.header.generation = generation;
    rec.beat1 = {{(64 - BlockIndexWidth) {1'b0}}, block};
    rec.beat2 = {56'd0, code};
    rec.beat3 = detail;
    return rec;
  endfunction

  // Lowest set bit of a channel mask, with a found flag on top
  function automatic logic [ChannelWidth:0] first_set(input logic [MaxChannels-1:0] mask);
    logic [ChannelWidth:0] result;
    result = '0;
    for (int c = MaxChannels - 1; c >= 0; c--) begin
      if (mask[c]) begin
        result = {1'b1, ChannelWidth'(c)};
      end
    end
    return result;
  endfunction

  // Register map (byte offsets)
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegChanErrorLo = 16'h000C;
  localparam logic [15:0] RegChanErrorHi = 16'h0010;
  localparam logic [15:0] RegChanEnableLo = 16'h0014;
  localparam logic [15:0] RegChanEnableHi = 16'h0018;
  localparam logic [15:0] RegIrqStatus = 16'h0020;
  localparam logic [15:0] RegIrqEnable = 16'h0024;
  localparam logic [15:0] RegSampleIndexLo = 16'h0030;
  localparam logic [15:0] RegSampleIndexHi = 16'h0034;
  localparam logic [15:0] RegBlockIndexLo = 16'h0038;
  localparam logic [15:0] RegBlockIndexHi = 16'h003C;
  localparam logic [15:0] RegFifoDrops = 16'h0040;
  localparam logic [15:0] RegBlocksLost = 16'h0044;
  localparam logic [15:0] RegSlotBusy = 16'h0048;
  localparam logic [15:0] RegMarkOverruns = 16'h004C;
  localparam logic [15:0] RegQueueDrops = 16'h0050;

  localparam logic [15:0] RegMarkIndexLo = 16'h0100;
  localparam logic [15:0] RegMarkIndexHi = 16'h0104;
  localparam logic [15:0] RegMarkCount = 16'h0108;
  localparam logic [15:0] RegPulseTargetLo = 16'h0110;
  localparam logic [15:0] RegPulseTargetHi = 16'h0114;
  localparam logic [15:0] RegPulseWidth = 16'h0118;
  localparam logic [15:0] RegPulsePeriod = 16'h011C;
  localparam logic [15:0] RegPulseCtrl = 16'h0120;
  localparam logic [15:0] RegEpochStartLo = 16'h0130;
  localparam logic [15:0] RegEpochStartHi = 16'h0134;
  localparam logic [15:0] RegEpochPeriod = 16'h0138;
  localparam logic [15:0] RegEpochCtrl = 16'h013C;

  localparam logic [15:0] RegStageCfg = 16'h0200;
  localparam logic [15:0] RegStageCodeIndex = 16'h0220;
  localparam logic [15:0] RegStageCodeFrac = 16'h0224;
  localparam logic [15:0] RegStageCodeRate = 16'h0228;
  localparam logic [15:0] RegStageCarrierRate = 16'h022C;
  localparam logic [15:0] RegStageCarrierPhaseLo = 16'h0230;
  localparam logic [15:0] RegStageCarrierPhaseHi = 16'h0234;
  localparam logic [15:0] RegStageLfsr1State = 16'h0238;
  localparam logic [15:0] RegStageLfsr2State = 16'h023C;
  localparam logic [15:0] RegStageLfsr1Count = 16'h0240;
  localparam logic [15:0] RegStageLfsr2Count = 16'h0244;
  localparam logic [15:0] RegStageIntCount = 16'h0248;
  localparam logic [15:0] RegStagePeriodIndex = 16'h024C;
  localparam logic [15:0] RegCommitBlockLo = 16'h0250;
  localparam logic [15:0] RegCommitBlockHi = 16'h0254;
  localparam logic [15:0] RegCommit = 16'h0258;
  localparam logic [15:0] RegCommitCancel = 16'h025C;
  localparam logic [15:0] RegCommitStatus = 16'h0260;

  localparam logic [15:0] RegCmdCarrierRate = 16'h0280;
  localparam logic [15:0] RegCmdCodeRate = 16'h0284;
  localparam logic [15:0] RegCmdBlockLo = 16'h0288;
  localparam logic [15:0] RegCmdBlockHi = 16'h028C;
  localparam logic [15:0] RegCmdIssue = 16'h0290;
  localparam logic [15:0] RegLoopMode = 16'h0294;

  localparam logic [15:0] RegProfileBase = 16'h0A00;
  localparam logic [15:0] ProfileStride = 16'h0020;

  localparam logic [15:0] RegRingBase = 16'h0300;
  localparam logic [15:0] RingStride = 16'h0020;
  localparam logic [15:0] RingBaseLo = 16'h0000;
  localparam logic [15:0] RingBaseHi = 16'h0004;
  localparam logic [15:0] RingSize = 16'h0008;
  localparam logic [15:0] RingReadIndex = 16'h000C;
  localparam logic [15:0] RingWriteIndex = 16'h0010;
  localparam logic [15:0] RingCtrl = 16'h0014;
  localparam logic [15:0] RingDrops = 16'h0018;
  localparam logic [15:0] RingSequence = 16'h001C;

  localparam logic [15:0] RegSignalBase = 16'h0400;
  localparam logic [15:0] SignalStride = 16'h0020;
  localparam logic [15:0] SigCtrl = 16'h0000;
  localparam logic [15:0] SigLength = 16'h0004;
  localparam logic [15:0] SigLfsr1Length = 16'h0008;
  localparam logic [15:0] SigLfsr1Taps = 16'h000C;
  localparam logic [15:0] SigLfsr1Reload = 16'h0010;
  localparam logic [15:0] SigLfsr2Length = 16'h0014;
  localparam logic [15:0] SigLfsr2Taps = 16'h0018;
  localparam logic [15:0] SigLfsr2Reload = 16'h001C;

  localparam logic [15:0] RegChanStatusBase = 16'h0800;
  localparam logic [15:0] RegCodeMemBase = 16'h4000;
  localparam logic [15:0] RegCodeMemLast = 16'h7FFF;

  localparam logic [31:0] MgbIdValue = 32'h4D47_4201;

  // Interrupt status bits
  localparam int unsigned IrqDumpRing = 0;
  localparam int unsigned IrqMeasRing = 1;
  localparam int unsigned IrqEventRing = 2;
  localparam int unsigned IrqSnapshotRing = 3;
  localparam int unsigned IrqAcqDone = 8;
  localparam int unsigned IrqTimeMark = 16;
  localparam int unsigned IrqFifoDrop = 24;
  localparam int unsigned IrqSlotBusy = 25;
  localparam int unsigned IrqChannelError = 26;
  localparam int unsigned IrqRingHalted = 27;
  localparam int unsigned IrqRecordDrop = 28;
  localparam int unsigned IrqFrontEndRestart = 29;
  localparam int unsigned IrqMarkOverrun = 30;

  // AXI responses
  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [1:0] AxiSlvErr = 2'b10;
  localparam logic [1:0] AxiDecErr = 2'b11;

  // Register fields (bit positions)
  localparam int unsigned CtrlStopBit = 0;
  localparam int unsigned StatusIdleBit = 0;
  localparam int unsigned StatusFeRunningBit = 1;
  localparam int unsigned StatusStoppedBit = 2;
  localparam int unsigned PulseEnableBit = 0;
  localparam int unsigned PulseBusyBit = 31;
  localparam int unsigned EpochEnableBit = 0;
  localparam int unsigned EpochMinPeriod = 512;
  localparam int unsigned CommitStartBit = 8;
  localparam int unsigned CommitStatusWidth = 8;
  localparam int unsigned CmdNextVisitBit = 8;
  localparam int unsigned BlockHiWidth = BlockIndexWidth - 32;
  localparam int unsigned RingEnableBit = 0;
  localparam int unsigned RingHaltedBit = 1;
  localparam int unsigned RingBaseLoShift = 6;
  localparam int unsigned RingBaseHiWidth = MemAddrWidth - 32;
  localparam int unsigned SigMemCodeBit = 0;
  localparam int unsigned SigBocKShift = 4;
  localparam int unsigned SigBocCosBit = 8;
  localparam int unsigned ChanStatusEnabledBit = 0;
  localparam int unsigned ChanStatusErrorBit = 1;
  localparam int unsigned ChanStatusCommitBit = 2;
  localparam int unsigned ChanStatusCommandBit = 3;
  localparam int unsigned ChanStatusHwLoopBit = 4;
  localparam int unsigned ChanStatusGenerationShift = 8;
  localparam int unsigned LoopModeHwBit = 8;
  localparam int signed TapOffsetLimit = 256;

  // Correlator visit slot, filled by the scheduler's preload
  localparam int unsigned LaneStepWidth = 35;
  localparam int unsigned VisitSlots = 2;
  localparam int unsigned VisitSlotWidth = 1;

  typedef logic signed [LaneStepWidth-1:0] lane_step_t;

  typedef struct packed {
    logic [ChannelWidth-1:0]      channel;
    logic [BlockIndexWidth-1:0]   block;
    logic [BlockOffsetWidth-1:0]  block_dither;
    logic [SlotWidth-1:0]         ring_slot;
    logic                         visit;
    logic                         stream;
    logic                         lost;
    logic                         block_ready;
    logic                         block_last;
    logic                         latch;
    logic                         latch_late;
    logic [BlockOffsetWidth-1:0]  latch_offset;
    logic                         loop_mode;
    logic [ProfileWidth-1:0]      loop_profile;
    logic                         loop_init;
    logic                         mode_changed;
    logic [GenerationWidth-1:0]   generation;
    logic [CarrierPhaseWidth-1:0] carrier_phase;
    logic [CarrierRateWidth-1:0]  carrier_rate;
    logic [CodeRateWidth-1:0]     code_rate;
    lane_step_t [Lanes-1:0]       lane_step;
    logic [IntCountWidth-1:0]     int_periods;
    logic [IntCountWidth-1:0]     int_count;
    logic [PeriodIndexWidth-1:0]  period_index;
    logic                         accumulating;
    logic                         int_invalid;
    logic                         int_saturated;
    logic                         fresh;
    mgb_tap_acc_t [NumTaps-1:0]   acc;
    logic                         truncated;
    logic [7:0]                   truncated_flags;
    logic [PeriodIndexWidth-1:0]  truncated_period_index;
    logic [GenerationWidth-1:0]   truncated_generation;
    logic                         truncated_loop_mode;
    logic [ProfileWidth-1:0]      truncated_profile;
    logic [IntCountWidth-1:0]     truncated_int_periods;
    logic [CarrierRateWidth-1:0]  truncated_carrier_rate;
    logic [CodeRateWidth-1:0]     truncated_code_rate;
    logic                         commit_applied;
    logic                         commit_start;
    logic                         commit_late;
    logic                         command_cancelled;
    logic                         command_applied;
    logic                         command_late;
    logic                         command_stale;
  } mgb_corr_visit_t;

  // Correlator visit outcome, filled by the datapath
  typedef struct packed {
    logic                         dump;
    logic [BlockOffsetWidth-1:0]  dump_offset;
    logic [PeriodIndexWidth-1:0]  dump_period_index;
    logic [7:0]                   dump_flags;
    mgb_tap_acc_t [NumTaps-1:0]   dump_acc;
    logic                         meas;
    logic [CarrierPhaseWidth-1:0] meas_phase;
    logic [CodeIndexWidth-1:0]    meas_code_index;
    logic [CodeFracWidth-1:0]     meas_code_frac;
    logic [PeriodIndexWidth-1:0]  meas_period_index;
    logic [IntCountWidth-1:0]     meas_int_count;
    logic                         meas_accumulating;
    logic                         error;
    logic [CarrierPhaseWidth-1:0] end_phase;
    logic [IntCountWidth-1:0]     end_int_count;
    logic [PeriodIndexWidth-1:0]  end_period_index;
    logic                         end_accumulating;
    logic                         end_invalid;
    logic                         end_saturated;
    mgb_tap_acc_t [NumTaps-1:0]   end_acc;
  } mgb_corr_result_t;

  // Code generator internals: per-visit constants of the phase pipeline
  typedef struct packed {
    logic [Lanes-1:0][CodeRateWidth+3:0] multiple;
    logic [CodeFracWidth-1:0]            frac;
    logic [CodeIndexWidth-1:0]           index;
    logic [CodeIndexWidth-1:0]           distance;
    logic [CodeIndexWidth-1:0]           length;
    tap_offset_t [NumTaps-1:0]           tap_offset;
    logic [BocWidth-1:0]                 boc_k;
    logic [NumTaps-1:0][8:0]             boc_offset;
    logic                                latch;
    logic [BlockOffsetWidth-1:0]         latch_offset;
  } mgb_cg_visit_t;

  // Code generator internals: one group leaving the phase pipeline
  typedef struct packed {
    logic                               slot;
    logic                               last;
    logic [NumTaps-1:0][Lanes-1:0][3:0] chip_select;
    logic [NumTaps-1:0][Lanes-1:0]      subcarrier;
    logic [3:0]                         need;
    logic [3:0]                         advance;
    logic                               epoch;
    logic [LaneWidth-1:0]               epoch_lane;
    logic                               latch;
    logic [CodeIndexWidth-1:0]          latch_index;
    logic [CodeFracWidth-1:0]           latch_frac;
    logic                               next_epoch;
    logic [CodeIndexWidth-1:0]          next_index;
    logic [CodeFracWidth-1:0]           next_frac;
  } mgb_cg_stage_t;

  // Code generator internals: chip window and LFSR constants of a loaded visit
  localparam int unsigned CgRegisters = 2;
  localparam int unsigned CgSteps = 8;
  localparam int unsigned CgWindowWidth = 64;
  localparam int unsigned CgFillWidth = 7;
  localparam int unsigned CgSmallCountWidth = 4;
  localparam int unsigned CgRelWidth = CodeIndexWidth - 8;

  typedef struct packed {
    logic [LfsrLengthWidth-1:0]              length;
    logic [LfsrWidth-1:0]                    taps;
    logic [LfsrWidth-1:0]                    insert;
    logic [LfsrCountWidth-1:0]               reload;
    logic [LfsrWidth-1:0]                    state;
    logic [LfsrCountWidth-1:0]               count;
    logic [LfsrCountWidth-1:0]               remaining;
    logic [CgSteps-1:0][LfsrWidth-1:0]       masks;
    logic [CgSteps-1:0][LfsrWidth-1:0]       init_states;
    logic [CgSteps:0][CgSmallCountWidth-1:0] init_counts;
  } mgb_cg_register_t;

  typedef struct packed {
    logic [ChannelWidth-1:0]            channel;
    logic [CodeRateWidth-1:0]           rate;
    logic                               mem_code;
    logic [CodeMemAddrWidth-1:0]        mem_base;
    logic [CgRelWidth-1:0]              last_word;
    logic                               boc_odd;
    logic                               epoch;
    logic [CodeIndexWidth-1:0]          position;
    logic [CodeIndexWidth-1:0]          distance;
    logic [CodeIndexWidth-1:0]          length_less;
    logic [CgWindowWidth-1:0]           window;
    logic [CgFillWidth-1:0]             fill;
    mgb_cg_register_t [CgRegisters-1:0] lfsr;
  } mgb_cg_slot_t;

endpackage
