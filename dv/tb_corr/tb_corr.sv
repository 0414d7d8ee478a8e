// Correlator and code generator unit testbench

`timescale 1ns / 100ps

module tb_corr;
  import mgb_pkg::*;
  import mgb_model_pkg::*;

  // The reduced build tests the layout's correlator, which has its own
  // configuration, and checks at time 0 that it matches this one
`ifdef TB_CORR_REDUCED
  localparam mgb_cfg_t Cfg = '{
      NumChannels: 16,
      NumCommits: 2,
      RingSlots: MgbDefaultCfg.RingSlots,
      CdcDepth: MgbDefaultCfg.CdcDepth,
      RecordQueueDepth: MgbDefaultCfg.RecordQueueDepth,
      MaxBursts: MgbDefaultCfg.MaxBursts,
      CodeMemWords: MgbDefaultCfg.CodeMemWords,
      NumSignals: MgbDefaultCfg.NumSignals,
      BlockWords: MgbDefaultCfg.BlockWords
  };
  `define TB_CORR_CORE u_reduced.u_correlator
`else
  localparam mgb_cfg_t Cfg = MgbDefaultCfg;
  `define TB_CORR_CORE u_correlator
`endif
  localparam int Channels = Cfg.NumChannels;
  localparam int Signals = Cfg.NumSignals;
  localparam int Commits = Cfg.NumCommits;
  localparam int CycleBudget = 5200;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Block stream
  logic block_valid = 1'b0;
  logic block_ready;
  mgb_block_tag_t block_tag = '0;

  // Sample ring
  logic ring_req_valid;
  logic ring_req_ready = 1'b0;
  mgb_ring_req_t ring_req;
  logic ring_rsp_valid = 1'b0;
  mgb_ring_rsp_t ring_rsp = '0;
  logic release_valid;
  logic [SlotWidth-1:0] release_slot;

  // Code generator
  logic cg_load_valid;
  logic cg_load_ready;
  mgb_cg_load_t cg_load;
  logic cg_group_valid;
  logic cg_group_ready;
  mgb_cg_group_t cg_group;
  logic cg_store_valid;
  logic [ChannelWidth-1:0] cg_store_channel;
  mgb_code_ctx_t cg_store;
  mgb_signal_t [Signals-1:0] signals = '0;
  logic cm_host_req_valid = 1'b0;
  logic cm_host_req_ready;
  mgb_cm_host_req_t cm_host_req = '0;
  logic cm_host_rsp_valid;
  mgb_cm_host_rsp_t cm_host_rsp;
  logic cm_acq_req_ready;
  logic cm_acq_rsp_valid;
  mgb_cm_acq_rsp_t cm_acq_rsp;

  // Host requests
  logic commit_req_valid = 1'b0;
  logic commit_req_ready;
  mgb_commit_req_t commit_req = '0;
  logic commit_rsp_valid;
  mgb_commit_rsp_t commit_rsp;
  logic cmd_req_valid = 1'b0;
  logic cmd_req_ready;
  mgb_cmd_req_t cmd_req = '0;
  logic cmd_rsp_valid;
  mgb_cmd_rsp_t cmd_rsp;
  logic stop = 1'b0;
  logic stopped;
  logic busy;
  logic [Channels-1:0] chan_error_clear = '0;
  mgb_chan_status_t [Channels-1:0] chan_status;
  logic [Channels-1:0] chan_enable;
  logic [Channels-1:0] chan_error;
  logic [Commits-1:0] commit_used;
  logic [BlockIndexWidth-1:0] block_index;
  logic chan_error_irq;
  logic block_lost;

  // Loop-mode requests
  logic mode_req_valid = 1'b0;
  logic mode_req_ready;
  mgb_mode_req_t mode_req = '0;
  logic mode_rsp_valid;
  mgb_mode_rsp_t mode_rsp;

  // Items toward the loop engine, taken by the harness at the loop engine's rates
  logic item_valid;
  logic item_ready = 1'b0;
  mgb_loop_item_t item;
  logic loop_cmd_valid = 1'b0;
  mgb_loop_cmd_t loop_cmd = '0;

  // Records are the record items taken
  logic rec_valid;
  mgb_rec_item_t rec;
  assign rec_valid = item_valid && item_ready && item.kind == LoopItemRecord;
  assign rec = item.rec;

`ifdef TB_CORR_REDUCED
  mgb_correlator_reduced u_reduced (
`else
  mgb_correlator #(
      .Cfg(Cfg)
  ) u_correlator (
`endif
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .block_valid_i     (block_valid),
      .block_ready_o     (block_ready),
      .block_i           (block_tag),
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
      .stop_i            (stop),
      .stopped_o         (stopped),
      .busy_o            (busy),
      .chan_error_clear_i(chan_error_clear),
      .chan_status_o     (chan_status),
      .chan_enable_o     (chan_enable),
      .chan_error_o      (chan_error),
      .commit_used_o     (commit_used),
      .block_index_o     (block_index),
      .chan_error_irq_o  (chan_error_irq),
      .block_lost_o      (block_lost),
      .item_valid_o      (item_valid),
      .item_ready_i      (item_ready),
      .item_o            (item),
      .loop_cmd_valid_i  (loop_cmd_valid),
      .loop_cmd_i        (loop_cmd)
  );

  mgb_codegen #(
      .Cfg(Cfg)
  ) u_codegen (
      .clk_i              (clk),
      .rst_ni             (rst_n),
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
      .cm_host_req_valid_i(cm_host_req_valid),
      .cm_host_req_ready_o(cm_host_req_ready),
      .cm_host_req_i      (cm_host_req),
      .cm_host_rsp_valid_o(cm_host_rsp_valid),
      .cm_host_rsp_o      (cm_host_rsp),
      .cm_acq_req_valid_i (1'b0),
      .cm_acq_req_ready_o (cm_acq_req_ready),
      .cm_acq_req_i       ('0),
      .cm_acq_rsp_valid_o (cm_acq_rsp_valid),
      .cm_acq_rsp_o       (cm_acq_rsp)
  );

`ifdef TB_CORR_REDUCED
  initial begin
    if (u_reduced.Cfg != Cfg) $fatal(1, "tb_corr: the reduced correlator's configuration differs");
  end

`endif
  `include "tb_corr_harness.svh"

  // Drivers, checker and tests live in a class, so each becomes its own function
  class tb_env;
    `include "tb_corr_env.svh"
    `include "tb_corr_tests.svh"
  endclass

  tb_env env = new();

  `include "tb_corr_monitors.svh"

  initial env.main();

endmodule
