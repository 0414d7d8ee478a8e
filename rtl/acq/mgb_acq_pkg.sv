// Formats of the acquisition engine
package mgb_acq_pkg;

  // Snapshot and blocks
  localparam int unsigned AcqPoints = 2048;
  localparam int unsigned AcqPointWidth = 11;
  localparam int unsigned AcqBlocks = 4;
  localparam int unsigned AcqBlockWidth = 2;
  localparam int unsigned SnapshotPoints = AcqPoints * AcqBlocks;
  localparam int unsigned SnapshotPointWidth = 13;
  localparam int unsigned SnapshotWords = 2048;
  localparam int unsigned SnapshotWordWidth = 32;
  localparam int unsigned SnapshotAddrWidth = 11;

  // Capture
  localparam int unsigned DecimationWidth = 5;
  localparam int unsigned RequantShiftWidth = 3;
  localparam int unsigned BoxcarWidth = 10;
  localparam int unsigned LevelWidth = 5;

  // Search
  localparam int unsigned MaxCodes = 32;
  localparam int unsigned CodeNumberWidth = 5;
  localparam int unsigned CodeCountWidth = 6;
  localparam int unsigned CodeSignalWidth = 3;
  localparam int unsigned MaxBins = 64;
  localparam int unsigned BinWidth = 6;
  localparam int unsigned BinCountWidth = 7;
  localparam int unsigned MixerPhaseWidth = 24;
  localparam int unsigned MixerTableWidth = 6;
  localparam int unsigned MixerValueWidth = 8;
  localparam int unsigned MixedWidth = 13;

  // Segment search
  localparam int unsigned SegmentWidth = 6;
  localparam int unsigned SegmentPoints = 1024;
  localparam int unsigned MinSegmentCodeLength = 2048;

  // Replica
  localparam int unsigned ReplicaShift = 10;
  localparam int unsigned ReplicaWords = 5;
  localparam int unsigned ReplicaEntryWidth = 3;
  localparam int unsigned MultipleWidth = 33;
  localparam int unsigned ThermometerWidth = 30;

  // Scaling masks of the three frame kinds and the product rounding
  localparam logic [10:0] SignalMask = 11'h00F;
  localparam logic [10:0] ReplicaMask = 11'h07F;
  localparam logic [10:0] InverseMask = 11'h03F;
  localparam int unsigned ProductShift = 14;
  localparam int unsigned MagnitudeShift = 2;

  // Cells, peaks and the noise floor
  localparam int unsigned CellWidth = 32;
  localparam int unsigned LagWidth = 16;
  localparam int unsigned NumPeaks = 4;
  localparam int unsigned PeakCountWidth = 3;
  localparam int unsigned CellCountWidth = 23;
  localparam int unsigned TotalWidth = 64;
  localparam int unsigned QuotientWidth = 32;
  localparam int unsigned RemainderWidth = CellCountWidth + 1;
  localparam int unsigned DivideStepWidth = 6;

  // Snapshot dump
  localparam int unsigned DumpRecords = 128;
  localparam int unsigned DumpCredit = 8;

  // Capture outcome in STATUS
  typedef enum logic [2:0] {
    CaptureNone      = 3'd0,
    CaptureComplete  = 3'd1,
    CaptureGap       = 3'd2,
    CaptureLate      = 3'd3,
    CaptureCancelled = 3'd4,
    CaptureRestart   = 3'd5,
    CaptureOverrun   = 3'd6
  } mgb_capture_outcome_e;

  // Register word offsets inside the window
  localparam logic [7:0] AcqRegCaptureBlockLo = 8'h00;
  localparam logic [7:0] AcqRegCaptureBlockHi = 8'h01;
  localparam logic [7:0] AcqRegCaptureCfg = 8'h02;
  localparam logic [7:0] AcqRegCaptureCtrl = 8'h03;
  localparam logic [7:0] AcqRegStatus = 8'h04;
  localparam logic [7:0] AcqRegSnapshotLo = 8'h05;
  localparam logic [7:0] AcqRegSnapshotHi = 8'h06;
  localparam logic [7:0] AcqRegFirstBin = 8'h08;
  localparam logic [7:0] AcqRegBinStep = 8'h09;
  localparam logic [7:0] AcqRegSearchCfg = 8'h0A;
  localparam logic [7:0] AcqRegCodeRate = 8'h0B;
  localparam logic [7:0] AcqRegWindowIndex = 8'h0C;
  localparam logic [7:0] AcqRegWindowFrac = 8'h0D;
  localparam logic [7:0] AcqRegSearchCtrl = 8'h0E;
  localparam logic [7:0] AcqRegSearchCycles = 8'h0F;
  localparam logic [7:0] AcqRegCodeSelect = 8'h10;
  localparam logic [7:0] AcqRegCodeSignal = 8'h11;
  localparam logic [7:0] AcqRegCodeLfsr1 = 8'h12;
  localparam logic [7:0] AcqRegCodeLfsr2 = 8'h13;
  localparam logic [7:0] AcqRegCodeMemBase = 8'h14;
  localparam logic [7:0] AcqRegResultSelect = 8'h18;
  localparam logic [7:0] AcqRegResultInfo = 8'h19;
  localparam logic [7:0] AcqRegResultNoise = 8'h1A;
  localparam logic [7:0] AcqRegResultPeak = 8'h1C;
  localparam logic [7:0] AcqRegResultLast = 8'h23;

  // Register fields
  localparam int unsigned CaptureArmBit = 0;
  localparam int unsigned CaptureCancelBit = 1;
  localparam int unsigned CaptureDumpBit = 2;
  localparam int unsigned SearchStartBit = 0;
  localparam int unsigned SearchAbortBit = 1;
  localparam int unsigned SearchSegmentBit = 16;
  localparam int unsigned SearchSegmentsLsb = 24;

  // Capture settings
  typedef struct packed {
    logic [54:0]                  block;
    logic [DecimationWidth-1:0]   decimation;
    logic [RequantShiftWidth-1:0] shift;
  } mgb_acq_capture_cfg_t;

  // Search settings
  typedef struct packed {
    logic [MixerPhaseWidth-1:0]         first_bin;
    logic [MixerPhaseWidth-1:0]         bin_step;
    logic [BinCountWidth-1:0]           bin_count;
    logic [CodeCountWidth-1:0]          codes;
    logic [31:0]                        rate;
    logic [DecimationWidth-1:0]         decimation;
    logic                               segmented;
    logic [SegmentWidth-1:0]            segments;
    logic [mgb_pkg::CodeIndexWidth-1:0] window_index;
    logic [31:0]                        window_frac;
  } mgb_acq_search_cfg_t;

  // One entry of the code table
  typedef struct packed {
    logic [CodeSignalWidth-1:0] signal;
    logic [31:0] lfsr1_init;
    logic [31:0] lfsr2_init;
    logic [8:0] mem_base;
  } mgb_acq_code_t;

  // Frame tag, travels with a frame through both FFTs
  typedef struct packed {
    logic                       replica;
    logic                       segmented;
    logic [SegmentWidth-1:0]    segment;
    logic [CodeNumberWidth-1:0] code;
    logic [BinWidth-1:0]        bin;
    logic [AcqBlockWidth-1:0]   block;
    logic                       code_first;
    logic                       code_last;
  } mgb_acq_tag_t;

  // One cell on its way to the peak tracker, with the hypothesis in place of
  // the lag in a segment search
  typedef struct packed {
    logic                       segmented;
    logic [CellWidth-1:0]       value;
    logic [LagWidth-1:0]        lag;
    logic [BinWidth-1:0]        bin;
    logic [CodeNumberWidth-1:0] code;
    logic                       code_first;
    logic                       code_last;
  } mgb_acq_cell_t;

  typedef struct packed {
    logic [CellWidth-1:0] value;
    logic [LagWidth-1:0]  lag;
    logic [BinWidth-1:0]  bin;
  } mgb_acq_peak_t;

  // Result of one code, one word of the result RAM
  typedef struct packed {
    logic [3:0]                   reserved;
    logic                         overflow;
    logic [PeakCountWidth-1:0]    count;
    logic [QuotientWidth-1:0]     noise;
    mgb_acq_peak_t [NumPeaks-1:0] peaks;
  } mgb_acq_result_t;

  localparam int unsigned ResultWords = 64;
  localparam int unsigned ResultWidth = 256;

endpackage
