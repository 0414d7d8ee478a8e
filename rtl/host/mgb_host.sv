// Host interface: AXI4-Lite registers, channel staging and interrupts
//
// The slave channels sit in mgb_host_axil, which hands us one write and one
// read at a time. The write sequencer decodes a write in its first cycle and
// has the register groups apply it in the second; commits, commands,
// loop-mode changes, pulse settings and code-memory accesses then wait for
// their unit before the B response. A read is decoded in its first cycle and
// its data is selected in the second, so a read and a write taken in the same
// cycle always see the register value from before the write.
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

  // Global registers
  logic stop_q;
  logic [31:0] irq_status;
  logic [31:0] irq_enable_q;
  logic [31:0] sample_hi_q;
  logic [BlockHiWidth-1:0] block_hi_q;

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

  // Write sequencer
  logic wr_apply;
  target_e wr_target_q;
  logic commit_invalid;
  logic [31:0] epoch_period;
  logic [NumRings-1:0] ring_enable;
  mgb_commit_op_e commit_op;
  logic [ChannelWidth-1:0] commit_channel;
  logic commit_start;
  logic [ChannelWidth-1:0] cmd_channel;
  logic cmd_next_visit;

  mgb_host_write #(
      .Cfg         (Cfg),
      .commit_rsp_t(commit_rsp_t),
      .cmd_rsp_t   (cmd_rsp_t),
      .mode_req_t  (mode_req_t),
      .mode_rsp_t  (mode_rsp_t)
  ) u_write (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_start_i        (wr_start),
      .wr_addr_i         (wr_addr),
      .wr_data_i         (wr_data),
      .wr_strb_i         (wr_strb),
      .wr_done_o         (wr_done),
      .wr_resp_o         (wr_resp),
      .apply_o           (wr_apply),
      .target_o          (wr_target_q),
      .commit_invalid_i  (commit_invalid),
      .epoch_period_i    (epoch_period),
      .ring_enable_i     (ring_enable),
      .commit_req_valid_o(commit_req_valid_o),
      .commit_req_ready_i(commit_req_ready_i),
      .commit_op_o       (commit_op),
      .commit_channel_o  (commit_channel),
      .commit_start_o    (commit_start),
      .commit_rsp_valid_i(commit_rsp_valid_i),
      .commit_rsp_i      (commit_rsp_i),
      .cmd_req_valid_o   (cmd_req_valid_o),
      .cmd_req_ready_i   (cmd_req_ready_i),
      .cmd_channel_o     (cmd_channel),
      .cmd_next_visit_o  (cmd_next_visit),
      .cmd_rsp_valid_i   (cmd_rsp_valid_i),
      .cmd_rsp_i         (cmd_rsp_i),
      .mode_req_valid_o  (mode_req_valid_o),
      .mode_req_ready_i  (mode_req_ready_i),
      .mode_req_o        (mode_req_o),
      .mode_rsp_valid_i  (mode_rsp_valid_i),
      .mode_rsp_i        (mode_rsp_i),
      .pulse_valid_o     (pulse_valid_o),
      .pulse_ready_i     (pulse_ready_i),
      .cm_want_o         (wr_cm_want),
      .cm_done_i         (cm_rsp_write),
      .acq_want_o        (wr_acq_want),
      .acq_done_i        (acq_write_done),
      .acq_resp_i        (acq_write_resp)
  );

  // Read path state
  typedef enum logic [1:0] {
    RdIdle,
    RdSelect,
    RdCodeMem,
    RdAcq
  } rd_state_e;

  rd_state_e rd_state_q;
  target_e rd_target_q;

  // Staging, commit and command registers
  logic [31:0] rd_stage;

  mgb_host_stage #(
      .commit_req_t(commit_req_t),
      .cmd_req_t   (cmd_req_t)
  ) u_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_i         (wr_apply),
      .write_target_i  (wr_target_q),
      .write_word_i    (wr_addr[4:2]),
      .write_data_i    (wr_data),
      .read_target_i   (rd_target_q),
      .read_word_i     (rd_addr[4:2]),
      .read_data_o     (rd_stage),
      .commit_invalid_o(commit_invalid),
      .commit_op_i     (commit_op),
      .commit_channel_i(commit_channel),
      .commit_start_i  (commit_start),
      .commit_req_o    (commit_req_o),
      .cmd_channel_i   (cmd_channel),
      .cmd_next_visit_i(cmd_next_visit),
      .cmd_req_o       (cmd_req_o)
  );

  // Pulse and epoch registers
  logic [31:0] rd_time;

  mgb_host_time u_time (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (wr_apply),
      .write_target_i (wr_target_q),
      .write_data_i   (wr_data),
      .read_target_i  (rd_target_q),
      .read_data_o    (rd_time),
      .pulse_ready_i  (pulse_ready_i),
      .pulse_cfg_o    (pulse_cfg_o),
      .epoch_load_o   (epoch_load_o),
      .epoch_stop_o   (epoch_stop_o),
      .epoch_cfg_o    (epoch_cfg_o),
      .epoch_period_o (epoch_period),
      .epoch_enabled_i(epoch_enabled_i)
  );

  // Ring registers
  logic [31:0] rd_ring;

  mgb_host_rings u_rings (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (wr_apply),
      .write_ring_i (wr_target_q == TgtRing),
      .write_index_i(wr_addr[6:5]),
      .write_reg_i  ({wr_addr[4:2], 2'b00}),
      .write_data_i (wr_data),
      .read_ring_i  (rd_target_q == TgtRing),
      .read_index_i (rd_addr[6:5]),
      .read_reg_i   ({rd_addr[4:2], 2'b00}),
      .read_data_o  (rd_ring),
      .enable_o     (ring_enable),
      .ring_cfg_o   (ring_cfg_o),
      .ring_status_i(ring_status_i),
      .ring_halt_i  (ring_halt_i),
      .drops_clear_o(ring_drops_clear_o)
  );

  // Global register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q       <= 1'b0;
      irq_enable_q <= '0;
    end else begin
      if (wr_apply) begin
        unique case (wr_target_q)
          TgtCtrl: stop_q <= wr_data[CtrlStopBit];
          TgtIrqEnable: irq_enable_q <= wr_data & IrqUsedMask;
          default: ;
        endcase
      end
    end
  end

  assign stop_o = stop_q;

  // Channel flags and status
  logic [31:0] rd_channels;

  mgb_host_channels #(
      .NumChannels(NumChannels),
      .NumCommits (Cfg.NumCommits)
  ) u_channels (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (wr_apply),
      .write_target_i    (wr_target_q),
      .write_data_i      (wr_data),
      .capture_i         (rd_state_q == RdIdle && rd_start),
      .capture_channel_i (rd_addr[7:2]),
      .read_target_i     (rd_target_q),
      .read_data_o       (rd_channels),
      .chan_status_i     (chan_status_i),
      .chan_enable_i     (chan_enable_i),
      .chan_error_i      (chan_error_i),
      .commit_used_i     (commit_used_i),
      .chan_error_clear_o(chan_error_clear_o)
  );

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

  // Read path
  logic [31:0] rd_signal_q;
  logic [31:0] rd_profile_q;
  logic [31:0] rd_value;

  // Data selection
  always_comb begin
    rd_value = '0;
    unique case (rd_target_q)
      TgtId:            rd_value = MgbIdValue;
      TgtCtrl:          rd_value[CtrlStopBit] = stop_q;
      TgtStatus: begin
        rd_value[StatusIdleBit]      = stopped_i && !corr_busy_i && rec_idle_i && acq_idle_i;
        rd_value[StatusFeRunningBit] = fe_running_i;
        rd_value[StatusStoppedBit]   = stopped_i;
      end
      TgtIrqStatus:     rd_value = irq_status;
      TgtIrqEnable:     rd_value = irq_enable_q;
      TgtSampleIndexLo: rd_value = sample_index_i[31:0];
      TgtSampleIndexHi: rd_value = sample_hi_q;
      TgtBlockIndexLo:  rd_value = block_index_i[31:0];
      TgtBlockIndexHi:  rd_value = 32'(block_hi_q);
      TgtFifoDrops:     rd_value = fifo_drops;
      TgtBlocksLost:    rd_value = blocks_lost;
      TgtSlotBusy:      rd_value = slot_busy;
      TgtMarkOverruns:  rd_value = mark_overruns;
      TgtQueueDrops:    rd_value = queue_drops;
      TgtMarkIndexLo:   rd_value = mark_index[31:0];
      TgtMarkIndexHi:   rd_value = mark_index[63:32];
      TgtMarkCount:     rd_value = mark_count;
      TgtSignal:        rd_value = rd_signal_q;
      TgtProfile:       rd_value = rd_profile_q;
      default:          rd_value = rd_stage | rd_time | rd_ring | rd_channels;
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
      rd_state_q   <= RdIdle;
      rd_target_q  <= TgtNone;
      rd_signal_q  <= '0;
      rd_profile_q <= '0;
      sample_hi_q  <= '0;
      block_hi_q   <= '0;
    end else begin
      unique case (rd_state_q)
        RdIdle: begin
          if (rd_start) begin
            rd_state_q   <= RdSelect;
            rd_target_q  <= decode(rd_addr[15:2], NumChannels, NumSignals, CodeMemHostWords);
            rd_signal_q  <= rd_signal;
            rd_profile_q <= rd_profile;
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

  // Request payloads stay stable until taken
  assert property (commit_req_valid_o && !commit_req_ready_i |=> $stable(commit_req_o));
  assert property (cmd_req_valid_o && !cmd_req_ready_i |=> $stable(cmd_req_o));
  assert property (mode_req_valid_o && !mode_req_ready_i |=> $stable(mode_req_o));
  assert property (pulse_valid_o && !pulse_ready_i |=> $stable(pulse_cfg_o));
  assert property (rd_state_q != RdIdle |-> !rd_start);

  // Host-side commit checks hold for every commit sent
  assert property (commit_req_valid_o && commit_req_o.op == CommitAdd |->
                   commit_req_o.cfg.int_periods != '0 && commit_req_o.track.int_count != '0 &&
                   commit_req_o.track.int_count <= commit_req_o.cfg.int_periods);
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
