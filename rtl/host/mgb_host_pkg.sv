// Register decoding of the host interface
package mgb_host_pkg;

  import mgb_pkg::*;

  // Interrupt groups
  localparam logic [31:0] IrqRecordMask = (32'd1 << IrqDumpRing) | (32'd1 << IrqMeasRing) |
      (32'd1 << IrqEventRing) | (32'd1 << IrqSnapshotRing);
  localparam logic [31:0] IrqAcqMask = 32'd1 << IrqAcqDone;
  localparam logic [31:0] IrqTimeMask = 32'd1 << IrqTimeMark;
  localparam logic [31:0] IrqErrorMask = (32'd1 << IrqFifoDrop) | (32'd1 << IrqSlotBusy) |
      (32'd1 << IrqChannelError) | (32'd1 << IrqRingHalted) | (32'd1 << IrqRecordDrop) |
      (32'd1 << IrqFrontEndRestart) | (32'd1 << IrqMarkOverrun);
  localparam logic [31:0] IrqUsedMask = IrqRecordMask | IrqAcqMask | IrqTimeMask | IrqErrorMask;

  // Register targets
  typedef enum logic [5:0] {
    TgtNone,
    TgtId,
    TgtCtrl,
    TgtStatus,
    TgtChanErrorLo,
    TgtChanErrorHi,
    TgtChanEnableLo,
    TgtChanEnableHi,
    TgtIrqStatus,
    TgtIrqEnable,
    TgtSampleIndexLo,
    TgtSampleIndexHi,
    TgtBlockIndexLo,
    TgtBlockIndexHi,
    TgtFifoDrops,
    TgtBlocksLost,
    TgtSlotBusy,
    TgtMarkOverruns,
    TgtQueueDrops,
    TgtMarkIndexLo,
    TgtMarkIndexHi,
    TgtMarkCount,
    TgtPulseTargetLo,
    TgtPulseTargetHi,
    TgtPulseWidth,
    TgtPulsePeriod,
    TgtPulseCtrl,
    TgtEpochStartLo,
    TgtEpochStartHi,
    TgtEpochPeriod,
    TgtEpochCtrl,
    TgtStageCfg,
    TgtStageCodeIndex,
    TgtStageCodeFrac,
    TgtStageCodeRate,
    TgtStageCarrierRate,
    TgtStagePhaseLo,
    TgtStagePhaseHi,
    TgtStageLfsr1State,
    TgtStageLfsr2State,
    TgtStageLfsr1Count,
    TgtStageLfsr2Count,
    TgtStageIntCount,
    TgtStagePeriodIndex,
    TgtCommitBlockLo,
    TgtCommitBlockHi,
    TgtCommit,
    TgtCommitCancel,
    TgtCommitStatus,
    TgtCmdCarrierRate,
    TgtCmdCodeRate,
    TgtCmdBlockLo,
    TgtCmdBlockHi,
    TgtCmdIssue,
    TgtLoopMode,
    TgtProfile,
    TgtRing,
    TgtSignal,
    TgtChanStatus,
    TgtCodeMem,
    TgtAcq
  } target_e;

  typedef enum logic [1:0] {
    AccessReadWrite,
    AccessReadOnly,
    AccessWriteOnly
  } access_e;

  // The two low address bits are ignored, so a register is found by its word
  function automatic target_e decode(input logic [15:2] addr_word, input int unsigned num_channels,
                                     input int unsigned num_signals,
                                     input int unsigned code_mem_words);
    logic [15:0] word;
    target_e target;
    word   = {addr_word, 2'b00};
    target = TgtNone;
    unique case (word)
      RegId: target = TgtId;
      RegCtrl: target = TgtCtrl;
      RegStatus: target = TgtStatus;
      RegChanErrorLo: target = TgtChanErrorLo;
      RegChanErrorHi: target = TgtChanErrorHi;
      RegChanEnableLo: target = TgtChanEnableLo;
      RegChanEnableHi: target = TgtChanEnableHi;
      RegIrqStatus: target = TgtIrqStatus;
      RegIrqEnable: target = TgtIrqEnable;
      RegSampleIndexLo: target = TgtSampleIndexLo;
      RegSampleIndexHi: target = TgtSampleIndexHi;
      RegBlockIndexLo: target = TgtBlockIndexLo;
      RegBlockIndexHi: target = TgtBlockIndexHi;
      RegFifoDrops: target = TgtFifoDrops;
      RegBlocksLost: target = TgtBlocksLost;
      RegSlotBusy: target = TgtSlotBusy;
      RegMarkOverruns: target = TgtMarkOverruns;
      RegQueueDrops: target = TgtQueueDrops;
      RegMarkIndexLo: target = TgtMarkIndexLo;
      RegMarkIndexHi: target = TgtMarkIndexHi;
      RegMarkCount: target = TgtMarkCount;
      RegPulseTargetLo: target = TgtPulseTargetLo;
      RegPulseTargetHi: target = TgtPulseTargetHi;
      RegPulseWidth: target = TgtPulseWidth;
      RegPulsePeriod: target = TgtPulsePeriod;
      RegPulseCtrl: target = TgtPulseCtrl;
      RegEpochStartLo: target = TgtEpochStartLo;
      RegEpochStartHi: target = TgtEpochStartHi;
      RegEpochPeriod: target = TgtEpochPeriod;
      RegEpochCtrl: target = TgtEpochCtrl;
      RegStageCodeIndex: target = TgtStageCodeIndex;
      RegStageCodeFrac: target = TgtStageCodeFrac;
      RegStageCodeRate: target = TgtStageCodeRate;
      RegStageCarrierRate: target = TgtStageCarrierRate;
      RegStageCarrierPhaseLo: target = TgtStagePhaseLo;
      RegStageCarrierPhaseHi: target = TgtStagePhaseHi;
      RegStageLfsr1State: target = TgtStageLfsr1State;
      RegStageLfsr2State: target = TgtStageLfsr2State;
      RegStageLfsr1Count: target = TgtStageLfsr1Count;
      RegStageLfsr2Count: target = TgtStageLfsr2Count;
      RegStageIntCount: target = TgtStageIntCount;
      RegStagePeriodIndex: target = TgtStagePeriodIndex;
      RegCommitBlockLo: target = TgtCommitBlockLo;
      RegCommitBlockHi: target = TgtCommitBlockHi;
      RegCommit: target = TgtCommit;
      RegCommitCancel: target = TgtCommitCancel;
      RegCommitStatus: target = TgtCommitStatus;
      RegCmdCarrierRate: target = TgtCmdCarrierRate;
      RegCmdCodeRate: target = TgtCmdCodeRate;
      RegCmdBlockLo: target = TgtCmdBlockLo;
      RegCmdBlockHi: target = TgtCmdBlockHi;
      RegCmdIssue: target = TgtCmdIssue;
      RegLoopMode: target = TgtLoopMode;
      default: begin
        if (word[15:5] == RegStageCfg[15:5]) begin
          target = TgtStageCfg;
        end else if (word[15:8] == RegRingBase[15:8] && 32'(word[7:5]) < NumRings) begin
          target = TgtRing;
        end else if (word[15:8] == RegSignalBase[15:8] && 32'(word[7:5]) < num_signals) begin
          target = TgtSignal;
        end else if (word[15:8] == RegChanStatusBase[15:8] && 32'(word[7:2]) < num_channels) begin
          target = TgtChanStatus;
        end else if (word[15:8] == RegProfileBase[15:8] && 32'(word[7:5]) < NumProfiles) begin
          target = TgtProfile;
        end else if (word[15:8] == RegAcqBase[15:8]) begin
          target = TgtAcq;
        end else if (word >= RegCodeMemBase && word <= RegCodeMemLast &&
                     32'(word[13:2]) < code_mem_words) begin
          target = TgtCodeMem;
        end
      end
    endcase
    return target;
  endfunction

  function automatic access_e access (input target_e target, input logic [4:0] ring_reg);
    access_e result;
    unique case (target)
      TgtId, TgtStatus, TgtChanEnableLo, TgtChanEnableHi, TgtSampleIndexLo, TgtSampleIndexHi,
      TgtBlockIndexLo, TgtBlockIndexHi, TgtMarkIndexLo, TgtMarkIndexHi, TgtMarkCount,
      TgtCommitStatus, TgtChanStatus:
      result = AccessReadOnly;
      TgtCommit, TgtCommitCancel, TgtCmdIssue, TgtLoopMode: result = AccessWriteOnly;
      TgtRing: begin
        if (ring_reg == RingWriteIndex[4:0] || ring_reg == RingSequence[4:0]) begin
          result = AccessReadOnly;
        end else begin
          result = AccessReadWrite;
        end
      end
      default: result = AccessReadWrite;
    endcase
    return result;
  endfunction

endpackage
