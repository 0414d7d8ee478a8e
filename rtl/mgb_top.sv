// Melbourne-GNSS engine top level
//
// Samples enter through the ingest, which packs them, crosses them into the
// core clock and keeps the four-block sample ring. The timebase tags each block
// with its measurement epoch, the correlator visits every enabled channel for
// each block with the code generator beside it, the loop engine closes the
// hardware loops on the dumps passing through it, and the record writer
// carries dumps, measurements and events to memory. The host interface holds
// the registers and stages commits, NCO commands and loop-mode changes.
//
// Acquisition engine
//
// The acquisition engine works beside the tracking path. It takes the
// ingest's word stream for its snapshot and the front-end restart to cancel
// a capture, reads the signal table, and reads memory codes through the code
// memory's acquisition port, where tracking keeps priority. Its registers
// are the host's window at 0x0B00, its events enter the record arbiter on
// port 1, its end-of-search pulse sets ACQ_DONE, and it counts towards IDLE.
// Snapshot dump records enter on port 2, which the arbiter serves only when
// ports 0 and 1 hold nothing, and the writer answers each of them back.
module mgb_top
  import mgb_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       fe_clk_i,
    input logic                       fe_rst_ni,
    input logic                       fe_valid_i,
    input logic [SampleCodeWidth-1:0] fe_i_i,
    input logic [SampleCodeWidth-1:0] fe_q_i,

    input  logic time_mark_i,
    output logic pulse_o,

    input  logic [15:0] s_axil_awaddr_i,
    input  logic [ 2:0] s_axil_awprot_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [15:0] s_axil_araddr_i,
    input  logic [ 2:0] s_axil_arprot_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,

    output logic [             3:0] m_axi_awid_o,
    output logic [MemAddrWidth-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic [             3:0] m_axi_awcache_o,
    output logic [             2:0] m_axi_awprot_o,
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [MemDataWidth-1:0] m_axi_wdata_o,
    output logic [             7:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    input  logic [             3:0] m_axi_bid_i,
    input  logic [             1:0] m_axi_bresp_i,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,

    output logic [3:0] irq_o
);

  localparam int unsigned NumChannels = Cfg.NumChannels;
  localparam int unsigned NumCommits = Cfg.NumCommits;
  localparam int unsigned NumSignals = Cfg.NumSignals;
  localparam int unsigned RecordPorts = 3;
  localparam int unsigned LoopRecordPort = 0;
  localparam int unsigned AcqRecordPort = 1;
  localparam int unsigned DumpRecordPort = 2;
  localparam int unsigned BurstCountWidth = $clog2(Cfg.MaxBursts + 1) + 1;

  // Resets, released synchronously. The ingest and the timebase synchronize
  // each domain's reset again inside. The front-end reset reaches both of them
  // through one synchronizer first, so they leave reset on the same edge and
  // agree on the first sample.
  logic core_rst_n;
  logic fe_rst_n;

  mgb_reset_sync u_core_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  mgb_reset_sync u_fe_reset_sync (
      .clk_i (fe_clk_i),
      .rst_ni(fe_rst_ni),
      .rst_no(fe_rst_n)
  );

  // Bus structs
  mgb_axil_req_t axil_req;
  mgb_axil_rsp_t axil_rsp;
  mgb_axi_req_t  axi_req;
  mgb_axi_rsp_t  axi_rsp;

  // The protection inputs carry nothing the engine uses.
  logic          unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  assign axil_req = '{
          awaddr: s_axil_awaddr_i,
          awvalid: s_axil_awvalid_i,
          wdata: s_axil_wdata_i,
          wstrb: s_axil_wstrb_i,
          wvalid: s_axil_wvalid_i,
          bready: s_axil_bready_i,
          araddr: s_axil_araddr_i,
          arvalid: s_axil_arvalid_i,
          rready: s_axil_rready_i
      };
  assign s_axil_awready_o = axil_rsp.awready;
  assign s_axil_wready_o = axil_rsp.wready;
  assign s_axil_bresp_o = axil_rsp.bresp;
  assign s_axil_bvalid_o = axil_rsp.bvalid;
  assign s_axil_arready_o = axil_rsp.arready;
  assign s_axil_rdata_o = axil_rsp.rdata;
  assign s_axil_rresp_o = axil_rsp.rresp;
  assign s_axil_rvalid_o = axil_rsp.rvalid;

  assign m_axi_awid_o = axi_req.awid;
  assign m_axi_awaddr_o = axi_req.awaddr;
  assign m_axi_awlen_o = axi_req.awlen;
  assign m_axi_awsize_o = axi_req.awsize;
  assign m_axi_awburst_o = axi_req.awburst;
  assign m_axi_awcache_o = axi_req.awcache;
  assign m_axi_awprot_o = axi_req.awprot;
  assign m_axi_awvalid_o = axi_req.awvalid;
  assign m_axi_wdata_o = axi_req.wdata;
  assign m_axi_wstrb_o = axi_req.wstrb;
  assign m_axi_wlast_o = axi_req.wlast;
  assign m_axi_wvalid_o = axi_req.wvalid;
  assign m_axi_bready_o = axi_req.bready;
  assign axi_rsp = '{
          awready: m_axi_awready_i,
          wready: m_axi_wready_i,
          bid: m_axi_bid_i,
          bresp: m_axi_bresp_i,
          bvalid: m_axi_bvalid_i
      };

  // Front-end index from the timebase to the packer
  logic              [SampleIndexWidth-1:0] fe_index;
  logic                                     fe_accept;

  // Blocks: ingest to timebase to correlator
  logic                                     block_valid;
  logic                                     block_ready;
  mgb_block_t                               block;
  logic                                     tag_valid;
  logic                                     tag_ready;
  mgb_block_tag_t                           tag;

  // Ring port and slot release
  logic                                     ring_req_valid;
  logic                                     ring_req_ready;
  mgb_ring_req_t                            ring_req;
  logic                                     ring_rsp_valid;
  mgb_ring_rsp_t                            ring_rsp;
  logic                                     release_valid;
  logic              [       SlotWidth-1:0] release_slot;

  // Word stream for the acquisition engine
  logic                                     word_valid;
  mgb_word_t                                word;

  // Ingest status
  logic                                     fifo_drop;
  logic                                     block_lost;
  logic                                     slot_busy;
  logic                                     fe_restart;
  logic                                     fe_running;
  logic              [SampleIndexWidth-1:0] sample_index;

  // Timebase control
  logic                                     pulse_valid;
  logic                                     pulse_ready;
  mgb_pulse_cfg_t                           pulse_cfg;
  logic                                     mark_valid;
  mgb_mark_t                                mark;
  logic                                     epoch_load;
  logic                                     epoch_stop;
  mgb_epoch_cfg_t                           epoch_cfg;
  logic                                     epoch_enabled;
  logic                                     epoch_cancelled;

  // Code generator
  mgb_signal_t       [      NumSignals-1:0] signals;
  logic                                     cg_load_valid;
  logic                                     cg_load_ready;
  mgb_cg_load_t                             cg_load;
  logic                                     cg_group_valid;
  logic                                     cg_group_ready;
  mgb_cg_group_t                            cg_group;
  logic                                     cg_store_valid;
  logic              [    ChannelWidth-1:0] cg_store_channel;
  mgb_code_ctx_t                            cg_store;
  logic                                     cm_req_valid;
  logic                                     cm_req_ready;
  mgb_cm_host_req_t                         cm_req;
  logic                                     cm_rsp_valid;
  mgb_cm_host_rsp_t                         cm_rsp;
  logic                                     cm_acq_req_valid;
  logic                                     cm_acq_req_ready;
  mgb_cm_acq_req_t                          cm_acq_req;
  logic                                     cm_acq_rsp_valid;
  mgb_cm_acq_rsp_t                          cm_acq_rsp;

  // Host requests to the correlator
  logic                                     commit_req_valid;
  logic                                     commit_req_ready;
  mgb_commit_req_t                          commit_req;
  logic                                     commit_rsp_valid;
  mgb_commit_rsp_t                          commit_rsp;
  logic                                     cmd_req_valid;
  logic                                     cmd_req_ready;
  mgb_cmd_req_t                             cmd_req;
  logic                                     cmd_rsp_valid;
  mgb_cmd_rsp_t                             cmd_rsp;
  logic                                     mode_req_valid;
  logic                                     mode_req_ready;
  mgb_mode_req_t                            mode_req;
  logic                                     mode_rsp_valid;
  mgb_mode_rsp_t                            mode_rsp;
  logic                                     corr_stop;
  logic                                     corr_stopped;
  logic                                     corr_busy;
  logic              [     NumChannels-1:0] chan_error_clear;
  mgb_chan_status_t  [     NumChannels-1:0] chan_status;
  logic              [     NumChannels-1:0] chan_enable;
  logic              [     NumChannels-1:0] chan_error;
  logic              [      NumCommits-1:0] commit_used;
  logic              [ BlockIndexWidth-1:0] block_index;
  logic                                     chan_error_irq;
  logic                                     corr_block_lost;

  // Loop engine
  logic                                     item_valid;
  logic                                     item_ready;
  mgb_loop_item_t                           item;
  mgb_loop_profile_t [     NumProfiles-1:0] profiles;
  logic                                     loop_rec_valid;
  logic                                     loop_rec_ready;
  mgb_rec_item_t                            loop_rec;
  logic                                     loop_idle;

  // Records
  logic              [     RecordPorts-1:0] arb_in_valid;
  logic              [     RecordPorts-1:0] arb_in_ready;
  mgb_rec_item_t     [     RecordPorts-1:0] arb_in_item;
  logic                                     rec_valid;
  logic                                     rec_ready;
  mgb_rec_item_t                            rec;
  mgb_ring_cfg_t     [        NumRings-1:0] ring_cfg;
  mgb_ring_status_t  [        NumRings-1:0] ring_status;
  logic              [        NumRings-1:0] ring_drops_clear;
  logic              [        NumRings-1:0] ring_advance;
  logic              [        NumRings-1:0] ring_halt;
  logic                                     record_drop;
  logic                                     queue_drop;
  logic                                     rec_idle;
  logic                                     record_path_idle;

  // Loop engine return path
  logic                                     loop_cmd_valid;
  mgb_loop_cmd_t                            loop_cmd;

  // Acquisition engine
  logic                                     acq_reg_req_valid;
  logic                                     acq_reg_req_ready;
  mgb_acq_reg_req_t                         acq_reg_req;
  logic                                     acq_reg_rsp_valid;
  mgb_acq_reg_rsp_t                         acq_reg_rsp;
  logic                                     acq_rec_valid;
  mgb_rec_item_t                            acq_rec;
  logic                                     dump_rec_valid;
  mgb_rec_item_t                            dump_rec;
  mgb_rec_answer_t                          snapshot_answer;
  logic                                     acq_done;
  logic                                     acq_idle;

  // Sample ingest
  mgb_ingest #(
      .Cfg(Cfg)
  ) u_ingest (
      .fe_clk_i        (fe_clk_i),
      .fe_rst_ni       (fe_rst_n),
      .fe_i_i          (fe_i_i),
      .fe_q_i          (fe_q_i),
      .fe_index_i      (fe_index),
      .fe_accept_i     (fe_accept),
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .block_valid_o   (block_valid),
      .block_ready_i   (block_ready),
      .block_o         (block),
      .ring_req_valid_i(ring_req_valid),
      .ring_req_ready_o(ring_req_ready),
      .ring_req_i      (ring_req),
      .ring_rsp_valid_o(ring_rsp_valid),
      .ring_rsp_o      (ring_rsp),
      .release_valid_i (release_valid),
      .release_slot_i  (release_slot),
      .word_valid_o    (word_valid),
      .word_o          (word),
      .fifo_drop_o     (fifo_drop),
      .block_lost_o    (block_lost),
      .slot_busy_o     (slot_busy),
      .fe_restart_o    (fe_restart),
      .fe_running_o    (fe_running),
      .sample_index_o  (sample_index)
  );

  // Timebase
  mgb_timebase #(
      .Cfg(Cfg)
  ) u_timebase (
      .fe_clk_i         (fe_clk_i),
      .fe_rst_ni        (fe_rst_n),
      .fe_valid_i       (fe_valid_i),
      .time_mark_i      (time_mark_i),
      .pulse_o          (pulse_o),
      .fe_index_o       (fe_index),
      .fe_accept_o      (fe_accept),
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mark_valid_o     (mark_valid),
      .mark_o           (mark),
      .pulse_valid_i    (pulse_valid),
      .pulse_ready_o    (pulse_ready),
      .pulse_cfg_i      (pulse_cfg),
      .epoch_load_i     (epoch_load),
      .epoch_stop_i     (epoch_stop),
      .epoch_cfg_i      (epoch_cfg),
      .epoch_enabled_o  (epoch_enabled),
      .epoch_cancelled_o(epoch_cancelled),
      .block_valid_i    (block_valid),
      .block_ready_o    (block_ready),
      .block_i          (block),
      .tag_valid_o      (tag_valid),
      .tag_ready_i      (tag_ready),
      .tag_o            (tag)
  );

  // Correlator and scheduler
  mgb_correlator #(
      .Cfg(Cfg)
  ) u_correlator (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .block_valid_i     (tag_valid),
      .block_ready_o     (tag_ready),
      .block_i           (tag),
      .ring_req_valid_o  (ring_req_valid),
      .ring_req_ready_i  (ring_req_ready),
      .ring_req_o        (ring_req),
      .ring_rsp_valid_i  (ring_rsp_valid),
      .ring_rsp_i        (ring_rsp),
      .release_valid_o   (release_valid),
      .release_slot_o    (release_slot),
      .cg_load_valid_o   (cg_load_valid),
      .cg_load_ready_i   (cg_load_ready),
      .cg_load_o         (cg_load),
      .cg_group_valid_i  (cg_group_valid),
      .cg_group_ready_o  (cg_group_ready),
      .cg_group_i        (cg_group),
      .cg_store_valid_i  (cg_store_valid),
      .cg_store_channel_i(cg_store_channel),
      .cg_store_i        (cg_store),
      .commit_req_valid_i(commit_req_valid),
      .commit_req_ready_o(commit_req_ready),
      .commit_req_i      (commit_req),
      .commit_rsp_valid_o(commit_rsp_valid),
      .commit_rsp_o      (commit_rsp),
      .cmd_req_valid_i   (cmd_req_valid),
      .cmd_req_ready_o   (cmd_req_ready),
      .cmd_req_i         (cmd_req),
      .cmd_rsp_valid_o   (cmd_rsp_valid),
      .cmd_rsp_o         (cmd_rsp),
      .mode_req_valid_i  (mode_req_valid),
      .mode_req_ready_o  (mode_req_ready),
      .mode_req_i        (mode_req),
      .mode_rsp_valid_o  (mode_rsp_valid),
      .mode_rsp_o        (mode_rsp),
      .stop_i            (corr_stop),
      .stopped_o         (corr_stopped),
      .busy_o            (corr_busy),
      .chan_error_clear_i(chan_error_clear),
      .chan_status_o     (chan_status),
      .chan_enable_o     (chan_enable),
      .chan_error_o      (chan_error),
      .commit_used_o     (commit_used),
      .block_index_o     (block_index),
      .chan_error_irq_o  (chan_error_irq),
      .block_lost_o      (corr_block_lost),
      .item_valid_o      (item_valid),
      .item_ready_i      (item_ready),
      .item_o            (item),
      .loop_cmd_valid_i  (loop_cmd_valid),
      .loop_cmd_i        (loop_cmd)
  );

  // Loop engine
  mgb_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .item_valid_i(item_valid),
      .item_ready_o(item_ready),
      .item_i      (item),
      .profiles_i  (profiles),
      .cmd_valid_o (loop_cmd_valid),
      .cmd_o       (loop_cmd),
      .rec_valid_o (loop_rec_valid),
      .rec_ready_i (loop_rec_ready),
      .rec_o       (loop_rec),
      .idle_o      (loop_idle)
  );

  // Acquisition engine
  mgb_acq #(
      .Cfg(Cfg)
  ) u_acq (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .word_valid_i   (word_valid),
      .word_i         (word),
      .fe_restart_i   (fe_restart),
      .signals_i      (signals),
      .cm_req_valid_o (cm_acq_req_valid),
      .cm_req_ready_i (cm_acq_req_ready),
      .cm_req_o       (cm_acq_req),
      .cm_rsp_valid_i (cm_acq_rsp_valid),
      .cm_rsp_i       (cm_acq_rsp),
      .reg_req_valid_i(acq_reg_req_valid),
      .reg_req_ready_o(acq_reg_req_ready),
      .reg_req_i      (acq_reg_req),
      .reg_rsp_valid_o(acq_reg_rsp_valid),
      .reg_rsp_o      (acq_reg_rsp),
      .rec_valid_o    (acq_rec_valid),
      .rec_ready_i    (arb_in_ready[AcqRecordPort]),
      .rec_o          (acq_rec),
      .dump_valid_o   (dump_rec_valid),
      .dump_ready_i   (arb_in_ready[DumpRecordPort]),
      .dump_o         (dump_rec),
      .dump_answer_i  (snapshot_answer),
      .done_o         (acq_done),
      .idle_o         (acq_idle)
  );

  // Record arbiter
  assign arb_in_valid[LoopRecordPort] = loop_rec_valid;
  assign arb_in_item[LoopRecordPort] = loop_rec;
  assign loop_rec_ready = arb_in_ready[LoopRecordPort];
  assign arb_in_valid[AcqRecordPort] = acq_rec_valid;
  assign arb_in_item[AcqRecordPort] = acq_rec;
  assign arb_in_valid[DumpRecordPort] = dump_rec_valid;
  assign arb_in_item[DumpRecordPort] = dump_rec;

  mgb_record_arb #(
      .NumPorts       (RecordPorts),
      .LowPriorityLast(1'b1),
      .item_t         (mgb_rec_item_t)
  ) u_record_arb (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .in_valid_i (arb_in_valid),
      .in_ready_o (arb_in_ready),
      .in_item_i  (arb_in_item),
      .out_valid_o(rec_valid),
      .out_ready_i(rec_ready),
      .out_item_o (rec)
  );

  // Code generator and code memory
  mgb_codegen #(
      .Cfg(Cfg)
  ) u_codegen (
      .clk_i              (clk_i),
      .rst_ni             (core_rst_n),
      .signals_i          (signals),
      .load_valid_i       (cg_load_valid),
      .load_ready_o       (cg_load_ready),
      .load_i             (cg_load),
      .group_valid_o      (cg_group_valid),
      .group_ready_i      (cg_group_ready),
      .group_o            (cg_group),
      .store_valid_o      (cg_store_valid),
      .store_channel_o    (cg_store_channel),
      .store_o            (cg_store),
      .cm_host_req_valid_i(cm_req_valid),
      .cm_host_req_ready_o(cm_req_ready),
      .cm_host_req_i      (cm_req),
      .cm_host_rsp_valid_o(cm_rsp_valid),
      .cm_host_rsp_o      (cm_rsp),
      .cm_acq_req_valid_i (cm_acq_req_valid),
      .cm_acq_req_ready_o (cm_acq_req_ready),
      .cm_acq_req_i       (cm_acq_req),
      .cm_acq_rsp_valid_o (cm_acq_rsp_valid),
      .cm_acq_rsp_o       (cm_acq_rsp)
  );

  // Host interface
  mgb_host #(
      .Cfg(Cfg)
  ) u_host (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .axil_req_i        (axil_req),
      .axil_rsp_o        (axil_rsp),
      .commit_req_valid_o(commit_req_valid),
      .commit_req_ready_i(commit_req_ready),
      .commit_req_o      (commit_req),
      .commit_rsp_valid_i(commit_rsp_valid),
      .commit_rsp_i      (commit_rsp),
      .cmd_req_valid_o   (cmd_req_valid),
      .cmd_req_ready_i   (cmd_req_ready),
      .cmd_req_o         (cmd_req),
      .cmd_rsp_valid_i   (cmd_rsp_valid),
      .cmd_rsp_i         (cmd_rsp),
      .mode_req_valid_o  (mode_req_valid),
      .mode_req_ready_i  (mode_req_ready),
      .mode_req_o        (mode_req),
      .mode_rsp_valid_i  (mode_rsp_valid),
      .mode_rsp_i        (mode_rsp),
      .profiles_o        (profiles),
      .stop_o            (corr_stop),
      .stopped_i         (corr_stopped),
      .corr_busy_i       (corr_busy),
      .chan_error_clear_o(chan_error_clear),
      .chan_status_i     (chan_status),
      .chan_enable_i     (chan_enable),
      .chan_error_i      (chan_error),
      .commit_used_i     (commit_used),
      .block_index_i     (block_index),
      .chan_error_irq_i  (chan_error_irq),
      .signals_o         (signals),
      .cm_req_valid_o    (cm_req_valid),
      .cm_req_ready_i    (cm_req_ready),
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
      .epoch_cancelled_i (epoch_cancelled),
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
      .rec_idle_i        (record_path_idle),
      .acq_req_valid_o   (acq_reg_req_valid),
      .acq_req_ready_i   (acq_reg_req_ready),
      .acq_req_o         (acq_reg_req),
      .acq_rsp_valid_i   (acq_reg_rsp_valid),
      .acq_rsp_i         (acq_reg_rsp),
      .acq_done_i        (acq_done),
      .acq_idle_i        (acq_idle),
      .irq_o             (irq_o)
  );

  // Record writer
  mgb_record #(
      .Cfg(Cfg)
  ) u_record (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .rec_valid_i       (rec_valid),
      .rec_ready_o       (rec_ready),
      .rec_i             (rec),
      .ring_cfg_i        (ring_cfg),
      .ring_status_o     (ring_status),
      .ring_drops_clear_i(ring_drops_clear),
      .ring_advance_o    (ring_advance),
      .ring_halt_o       (ring_halt),
      .record_drop_o     (record_drop),
      .queue_drop_o      (queue_drop),
      .snapshot_answer_o (snapshot_answer),
      .idle_o            (rec_idle),
      .stop_i            (corr_stop),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp)
  );

  // Records in the loop engine or the arbiter count as queued for IDLE
  assign record_path_idle = rec_idle && loop_idle && !loop_rec_valid && !rec_valid;

  // The host counts lost blocks from the ingest
  logic unused_block_lost;
  assign unused_block_lost = corr_block_lost;

  // The datapath and the code generator run whole blocks only
  if (Cfg.BlockWords != BlockGroups) begin : gen_block_check
    $error("mgb_top needs %0d words a block", BlockGroups);
  end

`ifndef SYNTHESIS
  // AXI4-Lite slave: responses held with a stable payload until taken
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(
      s_axil_bresp_o
  ));
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable(
      {s_axil_rdata_o, s_axil_rresp_o}
  ));

  // AXI4-Lite requests, as the interface requires of the host
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable(
      s_axil_awaddr_i
  ));
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i && $stable(
      {s_axil_wdata_i, s_axil_wstrb_i}
  ));
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable(
      s_axil_araddr_i
  ));

  // AXI4 master: address and data held with a stable payload until taken
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      {
        m_axi_awid_o,
        m_axi_awaddr_o,
        m_axi_awlen_o,
        m_axi_awsize_o,
        m_axi_awburst_o,
        m_axi_awcache_o,
        m_axi_awprot_o
      }
  ));
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ));

  // Burst accounting
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [7:0] w_beat_q;
  logic [BurstCountWidth-1:0] data_open_q;
  logic [BurstCountWidth-1:0] response_open_q;
  logic [BurstCountWidth-1:0] burst_open_q;

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire  = m_axi_bvalid_i && m_axi_bready_o;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      w_beat_q <= '0;
      data_open_q <= '0;
      response_open_q <= '0;
      burst_open_q <= '0;
    end else begin
      if (w_fire) begin
        w_beat_q <= m_axi_wlast_o ? '0 : w_beat_q + 1'b1;
      end
      // AW taken, last W beat not yet
      data_open_q <= data_open_q + BurstCountWidth'(aw_fire) -
          BurstCountWidth'(w_fire && m_axi_wlast_o);
      // last W beat taken, B not yet
      response_open_q <= response_open_q + BurstCountWidth'(w_fire && m_axi_wlast_o) -
          BurstCountWidth'(b_fire);
      // AW taken, B not yet
      burst_open_q <= burst_open_q + BurstCountWidth'(aw_fire) - BurstCountWidth'(b_fire);
    end
  end

  // WLAST on the last beat, and no W beat ahead of its AW
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   w_fire |-> m_axi_wlast_o == (w_beat_q == m_axi_awlen_o));
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   w_fire |-> data_open_q != '0 || aw_fire);

  // At most MaxBursts outstanding
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   burst_open_q <= BurstCountWidth'(Cfg.MaxBursts));

  // Every B answers a burst whose data has been sent, on the one ID in use
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
                   m_axi_bvalid_i |-> response_open_q != '0 && m_axi_bid_i == m_axi_awid_o);

  // Neither bus takes or offers a transfer while the logic behind it is in
  // reset, nor in the two cycles that the synchronized release takes
  logic bus_quiet;
  assign bus_quiet = !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o &&
      !s_axil_bvalid_o && !s_axil_rvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o &&
      !m_axi_bready_o;

  assert property (@(posedge clk_i) !rst_ni |-> bus_quiet);
  assert property (@(posedge clk_i) !rst_ni ##1 rst_ni |-> bus_quiet ##1 bus_quiet);
`endif

endmodule

