// Register header check against the packages, the interface document and mgb_host
//
// Every object-like macro of mgb_regs.h must equal the value that mgb_pkg,
// mgb_acq_pkg, mgb_loop_pkg or the RTL gives for it, or where no package
// constant exists the value typed from the interface document's tables. A
// header macro without either is a failure, and so is a document value that
// disagrees with a package constant. The second half drives mgb_host through
// the header's offsets and fields.
module tb_regs;
  timeunit 1ns; timeprecision 1ps;

  import mgb_pkg::*;
  import mgb_acq_pkg::*;
  import mgb_axil_bfm_pkg::*;

  import "DPI-C" function int mgb_regs_count();
  import "DPI-C" function string mgb_regs_name(input int i);
  import "DPI-C" function longint mgb_regs_value(input int i);
  import "DPI-C" function int mgb_regs_ring(
    input int r,
    input int offset
  );
  import "DPI-C" function int mgb_regs_signal(
    input int e,
    input int offset
  );
  import "DPI-C" function int mgb_regs_chan_status(input int c);
  import "DPI-C" function int mgb_regs_stage_cfg(input int k);
  import "DPI-C" function int mgb_regs_code_mem(input int w);
  import "DPI-C" function int mgb_regs_profile(
    input int p,
    input int k
  );
  import "DPI-C" function int mgb_regs_acq_peak_value(input int p);
  import "DPI-C" function int mgb_regs_acq_peak_cell(input int p);

  localparam mgb_cfg_t Cfg = MgbDefaultCfg;
  localparam int NumChannels = Cfg.NumChannels;

  int unsigned passes = 0;
  int unsigned fails = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Header values by name
  longint header  [string];
  longint expected[string];

  function automatic longint hv(string name);
    if (!header.exists(name)) begin
      check(1'b0, $sformatf("%s is missing from the header", name));
      return 0;
    end
    return header[name];
  endfunction

  function automatic longint bits(int width);
    return width >= 64 ? -1 : (64'd1 << width) - 1;
  endfunction

  `include "tb_regs_document.svh"

  // Lowest set bit and number of set bits
  function automatic void span(input logic [511:0] value, output int shift, output int width);
    shift = -1;
    width = 0;
    for (int i = 0; i < 512; i++) begin
      if (value[i]) begin
        if (shift < 0) shift = i;
        width++;
      end
    end
  endfunction

  // The one nonzero beat of a record and the field in it
  function automatic void locate(input mgb_record_t rec, input int first_beat, output int beat,
                                 output int shift, output longint mask);
    logic [511:0] flat;
    int found;
    flat  = rec;
    found = 0;
    beat  = -1;
    shift = -1;
    mask  = 0;
    for (int b = first_beat; b < RecordBeats; b++) begin
      if (flat[64*b+:64] != 0) begin
        int width;
        found++;
        beat = b;
        span(512'(flat[64*b+:64]), shift, width);
        mask = longint'(flat[64*b+:64] >> shift);
      end
    end
    if (found != 1) beat = -1;
  endfunction

  function automatic void expect_field(string prefix, string beat_name, mgb_record_t rec);
    int beat;
    int shift;
    longint mask;
    locate(rec, 1, beat, shift, mask);
    if (beat_name != "") expected[beat_name] = beat;
    if (prefix != "") begin
      expected[{prefix, "_SHIFT"}] = shift;
      expected[{prefix, "_MASK"}]  = mask;
    end
  endfunction

  function automatic void expect_cfg(string prefix, mgb_chan_cfg_t cfg);
    int shift;
    int width;
    span(512'(cfg), shift, width);
    expected[{prefix, "_SHIFT"}] = shift;
    expected[{prefix, "_WIDTH"}] = width;
  endfunction

  function automatic void expect_header(string prefix, mgb_rec_header_t hdr);
    int shift;
    int width;
    span(512'(hdr), shift, width);
    expected[{prefix, "_SHIFT"}] = shift;
    expected[{prefix, "_MASK"}]  = bits(width);
  endfunction

  // Expected values from the package
  function automatic void build_expected();
    mgb_chan_cfg_t cfg;
    mgb_rec_header_t hdr;
    mgb_record_t rec;
    mgb_tap_acc_t [NumTaps-1:0] taps;
    int shift;
    int width;
    int beat;
    longint mask;
    longint i_mask;

    expected["MGB_ID_VALUE"] = MgbIdValue;
    expected["MGB_REG_ID"] = RegId;
    expected["MGB_REG_CTRL"] = RegCtrl;
    expected["MGB_REG_STATUS"] = RegStatus;
    expected["MGB_REG_CHAN_ERROR_LO"] = RegChanErrorLo;
    expected["MGB_REG_CHAN_ERROR_HI"] = RegChanErrorHi;
    expected["MGB_REG_CHAN_ENABLE_LO"] = RegChanEnableLo;
    expected["MGB_REG_CHAN_ENABLE_HI"] = RegChanEnableHi;
    expected["MGB_REG_IRQ_STATUS"] = RegIrqStatus;
    expected["MGB_REG_IRQ_ENABLE"] = RegIrqEnable;
    expected["MGB_REG_SAMPLE_INDEX_LO"] = RegSampleIndexLo;
    expected["MGB_REG_SAMPLE_INDEX_HI"] = RegSampleIndexHi;
    expected["MGB_REG_BLOCK_INDEX_LO"] = RegBlockIndexLo;
    expected["MGB_REG_BLOCK_INDEX_HI"] = RegBlockIndexHi;
    expected["MGB_REG_FIFO_DROPS"] = RegFifoDrops;
    expected["MGB_REG_BLOCKS_LOST"] = RegBlocksLost;
    expected["MGB_REG_SLOT_BUSY"] = RegSlotBusy;
    expected["MGB_REG_MARK_OVERRUNS"] = RegMarkOverruns;
    expected["MGB_REG_QUEUE_DROPS"] = RegQueueDrops;
    expected["MGB_CTRL_STOP"] = 1 << CtrlStopBit;
    expected["MGB_STATUS_IDLE"] = 1 << StatusIdleBit;
    expected["MGB_STATUS_FE_RUNNING"] = 1 << StatusFeRunningBit;
    expected["MGB_STATUS_STOPPED"] = 1 << StatusStoppedBit;

    expected["MGB_REG_MARK_INDEX_LO"] = RegMarkIndexLo;
    expected["MGB_REG_MARK_INDEX_HI"] = RegMarkIndexHi;
    expected["MGB_REG_MARK_COUNT"] = RegMarkCount;
    expected["MGB_REG_PULSE_TARGET_LO"] = RegPulseTargetLo;
    expected["MGB_REG_PULSE_TARGET_HI"] = RegPulseTargetHi;
    expected["MGB_REG_PULSE_WIDTH"] = RegPulseWidth;
    expected["MGB_REG_PULSE_PERIOD"] = RegPulsePeriod;
    expected["MGB_REG_PULSE_CTRL"] = RegPulseCtrl;
    expected["MGB_REG_EPOCH_START_LO"] = RegEpochStartLo;
    expected["MGB_REG_EPOCH_START_HI"] = RegEpochStartHi;
    expected["MGB_REG_EPOCH_PERIOD"] = RegEpochPeriod;
    expected["MGB_REG_EPOCH_CTRL"] = RegEpochCtrl;
    expected["MGB_PULSE_CTRL_ENABLE"] = 1 << PulseEnableBit;
    expected["MGB_PULSE_CTRL_BUSY"] = 64'd1 << PulseBusyBit;
    expected["MGB_EPOCH_CTRL_ENABLE"] = 1 << EpochEnableBit;
    expected["MGB_EPOCH_PERIOD_MIN"] = EpochMinPeriod;

    expected["MGB_REG_STAGE_CFG0"] = RegStageCfg;
    expected["MGB_REG_STAGE_CFG_COUNT"] = $bits(mgb_chan_cfg_t) / 32;
    expected["MGB_REG_STAGE_CODE_INDEX"] = RegStageCodeIndex;
    expected["MGB_REG_STAGE_CODE_FRAC"] = RegStageCodeFrac;
    expected["MGB_REG_STAGE_CODE_RATE"] = RegStageCodeRate;
    expected["MGB_REG_STAGE_CARRIER_RATE"] = RegStageCarrierRate;
    expected["MGB_REG_STAGE_CARRIER_PHASE_LO"] = RegStageCarrierPhaseLo;
    expected["MGB_REG_STAGE_CARRIER_PHASE_HI"] = RegStageCarrierPhaseHi;
    expected["MGB_REG_STAGE_LFSR1_STATE"] = RegStageLfsr1State;
    expected["MGB_REG_STAGE_LFSR2_STATE"] = RegStageLfsr2State;
    expected["MGB_REG_STAGE_LFSR1_COUNT"] = RegStageLfsr1Count;
    expected["MGB_REG_STAGE_LFSR2_COUNT"] = RegStageLfsr2Count;
    expected["MGB_REG_STAGE_INT_COUNT"] = RegStageIntCount;
    expected["MGB_REG_STAGE_PERIOD_INDEX"] = RegStagePeriodIndex;
    expected["MGB_REG_COMMIT_BLOCK_LO"] = RegCommitBlockLo;
    expected["MGB_REG_COMMIT_BLOCK_HI"] = RegCommitBlockHi;
    expected["MGB_REG_COMMIT"] = RegCommit;
    expected["MGB_REG_COMMIT_CANCEL"] = RegCommitCancel;
    expected["MGB_REG_COMMIT_STATUS"] = RegCommitStatus;
    expected["MGB_STAGE_CODE_INDEX_MASK"] = bits(CodeIndexWidth);
    expected["MGB_STAGE_LFSR_COUNT_MASK"] = bits(LfsrCountWidth);
    expected["MGB_STAGE_INT_COUNT_MASK"] = bits(IntCountWidth);
    expected["MGB_STAGE_PERIOD_INDEX_MASK"] = bits(PeriodIndexWidth);
    expected["MGB_BLOCK_HI_MASK"] = bits(BlockHiWidth);
    expected["MGB_COMMIT_CHANNEL_MASK"] = bits(ChannelWidth);
    expected["MGB_COMMIT_START"] = 1 << CommitStartBit;
    expected["MGB_COMMIT_STATUS_USED_MASK"] = bits(CommitStatusWidth);

    expected["MGB_REG_CMD_CARRIER_RATE"] = RegCmdCarrierRate;
    expected["MGB_REG_CMD_CODE_RATE"] = RegCmdCodeRate;
    expected["MGB_REG_CMD_BLOCK_LO"] = RegCmdBlockLo;
    expected["MGB_REG_CMD_BLOCK_HI"] = RegCmdBlockHi;
    expected["MGB_REG_CMD_ISSUE"] = RegCmdIssue;
    expected["MGB_CMD_ISSUE_CHANNEL_MASK"] = bits(ChannelWidth);
    expected["MGB_CMD_ISSUE_NEXT_VISIT"] = 1 << CmdNextVisitBit;

    expected["MGB_REG_LOOP_MODE"] = RegLoopMode;
    expected["MGB_LOOP_MODE_CHANNEL_MASK"] = bits(ChannelWidth);
    expected["MGB_LOOP_MODE_HW"] = 1 << LoopModeHwBit;
    expected["MGB_PROFILE_COUNT"] = NumProfiles;
    expected["MGB_PROFILE_WORDS"] = ProfileWords;
    expected["MGB_REG_PROFILE0"] = RegProfileBase;
    expected["MGB_PROFILE_STRIDE"] = ProfileStride;

    expected["MGB_RING_DUMP"] = RingDump;
    expected["MGB_RING_MEAS"] = RingMeas;
    expected["MGB_RING_EVENT"] = RingEvent;
    expected["MGB_RING_SNAPSHOT"] = RingSnapshot;
    expected["MGB_RING_COUNT"] = NumRings;
    expected["MGB_REG_RING0"] = RegRingBase;
    expected["MGB_RING_STRIDE"] = RingStride;
    expected["MGB_RING_BASE_LO"] = RingBaseLo;
    expected["MGB_RING_BASE_HI"] = RingBaseHi;
    expected["MGB_RING_SIZE"] = RingSize;
    expected["MGB_RING_READ_INDEX"] = RingReadIndex;
    expected["MGB_RING_WRITE_INDEX"] = RingWriteIndex;
    expected["MGB_RING_CTRL"] = RingCtrl;
    expected["MGB_RING_DROPS"] = RingDrops;
    expected["MGB_RING_SEQUENCE"] = RingSequence;
    expected["MGB_RING_BASE_LO_MASK"] = bits(32) & ~bits(RingBaseLoShift);
    expected["MGB_RING_BASE_HI_MASK"] = bits(RingBaseHiWidth);
    expected["MGB_RING_SIZE_MASK"] = bits(RingIndexWidth + 1);
    expected["MGB_RING_SIZE_MAX"] = 64'd1 << RingIndexWidth;
    expected["MGB_RING_INDEX_MASK"] = bits(RingIndexWidth);
    expected["MGB_RING_CTRL_ENABLE"] = 1 << RingEnableBit;
    expected["MGB_RING_CTRL_HALTED"] = 1 << RingHaltedBit;

    expected["MGB_SIGNAL_COUNT"] = Cfg.NumSignals;
    expected["MGB_REG_SIGNAL0"] = RegSignalBase;
    expected["MGB_SIGNAL_STRIDE"] = SignalStride;
    expected["MGB_SIGNAL_CTRL"] = SigCtrl;
    expected["MGB_SIGNAL_LENGTH"] = SigLength;
    expected["MGB_SIGNAL_LFSR1_LENGTH"] = SigLfsr1Length;
    expected["MGB_SIGNAL_LFSR1_TAPS"] = SigLfsr1Taps;
    expected["MGB_SIGNAL_LFSR1_RELOAD"] = SigLfsr1Reload;
    expected["MGB_SIGNAL_LFSR2_LENGTH"] = SigLfsr2Length;
    expected["MGB_SIGNAL_LFSR2_TAPS"] = SigLfsr2Taps;
    expected["MGB_SIGNAL_LFSR2_RELOAD"] = SigLfsr2Reload;
    expected["MGB_SIGNAL_CTRL_MEM_CODE"] = 1 << SigMemCodeBit;
    expected["MGB_SIGNAL_CTRL_BOC_K_SHIFT"] = SigBocKShift;
    expected["MGB_SIGNAL_CTRL_BOC_K_MASK"] = bits(BocWidth) << SigBocKShift;
    expected["MGB_SIGNAL_CTRL_BOC_COS"] = 1 << SigBocCosBit;
    expected["MGB_SIGNAL_LENGTH_MASK"] = bits(CodeIndexWidth);
    expected["MGB_SIGNAL_LFSR_LENGTH_MASK"] = bits(LfsrLengthWidth);
    expected["MGB_SIGNAL_LFSR_RELOAD_MASK"] = bits(LfsrCountWidth);

    expected["MGB_CHANNEL_COUNT"] = NumChannels;
    expected["MGB_REG_CHAN_STATUS0"] = RegChanStatusBase;
    expected["MGB_CHAN_STATUS_ENABLED"] = 1 << ChanStatusEnabledBit;
    expected["MGB_CHAN_STATUS_ERROR"] = 1 << ChanStatusErrorBit;
    expected["MGB_CHAN_STATUS_COMMIT_PENDING"] = 1 << ChanStatusCommitBit;
    expected["MGB_CHAN_STATUS_COMMAND_PENDING"] = 1 << ChanStatusCommandBit;
    expected["MGB_CHAN_STATUS_HW_LOOP"] = 1 << ChanStatusHwLoopBit;
    expected["MGB_CHAN_STATUS_GENERATION_SHIFT"] = ChanStatusGenerationShift;
    expected["MGB_CHAN_STATUS_GENERATION_MASK"] = bits(GenerationWidth) <<
        ChanStatusGenerationShift;

    expected["MGB_CODE_MEM"] = RegCodeMemBase;
    expected["MGB_CODE_MEM_END"] = RegCodeMemLast;
    expected["MGB_CODE_MEM_WORDS"] = Cfg.CodeMemWords * CodeMemWordWidth / 32;

    // Channel configuration word
    cfg = '0;
    cfg.signal = '1;
    expect_cfg("MGB_CFG_SIGNAL", cfg);
    cfg = '0;
    cfg.int_periods = '1;
    expect_cfg("MGB_CFG_INT_PERIODS", cfg);
    cfg = '0;
    cfg.tap_offset[0] = '1;
    expect_cfg("MGB_CFG_TAP_OFFSET", cfg);
    cfg = '0;
    cfg.tap_offset[4] = '1;
    span(512'(cfg), shift, width);
    expected["MGB_CFG_TAP_OFFSET_SHIFT_OF(4)"] = shift;
    expected["MGB_CFG_TAP_COUNT"] = NumTaps;
    expected["MGB_CFG_TAP_OFFSET_MIN"] = -TapOffsetLimit;
    expected["MGB_CFG_TAP_OFFSET_MAX"] = TapOffsetLimit;
    cfg = '0;
    cfg.lfsr1_init = '1;
    expect_cfg("MGB_CFG_LFSR1_INIT", cfg);
    cfg = '0;
    cfg.lfsr2_init = '1;
    expect_cfg("MGB_CFG_LFSR2_INIT", cfg);
    cfg = '0;
    cfg.mem_base = '1;
    expect_cfg("MGB_CFG_MEM_BASE", cfg);
    cfg = '0;
    cfg.loop_profile = '1;
    expect_cfg("MGB_CFG_LOOP_PROFILE", cfg);
    cfg = '0;
    cfg.loop_mode = '1;
    expect_cfg("MGB_CFG_LOOP_MODE", cfg);

    // Interrupts and responses
    expected["MGB_IRQ_DUMP_RING"] = 1 << IrqDumpRing;
    expected["MGB_IRQ_MEAS_RING"] = 1 << IrqMeasRing;
    expected["MGB_IRQ_EVENT_RING"] = 1 << IrqEventRing;
    expected["MGB_IRQ_SNAPSHOT_RING"] = 1 << IrqSnapshotRing;
    expected["MGB_IRQ_ACQ_DONE"] = 1 << IrqAcqDone;
    expected["MGB_IRQ_TIME_MARK"] = 1 << IrqTimeMark;
    expected["MGB_IRQ_FIFO_DROP"] = 1 << IrqFifoDrop;
    expected["MGB_IRQ_SLOT_BUSY"] = 1 << IrqSlotBusy;
    expected["MGB_IRQ_CHANNEL_ERROR"] = 1 << IrqChannelError;
    expected["MGB_IRQ_RING_HALTED"] = 1 << IrqRingHalted;
    expected["MGB_IRQ_RECORD_DROP"] = 1 << IrqRecordDrop;
    expected["MGB_IRQ_FE_RESTART"] = 1 << IrqFrontEndRestart;
    expected["MGB_IRQ_MARK_OVERRUN"] = 1 << IrqMarkOverrun;
    expected["MGB_RESP_OKAY"] = AxiOkay;
    expected["MGB_RESP_SLVERR"] = AxiSlvErr;
    expected["MGB_RESP_DECERR"] = AxiDecErr;

    // Records
    expected["MGB_RECORD_BYTES"] = RecordWidth / 8;
    expected["MGB_RECORD_BEATS"] = RecordBeats;
    expected["sizeof(mgb_record_t)"] = RecordWidth / 8;
    expected["MGB_REC_TYPE_DUMP"] = RecDump;
    expected["MGB_REC_TYPE_MEAS"] = RecMeas;
    expected["MGB_REC_TYPE_EVENT"] = RecEvent;
    rec = '0;
    rec.header = '1;
    locate(rec, 0, beat, shift, mask);
    expected["MGB_HDR_BEAT"] = beat;
    hdr = '0;
    hdr.rec_type = mgb_rec_type_e'('1);
    expect_header("MGB_HDR_TYPE", hdr);
    hdr = '0;
    hdr.channel = '1;
    expect_header("MGB_HDR_CHANNEL", hdr);
    hdr = '0;
    hdr.flags = '1;
    expect_header("MGB_HDR_FLAGS", hdr);
    hdr = '0;
    hdr.generation = '1;
    expect_header("MGB_HDR_GENERATION", hdr);
    hdr = '0;
    hdr.sequence_number = '1;
    expect_header("MGB_HDR_SEQUENCE", hdr);
    expected["MGB_FIELD(0x0123456789ABCDEF,MGB_HDR_FLAGS)"] =
        (64'h0123_4567_89AB_CDEF >> expected["MGB_HDR_FLAGS_SHIFT"]) &
        expected["MGB_HDR_FLAGS_MASK"];

    taps = '0;
    expect_field("", "MGB_DUMP_INDEX_BEAT", pack_dump('0, '0, '0, '1, taps, '0));
    taps[0].i = '1;
    locate(pack_dump('0, '0, '0, '0, taps, '0), 1, beat, shift, i_mask);
    expected["MGB_DUMP_TAP0_BEAT"] = beat;
    expected["MGB_DUMP_I_SHIFT"] = shift;
    expected["MGB_DUMP_IQ_MASK"] = i_mask;
    taps = '0;
    taps[0].q = '1;
    locate(pack_dump('0, '0, '0, '0, taps, '0), 1, beat, shift, mask);
    expected["MGB_DUMP_Q_SHIFT"] = shift;
    check(mask == i_mask && beat == expected["MGB_DUMP_TAP0_BEAT"], "dump I and Q share a beat");
    for (int t = 1; t < NumTaps; t++) begin
      taps = '0;
      taps[t].i = '1;
      locate(pack_dump('0, '0, '0, '0, taps, '0), 1, beat, shift, mask);
      check(beat == expected["MGB_DUMP_TAP0_BEAT"] + t, $sformatf("dump tap %0d beat", t));
    end
    taps = '0;
    expect_field("MGB_DUMP_PERIOD", "MGB_DUMP_PERIOD_BEAT", pack_dump('0, '0, '0, '0, taps, '1));
    expected["MGB_DUMP_FLAG_INVALID"]   = 1 << DumpFlagInvalid;
    expected["MGB_DUMP_FLAG_SATURATED"] = 1 << DumpFlagSaturated;
    expected["MGB_DUMP_FLAG_TRUNCATED"] = 1 << DumpFlagTruncated;

    expect_field("", "MGB_MEAS_INDEX_BEAT", pack_meas('0, '0, '0, '1, '0, '0, '0, '0, '0, '0, '0));
    expect_field("", "MGB_MEAS_PHASE_BEAT", pack_meas('0, '0, '0, '0, '1, '0, '0, '0, '0, '0, '0));
    expect_field("MGB_MEAS_CARRIER_RATE", "MGB_MEAS_RATES_BEAT", pack_meas(
                 '0, '0, '0, '0, '0, '1, '0, '0, '0, '0, '0));
    expect_field("MGB_MEAS_CODE_RATE", "", pack_meas('0, '0, '0, '0, '0, '0, '1, '0, '0, '0, '0));
    expect_field("MGB_MEAS_CODE_INDEX", "MGB_MEAS_CODE_BEAT", pack_meas(
                 '0, '0, '0, '0, '0, '0, '0, '1, '0, '0, '0));
    expect_field("MGB_MEAS_CODE_FRAC", "", pack_meas('0, '0, '0, '0, '0, '0, '0, '0, '1, '0, '0));
    expect_field("MGB_MEAS_PERIOD", "MGB_MEAS_COUNT_BEAT", pack_meas(
                 '0, '0, '0, '0, '0, '0, '0, '0, '0, '1, '0));
    expect_field("MGB_MEAS_INT_COUNT", "", pack_meas('0, '0, '0, '0, '0, '0, '0, '0, '0, '0, '1));
    expected["MGB_MEAS_FLAG_LATE"] = 1 << MeasFlagLate;
    expected["MGB_MEAS_FLAG_LOST"] = 1 << MeasFlagLost;
    expected["MGB_MEAS_FLAG_ACCUMULATING"] = 1 << MeasFlagAccumulating;

    expect_field("", "MGB_EVENT_BLOCK_BEAT", pack_event(mgb_event_e'(0), '0, '0, '0, '1, '0));
    expect_field("MGB_EVENT_CODE", "MGB_EVENT_CODE_BEAT", pack_event(
                 mgb_event_e'('1), '0, '0, '0, '0, '0));
    expect_field("", "MGB_EVENT_DETAIL_BEAT", pack_event(mgb_event_e'(0), '0, '0, '0, '0, '1));
    expected["MGB_EVENT_FLAG_LATE"] = 1 << EventFlagLate;
    expected["MGB_EVENT_FLAG_FE_RESTART"] = 1 << EventFlagFrontEnd;
    expected["MGB_EVENT_COMMIT_APPLIED"] = EvCommitApplied;
    expected["MGB_EVENT_COMMIT_LATE"] = EvCommitLate;
    expected["MGB_EVENT_COMMIT_CANCELLED"] = EvCommitCancelled;
    expected["MGB_EVENT_COMMAND_APPLIED"] = EvCommandApplied;
    expected["MGB_EVENT_COMMAND_STALE"] = EvCommandStale;
    expected["MGB_EVENT_COMMAND_CANCELLED"] = EvCommandCancelled;
    expected["MGB_EVENT_BLOCK_LOST"] = EvBlockLost;
    expected["MGB_EVENT_CHANNEL_ERROR"] = EvChannelError;
    expected["MGB_EVENT_FE_RESTART"] = EvFrontEndRestart;
    expected["MGB_EVENT_EPOCH_OFF"] = EvEpochCancelled;
    expected["MGB_EVENT_LOOP_MODE"] = EvLoopMode;
    expected["MGB_EVENT_SNAPSHOT_DUMPED"] = EvSnapshotDumped;

    // Function-like macros at the C file's sample arguments
    expected["MGB_REG_STAGE_CFG(7)"] = RegStageCfg + 7 * 4;
    expected["MGB_REG_RING(2,MGB_RING_SEQUENCE)"] = RegRingBase + 2 * RingStride + RingSequence;
    expected["MGB_REG_RING(3,MGB_RING_DROPS)"] = RegRingBase + 3 * RingStride + RingDrops;
    expected["MGB_REG_SIGNAL(7,MGB_SIGNAL_LFSR2_RELOAD)"] = RegSignalBase + 7 * SignalStride +
        SigLfsr2Reload;
    expected["MGB_REG_CHAN_STATUS(63)"] = RegChanStatusBase + 63 * 4;
    expected["MGB_REG_PROFILE(7,7)"] = RegProfileBase + 7 * ProfileStride + 7 * 4;
    expected["MGB_REG_CODE_MEM(4095)"] = RegCodeMemBase + 4095 * 4;
  endfunction

  // Profile fields of the header and the members the loop engine decodes them into
  localparam int NumProfileFields = 21;
  localparam string ProfileFields[NumProfileFields] = '{
      "K1",
      "K2",
      "K3",
      "KF",
      "C1",
      "C2",
      "A_M",
      "A_S",
      "TAP_SHIFT",
      "BIT_PERIOD",
      "SYNC_THRESHOLD",
      "CN0_WINDOW",
      "LOCK_SHIFT",
      "LOCK_FRACTION",
      "FLL_WIDE",
      "FLL_GATE",
      "FLL_WINDOW",
      "CN0_EXTEND",
      "T_OFFSET",
      "CN0_THRESHOLD",
      "CN0_HYSTERESIS"
  };

  function automatic longint profile_member(mgb_loop_pkg::loop_profile_fields_t fields,
                                            string name);
    case (name)
      "K1": return longint'(fields.pll_proportional);
      "K2": return longint'(fields.pll_integral);
      "K3": return longint'(fields.pll_acceleration);
      "KF": return longint'(fields.fll);
      "C1": return longint'(fields.dll_proportional);
      "C2": return longint'(fields.dll_integral);
      "A_M": return longint'(fields.ratio);
      "A_S": return longint'(fields.ratio_shift);
      "TAP_SHIFT": return longint'(fields.tap_shift);
      "BIT_PERIOD": return longint'(fields.bit_period);
      "SYNC_THRESHOLD": return longint'(fields.sync_threshold);
      "CN0_WINDOW": return longint'(fields.cn0_window);
      "LOCK_SHIFT": return longint'(fields.lock_shift);
      "LOCK_FRACTION": return longint'(fields.lock_fraction);
      "FLL_WIDE": return longint'(fields.fll_wide);
      "FLL_GATE": return longint'(fields.fll_gate);
      "FLL_WINDOW": return longint'(fields.fll_window);
      "CN0_EXTEND": return longint'(fields.cn0_extend);
      "T_OFFSET": return longint'(fields.time_offset);
      "CN0_THRESHOLD": return longint'(fields.cn0_threshold);
      "CN0_HYSTERESIS": return longint'(fields.cn0_hysteresis);
      default: return -1;
    endcase
  endfunction

  // Word, shift and mask of one profile field, found by setting one bit at a time
  function automatic void expect_profile(string name);
    mgb_loop_profile_t profile;
    logic [ProfileWords-1:0][31:0] hit;
    int words;
    hit = '0;
    for (int k = 0; k < ProfileWords; k++) begin
      for (int b = 0; b < 32; b++) begin
        profile = '0;
        profile.word[k][b] = 1'b1;
        hit[k][b] = profile_member(mgb_loop_pkg::decode_profile(profile), name) != 0;
      end
    end
    words = 0;
    for (int k = 0; k < ProfileWords; k++) begin
      if (hit[k] != 0) begin
        int shift;
        int width;
        words++;
        span(512'(hit[k]), shift, width);
        expected[{"MGB_PROFILE_", name, "_WORD"}]  = k;
        expected[{"MGB_PROFILE_", name, "_SHIFT"}] = shift;
        expected[{"MGB_PROFILE_", name, "_MASK"}]  = longint'(hit[k]);
      end
    end
    check(words == 1, $sformatf("profile field %s decodes from %0d words", name, words));
  endfunction

  function automatic longint acq_offset(logic [7:0] word);
    return RegAcqBase + 4 * word;
  endfunction

  // Expected values from mgb_acq_pkg and mgb_loop_pkg. Where a package gives only a width,
  // the field position is the document's.
  function automatic void build_expected_engines();
    mgb_acq_code_t code;
    mgb_loop_pkg::loop_gain_t gain;
    mgb_loop_pkg::loop_track_t track;
    int shift;
    int width;

    // Acquisition window
    expected["MGB_ACQ_WINDOW"] = RegAcqBase;
    expected["MGB_ACQ_WINDOW_END"] = RegAcqLast;
    expected["MGB_REG_ACQ_CAPTURE_BLOCK_LO"] = acq_offset(AcqRegCaptureBlockLo);
    expected["MGB_REG_ACQ_CAPTURE_BLOCK_HI"] = acq_offset(AcqRegCaptureBlockHi);
    expected["MGB_REG_ACQ_CAPTURE_CFG"] = acq_offset(AcqRegCaptureCfg);
    expected["MGB_REG_ACQ_CAPTURE_CTRL"] = acq_offset(AcqRegCaptureCtrl);
    expected["MGB_REG_ACQ_STATUS"] = acq_offset(AcqRegStatus);
    expected["MGB_REG_ACQ_SNAPSHOT_INDEX_LO"] = acq_offset(AcqRegSnapshotLo);
    expected["MGB_REG_ACQ_SNAPSHOT_INDEX_HI"] = acq_offset(AcqRegSnapshotHi);
    expected["MGB_REG_ACQ_FIRST_BIN"] = acq_offset(AcqRegFirstBin);
    expected["MGB_REG_ACQ_BIN_STEP"] = acq_offset(AcqRegBinStep);
    expected["MGB_REG_ACQ_SEARCH_CFG"] = acq_offset(AcqRegSearchCfg);
    expected["MGB_REG_ACQ_CODE_RATE"] = acq_offset(AcqRegCodeRate);
    expected["MGB_REG_ACQ_WINDOW_INDEX"] = acq_offset(AcqRegWindowIndex);
    expected["MGB_REG_ACQ_WINDOW_FRAC"] = acq_offset(AcqRegWindowFrac);
    expected["MGB_REG_ACQ_SEARCH_CTRL"] = acq_offset(AcqRegSearchCtrl);
    expected["MGB_REG_ACQ_SEARCH_CYCLES"] = acq_offset(AcqRegSearchCycles);
    expected["MGB_REG_ACQ_CODE_SELECT"] = acq_offset(AcqRegCodeSelect);
    expected["MGB_REG_ACQ_CODE_SIGNAL"] = acq_offset(AcqRegCodeSignal);
    expected["MGB_REG_ACQ_CODE_LFSR1_INIT"] = acq_offset(AcqRegCodeLfsr1);
    expected["MGB_REG_ACQ_CODE_LFSR2_INIT"] = acq_offset(AcqRegCodeLfsr2);
    expected["MGB_REG_ACQ_CODE_MEM_BASE"] = acq_offset(AcqRegCodeMemBase);
    expected["MGB_REG_ACQ_RESULT_SELECT"] = acq_offset(AcqRegResultSelect);
    expected["MGB_REG_ACQ_RESULT_INFO"] = acq_offset(AcqRegResultInfo);
    expected["MGB_REG_ACQ_RESULT_NOISE"] = acq_offset(AcqRegResultNoise);
    expected["MGB_REG_ACQ_RESULT_PEAK0_VALUE"] = acq_offset(AcqRegResultPeak);
    expected["MGB_REG_ACQ_RESULT_PEAK_CELL(3)"] = acq_offset(AcqRegResultLast);
    expected["MGB_ACQ_PEAK_COUNT"] = NumPeaks;

    // Acquisition fields
    expected["MGB_ACQ_CAPTURE_CFG_DECIMATION_MASK"] = bits(DecimationWidth) <<
        document["MGB_ACQ_CAPTURE_CFG_DECIMATION_SHIFT"];
    expected["MGB_ACQ_CAPTURE_CFG_REQUANT_MASK"] = bits(RequantShiftWidth) <<
        document["MGB_ACQ_CAPTURE_CFG_REQUANT_SHIFT"];
    expected["MGB_ACQ_CAPTURE_CTRL_ARM"] = 64'd1 << CaptureArmBit;
    expected["MGB_ACQ_CAPTURE_CTRL_CANCEL"] = 64'd1 << CaptureCancelBit;
    expected["MGB_ACQ_CAPTURE_CTRL_DUMP"] = 64'd1 << CaptureDumpBit;
    expected["MGB_DUMP_RECORDS"] = DumpRecords;
    expected["MGB_ACQ_STATUS_OUTCOME_MASK"] = bits($bits(mgb_capture_outcome_e)) <<
        document["MGB_ACQ_STATUS_OUTCOME_SHIFT"];
    expected["MGB_ACQ_STATUS_CODES_FINISHED_MASK"] = bits(CodeCountWidth) <<
        document["MGB_ACQ_STATUS_CODES_FINISHED_SHIFT"];
    expected["MGB_ACQ_OUTCOME_NONE"] = CaptureNone;
    expected["MGB_ACQ_OUTCOME_COMPLETE"] = CaptureComplete;
    expected["MGB_ACQ_OUTCOME_GAP"] = CaptureGap;
    expected["MGB_ACQ_OUTCOME_LATE"] = CaptureLate;
    expected["MGB_ACQ_OUTCOME_CANCELLED"] = CaptureCancelled;
    expected["MGB_ACQ_OUTCOME_RESTART"] = CaptureRestart;
    expected["MGB_ACQ_OUTCOME_OVERRUN"] = CaptureOverrun;
    expected["MGB_ACQ_FIRST_BIN_MASK"] = bits(MixerPhaseWidth);
    expected["MGB_ACQ_BIN_STEP_MASK"] = bits(MixerPhaseWidth);
    expected["MGB_ACQ_SEARCH_CFG_BINS_MASK"] = bits(BinCountWidth) <<
        document["MGB_ACQ_SEARCH_CFG_BINS_SHIFT"];
    expected["MGB_ACQ_SEARCH_CFG_CODES_MASK"] = bits(CodeCountWidth) <<
        document["MGB_ACQ_SEARCH_CFG_CODES_SHIFT"];
    expected["MGB_ACQ_SEARCH_CFG_SEGMENT"] = 64'd1 << SearchSegmentBit;
    expected["MGB_ACQ_SEARCH_CFG_SEGMENTS_SHIFT"] = SearchSegmentsLsb;
    expected["MGB_ACQ_SEARCH_CFG_SEGMENTS_MASK"] = bits(SegmentWidth) << SearchSegmentsLsb;
    expected["MGB_ACQ_BINS_MAX"] = MaxBins;
    expected["MGB_ACQ_CODES_MAX"] = MaxCodes;
    expected["MGB_ACQ_SEGMENTS_MAX"] = bits(SegmentWidth);
    expected["MGB_ACQ_SEGMENT_CODE_LENGTH_MIN"] = MinSegmentCodeLength;
    expected["MGB_ACQ_WINDOW_INDEX_MASK"] = bits(CodeIndexWidth);
    expected["MGB_ACQ_SEARCH_CTRL_START"] = 64'd1 << SearchStartBit;
    expected["MGB_ACQ_SEARCH_CTRL_ABORT"] = 64'd1 << SearchAbortBit;
    expected["MGB_ACQ_CODE_SELECT_MASK"] = bits(CodeNumberWidth);
    expected["MGB_ACQ_CODE_SIGNAL_MASK"] = bits(CodeSignalWidth);
    expected["MGB_ACQ_CODE_MEM_BASE_MASK"] = bits($bits(code.mem_base));
    expected["MGB_ACQ_RESULT_SELECT_MASK"] = bits(CodeNumberWidth);
    expected["MGB_ACQ_RESULT_INFO_PEAKS_MASK"] = bits(PeakCountWidth) <<
        document["MGB_ACQ_RESULT_INFO_PEAKS_SHIFT"];
    expected["MGB_ACQ_PEAK_CELL_LAG_MASK"] = bits(LagWidth) <<
        document["MGB_ACQ_PEAK_CELL_LAG_SHIFT"];
    expected["MGB_ACQ_PEAK_CELL_BIN_MASK"] = bits(BinWidth) <<
        document["MGB_ACQ_PEAK_CELL_BIN_SHIFT"];

    // Acquisition events
    expected["MGB_EVENT_ACQ_RESULT"] = EvAcqResult;
    expected["MGB_EVENT_ACQ_SEARCH_END"] = EvAcqSearchEnd;
    expected["MGB_EVENT_CAPTURE_ABORTED"] = EvCaptureAborted;
    expected["MGB_EVENT_CAPTURE_LATE"] = EvCaptureLate;
    expected["MGB_EVENT_CAPTURE_CANCELLED"] = EvCaptureCancelled;
    expected["MGB_EVENT_ACQ_CODE_MASK"] = bits(CodeNumberWidth);
    expected["MGB_EVENT_ACQ_PEAKS_MASK"] = bits(PeakCountWidth);
    expected["MGB_EVENT_ACQ_NOISE_MASK"] = bits(QuotientWidth);
    expected["MGB_EVENT_PEAK_VALUE_MASK"] = bits(CellWidth);
    expected["MGB_EVENT_PEAK_LAG_MASK"] = bits(LagWidth);
    expected["MGB_EVENT_PEAK_BIN_MASK"] = bits(BinWidth);
    expected["MGB_EVENT_SEARCH_CODES_MASK"] = bits(CodeCountWidth);

    // Loop status widths of measurement beat 6
    expected["MGB_MEAS_CN0_MASK"] = bits(mgb_loop_pkg::LevelWidth);
    expected["MGB_MEAS_BIT_COUNT_MASK"] = bits($bits(track.bit_count));
    expected["MGB_MEAS_BIT_POSITION_MASK"] = bits(mgb_loop_pkg::PositionWidth);
    expected["MGB_MEAS_BIT_EDGE_MASK"] = bits(mgb_loop_pkg::PositionWidth);

    // Profile words, through the loop engine's decoder
    foreach (ProfileFields[i]) expect_profile(ProfileFields[i]);
    gain = '0;
    gain.mantissa = '1;
    span(512'(gain), shift, width);
    expected["MGB_PROFILE_GAIN_M_SHIFT"] = shift;
    expected["MGB_PROFILE_GAIN_M_MASK"] = bits(width) << shift;
    gain = '0;
    gain.shift = '1;
    span(512'(gain), shift, width);
    expected["MGB_PROFILE_GAIN_S_SHIFT"] = shift;
    expected["MGB_PROFILE_GAIN_S_MASK"]  = bits(width) << shift;
  endfunction

  // Document values stand where no package constant exists, and must agree where one does
  int unsigned from_document = 0;
  bit document_only[string];

  function automatic void merge_document();
    foreach (document[name]) begin
      if (expected.exists(name)) begin
        check(document[name] == expected[name], $sformatf(
              "%s: the interface document gives 0x%0h, the package 0x%0h",
              name,
              document[name],
              expected[name]
              ));
      end else begin
        expected[name] = document[name];
        document_only[name] = 1'b1;
        from_document++;
      end
    end
  endfunction

  // Fields sharing a record beat or a profile word must not overlap
  function automatic void check_disjoint(string prefixes[], bit in_place, string what);
    longint used;
    used = 0;
    foreach (prefixes[i]) begin
      longint field;
      field = hv({prefixes[i], "_MASK"});
      if (!in_place) field = field << hv({prefixes[i], "_SHIFT"});
      check((used & field) == 0, $sformatf("%s: %s overlaps another field", what, prefixes[i]));
      used |= field;
    end
  endfunction

  // Engine under test
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  mgb_axil_if bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  mgb_axil_req_t axil_req;
  mgb_axil_rsp_t axil_rsp;

  always_comb begin
    axil_req.awaddr  = bus.awaddr;
    axil_req.awvalid = bus.awvalid;
    axil_req.wdata   = bus.wdata;
    axil_req.wstrb   = bus.wstrb;
    axil_req.wvalid  = bus.wvalid;
    axil_req.bready  = bus.bready;
    axil_req.araddr  = bus.araddr;
    axil_req.arvalid = bus.arvalid;
    axil_req.rready  = bus.rready;
  end

  assign bus.awready = axil_rsp.awready;
  assign bus.wready  = axil_rsp.wready;
  assign bus.bresp   = axil_rsp.bresp;
  assign bus.bvalid  = axil_rsp.bvalid;
  assign bus.arready = axil_rsp.arready;
  assign bus.rdata   = axil_rsp.rdata;
  assign bus.rresp   = axil_rsp.rresp;
  assign bus.rvalid  = axil_rsp.rvalid;

  logic commit_req_valid;
  mgb_commit_req_t commit_req;
  logic commit_rsp_valid = 1'b0;
  logic cmd_req_valid;
  mgb_cmd_req_t cmd_req;
  logic cmd_rsp_valid = 1'b0;
  logic mode_req_valid;
  mgb_mode_req_t mode_req;
  logic mode_rsp_valid = 1'b0;
  mgb_rsp_status_e mode_status = RspOk;
  mgb_loop_profile_t [NumProfiles-1:0] profiles;
  logic stop;
  logic stopped = 1'b0;
  logic [NumChannels-1:0] chan_error_clear;
  mgb_chan_status_t [NumChannels-1:0] chan_status = '0;
  logic [NumChannels-1:0] chan_enable = '0;
  logic [NumChannels-1:0] chan_error = '0;
  logic [Cfg.NumCommits-1:0] commit_used = '0;
  logic [BlockIndexWidth-1:0] block_index = '0;
  logic chan_error_irq = 1'b0;
  mgb_signal_t [Cfg.NumSignals-1:0] signals;
  logic cm_req_valid;
  mgb_cm_host_req_t cm_req;
  logic cm_rsp_valid = 1'b0;
  mgb_cm_host_rsp_t cm_rsp = '0;
  logic pulse_valid;
  logic pulse_ready = 1'b1;
  mgb_pulse_cfg_t pulse_cfg;
  logic mark_valid = 1'b0;
  mgb_mark_t mark = '0;
  logic epoch_load;
  logic epoch_stop;
  mgb_epoch_cfg_t epoch_cfg;
  logic epoch_enabled = 1'b0;
  logic fifo_drop = 1'b0;
  logic block_lost = 1'b0;
  logic slot_busy = 1'b0;
  logic fe_restart = 1'b0;
  logic fe_running = 1'b0;
  logic [SampleIndexWidth-1:0] sample_index = '0;
  mgb_ring_cfg_t [NumRings-1:0] ring_cfg;
  mgb_ring_status_t [NumRings-1:0] ring_status = '0;
  logic [NumRings-1:0] ring_advance = '0;
  logic [NumRings-1:0] ring_halt = '0;
  logic [NumRings-1:0] ring_drops_clear;
  logic record_drop = 1'b0;
  logic queue_drop = 1'b0;
  logic rec_idle = 1'b0;
  logic [3:0] irq;
  logic [NumRings-1:0] drops_cleared = '0;

  always @(posedge clk) drops_cleared <= drops_cleared | ring_drops_clear;

  // The acquisition window answers every access with OKAY and the word offset it was given
  localparam logic [23:0] AcqAnswer = 24'hACC0_00;
  logic acq_req_valid;
  mgb_acq_reg_req_t acq_req;
  logic acq_rsp_valid = 1'b0;
  mgb_acq_reg_rsp_t acq_rsp = '0;
  logic acq_done = 1'b0;

  mgb_host #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .axil_req_i        (axil_req),
      .axil_rsp_o        (axil_rsp),
      .commit_req_valid_o(commit_req_valid),
      .commit_req_ready_i(1'b1),
      .commit_req_o      (commit_req),
      .commit_rsp_valid_i(commit_rsp_valid),
      .commit_rsp_i      ('{status: RspOk}),
      .cmd_req_valid_o   (cmd_req_valid),
      .cmd_req_ready_i   (1'b1),
      .cmd_req_o         (cmd_req),
      .cmd_rsp_valid_i   (cmd_rsp_valid),
      .cmd_rsp_i         ('{status: RspOk}),
      .mode_req_valid_o  (mode_req_valid),
      .mode_req_ready_i  (1'b1),
      .mode_req_o        (mode_req),
      .mode_rsp_valid_i  (mode_rsp_valid),
      .mode_rsp_i        ('{status: mode_status}),
      .profiles_o        (profiles),
      .stop_o            (stop),
      .stopped_i         (stopped),
      .corr_busy_i       (1'b0),
      .chan_error_clear_o(chan_error_clear),
      .chan_status_i     (chan_status),
      .chan_enable_i     (chan_enable),
      .chan_error_i      (chan_error),
      .commit_used_i     (commit_used),
      .block_index_i     (block_index),
      .chan_error_irq_i  (chan_error_irq),
      .signals_o         (signals),
      .cm_req_valid_o    (cm_req_valid),
      .cm_req_ready_i    (1'b1),
      .cm_req_o          (cm_req),
      .cm_rsp_valid_i    (cm_rsp_valid),
      .cm_rsp_i          (cm_rsp),
      .pulse_valid_o     (pulse_valid),
      .pulse_ready_i     (pulse_ready),
      .pulse_cfg_o       (pulse_cfg),
      .mark_valid_i      (mark_valid),
      .mark_i            (mark),
      .epoch_load_o      (epoch_load),
      .epoch_stop_o      (epoch_stop),
      .epoch_cfg_o       (epoch_cfg),
      .epoch_enabled_i   (epoch_enabled),
      .epoch_cancelled_i (1'b0),
      .fifo_drop_i       (fifo_drop),
      .block_lost_i      (block_lost),
      .slot_busy_i       (slot_busy),
      .fe_restart_i      (fe_restart),
      .fe_running_i      (fe_running),
      .sample_index_i    (sample_index),
      .ring_cfg_o        (ring_cfg),
      .ring_status_i     (ring_status),
      .ring_advance_i    (ring_advance),
      .ring_halt_i       (ring_halt),
      .record_drop_i     (record_drop),
      .queue_drop_i      (queue_drop),
      .ring_drops_clear_o(ring_drops_clear),
      .rec_idle_i        (rec_idle),
      .acq_req_valid_o   (acq_req_valid),
      .acq_req_ready_i   (1'b1),
      .acq_req_o         (acq_req),
      .acq_rsp_valid_i   (acq_rsp_valid),
      .acq_rsp_i         (acq_rsp),
      .acq_done_i        (acq_done),
      .acq_idle_i        (1'b1),
      .irq_o             (irq)
  );

  // Unit responders: one cycle after each request
  mgb_commit_req_t last_commit;
  mgb_cmd_req_t last_cmd;
  mgb_mode_req_t last_mode;
  int unsigned mode_requests = 0;
  mgb_acq_reg_req_t last_acq;
  int unsigned acq_requests = 0;
  int unsigned epoch_loads = 0;

  always @(posedge clk) begin
    commit_rsp_valid <= commit_req_valid;
    cmd_rsp_valid <= cmd_req_valid;
    mode_rsp_valid <= mode_req_valid;
    cm_rsp_valid <= cm_req_valid;
    acq_rsp_valid <= acq_req_valid && !acq_rsp_valid;
    acq_rsp <= '{rdata: {AcqAnswer, acq_req.addr}, resp: AxiOkay};
    if (acq_req_valid && !acq_rsp_valid) begin
      last_acq <= acq_req;
      acq_requests++;
    end
    cm_rsp.rdata <= {20'h5A5A5, cm_req.addr};
    if (commit_req_valid) last_commit <= commit_req;
    if (cmd_req_valid) last_cmd <= cmd_req;
    if (mode_req_valid) begin
      last_mode <= mode_req;
      mode_requests++;
    end
    if (epoch_load) epoch_loads++;
  end

  mgb_axil_bfm bfm;

  task automatic tick(int cycles = 1);
    repeat (cycles) begin
      time now = $time;
      do @(posedge clk); while ($time == now);
    end
  endtask

  task automatic write(longint addr, longint data, mgb_axil_resp_e want, string what);
    mgb_axil_resp_e resp;
    bfm.write(32'(addr), 32'(data), 4'hF, resp);
    check(resp == want, $sformatf("%s: write 0x%04h got %s", what, addr, resp.name()));
  endtask

  task automatic read(longint addr, longint want, string what);
    mgb_axil_resp_e resp;
    bit [31:0] data;
    bfm.read(32'(addr), data, resp);
    check(resp == AxilOkay && data == 32'(want), $sformatf(
          "%s: read 0x%04h got 0x%08h %s, want 0x%08h", what, addr, data, resp.name(), 32'(want)));
  endtask

  // Writes all ones and zero through the header's offset and mask
  task automatic read_write(longint addr, longint mask, string what);
    write(addr, 32'hFFFF_FFFF, AxilOkay, what);
    read(addr, mask, what);
    write(addr, 0, AxilOkay, what);
    read(addr, 0, what);
  endtask

  typedef enum int {
    SrcFifoDrop,
    SrcSlotBusy,
    SrcChannelError,
    SrcRecordDrop,
    SrcQueueDrop,
    SrcFeRestart,
    SrcTimeMark,
    SrcMarkOverrun,
    SrcDumpRing,
    SrcMeasRing,
    SrcEventRing,
    SrcSnapshotRing,
    SrcRingHalted,
    SrcAcqDone
  } source_e;

  // Stimulus changes at the falling edge, away from the sampling edge
  task automatic pulse(source_e source);
    @(negedge clk);
    unique case (source)
      SrcFifoDrop: fifo_drop = 1'b1;
      SrcSlotBusy: slot_busy = 1'b1;
      SrcChannelError: chan_error_irq = 1'b1;
      SrcRecordDrop: record_drop = 1'b1;
      SrcQueueDrop: queue_drop = 1'b1;
      SrcFeRestart: fe_restart = 1'b1;
      SrcTimeMark: mark = '{index: 64'h1, overruns: 8'd0};
      SrcMarkOverrun: mark = '{index: 64'h2, overruns: 8'd3};
      SrcDumpRing: ring_advance[RingDump] = 1'b1;
      SrcMeasRing: ring_advance[RingMeas] = 1'b1;
      SrcEventRing: ring_advance[RingEvent] = 1'b1;
      SrcSnapshotRing: ring_advance[RingSnapshot] = 1'b1;
      SrcRingHalted: ring_halt[1] = 1'b1;
      SrcAcqDone: acq_done = 1'b1;
      default: ;
    endcase
    mark_valid = source == SrcTimeMark || source == SrcMarkOverrun;
    @(negedge clk);
    fifo_drop = 1'b0;
    slot_busy = 1'b0;
    chan_error_irq = 1'b0;
    record_drop = 1'b0;
    queue_drop = 1'b0;
    fe_restart = 1'b0;
    mark_valid = 1'b0;
    ring_advance = '0;
    ring_halt = '0;
    acq_done = 1'b0;
  endtask

  // Checks the status bits and interrupt line of one event
  task automatic irq_event(source_e source, longint status, string line_name);
    logic [3:0] lines;
    pulse(source);
    tick(3);
    read(hv("MGB_REG_IRQ_STATUS"), status, source.name());
    lines = irq;
    check($onehot(lines) || source == SrcMarkOverrun, $sformatf("%s: irq_o %b", source.name(), lines
          ));
    for (int k = 0; k < 4; k++) if (lines[k] && line_name != "") expected[line_name] = k;
    write(hv("MGB_REG_IRQ_STATUS"), status, AxilOkay, source.name());
    read(hv("MGB_REG_IRQ_STATUS"), 0, source.name());
  endtask

  task automatic drive_behaviour();
    logic [255:0] word;
    mgb_axil_resp_e resp_partial;
    mgb_axil_resp_e resp_end;
    bit [31:0] rdata_end;
    longint irq_all;
    int stage_count;

    bfm = new(bus, 3);
    tick(3);
    rst_n = 1'b1;
    tick(2);

    // The snapshot ring's registers sit at 0x0360 and leave reset like ring 0's
    for (int k = 0; k < 8; k++) begin
      bit [31:0] ring0_value;
      bit [31:0] snapshot_value;
      mgb_axil_resp_e ring0_resp;
      mgb_axil_resp_e snapshot_resp;
      check(mgb_regs_ring(int'(hv("MGB_RING_SNAPSHOT")), 4 * k) == 'h0360 + 4 * k, $sformatf(
            "snapshot ring register %0d at 0x%04h", k, mgb_regs_ring(int'(hv("MGB_RING_SNAPSHOT")), 4 * k)));
      bfm.read(32'(mgb_regs_ring(0, 4 * k)), ring0_value, ring0_resp);
      bfm.read(32'(mgb_regs_ring(int'(hv("MGB_RING_SNAPSHOT")), 4 * k)), snapshot_value, snapshot_resp);
      check(snapshot_resp == AxilOkay && snapshot_resp == ring0_resp && snapshot_value == ring0_value,
            $sformatf("snapshot ring register %0d after reset: 0x%08h %s, ring 0 0x%08h %s", k, snapshot_value,
                      snapshot_resp.name(), ring0_value, ring0_resp.name()));
    end

    // Identity and read-only registers
    read(hv("MGB_REG_ID"), hv("MGB_ID_VALUE"), "ID");
    begin
      string read_only[] = '{
          "MGB_REG_ID",
          "MGB_REG_STATUS",
          "MGB_REG_CHAN_ENABLE_LO",
          "MGB_REG_CHAN_ENABLE_HI",
          "MGB_REG_SAMPLE_INDEX_LO",
          "MGB_REG_SAMPLE_INDEX_HI",
          "MGB_REG_BLOCK_INDEX_LO",
          "MGB_REG_BLOCK_INDEX_HI",
          "MGB_REG_MARK_INDEX_LO",
          "MGB_REG_MARK_INDEX_HI",
          "MGB_REG_MARK_COUNT",
          "MGB_REG_COMMIT_STATUS"
      };
      foreach (read_only[i]) write(hv(read_only[i]), 0, AxilSlvErr, read_only[i]);
      for (int r = 0; r < NumRings; r++) begin
        write(mgb_regs_ring(r, 32'(hv("MGB_RING_WRITE_INDEX"))), 0, AxilSlvErr, "WRITE_INDEX");
        write(mgb_regs_ring(r, 32'(hv("MGB_RING_SEQUENCE"))), 0, AxilSlvErr, "SEQUENCE");
      end
      write(mgb_regs_chan_status(NumChannels - 1), 0, AxilSlvErr, "CHAN_STATUS");
    end

    // Read-write registers and their masks
    read_write(hv("MGB_REG_CTRL"), hv("MGB_CTRL_STOP"), "CTRL");
    irq_all = 0;
    foreach (header[name])
      if (name.substr(0, 7) == "MGB_IRQ_" && name.substr(0, 12) != "MGB_IRQ_LINE_")
        irq_all |= header[name];
    read_write(hv("MGB_REG_IRQ_ENABLE"), irq_all, "IRQ_ENABLE");
    read_write(hv("MGB_REG_PULSE_TARGET_LO"), bits(32), "PULSE_TARGET_LO");
    read_write(hv("MGB_REG_PULSE_TARGET_HI"), bits(32), "PULSE_TARGET_HI");
    read_write(hv("MGB_REG_PULSE_WIDTH"), bits(32), "PULSE_WIDTH");
    read_write(hv("MGB_REG_PULSE_PERIOD"), bits(32), "PULSE_PERIOD");
    read_write(hv("MGB_REG_EPOCH_START_LO"), bits(32), "EPOCH_START_LO");
    read_write(hv("MGB_REG_EPOCH_START_HI"), bits(32), "EPOCH_START_HI");
    read_write(hv("MGB_REG_EPOCH_PERIOD"), bits(32), "EPOCH_PERIOD");
    read_write(hv("MGB_REG_STAGE_CODE_INDEX"), hv("MGB_STAGE_CODE_INDEX_MASK"), "CODE_INDEX");
    read_write(hv("MGB_REG_STAGE_CODE_FRAC"), bits(32), "CODE_FRAC");
    read_write(hv("MGB_REG_STAGE_CODE_RATE"), bits(32), "CODE_RATE");
    read_write(hv("MGB_REG_STAGE_CARRIER_RATE"), bits(32), "CARRIER_RATE");
    read_write(hv("MGB_REG_STAGE_CARRIER_PHASE_LO"), bits(32), "CARRIER_PHASE_LO");
    read_write(hv("MGB_REG_STAGE_CARRIER_PHASE_HI"), bits(32), "CARRIER_PHASE_HI");
    read_write(hv("MGB_REG_STAGE_LFSR1_STATE"), bits(32), "LFSR1_STATE");
    read_write(hv("MGB_REG_STAGE_LFSR2_STATE"), bits(32), "LFSR2_STATE");
    read_write(hv("MGB_REG_STAGE_LFSR1_COUNT"), hv("MGB_STAGE_LFSR_COUNT_MASK"), "LFSR1_COUNT");
    read_write(hv("MGB_REG_STAGE_LFSR2_COUNT"), hv("MGB_STAGE_LFSR_COUNT_MASK"), "LFSR2_COUNT");
    read_write(hv("MGB_REG_STAGE_INT_COUNT"), hv("MGB_STAGE_INT_COUNT_MASK"), "INT_COUNT");
    read_write(hv("MGB_REG_STAGE_PERIOD_INDEX"), hv("MGB_STAGE_PERIOD_INDEX_MASK"), "PERIOD_INDEX");
    read_write(hv("MGB_REG_COMMIT_BLOCK_LO"), bits(32), "COMMIT_BLOCK_LO");
    read_write(hv("MGB_REG_COMMIT_BLOCK_HI"), hv("MGB_BLOCK_HI_MASK"), "COMMIT_BLOCK_HI");
    read_write(hv("MGB_REG_CMD_CARRIER_RATE"), bits(32), "CMD_CARRIER_RATE");
    read_write(hv("MGB_REG_CMD_CODE_RATE"), bits(32), "CMD_CODE_RATE");
    read_write(hv("MGB_REG_CMD_BLOCK_LO"), bits(32), "CMD_BLOCK_LO");
    read_write(hv("MGB_REG_CMD_BLOCK_HI"), hv("MGB_BLOCK_HI_MASK"), "CMD_BLOCK_HI");
    for (int r = 0; r < NumRings; r++) begin
      read_write(mgb_regs_ring(r, 32'(hv("MGB_RING_BASE_LO"))), hv("MGB_RING_BASE_LO_MASK"),
                 "RING BASE_LO");
      read_write(mgb_regs_ring(r, 32'(hv("MGB_RING_BASE_HI"))), hv("MGB_RING_BASE_HI_MASK"),
                 "RING BASE_HI");
      read_write(mgb_regs_ring(r, 32'(hv("MGB_RING_SIZE"))), hv("MGB_RING_SIZE_MASK"), "RING SIZE");
      read_write(mgb_regs_ring(r, 32'(hv("MGB_RING_READ_INDEX"))), hv("MGB_RING_INDEX_MASK"),
                 "RING READ_INDEX");
    end
    for (int e = 0; e < Cfg.NumSignals; e++) begin
      read_write(mgb_regs_signal(e, 32'(hv("MGB_SIGNAL_CTRL"))), hv("MGB_SIGNAL_CTRL_MEM_CODE"
                 ) | hv("MGB_SIGNAL_CTRL_BOC_K_MASK") | hv("MGB_SIGNAL_CTRL_BOC_COS"),
                 "SIGNAL CTRL");
      read_write(mgb_regs_signal(e, 32'(hv("MGB_SIGNAL_LENGTH"))), hv("MGB_SIGNAL_LENGTH_MASK"),
                 "SIGNAL LENGTH");
      read_write(mgb_regs_signal(e, 32'(hv("MGB_SIGNAL_LFSR1_LENGTH"))), hv(
                 "MGB_SIGNAL_LFSR_LENGTH_MASK"), "LFSR1_LENGTH");
      read_write(mgb_regs_signal(e, 32'(hv("MGB_SIGNAL_LFSR1_TAPS"))), bits(32), "LFSR1_TAPS");
      read_write(mgb_regs_signal(e, 32'(hv("MGB_SIGNAL_LFSR1_RELOAD"))), hv(
                 "MGB_SIGNAL_LFSR_RELOAD_MASK"), "LFSR1_RELOAD");
      read_write(mgb_regs_signal(e, 32'(hv("MGB_SIGNAL_LFSR2_LENGTH"))), hv(
                 "MGB_SIGNAL_LFSR_LENGTH_MASK"), "LFSR2_LENGTH");
      read_write(mgb_regs_signal(e, 32'(hv("MGB_SIGNAL_LFSR2_TAPS"))), bits(32), "LFSR2_TAPS");
      read_write(mgb_regs_signal(e, 32'(hv("MGB_SIGNAL_LFSR2_RELOAD"))), hv(
                 "MGB_SIGNAL_LFSR_RELOAD_MASK"), "LFSR2_RELOAD");
    end

    // Signal control fields reach the table
    write(mgb_regs_signal(3, 32'(hv("MGB_SIGNAL_CTRL"))), hv("MGB_SIGNAL_CTRL_BOC_COS") | (5 << hv(
          "MGB_SIGNAL_CTRL_BOC_K_SHIFT")), AxilOkay, "SIGNAL CTRL");
    check(signals[3].boc_cos && signals[3].boc_k == 5 && !signals[3].mem_code, "BOC fields");

    // Configuration word fields reach the commit
    word = '0;
    word |= 256'(5) << hv("MGB_CFG_SIGNAL_SHIFT");
    word |= 256'(8'h9A) << hv("MGB_CFG_INT_PERIODS_SHIFT");
    word |= 256'(10'h300) << hv("MGB_CFG_TAP_OFFSET_SHIFT");
    word |= 256'(10'h3FF) << (hv("MGB_CFG_TAP_OFFSET_SHIFT") + hv("MGB_CFG_TAP_OFFSET_WIDTH"));
    word |= 256'(10'h0FF) << (hv("MGB_CFG_TAP_OFFSET_SHIFT") + 3 * hv("MGB_CFG_TAP_OFFSET_WIDTH"));
    word |= 256'(hv("MGB_CFG_TAP_OFFSET_MAX")) << hv("MGB_CFG_TAP_OFFSET_SHIFT_OF(4)");
    word |= 256'(32'hDEAD_BEEF) << hv("MGB_CFG_LFSR1_INIT_SHIFT");
    word |= 256'(32'h1357_9BDF) << hv("MGB_CFG_LFSR2_INIT_SHIFT");
    word |= 256'(9'h1A5) << hv("MGB_CFG_MEM_BASE_SHIFT");
    word |= 256'(3'd6) << hv("MGB_CFG_LOOP_PROFILE_SHIFT");
    stage_count = int'(hv("MGB_REG_STAGE_CFG_COUNT"));
    for (int k = 0; k < stage_count; k++) begin
      write(mgb_regs_stage_cfg(k), word[32*k+:32], AxilOkay, "STAGE_CFG");
    end
    write(hv("MGB_REG_STAGE_INT_COUNT"), 1, AxilOkay, "INT_COUNT");
    write(hv("MGB_REG_COMMIT"), hv("MGB_COMMIT_START") | 37, AxilOkay, "COMMIT");
    check(last_commit.op == CommitAdd && last_commit.channel == 37 && last_commit.start,
          "COMMIT channel and START");
    check(
        last_commit.cfg.signal == 5 && last_commit.cfg.int_periods == 8'h9A &&
          last_commit.cfg.tap_offset[0] == -256 && last_commit.cfg.tap_offset[1] == -1 &&
          last_commit.cfg.tap_offset[2] == 0 && last_commit.cfg.tap_offset[3] == 255 &&
          last_commit.cfg.tap_offset[4] == 256 && last_commit.cfg.lfsr1_init == 32'hDEAD_BEEF &&
          last_commit.cfg.lfsr2_init == 32'h1357_9BDF && last_commit.cfg.mem_base == 9'h1A5 &&
          last_commit.cfg.loop_profile == 6 && !last_commit.cfg.loop_mode,
        "configuration word fields");
    word |= 256'(1) << hv("MGB_CFG_LOOP_MODE_SHIFT");
    write(mgb_regs_stage_cfg(int'(hv("MGB_CFG_LOOP_MODE_SHIFT") / 32)), word[32*(hv(
          "MGB_CFG_LOOP_MODE_SHIFT")/32)+:32], AxilOkay, "STAGE_CFG");
    write(hv("MGB_REG_COMMIT"), 2, AxilOkay, "COMMIT with loop mode 1");
    check(last_commit.op == CommitAdd && last_commit.channel == 2 && last_commit.cfg.loop_mode,
          "COMMIT carries loop mode 1");
    write(hv("MGB_REG_COMMIT_CANCEL"), 9, AxilOkay, "COMMIT_CANCEL");
    check(last_commit.op == CommitCancel && last_commit.channel == 9, "COMMIT_CANCEL channel");
    read(hv("MGB_REG_COMMIT"), 0, "COMMIT reads zero");
    commit_used = 8'b0110_1001;
    tick(2);
    read(hv("MGB_REG_COMMIT_STATUS"), 4, "COMMIT_STATUS");

    // Commands
    write(hv("MGB_REG_CMD_ISSUE"), hv("MGB_CMD_ISSUE_NEXT_VISIT") | 21, AxilOkay, "CMD_ISSUE");
    check(last_cmd.channel == 21 && last_cmd.next_visit, "CMD_ISSUE fields");
    read(hv("MGB_REG_CMD_ISSUE"), 0, "CMD_ISSUE reads zero");

    // Loop mode: the B response waits for the correlator's answer
    write(hv("MGB_REG_LOOP_MODE"), hv("MGB_LOOP_MODE_HW") | 45, AxilOkay, "LOOP_MODE hardware");
    check(mode_requests == 1 && last_mode.channel == 45 && last_mode.hw_loop,
          "LOOP_MODE hardware fields");
    write(hv("MGB_REG_LOOP_MODE"), 63, AxilOkay, "LOOP_MODE software");
    check(mode_requests == 2 && last_mode.channel == 63 && !last_mode.hw_loop,
          "LOOP_MODE software fields");
    mode_status = RspRefused;
    write(hv("MGB_REG_LOOP_MODE"), hv("MGB_LOOP_MODE_HW") | 3, AxilSlvErr, "LOOP_MODE refused");
    check(mode_requests == 3 && last_mode.channel == 3, "LOOP_MODE refused reaches the unit");
    mode_status = RspOk;
    read(hv("MGB_REG_LOOP_MODE"), 0, "LOOP_MODE reads zero");
    bfm.write(32'(hv("MGB_REG_LOOP_MODE")), 32'(hv("MGB_LOOP_MODE_HW") | 7), 4'h7, resp_partial);
    check(resp_partial == AxilSlvErr && mode_requests == 3, "LOOP_MODE partial strobes");

    // Loop profiles: every word of every profile, through the header's offsets
    for (int p = 0; p < int'(hv("MGB_PROFILE_COUNT")); p++) begin
      for (int k = 0; k < int'(hv("MGB_PROFILE_WORDS")); k++) begin
        read(mgb_regs_profile(p, k), 0, "PROFILE after reset");
        write(mgb_regs_profile(p, k), {4'(p), 4'(k), 24'h5A_C3E1 ^ 24'(p * 77 + k * 13)}, AxilOkay,
              "PROFILE");
      end
    end
    for (int p = 0; p < int'(hv("MGB_PROFILE_COUNT")); p++) begin
      for (int k = 0; k < int'(hv("MGB_PROFILE_WORDS")); k++) begin
        logic [31:0] want;
        want = {4'(p), 4'(k), 24'h5A_C3E1 ^ 24'(p * 77 + k * 13)};
        read(mgb_regs_profile(p, k), want, "PROFILE");
        check(profiles[p].word[k] == want, $sformatf("profile %0d word %0d reaches the port", p, k
              ));
      end
    end
    read_write(mgb_regs_profile(5, 3), bits(32), "PROFILE 5 word 3");
    // The word after the last profile is the first of the acquisition window
    bfm.read(32'(mgb_regs_profile(7, 7) + 4), rdata_end, resp_end);
    check(
        resp_end == AxilOkay && rdata_end == {AcqAnswer, 8'h00} && !last_acq.write &&
            last_acq.addr == 0,
        "the word after the last profile reaches the acquisition engine");

    // Acquisition window: each header offset reaches the engine as its package word offset
    begin
      string acq_regs[] = '{
          "MGB_REG_ACQ_CAPTURE_BLOCK_LO",
          "MGB_REG_ACQ_CAPTURE_BLOCK_HI",
          "MGB_REG_ACQ_CAPTURE_CFG",
          "MGB_REG_ACQ_CAPTURE_CTRL",
          "MGB_REG_ACQ_STATUS",
          "MGB_REG_ACQ_SNAPSHOT_INDEX_LO",
          "MGB_REG_ACQ_SNAPSHOT_INDEX_HI",
          "MGB_REG_ACQ_FIRST_BIN",
          "MGB_REG_ACQ_BIN_STEP",
          "MGB_REG_ACQ_SEARCH_CFG",
          "MGB_REG_ACQ_CODE_RATE",
          "MGB_REG_ACQ_WINDOW_INDEX",
          "MGB_REG_ACQ_WINDOW_FRAC",
          "MGB_REG_ACQ_SEARCH_CTRL",
          "MGB_REG_ACQ_SEARCH_CYCLES",
          "MGB_REG_ACQ_CODE_SELECT",
          "MGB_REG_ACQ_CODE_SIGNAL",
          "MGB_REG_ACQ_CODE_LFSR1_INIT",
          "MGB_REG_ACQ_CODE_LFSR2_INIT",
          "MGB_REG_ACQ_CODE_MEM_BASE",
          "MGB_REG_ACQ_RESULT_SELECT",
          "MGB_REG_ACQ_RESULT_INFO",
          "MGB_REG_ACQ_RESULT_NOISE",
          "MGB_REG_ACQ_RESULT_PEAK0_VALUE",
          "MGB_REG_ACQ_RESULT_PEAK0_CELL"
      };
      foreach (acq_regs[i]) begin
        logic [7:0] word;
        int unsigned requests_before;
        word = 8'((expected[acq_regs[i]] - RegAcqBase) / 4);
        requests_before = acq_requests;
        read(hv(acq_regs[i]), {AcqAnswer, word}, acq_regs[i]);
        check(acq_requests == requests_before + 1 && !last_acq.write && last_acq.addr == word,
              $sformatf("%s read reaches word 0x%02h", acq_regs[i], word));
        write(hv(acq_regs[i]), 32'h5EED_0000 | i, AxilOkay, acq_regs[i]);
        check(
            acq_requests == requests_before + 2 && last_acq.write && last_acq.addr == word &&
                last_acq.wdata == (32'h5EED_0000 | i),
            $sformatf("%s write reaches word 0x%02h", acq_regs[i], word));
      end
    end
    for (int p = 0; p < int'(hv("MGB_ACQ_PEAK_COUNT")); p++) begin
      read(mgb_regs_acq_peak_value(p), {AcqAnswer, 8'(AcqRegResultPeak + 2 * p)}, "PEAK VALUE");
      read(mgb_regs_acq_peak_cell(p), {AcqAnswer, 8'(AcqRegResultPeak + 2 * p + 1)}, "PEAK CELL");
    end
    read(hv("MGB_ACQ_WINDOW_END"), {AcqAnswer, 8'h3F}, "ACQ_WINDOW_END");

    // Profile fields composed through the header reach the loop engine's decoder
    begin
      logic [ProfileWords-1:0][31:0] words;
      longint values[string];
      mgb_loop_pkg::loop_profile_fields_t fields;
      longint gain;
      words = '0;
      foreach (ProfileFields[i]) begin
        string name;
        int word_index;
        int shift;
        longint mask;
        longint value;
        name = ProfileFields[i];
        word_index = int'(hv({"MGB_PROFILE_", name, "_WORD"}));
        shift = int'(hv({"MGB_PROFILE_", name, "_SHIFT"}));
        mask = hv({"MGB_PROFILE_", name, "_MASK"});
        value = (64'h9E37_79B9_7F4A_7C15 >> (3 * i)) & (mask >> shift);
        if (value == 0) value = mask >> shift;
        values[name] = value;
        words[word_index] |= 32'((value << shift) & mask);
      end
      for (int k = 0; k < ProfileWords; k++) begin
        write(mgb_regs_profile(2, k), words[k], AxilOkay, "PROFILE fields");
      end
      fields = mgb_loop_pkg::decode_profile(profiles[2]);
      foreach (ProfileFields[i]) begin
        longint seen;
        seen = profile_member(fields, ProfileFields[i]);
        check(seen == values[ProfileFields[i]], $sformatf(
              "profile field %s: decoded 0x%0h, written 0x%0h",
              ProfileFields[i],
              seen,
              values[ProfileFields[i]]
              ));
      end

      gain = ((64'h2C5 << hv("MGB_PROFILE_GAIN_M_SHIFT")) & hv("MGB_PROFILE_GAIN_M_MASK")) |
          ((64'h2B << hv("MGB_PROFILE_GAIN_S_SHIFT")) & hv("MGB_PROFILE_GAIN_S_MASK"));
      gain = (gain << hv("MGB_PROFILE_C2_SHIFT")) & hv("MGB_PROFILE_C2_MASK");
      write(mgb_regs_profile(4, int'(hv("MGB_PROFILE_C2_WORD"))), gain, AxilOkay, "PROFILE gain");
      fields = mgb_loop_pkg::decode_profile(profiles[4]);
      check(fields.dll_integral.mantissa == 10'h2C5 && fields.dll_integral.shift == 6'h2B,
            "gain mantissa and shift");
    end

    // Status and indices
    stopped = 1'b1;
    rec_idle = 1'b1;
    fe_running = 1'b1;
    read(hv("MGB_REG_STATUS"), hv("MGB_STATUS_IDLE") | hv("MGB_STATUS_FE_RUNNING") | hv(
         "MGB_STATUS_STOPPED"), "STATUS");
    rec_idle = 1'b0;
    read(hv("MGB_REG_STATUS"), hv("MGB_STATUS_FE_RUNNING") | hv("MGB_STATUS_STOPPED"), "STATUS");
    sample_index = 64'h0123_4567_89AB_CDEF;
    block_index  = 55'h45_6789_ABCD_EF01;
    read(hv("MGB_REG_SAMPLE_INDEX_LO"), 32'h89AB_CDEF, "SAMPLE_INDEX_LO");
    read(hv("MGB_REG_SAMPLE_INDEX_HI"), 32'h0123_4567, "SAMPLE_INDEX_HI");
    read(hv("MGB_REG_BLOCK_INDEX_LO"), 32'hABCD_EF01, "BLOCK_INDEX_LO");
    read(hv("MGB_REG_BLOCK_INDEX_HI"), 32'h0045_6789 & hv("MGB_BLOCK_HI_MASK"), "BLOCK_INDEX_HI");

    // Channel registers
    chan_enable = NumChannels'(64'h8000_0002_0000_0001);
    chan_error = NumChannels'(64'h0000_0004_8000_0000);
    chan_status[NumChannels-1] = '{
        hw_loop: 1'b1,
        enabled: 1'b1,
        error: 1'b0,
        commit_pending: 1'b1,
        command_pending: 1'b0,
        generation: 8'hC3
    };
    chan_status[5] = '{
        hw_loop: 1'b0,
        enabled: 1'b0,
        error: 1'b1,
        commit_pending: 1'b0,
        command_pending: 1'b1,
        generation: 8'h00
    };
    read(hv("MGB_REG_CHAN_ENABLE_LO"), 32'h0000_0001, "CHAN_ENABLE_LO");
    read(hv("MGB_REG_CHAN_ENABLE_HI"), 32'h8000_0002, "CHAN_ENABLE_HI");
    read(hv("MGB_REG_CHAN_ERROR_LO"), 32'h8000_0000, "CHAN_ERROR_LO");
    read(hv("MGB_REG_CHAN_ERROR_HI"), 32'h0000_0004, "CHAN_ERROR_HI");
    read(mgb_regs_chan_status(NumChannels - 1), hv("MGB_CHAN_STATUS_ENABLED") | hv(
         "MGB_CHAN_STATUS_COMMIT_PENDING") | hv("MGB_CHAN_STATUS_HW_LOOP") | (64'hC3 << hv(
         "MGB_CHAN_STATUS_GENERATION_SHIFT")), "CHAN_STATUS enabled");
    read(mgb_regs_chan_status(5), hv("MGB_CHAN_STATUS_ERROR") | hv("MGB_CHAN_STATUS_COMMAND_PENDING"
         ), "CHAN_STATUS error");
    check(((64'hC3 << hv("MGB_CHAN_STATUS_GENERATION_SHIFT")) & ~hv(
          "MGB_CHAN_STATUS_GENERATION_MASK")) == 0, "generation mask");

    // Timebase
    write(hv("MGB_REG_PULSE_WIDTH"), 3, AxilOkay, "PULSE_WIDTH");
    write(hv("MGB_REG_PULSE_CTRL"), hv("MGB_PULSE_CTRL_ENABLE"), AxilOkay, "PULSE_CTRL");
    check(pulse_cfg.enable && pulse_cfg.width == 3, "PULSE_CTRL ENABLE");
    pulse_ready = 1'b0;
    read(hv("MGB_REG_PULSE_CTRL"), hv("MGB_PULSE_CTRL_ENABLE") | hv("MGB_PULSE_CTRL_BUSY"),
         "PULSE_CTRL BUSY");
    pulse_ready = 1'b1;
    write(hv("MGB_REG_EPOCH_PERIOD"), hv("MGB_EPOCH_PERIOD_MIN") - 1, AxilOkay, "EPOCH_PERIOD");
    write(hv("MGB_REG_EPOCH_CTRL"), hv("MGB_EPOCH_CTRL_ENABLE"), AxilSlvErr, "short epoch");
    write(hv("MGB_REG_EPOCH_PERIOD"), hv("MGB_EPOCH_PERIOD_MIN"), AxilOkay, "EPOCH_PERIOD");
    write(hv("MGB_REG_EPOCH_CTRL"), hv("MGB_EPOCH_CTRL_ENABLE"), AxilOkay, "EPOCH_CTRL");
    check(epoch_loads == 1, "EPOCH_CTRL ENABLE loads the schedule");
    epoch_enabled = 1'b1;
    read(hv("MGB_REG_EPOCH_CTRL"), hv("MGB_EPOCH_CTRL_ENABLE"), "EPOCH_CTRL");

    // Rings
    ring_status[2] = '{
        halted: 1'b1,
        write_index: 16'hBEEF,
        drops: 32'd12,
        next_sequence: 32'h1234_5678
    };
    read(mgb_regs_ring(2, 32'(hv("MGB_RING_WRITE_INDEX"))), 32'hBEEF, "WRITE_INDEX");
    read(mgb_regs_ring(2, 32'(hv("MGB_RING_DROPS"))), 12, "DROPS");
    read(mgb_regs_ring(2, 32'(hv("MGB_RING_SEQUENCE"))), 32'h1234_5678, "SEQUENCE");
    read(mgb_regs_ring(2, 32'(hv("MGB_RING_CTRL"))), hv("MGB_RING_CTRL_HALTED"), "RING HALTED");
    write(mgb_regs_ring(2, 32'(hv("MGB_RING_CTRL"))), hv("MGB_RING_CTRL_ENABLE"), AxilOkay,
          "RING ENABLE");
    check(ring_cfg[2].enable && !ring_cfg[0].enable, "RING ENABLE");

    // Snapshot ring: status, descriptor port, the rules of an enabled ring, DROPS clear
    begin
      int snapshot;
      mgb_axil_resp_e resp;
      snapshot = int'(hv("MGB_RING_SNAPSHOT"));
      ring_status[snapshot] = '{
          halted: 1'b1,
          write_index: 16'h0081,
          drops: 32'd128,
          next_sequence: 32'h0000_0200
      };
      read(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_WRITE_INDEX"))), 32'h81, "snapshot WRITE_INDEX");
      read(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_DROPS"))), 128, "snapshot DROPS");
      read(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_SEQUENCE"))), 32'h200, "snapshot SEQUENCE");
      read(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_CTRL"))), hv("MGB_RING_CTRL_HALTED"), "snapshot HALTED");
      ring_status[snapshot] = '0;
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_BASE_LO"))), 32'h8765_4321, AxilOkay, "snapshot BASE_LO");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_BASE_HI"))), 32'h0000_01A5, AxilOkay, "snapshot BASE_HI");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_SIZE"))), 129, AxilOkay, "snapshot SIZE");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_READ_INDEX"))), 32'h0001_0077, AxilOkay,
            "snapshot READ_INDEX");
      check(ring_cfg[snapshot].base == 40'hA5_8765_4300 && ring_cfg[snapshot].size == 129 &&
                ring_cfg[snapshot].read_index == 16'h77 && !ring_cfg[snapshot].enable,
            $sformatf("snapshot ring descriptor base %010h size %0d read %0d enable %0d", ring_cfg[snapshot].base,
                      ring_cfg[snapshot].size, ring_cfg[snapshot].read_index, ring_cfg[snapshot].enable));
      check(ring_cfg[0].base != ring_cfg[snapshot].base, "snapshot ring descriptor shared with ring 0");
      bfm.write(32'(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_READ_INDEX")))), 32'h12, 4'h3, resp);
      check(resp == AxilSlvErr && ring_cfg[snapshot].read_index == 16'h77, "snapshot READ_INDEX partial strobes");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_CTRL"))), hv("MGB_RING_CTRL_ENABLE"), AxilOkay,
            "snapshot ENABLE");
      check(ring_cfg[snapshot].enable, "snapshot ENABLE reaches the descriptor");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_BASE_LO"))), 0, AxilSlvErr, "snapshot BASE_LO while enabled");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_BASE_HI"))), 0, AxilSlvErr, "snapshot BASE_HI while enabled");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_SIZE"))), 64, AxilSlvErr, "snapshot SIZE while enabled");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_CTRL"))), hv("MGB_RING_CTRL_ENABLE"), AxilSlvErr,
            "snapshot ENABLE while enabled");
      check(ring_cfg[snapshot].base == 40'hA5_8765_4300 && ring_cfg[snapshot].size == 129,
            "snapshot descriptor changed by refused writes");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_READ_INDEX"))), 5, AxilOkay, "snapshot READ_INDEX enabled");
      check(ring_cfg[snapshot].read_index == 5, "snapshot READ_INDEX while enabled");
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_CTRL"))), 0, AxilOkay, "snapshot disable");
      check(!ring_cfg[snapshot].enable, "snapshot disable reaches the descriptor");
      read(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_CTRL"))), 0, "snapshot CTRL disabled");
      drops_cleared = '0;
      write(mgb_regs_ring(snapshot, 32'(hv("MGB_RING_DROPS"))), 32'h1234, AxilOkay, "snapshot DROPS clear");
      tick(2);
      check(drops_cleared == (NumRings'(1) << snapshot), $sformatf("DROPS clear of the snapshot ring pulses %b",
                                                                    drops_cleared));
    end

    // DUMP reaches the acquisition engine as word 3, bit 2
    begin
      int unsigned requests_before;
      requests_before = acq_requests;
      write(hv("MGB_REG_ACQ_CAPTURE_CTRL"), hv("MGB_ACQ_CAPTURE_CTRL_DUMP"), AxilOkay, "CAPTURE_CTRL DUMP");
      check(acq_requests == requests_before + 1 && last_acq.write && last_acq.addr == AcqRegCaptureCtrl &&
                last_acq.wdata == 32'h4, "CAPTURE_CTRL DUMP reaches the engine as bit 2 of word 3");
    end

    // Code memory window
    read(mgb_regs_code_mem(4095), {20'h5A5A5, 12'd4095}, "CODE_MEM last word");
    read(hv("MGB_CODE_MEM") + 4 * 17, {20'h5A5A5, 12'd17}, "CODE_MEM word 17");

    // Counters
    pulse(SrcFifoDrop);
    tick(2);
    read(hv("MGB_REG_FIFO_DROPS"), 1, "FIFO_DROPS");
    write(hv("MGB_REG_FIFO_DROPS"), 0, AxilOkay, "FIFO_DROPS");
    read(hv("MGB_REG_FIFO_DROPS"), 0, "FIFO_DROPS cleared");

    // Interrupt bits and lines
    write(hv("MGB_REG_IRQ_STATUS"), bits(32), AxilOkay, "IRQ_STATUS");
    write(hv("MGB_REG_IRQ_ENABLE"), bits(32), AxilOkay, "IRQ_ENABLE");
    irq_event(SrcFifoDrop, hv("MGB_IRQ_FIFO_DROP"), "MGB_IRQ_LINE_ERRORS");
    irq_event(SrcSlotBusy, hv("MGB_IRQ_SLOT_BUSY"), "MGB_IRQ_LINE_ERRORS");
    irq_event(SrcChannelError, hv("MGB_IRQ_CHANNEL_ERROR"), "MGB_IRQ_LINE_ERRORS");
    irq_event(SrcRecordDrop, hv("MGB_IRQ_RECORD_DROP"), "MGB_IRQ_LINE_ERRORS");
    irq_event(SrcQueueDrop, hv("MGB_IRQ_RECORD_DROP"), "MGB_IRQ_LINE_ERRORS");
    irq_event(SrcFeRestart, hv("MGB_IRQ_FE_RESTART"), "MGB_IRQ_LINE_ERRORS");
    irq_event(SrcRingHalted, hv("MGB_IRQ_RING_HALTED"), "MGB_IRQ_LINE_ERRORS");
    irq_event(SrcTimeMark, hv("MGB_IRQ_TIME_MARK"), "MGB_IRQ_LINE_TIME");
    irq_event(SrcMarkOverrun, hv("MGB_IRQ_TIME_MARK") | hv("MGB_IRQ_MARK_OVERRUN"), "");
    irq_event(SrcDumpRing, hv("MGB_IRQ_DUMP_RING"), "MGB_IRQ_LINE_RECORDS");
    irq_event(SrcMeasRing, hv("MGB_IRQ_MEAS_RING"), "MGB_IRQ_LINE_RECORDS");
    irq_event(SrcEventRing, hv("MGB_IRQ_EVENT_RING"), "MGB_IRQ_LINE_RECORDS");
    irq_event(SrcSnapshotRing, hv("MGB_IRQ_SNAPSHOT_RING"), "MGB_IRQ_LINE_RECORDS");
    irq_event(SrcAcqDone, hv("MGB_IRQ_ACQ_DONE"), "MGB_IRQ_LINE_ACQ");
  endtask

  initial begin
    int count;
    count = mgb_regs_count();
    for (int i = 0; i < count; i++) header[mgb_regs_name(i)] = mgb_regs_value(i);
    build_expected();
    type_document();
    build_expected_engines();
    merge_document();
    check_disjoint(
        '{"MGB_DUMP_PERIOD", "MGB_DUMP_PHASE_ERROR", "MGB_DUMP_CODE_ERROR", "MGB_DUMP_FREQ_ERROR"},
        1'b0, "dump loop beat");
    check_disjoint(
        '{
            "MGB_MEAS_CN0",
            "MGB_MEAS_PLL_LOCK",
            "MGB_MEAS_CODE_LOCK",
            "MGB_MEAS_BIT_SYNC",
            "MGB_MEAS_DATA_BIT",
            "MGB_MEAS_DATA_BIT_VALID",
            "MGB_MEAS_FLL_VALID",
            "MGB_MEAS_BIT_COUNT",
            "MGB_MEAS_BIT_POSITION",
            "MGB_MEAS_BIT_EDGE"
        },
        1'b0, "measurement loop beat");
    check_disjoint(
        '{
            "MGB_EVENT_ACQ_CODE",
            "MGB_EVENT_ACQ_PEAKS",
            "MGB_EVENT_ACQ_OVERFLOW",
            "MGB_EVENT_ACQ_NOISE"
        },
        1'b0, "acquisition result detail");
    check_disjoint('{"MGB_EVENT_PEAK_VALUE", "MGB_EVENT_PEAK_LAG", "MGB_EVENT_PEAK_BIN"}, 1'b0,
                   "acquisition peak");
    check_disjoint('{"MGB_EVENT_SEARCH_CODES", "MGB_EVENT_SEARCH_ABORTED"}, 1'b0, "search ended");
    check_disjoint('{"MGB_EVENT_DUMP_WRITTEN", "MGB_EVENT_DUMP_NOT_WRITTEN"}, 1'b0, "snapshot dumped");
    for (int k = 0; k < ProfileWords; k++) begin
      string in_word[$];
      in_word.delete();
      foreach (ProfileFields[i]) begin
        if (hv({"MGB_PROFILE_", ProfileFields[i], "_WORD"}) == k) begin
          in_word.push_back({"MGB_PROFILE_", ProfileFields[i]});
        end
      end
      check_disjoint(in_word, 1'b1, $sformatf("profile word %0d", k));
    end
    drive_behaviour();

    // Every header macro has exactly the expected value
    foreach (header[name]) begin
      if (!expected.exists(name)) begin
        check(1'b0, $sformatf(
              "%s = %0d has no counterpart in the package or RTL", name, header[name]));
      end else begin
        check(header[name] == expected[name], $sformatf(
              "%s = 0x%0h, %s gives 0x%0h",
              name,
              header[name],
              document_only.exists(
                  name
              ) ? "the interface document" : "package or RTL",
              expected[name]
              ));
      end
    end
    foreach (expected[name]) begin
      if (!header.exists(name)) check(1'b0, $sformatf("%s is missing from the header", name));
    end

    $display("tb_regs: %0d header macros, %0d from the interface document alone", count,
             from_document);
    $display("tb_regs: %0d header macros, %0d checks passed, %0d failed", count, passes, fails);
    if (fails != 0 || count == 0) $fatal(1, "tb_regs: FAILED");
    $display("%0d passed, %0d failed", passes, fails);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "tb_regs: watchdog expired");
  end

endmodule
