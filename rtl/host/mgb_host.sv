// Host interface: AXI4-Lite registers, channel staging and interrupts
//
// The slave channels sit in mgb_host_axil, which hands us one write and one
// read at a time. A write is decoded in its first cycle and applied in the
// second; commits, commands, loop-mode changes, pulse settings and
// code-memory accesses then wait for their unit before the B response. A
// read is decoded in its first cycle and its data is selected in the second,
// so a read and a write taken in the same cycle always see the register
// value from before the write.
module mgb_host #(
    parameter mgb_pkg::mgb_cfg_t Cfg = mgb_pkg::MgbDefaultCfg,
    parameter type axil_req_t = mgb_pkg::mgb_axil_req_t,
    parameter type axil_rsp_t = mgb_pkg::mgb_axil_rsp_t,
    parameter type commit_req_t = mgb_pkg::mgb_commit_req_t,
    parameter type commit_rsp_t = mgb_pkg::mgb_commit_rsp_t,
    parameter type cmd_req_t = mgb_pkg::mgb_cmd_req_t,
    parameter type cmd_rsp_t = mgb_pkg::mgb_cmd_rsp_t,
    parameter type cm_req_t = mgb_pkg::mgb_cm_host_req_t,
    parameter type cm_rsp_t = mgb_pkg::mgb_cm_host_rsp_t,
    parameter type mode_req_t = mgb_pkg::mgb_mode_req_t,
    parameter type mode_rsp_t = mgb_pkg::mgb_mode_rsp_t,
    parameter type profile_t = mgb_pkg::mgb_loop_profile_t,
    parameter type acq_req_t = mgb_pkg::mgb_acq_reg_req_t,
    parameter type acq_rsp_t = mgb_pkg::mgb_acq_reg_rsp_t
) (
    input  logic                                                      clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                                                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  axil_req_t                                                 axil_req_i,
    output axil_rsp_t                                                 axil_rsp_o,
    output logic                                                      commit_req_valid_o,
    input  logic                                                      commit_req_ready_i,
    output commit_req_t                                               commit_req_o,
    input  logic                                                      commit_rsp_valid_i,
    input  commit_rsp_t                                               commit_rsp_i,
    output logic                                                      cmd_req_valid_o,
    input  logic                                                      cmd_req_ready_i,
    output cmd_req_t                                                  cmd_req_o,
    input  logic                                                      cmd_rsp_valid_i,
    input  cmd_rsp_t                                                  cmd_rsp_i,
    output logic                                                      mode_req_valid_o,
    input  logic                                                      mode_req_ready_i,
    output mode_req_t                                                 mode_req_o,
    input  logic                                                      mode_rsp_valid_i,
    input  mode_rsp_t                                                 mode_rsp_i,
    output profile_t                  [     mgb_pkg::NumProfiles-1:0] profiles_o,
    output logic                                                      stop_o,
    input  logic                                                      stopped_i,
    input  logic                                                      corr_busy_i,
    output logic                      [          Cfg.NumChannels-1:0] chan_error_clear_o,
    input  mgb_pkg::mgb_chan_status_t [          Cfg.NumChannels-1:0] chan_status_i,
    input  logic                      [          Cfg.NumChannels-1:0] chan_enable_i,
    input  logic                      [          Cfg.NumChannels-1:0] chan_error_i,
    input  logic                      [           Cfg.NumCommits-1:0] commit_used_i,
    input  logic                      [ mgb_pkg::BlockIndexWidth-1:0] block_index_i,
    input  logic                                                      chan_error_irq_i,
    output mgb_pkg::mgb_signal_t      [           Cfg.NumSignals-1:0] signals_o,
    output logic                                                      cm_req_valid_o,
    input  logic                                                      cm_req_ready_i,
    output cm_req_t                                                   cm_req_o,
    input  logic                                                      cm_rsp_valid_i,
    input  cm_rsp_t                                                   cm_rsp_i,
    output logic                                                      pulse_valid_o,
    input  logic                                                      pulse_ready_i,
    output mgb_pkg::mgb_pulse_cfg_t                                   pulse_cfg_o,
    input  logic                                                      mark_valid_i,
    input  mgb_pkg::mgb_mark_t                                        mark_i,
    output logic                                                      epoch_load_o,
    output logic                                                      epoch_stop_o,
    output mgb_pkg::mgb_epoch_cfg_t                                   epoch_cfg_o,
    input  logic                                                      epoch_enabled_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                                      epoch_cancelled_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                      fifo_drop_i,
    input  logic                                                      block_lost_i,
    input  logic                                                      slot_busy_i,
    input  logic                                                      fe_restart_i,
    input  logic                                                      fe_running_i,
    input  logic                      [mgb_pkg::SampleIndexWidth-1:0] sample_index_i,
    output mgb_pkg::mgb_ring_cfg_t    [        mgb_pkg::NumRings-1:0] ring_cfg_o,
    input  mgb_pkg::mgb_ring_status_t [        mgb_pkg::NumRings-1:0] ring_status_i,
    input  logic                      [        mgb_pkg::NumRings-1:0] ring_advance_i,
    input  logic                      [        mgb_pkg::NumRings-1:0] ring_halt_i,
    input  logic                                                      record_drop_i,
    input  logic                                                      queue_drop_i,
    output logic                      [        mgb_pkg::NumRings-1:0] ring_drops_clear_o,
    input  logic                                                      rec_idle_i,
    output logic                                                      acq_req_valid_o,
    input  logic                                                      acq_req_ready_i,
    output acq_req_t                                                  acq_req_o,
    input  logic                                                      acq_rsp_valid_i,
    input  acq_rsp_t                                                  acq_rsp_i,
    input  logic                                                      acq_done_i,
    input  logic                                                      acq_idle_i,
    output logic                      [                          3:0] irq_o
);

  import mgb_pkg::*;
  import mgb_host_pkg::*;

  localparam int unsigned NumChannels = Cfg.NumChannels;
  localparam int unsigned NumSignals = Cfg.NumSignals;
  localparam int unsigned CodeMemHostWords = Cfg.CodeMemWords * (CodeMemWordWidth / 32);
  localparam int unsigned CfgUsedBits = SignalWidth + IntCountWidth + NumTaps * TapOffsetWidth +
      2 * LfsrWidth + CodeMemAddrWidth + ProfileWidth + 1;
  localparam logic [255:0] CfgUsedMask = {{(256 - CfgUsedBits) {1'b0}}, {CfgUsedBits{1'b1}}};

  // Register storage
  logic stop_q;
  logic [31:0] irq_status;
  logic [31:0] irq_enable_q;
  logic [31:0] sample_hi_q;
  logic [BlockHiWidth-1:0] block_hi_q;
  logic [SampleIndexWidth-1:0] pulse_target_q;
  logic [31:0] pulse_width_q;
  logic [31:0] pulse_period_q;
  logic pulse_enable_q;
  logic [SampleIndexWidth-1:0] epoch_start_q;
  logic [31:0] epoch_period_q;
  logic [31:0] stage_cfg_q[8];
  mgb_track_t stage_track_q;
  logic [BlockIndexWidth-1:0] commit_block_q;
  logic [CarrierRateWidth-1:0] cmd_carrier_rate_q;
  logic [CodeRateWidth-1:0] cmd_code_rate_q;
  logic [BlockIndexWidth-1:0] cmd_block_q;
  logic [NumRings-1:0] ring_enable_q;
  logic [MemAddrWidth-1:RingBaseLoShift] ring_base_q[NumRings];
  logic [RingIndexWidth:0] ring_size_q[NumRings];
  logic [RingIndexWidth-1:0] ring_read_q[NumRings];
  logic [CommitStatusWidth-1:0] commits_in_use_q;

  // Staged commit
  mgb_chan_cfg_t stage_cfg;
  logic [NumTaps-1:0] tap_out_of_range;
  logic commit_invalid;

  always_comb begin
    stage_cfg = mgb_chan_cfg_t'({
      stage_cfg_q[7],
      stage_cfg_q[6],
      stage_cfg_q[5],
      stage_cfg_q[4],
      stage_cfg_q[3],
      stage_cfg_q[2],
      stage_cfg_q[1],
      stage_cfg_q[0]
    });
    for (int t = 0; t < NumTaps; t++) begin
      tap_out_of_range[t] = stage_cfg.tap_offset[t] > tap_offset_t'(TapOffsetLimit) ||
          stage_cfg.tap_offset[t] < -tap_offset_t'(TapOffsetLimit);
    end
  end

  assign commit_invalid = stage_cfg.int_periods == '0 || stage_track_q.int_count == '0 ||
      stage_track_q.int_count > stage_cfg.int_periods || |tap_out_of_range;

  // AXI4-Lite channels
  logic wr_start;
  logic [15:2] wr_addr;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic wr_done;
  logic [1:0] wr_resp;
  logic rd_start;
  logic [15:2] rd_addr;
  logic rd_done;
  logic [31:0] rd_data;
  logic [1:0] rd_resp;

  mgb_host_axil #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_axil (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .axil_req_i(axil_req_i),
      .axil_rsp_o(axil_rsp_o),
      .wr_start_o(wr_start),
      .wr_addr_o (wr_addr),
      .wr_data_o (wr_data),
      .wr_strb_o (wr_strb),
      .wr_done_i (wr_done),
      .wr_resp_i (wr_resp),
      .rd_start_o(rd_start),
      .rd_addr_o (rd_addr),
      .rd_done_i (rd_done),
      .rd_data_i (rd_data),
      .rd_resp_i (rd_resp)
  );

  // Code-memory port
  logic rd_cm_want;
  logic wr_cm_want;
  logic cm_rsp_read;
  logic cm_rsp_write;
  logic [31:0] cm_rdata;

  mgb_host_code_mem #(
      .cm_req_t(cm_req_t),
      .cm_rsp_t(cm_rsp_t)
  ) u_code_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_want_i   (rd_cm_want),
      .read_addr_i   (rd_addr[2+:CodeMemHostAddrWidth]),
      .read_done_o   (cm_rsp_read),
      .read_data_o   (cm_rdata),
      .write_want_i  (wr_cm_want),
      .write_addr_i  (wr_addr[2+:CodeMemHostAddrWidth]),
      .write_data_i  (wr_data),
      .write_strb_i  (wr_strb),
      .write_done_o  (cm_rsp_write),
      .cm_req_valid_o(cm_req_valid_o),
      .cm_req_ready_i(cm_req_ready_i),
      .cm_req_o      (cm_req_o),
      .cm_rsp_valid_i(cm_rsp_valid_i),
      .cm_rsp_i      (cm_rsp_i)
  );

  // Acquisition register window
  logic rd_acq_want;
  logic wr_acq_want;
  logic acq_read_done;
  logic [31:0] acq_rdata;
  logic [1:0] acq_read_resp;
  logic acq_write_done;
  logic [1:0] acq_write_resp;

  mgb_host_acq #(
      .reg_req_t(acq_req_t),
      .reg_rsp_t(acq_rsp_t)
  ) u_acq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_want_i    (rd_acq_want),
      .read_addr_i    (AcqRegAddrWidth'(rd_addr[7:2])),
      .read_done_o    (acq_read_done),
      .read_data_o    (acq_rdata),
      .read_resp_o    (acq_read_resp),
      .write_want_i   (wr_acq_want),
      .write_addr_i   (AcqRegAddrWidth'(wr_addr[7:2])),
      .write_data_i   (wr_data),
      .write_done_o   (acq_write_done),
      .write_resp_o   (acq_write_resp),
      .reg_req_valid_o(acq_req_valid_o),
      .reg_req_ready_i(acq_req_ready_i),
      .reg_req_o      (acq_req_o),
      .reg_rsp_valid_i(acq_rsp_valid_i),
      .reg_rsp_i      (acq_rsp_i)
  );

  // Write path
  typedef enum logic [3:0] {
    WrIdle,
    WrExec,
    WrCommit,
    WrCommitRsp,
    WrCmd,
    WrCmdRsp,
    WrMode,
    WrModeRsp,
    WrCodeMem,
    WrPulse,
    WrAcq
  } wr_state_e;

  wr_state_e wr_state_q;
  wr_state_e wr_state_d;
  target_e wr_target;
  target_e wr_target_q;
  access_e wr_access;
  logic [1:0] wr_check;
  logic [1:0] wr_resp_q;
  logic wr_apply;
  logic [4:0] wr_reg;
  logic [2:0] wr_ring;
  logic wr_ring_enabled;
  logic [ChannelWidth-1:0] wr_channel;

  assign wr_reg = {wr_addr[4:2], 2'b00};
  assign wr_target = decode(wr_addr[15:2], NumChannels, NumSignals, CodeMemHostWords);
  assign wr_access = access (wr_target, wr_reg);
  assign wr_ring = wr_addr[7:5];
  assign wr_channel = wr_data[ChannelWidth-1:0];
  assign wr_ring_enabled = 32'(wr_ring) < NumRings && ring_enable_q[wr_ring[1:0]];

  // Access checks, all from flops
  always_comb begin
    wr_check = AxiOkay;
    if (wr_target == TgtNone) begin
      wr_check = AxiDecErr;
    end else if (wr_target != TgtCodeMem && wr_strb != 4'hF) begin
      wr_check = AxiSlvErr;
    end else if (wr_access == AccessReadOnly) begin
      wr_check = AxiSlvErr;
    end else begin
      unique case (wr_target)
        TgtCommit: begin
          if (commit_invalid || 32'(wr_channel) >= NumChannels) wr_check = AxiSlvErr;
        end
        TgtCmdIssue, TgtLoopMode: begin
          if (32'(wr_channel) >= NumChannels) wr_check = AxiSlvErr;
        end
        TgtEpochCtrl: begin
          if (wr_data[EpochEnableBit] && epoch_period_q < EpochMinPeriod) wr_check = AxiSlvErr;
        end
        TgtRing: begin
          // Disabling an enabled ring stays legal, or it could never be stopped
          if (wr_ring_enabled && (wr_reg == RingBaseLo[4:0] ||
                                  wr_reg == RingBaseHi[4:0] ||
                                  wr_reg == RingSize[4:0] ||
                                  (wr_reg == RingCtrl[4:0] && wr_data[RingEnableBit]))) begin
            wr_check = AxiSlvErr;
          end
        end
        default: ;
      endcase
    end
  end

  assign wr_apply = wr_state_q == WrExec && wr_resp_q == AxiOkay;

  // Write sequencing
  logic commit_valid_q;
  mgb_commit_op_e commit_op_q;
  logic [ChannelWidth-1:0] commit_channel_q;
  logic commit_start_q;
  logic cmd_valid_q;
  logic [ChannelWidth-1:0] cmd_channel_q;
  logic cmd_next_visit_q;
  logic mode_valid_q;
  logic [ChannelWidth-1:0] mode_channel_q;
  logic mode_hw_loop_q;
  logic pulse_valid_q;
  logic commit_refused;
  logic cmd_refused;
  logic mode_refused;

  assign commit_refused = commit_rsp_i.status == RspRefused;
  assign cmd_refused = cmd_rsp_i.status == RspRefused;
  assign mode_refused = mode_rsp_i.status == RspRefused;

  always_comb begin
    wr_state_d = wr_state_q;
    wr_done    = 1'b0;
    wr_resp    = AxiOkay;
    unique case (wr_state_q)
      WrIdle: begin
        if (wr_start) wr_state_d = WrExec;
      end
      WrExec: begin
        wr_done    = 1'b1;
        wr_resp    = wr_resp_q;
        wr_state_d = WrIdle;
        if (wr_resp_q == AxiOkay) begin
          unique case (wr_target_q)
            TgtCommit: begin
              wr_done    = 1'b0;
              wr_state_d = WrCommit;
            end
            TgtCommitCancel: begin
              if (32'(wr_channel) < NumChannels) begin
                wr_done    = 1'b0;
                wr_state_d = WrCommit;
              end
            end
            TgtCmdIssue: begin
              wr_done    = 1'b0;
              wr_state_d = WrCmd;
            end
            TgtLoopMode: begin
              wr_done    = 1'b0;
              wr_state_d = WrMode;
            end
            TgtCodeMem: begin
              wr_done    = 1'b0;
              wr_state_d = WrCodeMem;
            end
            TgtAcq: begin
              wr_done    = 1'b0;
              wr_state_d = WrAcq;
            end
            TgtPulseCtrl: begin
              if (pulse_ready_i) begin
                wr_done    = 1'b0;
                wr_state_d = WrPulse;
              end else begin
                wr_resp = AxiSlvErr;
              end
            end
            default: ;
          endcase
        end
      end
      WrCommit, WrCommitRsp: begin
        if (commit_rsp_valid_i && (wr_state_q == WrCommitRsp || commit_req_ready_i)) begin
          wr_done    = 1'b1;
          wr_resp    = commit_refused ? AxiSlvErr : AxiOkay;
          wr_state_d = WrIdle;
        end else if (wr_state_q == WrCommit && commit_req_ready_i) begin
          wr_state_d = WrCommitRsp;
        end
      end
      WrCmd, WrCmdRsp: begin
        if (cmd_rsp_valid_i && (wr_state_q == WrCmdRsp || cmd_req_ready_i)) begin
          wr_done    = 1'b1;
          wr_resp    = cmd_refused ? AxiSlvErr : AxiOkay;
          wr_state_d = WrIdle;
        end else if (wr_state_q == WrCmd && cmd_req_ready_i) begin
          wr_state_d = WrCmdRsp;
        end
      end
      WrMode, WrModeRsp: begin
        if (mode_rsp_valid_i && (wr_state_q == WrModeRsp || mode_req_ready_i)) begin
          wr_done    = 1'b1;
          wr_resp    = mode_refused ? AxiSlvErr : AxiOkay;
          wr_state_d = WrIdle;
        end else if (wr_state_q == WrMode && mode_req_ready_i) begin
          wr_state_d = WrModeRsp;
        end
      end
      WrCodeMem: begin
        if (cm_rsp_write) begin
          wr_done    = 1'b1;
          wr_state_d = WrIdle;
        end
      end
      WrPulse: begin
        if (pulse_ready_i) begin
          wr_done    = 1'b1;
          wr_state_d = WrIdle;
        end
      end
      WrAcq: begin
        if (acq_write_done) begin
          wr_done    = 1'b1;
          wr_resp    = acq_write_resp;
          wr_state_d = WrIdle;
        end
      end
      default: wr_state_d = WrIdle;
    endcase
  end

  assign wr_cm_want  = wr_state_q == WrCodeMem;
  assign wr_acq_want = wr_state_q == WrAcq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q       <= WrIdle;
      wr_target_q      <= TgtNone;
      wr_resp_q        <= AxiOkay;
      commit_valid_q   <= 1'b0;
      commit_op_q      <= CommitAdd;
      commit_channel_q <= '0;
      commit_start_q   <= 1'b0;
      cmd_valid_q      <= 1'b0;
      cmd_channel_q    <= '0;
      cmd_next_visit_q <= 1'b0;
      mode_valid_q     <= 1'b0;
      mode_channel_q   <= '0;
      mode_hw_loop_q   <= 1'b0;
      pulse_valid_q    <= 1'b0;
    end else begin
      wr_state_q <= wr_state_d;
      if (wr_start) begin
        wr_target_q <= wr_target;
        wr_resp_q   <= wr_check;
      end
      if (wr_apply && (wr_target_q == TgtCommit || wr_target_q == TgtCommitCancel) &&
          wr_state_d == WrCommit) begin
        commit_valid_q   <= 1'b1;
        commit_op_q      <= wr_target_q == TgtCommit ? CommitAdd : CommitCancel;
        commit_channel_q <= wr_channel;
        commit_start_q   <= wr_target_q == TgtCommit && wr_data[CommitStartBit];
      end else if (commit_req_ready_i) begin
        commit_valid_q <= 1'b0;
      end
      if (wr_apply && wr_target_q == TgtCmdIssue) begin
        cmd_valid_q      <= 1'b1;
        cmd_channel_q    <= wr_channel;
        cmd_next_visit_q <= wr_data[CmdNextVisitBit];
      end else if (cmd_req_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (wr_apply && wr_target_q == TgtLoopMode) begin
        mode_valid_q   <= 1'b1;
        mode_channel_q <= wr_channel;
        mode_hw_loop_q <= wr_data[LoopModeHwBit];
      end else if (mode_req_ready_i) begin
        mode_valid_q <= 1'b0;
      end
      if (wr_apply && wr_target_q == TgtPulseCtrl && pulse_ready_i) begin
        pulse_valid_q <= 1'b1;
      end else if (pulse_ready_i) begin
        pulse_valid_q <= 1'b0;
      end
    end
  end

  // Requests to the correlator and timebase
  always_comb begin
    commit_req_o         = '0;
    commit_req_o.op      = commit_op_q;
    commit_req_o.channel = commit_channel_q;
    commit_req_o.start   = commit_start_q;
    commit_req_o.target  = commit_block_q;
    commit_req_o.cfg     = stage_cfg;
    commit_req_o.track   = stage_track_q;
  end

  always_comb begin
    cmd_req_o              = '0;
    cmd_req_o.channel      = cmd_channel_q;
    cmd_req_o.carrier_rate = cmd_carrier_rate_q;
    cmd_req_o.code_rate    = cmd_code_rate_q;
    cmd_req_o.target       = cmd_block_q;
    cmd_req_o.next_visit   = cmd_next_visit_q;
  end

  always_comb begin
    mode_req_o         = '0;
    mode_req_o.channel = mode_channel_q;
    mode_req_o.hw_loop = mode_hw_loop_q;
  end

  assign commit_req_valid_o = commit_valid_q;
  assign cmd_req_valid_o = cmd_valid_q;
  assign mode_req_valid_o = mode_valid_q;
  assign pulse_valid_o = pulse_valid_q;

  always_comb begin
    pulse_cfg_o        = '0;
    pulse_cfg_o.enable = pulse_enable_q;
    pulse_cfg_o.target = pulse_target_q;
    pulse_cfg_o.width  = pulse_width_q;
    pulse_cfg_o.period = pulse_period_q;
    epoch_cfg_o        = '0;
    epoch_cfg_o.start  = epoch_start_q;
    epoch_cfg_o.period = epoch_period_q;
  end

  // Register writes
  logic [NumChannels-1:0] chan_error_clear_q;
  logic [NumRings-1:0] ring_drops_clear_q;
  logic epoch_load_q;
  logic epoch_stop_q;
  logic [NumChannels-1:0] chan_error_clear_next;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      chan_error_clear_next[c] = wr_apply && wr_data[c%32] &&
          wr_target_q == (c < 32 ? TgtChanErrorLo : TgtChanErrorHi);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q             <= 1'b0;
      irq_enable_q       <= '0;
      pulse_target_q     <= '0;
      pulse_width_q      <= '0;
      pulse_period_q     <= '0;
      pulse_enable_q     <= 1'b0;
      epoch_start_q      <= '0;
      epoch_period_q     <= '0;
      stage_cfg_q        <= '{default: '0};
      stage_track_q      <= '0;
      commit_block_q     <= '0;
      cmd_carrier_rate_q <= '0;
      cmd_code_rate_q    <= '0;
      cmd_block_q        <= '0;
      ring_enable_q      <= '0;
      ring_base_q        <= '{default: '0};
      ring_size_q        <= '{default: '0};
      ring_read_q        <= '{default: '0};
      chan_error_clear_q <= '0;
      ring_drops_clear_q <= '0;
      epoch_load_q       <= 1'b0;
      epoch_stop_q       <= 1'b0;
    end else begin
      chan_error_clear_q <= chan_error_clear_next;
      ring_drops_clear_q <= '0;
      epoch_load_q       <= 1'b0;
      epoch_stop_q       <= 1'b0;
      if (wr_apply) begin
        unique case (wr_target_q)
          TgtCtrl: stop_q <= wr_data[CtrlStopBit];
          TgtIrqEnable: irq_enable_q <= wr_data & IrqUsedMask;
          TgtPulseTargetLo: pulse_target_q[31:0] <= wr_data;
          TgtPulseTargetHi: pulse_target_q[63:32] <= wr_data;
          TgtPulseWidth: pulse_width_q <= wr_data;
          TgtPulsePeriod: pulse_period_q <= wr_data;
          TgtPulseCtrl: if (pulse_ready_i) pulse_enable_q <= wr_data[PulseEnableBit];
          TgtEpochStartLo: epoch_start_q[31:0] <= wr_data;
          TgtEpochStartHi: epoch_start_q[63:32] <= wr_data;
          TgtEpochPeriod: epoch_period_q <= wr_data;
          TgtEpochCtrl: begin
            epoch_load_q <= wr_data[EpochEnableBit];
            epoch_stop_q <= !wr_data[EpochEnableBit];
          end
          TgtStageCfg: stage_cfg_q[wr_addr[4:2]] <= wr_data & CfgUsedMask[32*wr_addr[4:2]+:32];
          TgtStageCodeIndex: stage_track_q.code_index <= wr_data[CodeIndexWidth-1:0];
          TgtStageCodeFrac: stage_track_q.code_frac <= wr_data;
          TgtStageCodeRate: stage_track_q.code_rate <= wr_data;
          TgtStageCarrierRate: stage_track_q.carrier_rate <= wr_data;
          TgtStagePhaseLo: stage_track_q.carrier_phase[31:0] <= wr_data;
          TgtStagePhaseHi: stage_track_q.carrier_phase[63:32] <= wr_data;
          TgtStageLfsr1State: stage_track_q.lfsr1_state <= wr_data;
          TgtStageLfsr2State: stage_track_q.lfsr2_state <= wr_data;
          TgtStageLfsr1Count: stage_track_q.lfsr1_count <= wr_data[LfsrCountWidth-1:0];
          TgtStageLfsr2Count: stage_track_q.lfsr2_count <= wr_data[LfsrCountWidth-1:0];
          TgtStageIntCount: stage_track_q.int_count <= wr_data[IntCountWidth-1:0];
          TgtStagePeriodIndex: stage_track_q.period_index <= wr_data[PeriodIndexWidth-1:0];
          TgtCommitBlockLo: commit_block_q[31:0] <= wr_data;
          TgtCommitBlockHi: commit_block_q[BlockIndexWidth-1:32] <= wr_data[BlockHiWidth-1:0];
          TgtCmdCarrierRate: cmd_carrier_rate_q <= wr_data;
          TgtCmdCodeRate: cmd_code_rate_q <= wr_data;
          TgtCmdBlockLo: cmd_block_q[31:0] <= wr_data;
          TgtCmdBlockHi: cmd_block_q[BlockIndexWidth-1:32] <= wr_data[BlockHiWidth-1:0];
          TgtRing: begin
            unique case (wr_reg)
              RingBaseLo[4:0]:
              ring_base_q[wr_ring[1:0]][31:RingBaseLoShift] <= wr_data[31:RingBaseLoShift];
              RingBaseHi[4:0]:
              ring_base_q[wr_ring[1:0]][MemAddrWidth-1:32] <= wr_data[RingBaseHiWidth-1:0];
              RingSize[4:0]: ring_size_q[wr_ring[1:0]] <= wr_data[RingIndexWidth:0];
              RingReadIndex[4:0]: ring_read_q[wr_ring[1:0]] <= wr_data[RingIndexWidth-1:0];
              RingCtrl[4:0]: ring_enable_q[wr_ring[1:0]] <= wr_data[RingEnableBit];
              RingDrops[4:0]: ring_drops_clear_q[wr_ring[1:0]] <= 1'b1;
              default: ;
            endcase
          end
          default: ;
        endcase
      end

      // A ring that halts drops its enable, so software can restart it
      for (int r = 0; r < NumRings; r++) begin
        if (ring_halt_i[r]) ring_enable_q[r] <= 1'b0;
      end
    end
  end

  assign stop_o             = stop_q;
  assign chan_error_clear_o = chan_error_clear_q;
  assign ring_drops_clear_o = ring_drops_clear_q;
  assign epoch_load_o       = epoch_load_q;
  assign epoch_stop_o       = epoch_stop_q;

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      ring_cfg_o[r]            = '0;
      ring_cfg_o[r].enable     = ring_enable_q[r];
      ring_cfg_o[r].base       = {ring_base_q[r], {RingBaseLoShift{1'b0}}};
      ring_cfg_o[r].size       = ring_size_q[r];
      ring_cfg_o[r].read_index = ring_read_q[r];
    end
  end

  // Signal table
  logic [31:0] rd_signal;

  mgb_host_signals #(
      .NumSignals(NumSignals)
  ) u_signals (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (wr_apply && wr_target_q == TgtSignal),
      .write_entry_i(wr_addr[7:5]),
      .write_reg_i  (wr_addr[4:2]),
      .write_data_i (wr_data),
      .read_entry_i (rd_addr[7:5]),
      .read_reg_i   (rd_addr[4:2]),
      .read_data_o  (rd_signal),
      .signals_o    (signals_o)
  );

  // Loop profiles
  logic [31:0] rd_profile;

  mgb_host_profiles #(
      .NumProfiles(NumProfiles),
      .profile_t  (profile_t)
  ) u_profiles (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (wr_apply && wr_target_q == TgtProfile),
      .write_profile_i(wr_addr[7:5]),
      .write_word_i   (wr_addr[4:2]),
      .write_data_i   (wr_data),
      .read_profile_i (rd_addr[7:5]),
      .read_word_i    (rd_addr[4:2]),
      .read_data_o    (rd_profile),
      .profiles_o     (profiles_o)
  );

  // Counters and interrupts
  logic [31:0] fifo_drops;
  logic [31:0] blocks_lost;
  logic [31:0] slot_busy;
  logic [31:0] mark_overruns;
  logic [31:0] queue_drops;
  logic [31:0] mark_count;
  logic [SampleIndexWidth-1:0] mark_index;

  mgb_host_status u_status (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_fifo_drops_i   (wr_apply && wr_target_q == TgtFifoDrops),
      .clear_blocks_lost_i  (wr_apply && wr_target_q == TgtBlocksLost),
      .clear_slot_busy_i    (wr_apply && wr_target_q == TgtSlotBusy),
      .clear_mark_overruns_i(wr_apply && wr_target_q == TgtMarkOverruns),
      .clear_queue_drops_i  (wr_apply && wr_target_q == TgtQueueDrops),
      .irq_clear_i          (wr_apply && wr_target_q == TgtIrqStatus ? wr_data : '0),
      .irq_enable_i         (irq_enable_q),
      .fifo_drop_i          (fifo_drop_i),
      .block_lost_i         (block_lost_i),
      .slot_busy_i          (slot_busy_i),
      .queue_drop_i         (queue_drop_i),
      .record_drop_i        (record_drop_i),
      .fe_restart_i         (fe_restart_i),
      .chan_error_irq_i     (chan_error_irq_i),
      .acq_done_i           (acq_done_i),
      .ring_advance_i       (ring_advance_i),
      .ring_halt_i          (ring_halt_i),
      .mark_valid_i         (mark_valid_i),
      .mark_i               (mark_i),
      .fifo_drops_o         (fifo_drops),
      .blocks_lost_o        (blocks_lost),
      .slot_busy_o          (slot_busy),
      .mark_overruns_o      (mark_overruns),
      .queue_drops_o        (queue_drops),
      .mark_count_o         (mark_count),
      .mark_index_o         (mark_index),
      .irq_status_o         (irq_status),
      .irq_o                (irq_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commits_in_use_q <= '0;
    end else begin
      commits_in_use_q <= CommitStatusWidth'($countones(commit_used_i));
    end
  end

  // Read path
  typedef enum logic [1:0] {
    RdIdle,
    RdSelect,
    RdCodeMem,
    RdAcq
  } rd_state_e;

  rd_state_e rd_state_q;
  target_e rd_target_q;
  logic [31:0] rd_signal_q;
  logic [31:0] rd_profile_q;
  logic [31:0] rd_chan_q;
  logic [31:0] rd_value;
  logic [63:0] chan_error_word;
  logic [63:0] chan_enable_word;
  logic [31:0] rd_chan;
  mgb_chan_status_t rd_status;
  logic [4:0] rd_reg;
  logic [1:0] rd_ring;

  assign chan_error_word = 64'(chan_error_i);
  assign chan_enable_word = 64'(chan_enable_i);
  assign rd_ring = rd_addr[6:5];
  assign rd_reg = {rd_addr[4:2], 2'b00};

  // Indexed groups are selected in the decode cycle
  always_comb begin
    rd_status = 32'(rd_addr[7:2]) < NumChannels ? chan_status_i[rd_addr[7:2]] : '0;
    rd_chan = '0;
    rd_chan[ChanStatusEnabledBit] = rd_status.enabled;
    rd_chan[ChanStatusErrorBit] = rd_status.error;
    rd_chan[ChanStatusCommitBit] = rd_status.commit_pending;
    rd_chan[ChanStatusCommandBit] = rd_status.command_pending;
    rd_chan[ChanStatusHwLoopBit] = rd_status.hw_loop;
    rd_chan[ChanStatusGenerationShift+:GenerationWidth] = rd_status.generation;
  end

  // Data selection
  always_comb begin
    rd_value = '0;
    unique case (rd_target_q)
      TgtId:               rd_value = MgbIdValue;
      TgtCtrl:             rd_value[CtrlStopBit] = stop_q;
      TgtStatus: begin
        rd_value[StatusIdleBit]      = stopped_i && !corr_busy_i && rec_idle_i && acq_idle_i;
        rd_value[StatusFeRunningBit] = fe_running_i;
        rd_value[StatusStoppedBit]   = stopped_i;
      end
      TgtChanErrorLo:      rd_value = chan_error_word[31:0];
      TgtChanErrorHi:      rd_value = chan_error_word[63:32];
      TgtChanEnableLo:     rd_value = chan_enable_word[31:0];
      TgtChanEnableHi:     rd_value = chan_enable_word[63:32];
      TgtIrqStatus:        rd_value = irq_status;
      TgtIrqEnable:        rd_value = irq_enable_q;
      TgtSampleIndexLo:    rd_value = sample_index_i[31:0];
      TgtSampleIndexHi:    rd_value = sample_hi_q;
      TgtBlockIndexLo:     rd_value = block_index_i[31:0];
      TgtBlockIndexHi:     rd_value = 32'(block_hi_q);
      TgtFifoDrops:        rd_value = fifo_drops;
      TgtBlocksLost:       rd_value = blocks_lost;
      TgtSlotBusy:         rd_value = slot_busy;
      TgtMarkOverruns:     rd_value = mark_overruns;
      TgtQueueDrops:       rd_value = queue_drops;
      TgtMarkIndexLo:      rd_value = mark_index[31:0];
      TgtMarkIndexHi:      rd_value = mark_index[63:32];
      TgtMarkCount:        rd_value = mark_count;
      TgtPulseTargetLo:    rd_value = pulse_target_q[31:0];
      TgtPulseTargetHi:    rd_value = pulse_target_q[63:32];
      TgtPulseWidth:       rd_value = pulse_width_q;
      TgtPulsePeriod:      rd_value = pulse_period_q;
      TgtPulseCtrl: begin
        rd_value[PulseEnableBit] = pulse_enable_q;
        rd_value[PulseBusyBit]   = !pulse_ready_i;
      end
      TgtEpochStartLo:     rd_value = epoch_start_q[31:0];
      TgtEpochStartHi:     rd_value = epoch_start_q[63:32];
      TgtEpochPeriod:      rd_value = epoch_period_q;
      TgtEpochCtrl:        rd_value[EpochEnableBit] = epoch_enabled_i;
      TgtStageCfg:         rd_value = stage_cfg_q[rd_addr[4:2]];
      TgtStageCodeIndex:   rd_value = 32'(stage_track_q.code_index);
      TgtStageCodeFrac:    rd_value = stage_track_q.code_frac;
      TgtStageCodeRate:    rd_value = stage_track_q.code_rate;
      TgtStageCarrierRate: rd_value = stage_track_q.carrier_rate;
      TgtStagePhaseLo:     rd_value = stage_track_q.carrier_phase[31:0];
      TgtStagePhaseHi:     rd_value = stage_track_q.carrier_phase[63:32];
      TgtStageLfsr1State:  rd_value = stage_track_q.lfsr1_state;
      TgtStageLfsr2State:  rd_value = stage_track_q.lfsr2_state;
      TgtStageLfsr1Count:  rd_value = 32'(stage_track_q.lfsr1_count);
      TgtStageLfsr2Count:  rd_value = 32'(stage_track_q.lfsr2_count);
      TgtStageIntCount:    rd_value = 32'(stage_track_q.int_count);
      TgtStagePeriodIndex: rd_value = 32'(stage_track_q.period_index);
      TgtCommitBlockLo:    rd_value = commit_block_q[31:0];
      TgtCommitBlockHi:    rd_value = 32'(commit_block_q[BlockIndexWidth-1:32]);
      TgtCommitStatus:     rd_value = 32'(commits_in_use_q);
      TgtCmdCarrierRate:   rd_value = cmd_carrier_rate_q;
      TgtCmdCodeRate:      rd_value = cmd_code_rate_q;
      TgtCmdBlockLo:       rd_value = cmd_block_q[31:0];
      TgtCmdBlockHi:       rd_value = 32'(cmd_block_q[BlockIndexWidth-1:32]);
      TgtRing: begin
        unique case (rd_reg)
          RingBaseLo[4:0]:
          rd_value = {ring_base_q[rd_ring][31:RingBaseLoShift], {RingBaseLoShift{1'b0}}};
          RingBaseHi[4:0]: rd_value = 32'(ring_base_q[rd_ring][MemAddrWidth-1:32]);
          RingSize[4:0]: rd_value = 32'(ring_size_q[rd_ring]);
          RingReadIndex[4:0]: rd_value = 32'(ring_read_q[rd_ring]);
          RingWriteIndex[4:0]: rd_value = 32'(ring_status_i[rd_ring].write_index);
          RingCtrl[4:0]: begin
            rd_value[RingEnableBit] = ring_enable_q[rd_ring];
            rd_value[RingHaltedBit] = ring_status_i[rd_ring].halted;
          end
          RingDrops[4:0]: rd_value = ring_status_i[rd_ring].drops;
          RingSequence[4:0]: rd_value = ring_status_i[rd_ring].next_sequence;
          default: ;
        endcase
      end
      TgtSignal:           rd_value = rd_signal_q;
      TgtProfile:          rd_value = rd_profile_q;
      TgtChanStatus:       rd_value = rd_chan_q;
      default:             ;
    endcase
  end

  assign rd_cm_want  = rd_state_q == RdCodeMem;
  assign rd_acq_want = rd_state_q == RdAcq;

  always_comb begin
    rd_done = 1'b0;
    rd_data = rd_value;
    rd_resp = AxiOkay;
    if (rd_state_q == RdSelect && rd_target_q != TgtCodeMem && rd_target_q != TgtAcq) begin
      rd_done = 1'b1;
      rd_resp = rd_target_q == TgtNone ? AxiDecErr : AxiOkay;
    end else if (rd_state_q == RdCodeMem && cm_rsp_read) begin
      rd_done = 1'b1;
      rd_data = cm_rdata;
    end else if (rd_state_q == RdAcq && acq_read_done) begin
      rd_done = 1'b1;
      rd_data = acq_rdata;
      rd_resp = acq_read_resp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RdIdle;
      rd_target_q <= TgtNone;
      rd_signal_q <= '0;
      rd_profile_q <= '0;
      rd_chan_q <= '0;
      sample_hi_q <= '0;
      block_hi_q <= '0;
    end else begin
      unique case (rd_state_q)
        RdIdle: begin
          if (rd_start) begin
            rd_state_q <= RdSelect;
            rd_target_q <= decode(rd_addr[15:2], NumChannels, NumSignals, CodeMemHostWords);
            rd_signal_q <= rd_signal;
            rd_profile_q <= rd_profile;
            rd_chan_q <= rd_chan;
          end
        end
        RdSelect: begin
          unique case (rd_target_q)
            TgtCodeMem: rd_state_q <= RdCodeMem;
            TgtAcq:     rd_state_q <= RdAcq;
            default:    rd_state_q <= RdIdle;
          endcase
          if (rd_target_q == TgtSampleIndexLo) sample_hi_q <= sample_index_i[63:32];
          if (rd_target_q == TgtBlockIndexLo) block_hi_q <= block_index_i[BlockIndexWidth-1:32];
        end
        RdCodeMem: begin
          if (cm_rsp_read) rd_state_q <= RdIdle;
        end
        RdAcq: begin
          if (acq_read_done) rd_state_q <= RdIdle;
        end
        default: rd_state_q <= RdIdle;
      endcase
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Request handshakes: valid held until ready, payload stable
  assert property (commit_req_valid_o && !commit_req_ready_i |=> commit_req_valid_o);
  assert property (commit_req_valid_o && !commit_req_ready_i |=> $stable(commit_req_o));
  assert property (cmd_req_valid_o && !cmd_req_ready_i |=> cmd_req_valid_o);
  assert property (cmd_req_valid_o && !cmd_req_ready_i |=> $stable(cmd_req_o));
  assert property (mode_req_valid_o && !mode_req_ready_i |=> mode_req_valid_o);
  assert property (mode_req_valid_o && !mode_req_ready_i |=> $stable(mode_req_o));
  assert property (pulse_valid_o && !pulse_ready_i |=> pulse_valid_o);
  assert property (pulse_valid_o && !pulse_ready_i |=> $stable(pulse_cfg_o));

  // Responses come only to a request in flight
  assert property (commit_rsp_valid_i |-> wr_state_q == WrCommitRsp ||
                   (wr_state_q == WrCommit && commit_req_ready_i));
  assert property (cmd_rsp_valid_i |-> wr_state_q == WrCmdRsp ||
                   (wr_state_q == WrCmd && cmd_req_ready_i));
  assert property (mode_rsp_valid_i |-> wr_state_q == WrModeRsp ||
                   (wr_state_q == WrMode && mode_req_ready_i));

  // One request of each kind at a time
  assert property (commit_req_valid_o |-> wr_state_q == WrCommit);
  assert property (cmd_req_valid_o |-> wr_state_q == WrCmd);
  assert property (mode_req_valid_o |-> wr_state_q == WrMode);
  assert property (pulse_valid_o |-> wr_state_q == WrPulse);
  assert property ($onehot0({epoch_load_o, epoch_stop_o}));
  assert property (wr_state_q != WrIdle |-> !wr_start);
  assert property (rd_state_q != RdIdle |-> !rd_start);

  // Host-side commit checks hold for every commit sent
  assert property (commit_req_valid_o && commit_req_o.op == CommitAdd |->
                   commit_req_o.cfg.int_periods != '0 && commit_req_o.track.int_count != '0 &&
                   commit_req_o.track.int_count <= commit_req_o.cfg.int_periods);
  assert property (commit_req_valid_o |-> 32'(commit_req_o.channel) < NumChannels);
  assert property (cmd_req_valid_o |-> 32'(cmd_req_o.channel) < NumChannels);
  assert property (mode_req_valid_o |-> 32'(mode_req_o.channel) < NumChannels);
  assert property (commit_req_valid_o |-> commit_req_o.cfg.reserved == '0);

  assert property (!$isunknown(
      {
        irq_o,
        stop_o,
        commit_req_valid_o,
        cmd_req_valid_o,
        mode_req_valid_o,
        cm_req_valid_o,
        acq_req_valid_o,
        pulse_valid_o,
        epoch_load_o,
        epoch_stop_o
      }
  ));
`endif

endmodule
