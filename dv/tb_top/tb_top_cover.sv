// Cover points of the top-level tests, bound into mgb_top

module tb_top_cover
  import mgb_pkg::*;
#(
    parameter int unsigned NumChannels = 64
) (
    input logic clk_i,
    input logic core_rst_n,

    // Code generator groups
    input logic          cg_group_valid,
    input logic          cg_group_ready,
    input mgb_cg_group_t cg_group,

    // Host requests and channel state
    input logic                   commit_req_valid,
    input logic                   commit_req_ready,
    input mgb_commit_req_t        commit_req,
    input logic [NumChannels-1:0] chan_enable,

    // Correlator dump, one visit's record kinds
    input logic        dump_start,
    input logic [11:0] dump_kinds,

    // Ingest and timebase
    input logic       block_valid,
    input logic       block_ready,
    input mgb_block_t block,
    input logic       fifo_drop,
    input logic       fe_restart,
    input logic       mark_valid,

    // Loop engine and records
    input logic          loop_cmd_valid,
    input mgb_loop_cmd_t loop_cmd,
    input logic          record_drop,
    input logic          queue_drop,

    // Ports
    input logic       m_axi_awvalid_o,
    input logic       m_axi_awready_i,
    input logic       m_axi_wvalid_o,
    input logic       m_axi_wready_i,
    input logic       s_axil_bvalid_o,
    input logic [1:0] s_axil_bresp_o,
    input logic       s_axil_rvalid_o,
    input logic [1:0] s_axil_rresp_o,

    // Acquisition engine
    input logic       acq_done,
    input logic       search_aborted,
    input logic [2:0] capture_outcome
);

  // Record kinds of the correlator dump, in the order of its kind list
  localparam int unsigned KindDump = 2;
  localparam int unsigned KindCommandApplied = 9;

  // Capture outcomes of the acquisition engine
  localparam logic [2:0] CaptureGap = 3'd2;
  localparam logic [2:0] CaptureLate = 3'd3;
  localparam logic [2:0] CaptureCancelled = 3'd4;
  localparam logic [2:0] CaptureRestart = 3'd5;
  localparam logic [2:0] CaptureOverrun = 3'd6;

  logic group_taken;
  logic tracking;

  assign group_taken = cg_group_valid && cg_group_ready;
  assign tracking = |chan_enable;

  // Corner cases of the tracking path
  cp_epoch_last_sample :
  cover property (@(posedge clk_i) disable iff (!core_rst_n)
      group_taken && cg_group.epoch && cg_group.last && (cg_group.epoch_lane == LaneWidth'(Lanes - 1)));

  cp_epoch_inside_group :
  cover property (@(posedge clk_i) disable iff (!core_rst_n)
      group_taken && cg_group.epoch && (cg_group.epoch_lane != '0));

  cp_rate_with_dump :
  cover property (@(posedge clk_i) disable iff (!core_rst_n)
      dump_start && dump_kinds[KindCommandApplied] && dump_kinds[KindDump]);

  cp_prn_reprogram :
  cover property (@(posedge clk_i) disable iff (!core_rst_n)
      commit_req_valid && commit_req_ready && (commit_req.op == CommitAdd) &&
      chan_enable[commit_req.channel]);

  cp_block_lost_tracking :
  cover property (@(posedge clk_i) disable iff (!core_rst_n)
      block_valid && block_ready && (block.kind == BlockLost) && tracking);

  cp_fifo_drop_tracking :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) fifo_drop && tracking);

  cp_fe_restart_tracking :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) fe_restart && tracking);

  // The synchronized core reset is asserted while channels track
  cp_core_reset_tracking :
  cover property (@(posedge clk_i) core_rst_n && tracking ##1 !core_rst_n);

  cp_all_channels_enabled :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) &chan_enable);

  cp_time_mark : cover property (@(posedge clk_i) disable iff (!core_rst_n) mark_valid);

  // Loops and records
  cp_hw_loop_command :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) loop_cmd_valid && loop_cmd.has_command);

  cp_record_drop : cover property (@(posedge clk_i) disable iff (!core_rst_n) record_drop);

  cp_queue_drop : cover property (@(posedge clk_i) disable iff (!core_rst_n) queue_drop);

  // Port back-pressure and errors
  cp_axi_aw_wait :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) m_axi_awvalid_o && !m_axi_awready_i);

  cp_axi_w_wait :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) m_axi_wvalid_o && !m_axi_wready_i);

  cp_axil_write_error :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) s_axil_bvalid_o && (s_axil_bresp_o != 2'b00));

  cp_axil_read_error :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) s_axil_rvalid_o && (s_axil_rresp_o != 2'b00));

  // Acquisition
  cp_acq_done : cover property (@(posedge clk_i) disable iff (!core_rst_n) acq_done);

  cp_acq_aborted : cover property (@(posedge clk_i) disable iff (!core_rst_n) search_aborted);

  cp_capture_gap :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) capture_outcome == CaptureGap);

  cp_capture_late :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) capture_outcome == CaptureLate);

  cp_capture_cancelled :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) capture_outcome == CaptureCancelled);

  cp_capture_restart :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) capture_outcome == CaptureRestart);

  cp_capture_overrun :
  cover property (@(posedge clk_i) disable iff (!core_rst_n) capture_outcome == CaptureOverrun);

endmodule

bind mgb_top tb_top_cover #(
    .NumChannels(NumChannels)
) u_cover (
    .clk_i           (clk_i),
    .core_rst_n      (core_rst_n),
    .cg_group_valid  (cg_group_valid),
    .cg_group_ready  (cg_group_ready),
    .cg_group        (cg_group),
    .commit_req_valid(commit_req_valid),
    .commit_req_ready(commit_req_ready),
    .commit_req      (commit_req),
    .chan_enable     (chan_enable),
    .dump_start      (u_correlator.u_dump.start),
    .dump_kinds      (u_correlator.u_dump.kinds),
    .block_valid     (block_valid),
    .block_ready     (block_ready),
    .block           (block),
    .fifo_drop       (fifo_drop),
    .fe_restart      (fe_restart),
    .mark_valid      (mark_valid),
    .loop_cmd_valid  (loop_cmd_valid),
    .loop_cmd        (loop_cmd),
    .record_drop     (record_drop),
    .queue_drop      (queue_drop),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .acq_done        (acq_done),
    .search_aborted  (u_acq.search_aborted),
    .capture_outcome (u_acq.capture_outcome)
);
