// Registers of the acquisition engine
//
// Takes one host access at a time from the register window and answers it
// two or three cycles later. Capture and search commands are checked here
// against the engine's state and refused with SLVERR when they cannot run,
// and so is a snapshot dump.
// The code table sits in flops, and the results of up to 32 codes in a RAM
// that the peak tracker writes ahead of any host read.
module mgb_acq_regs
  import mgb_pkg::*;
  import mgb_acq_pkg::*;
#(
    parameter type reg_req_t     = mgb_pkg::mgb_acq_reg_req_t,
    parameter type reg_rsp_t     = mgb_pkg::mgb_acq_reg_rsp_t,
    parameter type capture_cfg_t = mgb_acq_pkg::mgb_acq_capture_cfg_t,
    parameter type search_cfg_t  = mgb_acq_pkg::mgb_acq_search_cfg_t,
    parameter type code_t        = mgb_acq_pkg::mgb_acq_code_t,
    parameter type result_t      = mgb_acq_pkg::mgb_acq_result_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    output reg_rsp_t reg_rsp_o,

    output logic         arm_o,
    output logic         cancel_o,
    output logic         dump_o,
    output capture_cfg_t capture_cfg_o,

    input logic                                       capture_armed_i,
    input logic                                       capture_running_i,
    input logic                                       snapshot_valid_i,
    input mgb_capture_outcome_e                       capture_outcome_i,
    input logic                 [BlockIndexWidth-1:0] snapshot_block_i,
    input logic                                       dumping_i,

    output logic        start_o,
    output logic        abort_o,
    output search_cfg_t search_cfg_o,

    input logic                      search_busy_i,
    input logic                      search_end_i,
    input logic                      search_aborted_i,
    input logic [CodeCountWidth-1:0] codes_done_i,
    input logic [              31:0] cycles_i,

    input  logic  [CodeNumberWidth-1:0] code_index_i,
    output code_t                       code_o,

    output logic [CodeSignalWidth-1:0] first_signal_o,
    input  logic                       first_mem_code_i,
    input  logic [ CodeIndexWidth-1:0] first_length_i,
    output logic [ CodeIndexWidth-1:0] start_length_o,

    input logic                          result_valid_i,
    input logic    [CodeNumberWidth-1:0] result_code_i,
    input result_t                       result_i
);

  localparam int unsigned ResultAddrWidth = 6;
  localparam int unsigned PeakFields = 2 * NumPeaks;

  // Settings
  logic [BlockIndexWidth-1:0] capture_block_q;
  logic [DecimationWidth-1:0] decimation_q;
  logic [RequantShiftWidth-1:0] shift_q;
  logic [MixerPhaseWidth-1:0] first_bin_q;
  logic [MixerPhaseWidth-1:0] bin_step_q;
  logic [BinCountWidth-1:0] bins_q;
  logic [CodeCountWidth-1:0] codes_q;
  logic segment_q;
  logic [SegmentWidth-1:0] segments_q;
  logic [CodeIndexWidth-1:0] window_index_q;
  logic [CodeFracWidth-1:0] window_frac_q;
  logic window_ok_q;
  logic [CodeIndexWidth-1:0] start_length_q;
  logic [CodeRateWidth-1:0] rate_q;
  logic [CodeNumberWidth-1:0] code_select_q;
  logic [CodeNumberWidth-1:0] result_select_q;
  code_t codes_table_q[MaxCodes];
  logic [MaxCodes-1:0] result_done_q;
  logic search_done_q;
  logic search_aborted_q;

  // Request held until answered
  typedef enum logic [1:0] {
    AccessIdle   = 2'd0,
    AccessDecode = 2'd1,
    AccessRam    = 2'd2
  } access_e;

  access_e access_q;
  reg_req_t req_q;
  logic is_result_read;
  logic respond;
  logic [31:0] rdata;
  logic [1:0] resp;
  logic ram_read;

  assign reg_req_ready_o = (access_q == AccessIdle);
  assign is_result_read = !req_q.write && ((req_q.addr == AcqRegResultInfo) ||
      (req_q.addr == AcqRegResultNoise) ||
      ((req_q.addr >= AcqRegResultPeak) && (req_q.addr <= AcqRegResultLast)));
  assign ram_read = (access_q == AccessDecode) && is_result_read && !result_valid_i;
  assign respond = ((access_q == AccessDecode) && !is_result_read) || (access_q == AccessRam);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= AccessIdle;
      req_q    <= '0;
    end else begin
      unique case (access_q)
        AccessIdle: begin
          if (reg_req_valid_i) begin
            access_q <= AccessDecode;
            req_q    <= reg_req_i;
          end
        end
        AccessDecode: begin
          if (!is_result_read) begin
            access_q <= AccessIdle;
          end else if (ram_read) begin
            access_q <= AccessRam;
          end
        end
        default: begin
          access_q <= AccessIdle;
        end
      endcase
    end
  end

  // Result RAM
  result_t ram_rdata;
  logic [ResultAddrWidth-1:0] ram_addr;

  assign ram_addr = result_valid_i ? ResultAddrWidth'(result_code_i) :
      ResultAddrWidth'(result_select_q);

  mgb_ram_sp #(
      .Words(ResultWords),
      .Width(ResultWidth)
  ) u_results (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (result_valid_i || ram_read),
      .we_i   (result_valid_i),
      .addr_i (ram_addr),
      .wdata_i(result_i),
      .rdata_o(ram_rdata)
  );

  // Command checks
  logic write_ok;
  logic arm_bit;
  logic cancel_bit;
  logic dump_bit;
  logic start_bit;
  logic abort_bit;
  logic arm_refused;
  logic dump_refused;
  logic start_refused;
  logic [BinCountWidth-1:0] new_bins;
  logic [CodeCountWidth-1:0] new_codes;

  assign arm_bit = req_q.wdata[CaptureArmBit] && !req_q.wdata[CaptureCancelBit];
  assign cancel_bit = req_q.wdata[CaptureCancelBit];
  assign dump_bit = req_q.wdata[CaptureDumpBit] && !req_q.wdata[CaptureCancelBit];
  assign start_bit = req_q.wdata[SearchStartBit] && !req_q.wdata[SearchAbortBit];
  assign abort_bit = req_q.wdata[SearchAbortBit];
  // ARM and DUMP in one write are both refused
  assign arm_refused = capture_armed_i || capture_running_i || search_busy_i || dumping_i ||
      (decimation_q == '0) || dump_bit;
  assign dump_refused = !snapshot_valid_i || capture_armed_i || capture_running_i ||
      search_busy_i || dumping_i || arm_bit;
  assign start_refused = search_busy_i || capture_armed_i || capture_running_i || dumping_i ||
      !snapshot_valid_i || (bins_q == '0) || (bins_q > BinCountWidth'(MaxBins)) ||
      (codes_q == '0) || (codes_q > CodeCountWidth'(MaxCodes)) || (rate_q == '0) ||
      (segment_q && ((codes_q != CodeCountWidth'(1)) || (segments_q == '0) || !window_ok_q));
  assign new_bins = req_q.wdata[BinCountWidth-1:0];
  assign new_codes = req_q.wdata[8+:CodeCountWidth];

  // Read data and response
  result_t selected;
  logic [31:0] peak_field;
  code_t selected_code;
  logic [BlockIndexWidth+8:0] snapshot_index;

  assign selected = ram_rdata;
  assign selected_code = codes_table_q[code_select_q];
  assign snapshot_index = {snapshot_block_i, 9'd0};

  always_comb begin
    peak_field = '0;
    for (int f = 0; f < PeakFields; f++) begin
      if (req_q.addr == AcqRegResultPeak + 8'(f)) begin
        if (f % 2 == 0) begin
          peak_field = selected.peaks[f/2].value;
        end else begin
          peak_field = {10'd0, selected.peaks[f/2].bin, selected.peaks[f/2].lag};
        end
      end
    end
  end

  always_comb begin
    rdata = '0;
    resp = AxiOkay;
    write_ok = 1'b0;
    unique case (req_q.addr)
      AcqRegCaptureBlockLo: begin
        rdata = capture_block_q[31:0];
        write_ok = 1'b1;
      end
      AcqRegCaptureBlockHi: begin
        rdata = 32'(capture_block_q[BlockIndexWidth-1:32]);
        write_ok = 1'b1;
      end
      AcqRegCaptureCfg: begin
        rdata = {21'd0, shift_q, 3'd0, decimation_q};
        write_ok = 1'b1;
      end
      AcqRegCaptureCtrl: begin
        if (req_q.write && ((arm_bit && arm_refused) || (dump_bit && dump_refused))) begin
          resp = AxiSlvErr;
        end
      end
      AcqRegStatus: begin
        rdata = {
          10'd0,
          codes_done_i,
          5'd0,
          capture_outcome_i,
          1'b0,
          dumping_i,
          search_aborted_q,
          search_done_q,
          search_busy_i,
          snapshot_valid_i,
          capture_running_i,
          capture_armed_i
        };
        if (req_q.write) begin
          resp = AxiSlvErr;
        end
      end
      AcqRegSnapshotLo: begin
        rdata = snapshot_index[31:0];
        if (req_q.write) begin
          resp = AxiSlvErr;
        end
      end
      AcqRegSnapshotHi: begin
        rdata = snapshot_index[63:32];
        if (req_q.write) begin
          resp = AxiSlvErr;
        end
      end
      AcqRegFirstBin: begin
        rdata = 32'(first_bin_q);
        write_ok = 1'b1;
      end
      AcqRegBinStep: begin
        rdata = 32'(bin_step_q);
        write_ok = 1'b1;
      end
      AcqRegSearchCfg: begin
        rdata = {2'd0, segments_q, 7'd0, segment_q, 2'd0, codes_q, 1'd0, bins_q};
        write_ok = 1'b1;
      end
      AcqRegCodeRate: begin
        rdata = rate_q;
        write_ok = 1'b1;
      end
      AcqRegWindowIndex: begin
        rdata = 32'(window_index_q);
        write_ok = 1'b1;
      end
      AcqRegWindowFrac: begin
        rdata = window_frac_q;
        write_ok = 1'b1;
      end
      AcqRegSearchCtrl: begin
        if (req_q.write && start_bit && start_refused) begin
          resp = AxiSlvErr;
        end
      end
      AcqRegSearchCycles: begin
        rdata = cycles_i;
        if (req_q.write) begin
          resp = AxiSlvErr;
        end
      end
      AcqRegCodeSelect: begin
        rdata = 32'(code_select_q);
        write_ok = 1'b1;
      end
      AcqRegCodeSignal: begin
        rdata = 32'(selected_code.signal);
        write_ok = 1'b1;
      end
      AcqRegCodeLfsr1: begin
        rdata = selected_code.lfsr1_init;
        write_ok = 1'b1;
      end
      AcqRegCodeLfsr2: begin
        rdata = selected_code.lfsr2_init;
        write_ok = 1'b1;
      end
      AcqRegCodeMemBase: begin
        rdata = 32'(selected_code.mem_base);
        write_ok = 1'b1;
      end
      AcqRegResultSelect: begin
        rdata = 32'(result_select_q);
        write_ok = 1'b1;
      end
      AcqRegResultInfo: begin
        rdata = {
          15'd0, result_done_q[result_select_q], 7'd0, selected.overflow, 5'd0, selected.count
        };
        if (req_q.write) begin
          resp = AxiSlvErr;
        end
      end
      AcqRegResultNoise: begin
        rdata = selected.noise;
        if (req_q.write) begin
          resp = AxiSlvErr;
        end
      end
      default: begin
        if ((req_q.addr >= AcqRegResultPeak) && (req_q.addr <= AcqRegResultLast)) begin
          rdata = peak_field;
          if (req_q.write) begin
            resp = AxiSlvErr;
          end
        end else begin
          resp = AxiDecErr;
        end
      end
    endcase
    if (!req_q.write && ((req_q.addr == AcqRegCaptureCtrl) ||
                         (req_q.addr == AcqRegSearchCtrl))) begin
      rdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_valid_o <= 1'b0;
      reg_rsp_o       <= '0;
    end else begin
      reg_rsp_valid_o <= respond;
      if (respond) begin
        reg_rsp_o.rdata <= req_q.write ? '0 : rdata;
        reg_rsp_o.resp  <= resp;
      end
    end
  end

  // Writes
  logic write_now;
  assign write_now = respond && req_q.write && write_ok;

  assign arm_o = respond && req_q.write && (req_q.addr == AcqRegCaptureCtrl) && arm_bit &&
      !arm_refused;
  assign cancel_o = respond && req_q.write && (req_q.addr == AcqRegCaptureCtrl) && cancel_bit;
  assign dump_o = respond && req_q.write && (req_q.addr == AcqRegCaptureCtrl) && dump_bit &&
      !dump_refused;
  assign start_o = respond && req_q.write && (req_q.addr == AcqRegSearchCtrl) && start_bit &&
      !start_refused;
  assign abort_o = respond && req_q.write && (req_q.addr == AcqRegSearchCtrl) && abort_bit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_block_q <= '0;
      decimation_q    <= '0;
      shift_q         <= '0;
      first_bin_q     <= '0;
      bin_step_q      <= '0;
      bins_q          <= '0;
      codes_q         <= '0;
      segment_q       <= 1'b0;
      segments_q      <= '0;
      window_index_q  <= '0;
      window_frac_q   <= '0;
      rate_q          <= '0;
      code_select_q   <= '0;
      result_select_q <= '0;
    end else if (write_now) begin
      unique case (req_q.addr)
        AcqRegCaptureBlockLo: capture_block_q[31:0] <= req_q.wdata;
        AcqRegCaptureBlockHi: begin
          capture_block_q[BlockIndexWidth-1:32] <= req_q.wdata[BlockHiWidth-1:0];
        end
        AcqRegCaptureCfg: begin
          decimation_q <= req_q.wdata[DecimationWidth-1:0];
          shift_q      <= req_q.wdata[8+:RequantShiftWidth];
        end
        AcqRegFirstBin:       first_bin_q <= req_q.wdata[MixerPhaseWidth-1:0];
        AcqRegBinStep:        bin_step_q <= req_q.wdata[MixerPhaseWidth-1:0];
        AcqRegSearchCfg: begin
          bins_q    <= new_bins;
          codes_q   <= new_codes;
          segment_q <= req_q.wdata[SearchSegmentBit];
          segments_q <= req_q.wdata[SearchSegmentsLsb+:SegmentWidth];
        end
        AcqRegWindowIndex:    window_index_q <= req_q.wdata[CodeIndexWidth-1:0];
        AcqRegWindowFrac:     window_frac_q <= req_q.wdata;
        AcqRegCodeRate:       rate_q <= req_q.wdata;
        AcqRegCodeSelect:     code_select_q <= req_q.wdata[CodeNumberWidth-1:0];
        AcqRegResultSelect:   result_select_q <= req_q.wdata[CodeNumberWidth-1:0];
        default:              ;
      endcase
    end
  end

  // Code table, written through CODE_SELECT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < MaxCodes; c++) begin
        codes_table_q[c] <= '0;
      end
    end else if (write_now) begin
      unique case (req_q.addr)
        AcqRegCodeSignal: codes_table_q[code_select_q].signal <= req_q.wdata[2:0];
        AcqRegCodeLfsr1: codes_table_q[code_select_q].lfsr1_init <= req_q.wdata;
        AcqRegCodeLfsr2: codes_table_q[code_select_q].lfsr2_init <= req_q.wdata;
        AcqRegCodeMemBase: begin
          codes_table_q[code_select_q].mem_base <= req_q.wdata[CodeMemAddrWidth-1:0];
        end
        default: ;
      endcase
    end
  end

  assign code_o = codes_table_q[code_index_i];
  assign first_signal_o = codes_table_q[0].signal;

  // A segment search needs a memory code of at least 2,048 chips and a
  // window that starts inside it. The check is registered, and a START
  // reaches it at least two cycles after the last settings write. The
  // length is copied in the same cycle, and the search runs on that copy,
  // so a signal-table write near the START is seen by both or by neither.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_ok_q    <= 1'b0;
      start_length_q <= '0;
    end else begin
      window_ok_q <= first_mem_code_i &&
          (first_length_i >= CodeIndexWidth'(MinSegmentCodeLength)) &&
          (window_index_q < first_length_i);
      start_length_q <= first_length_i;
    end
  end

  assign start_length_o = start_length_q;

  // Search outcome
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_done_q    <= '0;
      search_done_q    <= 1'b0;
      search_aborted_q <= 1'b0;
    end else begin
      if (start_o) begin
        result_done_q    <= '0;
        search_done_q    <= 1'b0;
        search_aborted_q <= 1'b0;
      end
      if (result_valid_i) begin
        result_done_q[result_code_i] <= 1'b1;
      end
      if (search_end_i) begin
        search_done_q    <= !search_aborted_i;
        search_aborted_q <= search_aborted_i;
      end
    end
  end

  logic unused_reserved;
  assign unused_reserved = ^selected.reserved;

  assign capture_cfg_o.block = capture_block_q;
  assign capture_cfg_o.decimation = decimation_q;
  assign capture_cfg_o.shift = shift_q;

  always_comb begin
    search_cfg_o              = '0;
    search_cfg_o.first_bin    = first_bin_q;
    search_cfg_o.bin_step     = bin_step_q;
    search_cfg_o.bin_count    = bins_q;
    search_cfg_o.codes        = codes_q;
    search_cfg_o.rate         = rate_q;
    search_cfg_o.decimation   = decimation_q;
    search_cfg_o.segmented    = segment_q;
    search_cfg_o.segments     = segments_q;
    search_cfg_o.window_index = window_index_q;
    search_cfg_o.window_frac  = window_frac_q;
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(reg_req_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_req_valid_i && !reg_req_ready_o |=> reg_req_valid_i && $stable(
      reg_req_i
  ));
  // Exactly one answer per accepted request
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_req_valid_i && reg_req_ready_o |-> ##[2:4] reg_rsp_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_valid_o |-> !$past(
      reg_rsp_valid_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_o && abort_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_o |-> snapshot_valid_i && !dumping_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({arm_o, dump_o, start_o}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) dumping_i |-> !arm_o && !start_o);
`endif

endmodule
