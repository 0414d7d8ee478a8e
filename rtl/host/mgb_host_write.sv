// Write sequencer of the host interface
//
// A write is decoded and checked in its first cycle and applied in the
// second, when wr_apply_o tells the register groups to take it. Commits,
// commands, loop-mode changes, pulse settings, code-memory writes and
// acquisition-window writes then wait for their unit before the B response.
module mgb_host_write #(
    parameter mgb_pkg::mgb_cfg_t Cfg = mgb_pkg::MgbDefaultCfg,
    parameter type commit_rsp_t = mgb_pkg::mgb_commit_rsp_t,
    parameter type cmd_rsp_t = mgb_pkg::mgb_cmd_rsp_t,
    parameter type mode_req_t = mgb_pkg::mgb_mode_req_t,
    parameter type mode_rsp_t = mgb_pkg::mgb_mode_rsp_t
) (
    input  logic                                                clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                                                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                wr_start_i,
    input  logic                    [                     15:2] wr_addr_i,
    input  logic                    [                     31:0] wr_data_i,
    input  logic                    [                      3:0] wr_strb_i,
    output logic                                                wr_done_o,
    output logic                    [                      1:0] wr_resp_o,
    output logic                                                apply_o,
    output mgb_host_pkg::target_e                               target_o,
    input  logic                                                commit_invalid_i,
    input  logic                    [                     31:0] epoch_period_i,
    input  logic                    [    mgb_pkg::NumRings-1:0] ring_enable_i,
    output logic                                                commit_req_valid_o,
    input  logic                                                commit_req_ready_i,
    output mgb_pkg::mgb_commit_op_e                             commit_op_o,
    output logic                    [mgb_pkg::ChannelWidth-1:0] commit_channel_o,
    output logic                                                commit_start_o,
    input  logic                                                commit_rsp_valid_i,
    input  commit_rsp_t                                         commit_rsp_i,
    output logic                                                cmd_req_valid_o,
    input  logic                                                cmd_req_ready_i,
    output logic                    [mgb_pkg::ChannelWidth-1:0] cmd_channel_o,
    output logic                                                cmd_next_visit_o,
    input  logic                                                cmd_rsp_valid_i,
    input  cmd_rsp_t                                            cmd_rsp_i,
    output logic                                                mode_req_valid_o,
    input  logic                                                mode_req_ready_i,
    output mode_req_t                                           mode_req_o,
    input  logic                                                mode_rsp_valid_i,
    input  mode_rsp_t                                           mode_rsp_i,
    output logic                                                pulse_valid_o,
    input  logic                                                pulse_ready_i,
    output logic                                                cm_want_o,
    input  logic                                                cm_done_i,
    output logic                                                acq_want_o,
    input  logic                                                acq_done_i,
    input  logic                    [                      1:0] acq_resp_i
);

  import mgb_pkg::*;
  import mgb_host_pkg::*;

  localparam int unsigned NumChannels = Cfg.NumChannels;
  localparam int unsigned NumSignals = Cfg.NumSignals;
  localparam int unsigned CodeMemHostWords = Cfg.CodeMemWords * (CodeMemWordWidth / 32);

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

  assign wr_reg = {wr_addr_i[4:2], 2'b00};
  assign wr_target = decode(wr_addr_i[15:2], NumChannels, NumSignals, CodeMemHostWords);
  assign wr_access = access (wr_target, wr_reg);
  assign wr_ring = wr_addr_i[7:5];
  assign wr_channel = wr_data_i[ChannelWidth-1:0];
  assign wr_ring_enabled = 32'(wr_ring) < NumRings && ring_enable_i[wr_ring[1:0]];

  // Access checks, all from flops
  always_comb begin
    wr_check = AxiOkay;
    if (wr_target == TgtNone) begin
      wr_check = AxiDecErr;
    end else if (wr_target != TgtCodeMem && wr_strb_i != 4'hF) begin
      wr_check = AxiSlvErr;
    end else if (wr_access == AccessReadOnly) begin
      wr_check = AxiSlvErr;
    end else begin
      unique case (wr_target)
        TgtCommit: begin
          if (commit_invalid_i || 32'(wr_channel) >= NumChannels) wr_check = AxiSlvErr;
        end
        TgtCmdIssue, TgtLoopMode: begin
          if (32'(wr_channel) >= NumChannels) wr_check = AxiSlvErr;
        end
        TgtEpochCtrl: begin
          if (wr_data_i[EpochEnableBit] && epoch_period_i < EpochMinPeriod) wr_check = AxiSlvErr;
        end
        TgtRing: begin
          // Disabling an enabled ring stays legal, or it could never be stopped
          if (wr_ring_enabled && (wr_reg == RingBaseLo[4:0] ||
                                  wr_reg == RingBaseHi[4:0] ||
                                  wr_reg == RingSize[4:0] ||
                                  (wr_reg == RingCtrl[4:0] && wr_data_i[RingEnableBit]))) begin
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
    wr_done_o  = 1'b0;
    wr_resp_o  = AxiOkay;
    unique case (wr_state_q)
      WrIdle: begin
        if (wr_start_i) wr_state_d = WrExec;
      end
      WrExec: begin
        wr_done_o  = 1'b1;
        wr_resp_o  = wr_resp_q;
        wr_state_d = WrIdle;
        if (wr_resp_q == AxiOkay) begin
          unique case (wr_target_q)
            TgtCommit: begin
              wr_done_o  = 1'b0;
              wr_state_d = WrCommit;
            end
            TgtCommitCancel: begin
              if (32'(wr_channel) < NumChannels) begin
                wr_done_o  = 1'b0;
                wr_state_d = WrCommit;
              end
            end
            TgtCmdIssue: begin
              wr_done_o  = 1'b0;
              wr_state_d = WrCmd;
            end
            TgtLoopMode: begin
              wr_done_o  = 1'b0;
              wr_state_d = WrMode;
            end
            TgtCodeMem: begin
              wr_done_o  = 1'b0;
              wr_state_d = WrCodeMem;
            end
            TgtAcq: begin
              wr_done_o  = 1'b0;
              wr_state_d = WrAcq;
            end
            TgtPulseCtrl: begin
              if (pulse_ready_i) begin
                wr_done_o  = 1'b0;
                wr_state_d = WrPulse;
              end else begin
                wr_resp_o = AxiSlvErr;
              end
            end
            default: ;
          endcase
        end
      end
      WrCommit, WrCommitRsp: begin
        if (commit_rsp_valid_i && (wr_state_q == WrCommitRsp || commit_req_ready_i)) begin
          wr_done_o  = 1'b1;
          wr_resp_o  = commit_refused ? AxiSlvErr : AxiOkay;
          wr_state_d = WrIdle;
        end else if (wr_state_q == WrCommit && commit_req_ready_i) begin
          wr_state_d = WrCommitRsp;
        end
      end
      WrCmd, WrCmdRsp: begin
        if (cmd_rsp_valid_i && (wr_state_q == WrCmdRsp || cmd_req_ready_i)) begin
          wr_done_o  = 1'b1;
          wr_resp_o  = cmd_refused ? AxiSlvErr : AxiOkay;
          wr_state_d = WrIdle;
        end else if (wr_state_q == WrCmd && cmd_req_ready_i) begin
          wr_state_d = WrCmdRsp;
        end
      end
      WrMode, WrModeRsp: begin
        if (mode_rsp_valid_i && (wr_state_q == WrModeRsp || mode_req_ready_i)) begin
          wr_done_o  = 1'b1;
          wr_resp_o  = mode_refused ? AxiSlvErr : AxiOkay;
          wr_state_d = WrIdle;
        end else if (wr_state_q == WrMode && mode_req_ready_i) begin
          wr_state_d = WrModeRsp;
        end
      end
      WrCodeMem: begin
        if (cm_done_i) begin
          wr_done_o  = 1'b1;
          wr_state_d = WrIdle;
        end
      end
      WrPulse: begin
        if (pulse_ready_i) begin
          wr_done_o  = 1'b1;
          wr_state_d = WrIdle;
        end
      end
      WrAcq: begin
        if (acq_done_i) begin
          wr_done_o  = 1'b1;
          wr_resp_o  = acq_resp_i;
          wr_state_d = WrIdle;
        end
      end
      default: wr_state_d = WrIdle;
    endcase
  end

  assign cm_want_o  = wr_state_q == WrCodeMem;
  assign acq_want_o = wr_state_q == WrAcq;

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
      if (wr_start_i) begin
        wr_target_q <= wr_target;
        wr_resp_q   <= wr_check;
      end
      if (wr_apply && (wr_target_q == TgtCommit || wr_target_q == TgtCommitCancel) &&
          wr_state_d == WrCommit) begin
        commit_valid_q   <= 1'b1;
        commit_op_q      <= wr_target_q == TgtCommit ? CommitAdd : CommitCancel;
        commit_channel_q <= wr_channel;
        commit_start_q   <= wr_target_q == TgtCommit && wr_data_i[CommitStartBit];
      end else if (commit_req_ready_i) begin
        commit_valid_q <= 1'b0;
      end
      if (wr_apply && wr_target_q == TgtCmdIssue) begin
        cmd_valid_q      <= 1'b1;
        cmd_channel_q    <= wr_channel;
        cmd_next_visit_q <= wr_data_i[CmdNextVisitBit];
      end else if (cmd_req_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (wr_apply && wr_target_q == TgtLoopMode) begin
        mode_valid_q   <= 1'b1;
        mode_channel_q <= wr_channel;
        mode_hw_loop_q <= wr_data_i[LoopModeHwBit];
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

  assign apply_o            = wr_apply;
  assign target_o           = wr_target_q;
  assign commit_req_valid_o = commit_valid_q;
  assign commit_op_o        = commit_op_q;
  assign commit_channel_o   = commit_channel_q;
  assign commit_start_o     = commit_start_q;
  assign cmd_req_valid_o    = cmd_valid_q;
  assign cmd_channel_o      = cmd_channel_q;
  assign cmd_next_visit_o   = cmd_next_visit_q;
  assign mode_req_valid_o   = mode_valid_q;
  assign pulse_valid_o      = pulse_valid_q;

  always_comb begin
    mode_req_o         = '0;
    mode_req_o.channel = mode_channel_q;
    mode_req_o.hw_loop = mode_hw_loop_q;
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Request handshakes: valid held until ready
  assert property (commit_req_valid_o && !commit_req_ready_i |=> commit_req_valid_o);
  assert property (cmd_req_valid_o && !cmd_req_ready_i |=> cmd_req_valid_o);
  assert property (mode_req_valid_o && !mode_req_ready_i |=> mode_req_valid_o);
  assert property (pulse_valid_o && !pulse_ready_i |=> pulse_valid_o);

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
  assert property (wr_state_q != WrIdle |-> !wr_start_i);

  // Requests name an existing channel
  assert property (commit_req_valid_o |-> 32'(commit_channel_o) < NumChannels);
  assert property (cmd_req_valid_o |-> 32'(cmd_channel_o) < NumChannels);
  assert property (mode_req_valid_o |-> 32'(mode_req_o.channel) < NumChannels);
`endif

endmodule
