// Channel staging, commit and NCO command registers of the host interface
module mgb_host_stage #(
    parameter type commit_req_t = mgb_pkg::mgb_commit_req_t,
    parameter type cmd_req_t = mgb_pkg::mgb_cmd_req_t
) (
    input  logic                                                clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                                                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                write_i,
    input  mgb_host_pkg::target_e                               write_target_i,
    input  logic                    [                      2:0] write_word_i,
    input  logic                    [                     31:0] write_data_i,
    input  mgb_host_pkg::target_e                               read_target_i,
    input  logic                    [                      2:0] read_word_i,
    output logic                    [                     31:0] read_data_o,
    output logic                                                commit_invalid_o,
    input  mgb_pkg::mgb_commit_op_e                             commit_op_i,
    input  logic                    [mgb_pkg::ChannelWidth-1:0] commit_channel_i,
    input  logic                                                commit_start_i,
    output commit_req_t                                         commit_req_o,
    input  logic                    [mgb_pkg::ChannelWidth-1:0] cmd_channel_i,
    input  logic                                                cmd_next_visit_i,
    output cmd_req_t                                            cmd_req_o
);

  import mgb_pkg::*;
  import mgb_host_pkg::*;

  localparam int unsigned CfgUsedBits = SignalWidth + IntCountWidth + NumTaps * TapOffsetWidth +
      2 * LfsrWidth + CodeMemAddrWidth + ProfileWidth + 1;
  localparam logic [255:0] CfgUsedMask = {{(256 - CfgUsedBits) {1'b0}}, {CfgUsedBits{1'b1}}};

  logic [31:0] stage_cfg_q[8];
  mgb_track_t stage_track_q;
  logic [BlockIndexWidth-1:0] commit_block_q;
  logic [CarrierRateWidth-1:0] cmd_carrier_rate_q;
  logic [CodeRateWidth-1:0] cmd_code_rate_q;
  logic [BlockIndexWidth-1:0] cmd_block_q;

  // Staged commit
  mgb_chan_cfg_t stage_cfg;
  logic [NumTaps-1:0] tap_out_of_range;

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

  assign commit_invalid_o = stage_cfg.int_periods == '0 || stage_track_q.int_count == '0 ||
      stage_track_q.int_count > stage_cfg.int_periods || |tap_out_of_range;

  // Register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_cfg_q        <= '{default: '0};
      stage_track_q      <= '0;
      commit_block_q     <= '0;
      cmd_carrier_rate_q <= '0;
      cmd_code_rate_q    <= '0;
      cmd_block_q        <= '0;
    end else if (write_i) begin
      unique case (write_target_i)
        TgtStageCfg: stage_cfg_q[write_word_i] <= write_data_i & CfgUsedMask[32*write_word_i+:32];
        TgtStageCodeIndex: stage_track_q.code_index <= write_data_i[CodeIndexWidth-1:0];
        TgtStageCodeFrac: stage_track_q.code_frac <= write_data_i;
        TgtStageCodeRate: stage_track_q.code_rate <= write_data_i;
        TgtStageCarrierRate: stage_track_q.carrier_rate <= write_data_i;
        TgtStagePhaseLo: stage_track_q.carrier_phase[31:0] <= write_data_i;
        TgtStagePhaseHi: stage_track_q.carrier_phase[63:32] <= write_data_i;
        TgtStageLfsr1State: stage_track_q.lfsr1_state <= write_data_i;
        TgtStageLfsr2State: stage_track_q.lfsr2_state <= write_data_i;
        TgtStageLfsr1Count: stage_track_q.lfsr1_count <= write_data_i[LfsrCountWidth-1:0];
        TgtStageLfsr2Count: stage_track_q.lfsr2_count <= write_data_i[LfsrCountWidth-1:0];
        TgtStageIntCount: stage_track_q.int_count <= write_data_i[IntCountWidth-1:0];
        TgtStagePeriodIndex: stage_track_q.period_index <= write_data_i[PeriodIndexWidth-1:0];
        TgtCommitBlockLo: commit_block_q[31:0] <= write_data_i;
        TgtCommitBlockHi: commit_block_q[BlockIndexWidth-1:32] <= write_data_i[BlockHiWidth-1:0];
        TgtCmdCarrierRate: cmd_carrier_rate_q <= write_data_i;
        TgtCmdCodeRate: cmd_code_rate_q <= write_data_i;
        TgtCmdBlockLo: cmd_block_q[31:0] <= write_data_i;
        TgtCmdBlockHi: cmd_block_q[BlockIndexWidth-1:32] <= write_data_i[BlockHiWidth-1:0];
        default: ;
      endcase
    end
  end

  // Register reads
  always_comb begin
    read_data_o = '0;
    unique case (read_target_i)
      TgtStageCfg:         read_data_o = stage_cfg_q[read_word_i];
      TgtStageCodeIndex:   read_data_o = 32'(stage_track_q.code_index);
      TgtStageCodeFrac:    read_data_o = stage_track_q.code_frac;
      TgtStageCodeRate:    read_data_o = stage_track_q.code_rate;
      TgtStageCarrierRate: read_data_o = stage_track_q.carrier_rate;
      TgtStagePhaseLo:     read_data_o = stage_track_q.carrier_phase[31:0];
      TgtStagePhaseHi:     read_data_o = stage_track_q.carrier_phase[63:32];
      TgtStageLfsr1State:  read_data_o = stage_track_q.lfsr1_state;
      TgtStageLfsr2State:  read_data_o = stage_track_q.lfsr2_state;
      TgtStageLfsr1Count:  read_data_o = 32'(stage_track_q.lfsr1_count);
      TgtStageLfsr2Count:  read_data_o = 32'(stage_track_q.lfsr2_count);
      TgtStageIntCount:    read_data_o = 32'(stage_track_q.int_count);
      TgtStagePeriodIndex: read_data_o = 32'(stage_track_q.period_index);
      TgtCommitBlockLo:    read_data_o = commit_block_q[31:0];
      TgtCommitBlockHi:    read_data_o = 32'(commit_block_q[BlockIndexWidth-1:32]);
      TgtCmdCarrierRate:   read_data_o = cmd_carrier_rate_q;
      TgtCmdCodeRate:      read_data_o = cmd_code_rate_q;
      TgtCmdBlockLo:       read_data_o = cmd_block_q[31:0];
      TgtCmdBlockHi:       read_data_o = 32'(cmd_block_q[BlockIndexWidth-1:32]);
      default:             ;
    endcase
  end

  // Requests to the correlator
  always_comb begin
    commit_req_o         = '0;
    commit_req_o.op      = commit_op_i;
    commit_req_o.channel = commit_channel_i;
    commit_req_o.start   = commit_start_i;
    commit_req_o.target  = commit_block_q;
    commit_req_o.cfg     = stage_cfg;
    commit_req_o.track   = stage_track_q;
  end

  always_comb begin
    cmd_req_o              = '0;
    cmd_req_o.channel      = cmd_channel_i;
    cmd_req_o.carrier_rate = cmd_carrier_rate_q;
    cmd_req_o.code_rate    = cmd_code_rate_q;
    cmd_req_o.target       = cmd_block_q;
    cmd_req_o.next_visit   = cmd_next_visit_i;
  end

`ifndef SYNTHESIS
  // Reserved configuration bits are never stored
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_cfg.reserved == '0);
`endif

endmodule
