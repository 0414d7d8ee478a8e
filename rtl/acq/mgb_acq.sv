// FFT acquisition engine
//
// Captures a decimated 4 ms snapshot from the ingest word stream and
// searches it code by code, or one long code segment by segment. Every
// frame, replica or signal, passes the forward FFT; replica spectra go to
// the code-spectrum RAM, and signal spectra are multiplied by them and go
// on through the inverse FFT to the noncoherent sums and the peak tracker.
// Results go to registers and to the event ring. A dump copies the
// snapshot to the snapshot ring through its own record port.
module mgb_acq
  import mgb_pkg::*;
  import mgb_acq_pkg::*;
  import mgb_acq_fft_pkg::*;
#(
    parameter mgb_pkg::mgb_cfg_t Cfg          = mgb_pkg::MgbDefaultCfg,
    parameter type               word_t       = mgb_pkg::mgb_word_t,
    parameter type               signal_t     = mgb_pkg::mgb_signal_t,
    parameter type               cm_acq_req_t = mgb_pkg::mgb_cm_acq_req_t,
    parameter type               cm_acq_rsp_t = mgb_pkg::mgb_cm_acq_rsp_t,
    parameter type               reg_req_t    = mgb_pkg::mgb_acq_reg_req_t,
    parameter type               reg_rsp_t    = mgb_pkg::mgb_acq_reg_rsp_t,
    parameter type               rec_item_t   = mgb_pkg::mgb_rec_item_t,
    parameter type               answer_t     = mgb_pkg::mgb_rec_answer_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  word_valid_i,
    input word_t word_i,
    input logic  fe_restart_i,

    input signal_t [Cfg.NumSignals-1:0] signals_i,

    output logic        cm_req_valid_o,
    input  logic        cm_req_ready_i,
    output cm_acq_req_t cm_req_o,
    input  logic        cm_rsp_valid_i,
    input  cm_acq_rsp_t cm_rsp_i,

    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    output reg_rsp_t reg_rsp_o,

    output logic      rec_valid_o,
    input  logic      rec_ready_i,
    output rec_item_t rec_o,

    output logic      dump_valid_o,
    input  logic      dump_ready_i,
    output rec_item_t dump_o,
    input  answer_t   dump_answer_i,

    output logic done_o,
    output logic idle_o
);

  localparam int unsigned TagDepth = 4;
  localparam int unsigned TagLevelWidth = $clog2(TagDepth + 1);

  // Registers
  logic arm;
  logic cancel;
  logic dump_start;
  logic dumping;
  mgb_acq_capture_cfg_t capture_cfg;
  logic capture_armed;
  logic capture_running;
  logic snapshot_valid;
  mgb_capture_outcome_e capture_outcome;
  logic [BlockIndexWidth-1:0] snapshot_block;
  logic search_start;
  logic search_abort;
  mgb_acq_search_cfg_t search_cfg;
  logic search_busy;
  logic search_end;
  logic search_aborted;
  logic [CodeCountWidth-1:0] codes_done;
  logic [31:0] search_cycles;
  logic [CodeNumberWidth-1:0] code_index;
  mgb_acq_code_t code;
  logic [CodeSignalWidth-1:0] first_signal;
  logic [CodeIndexWidth-1:0] start_length;
  logic result_valid;
  logic [CodeNumberWidth-1:0] result_code;
  mgb_acq_result_t result;

  mgb_acq_regs #(
      .reg_req_t    (reg_req_t),
      .reg_rsp_t    (reg_rsp_t),
      .capture_cfg_t(mgb_acq_capture_cfg_t),
      .search_cfg_t (mgb_acq_search_cfg_t),
      .code_t       (mgb_acq_code_t),
      .result_t     (mgb_acq_result_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_req_valid_i  (reg_req_valid_i),
      .reg_req_ready_o  (reg_req_ready_o),
      .reg_req_i        (reg_req_i),
      .reg_rsp_valid_o  (reg_rsp_valid_o),
      .reg_rsp_o        (reg_rsp_o),
      .arm_o            (arm),
      .cancel_o         (cancel),
      .dump_o           (dump_start),
      .capture_cfg_o    (capture_cfg),
      .capture_armed_i  (capture_armed),
      .capture_running_i(capture_running),
      .snapshot_valid_i (snapshot_valid),
      .capture_outcome_i(capture_outcome),
      .snapshot_block_i (snapshot_block),
      .dumping_i        (dumping),
      .start_o          (search_start),
      .abort_o          (search_abort),
      .search_cfg_o     (search_cfg),
      .search_busy_i    (search_busy),
      .search_end_i     (search_end),
      .search_aborted_i (search_aborted),
      .codes_done_i     (codes_done),
      .cycles_i         (search_cycles),
      .code_index_i     (code_index),
      .code_o           (code),
      .first_signal_o   (first_signal),
      .first_mem_code_i (signals_i[first_signal].mem_code),
      .first_length_i   (signals_i[first_signal].code_length),
      .start_length_o   (start_length),
      .result_valid_i   (result_valid),
      .result_code_i    (result_code),
      .result_i         (result)
  );

  // Capture
  logic capture_ram_req;
  logic [SnapshotAddrWidth-1:0] capture_ram_addr;
  logic [SnapshotWordWidth-1:0] capture_ram_wdata;
  logic capture_event_valid;
  logic capture_event_ready;
  logic [7:0] capture_event_code;
  logic [7:0] capture_event_flags;
  logic [BlockIndexWidth-1:0] capture_event_block;
  logic [63:0] capture_event_detail;

  mgb_acq_capture #(
      .word_t(word_t),
      .cfg_t (mgb_acq_capture_cfg_t)
  ) u_capture (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .word_valid_i    (word_valid_i),
      .word_i          (word_i),
      .fe_restart_i    (fe_restart_i),
      .arm_i           (arm),
      .cfg_i           (capture_cfg),
      .cancel_i        (cancel),
      .armed_o         (capture_armed),
      .running_o       (capture_running),
      .snapshot_valid_o(snapshot_valid),
      .outcome_o       (capture_outcome),
      .snapshot_block_o(snapshot_block),
      .ram_req_o       (capture_ram_req),
      .ram_addr_o      (capture_ram_addr),
      .ram_wdata_o     (capture_ram_wdata),
      .event_valid_o   (capture_event_valid),
      .event_ready_i   (capture_event_ready),
      .event_code_o    (capture_event_code),
      .event_flags_o   (capture_event_flags),
      .event_block_o   (capture_event_block),
      .event_detail_o  (capture_event_detail)
  );

  // Snapshot RAM, written by the capture and read by the mixer or the dump,
  // one at a time
  logic mixer_ram_req;
  logic [SnapshotAddrWidth-1:0] mixer_ram_addr;
  logic dump_ram_req;
  logic [SnapshotAddrWidth-1:0] dump_ram_addr;
  logic [SnapshotAddrWidth-1:0] snapshot_addr;
  logic [SnapshotWordWidth-1:0] snapshot_rdata;

  always_comb begin
    snapshot_addr = mixer_ram_addr;
    if (capture_ram_req) begin
      snapshot_addr = capture_ram_addr;
    end else if (dump_ram_req) begin
      snapshot_addr = dump_ram_addr;
    end
  end

  mgb_ram_sp #(
      .Words(SnapshotWords),
      .Width(SnapshotWordWidth)
  ) u_snapshot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (capture_ram_req || mixer_ram_req || dump_ram_req),
      .we_i   (capture_ram_req),
      .addr_i (snapshot_addr),
      .wdata_i(capture_ram_wdata),
      .rdata_o(snapshot_rdata)
  );

  // Snapshot dump
  logic dump_event_valid;
  logic dump_event_ready;
  logic [63:0] dump_event_detail;

  mgb_acq_dump #(
      .rec_item_t(rec_item_t),
      .answer_t  (answer_t)
  ) u_dump (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (dump_start),
      .dumping_o     (dumping),
      .ram_req_o     (dump_ram_req),
      .ram_addr_o    (dump_ram_addr),
      .ram_rdata_i   (snapshot_rdata),
      .rec_valid_o   (dump_valid_o),
      .rec_ready_i   (dump_ready_i),
      .rec_o         (dump_o),
      .answer_i      (dump_answer_i),
      .event_valid_o (dump_event_valid),
      .event_ready_i (dump_event_ready),
      .event_detail_o(dump_event_detail)
  );

  // Sequencer
  logic replica_setup;
  logic [CodeRateWidth-1:0] replica_rate;
  logic [DecimationWidth-1:0] replica_decimation;
  logic replica_ready;
  logic [CodeFracWidth-1:0] replica_step;
  logic replica_prepare;
  signal_t replica_signal;
  mgb_acq_code_t replica_code;
  logic replica_segmented;
  logic [CodeIndexWidth-1:0] replica_index;
  logic [CodeFracWidth-1:0] replica_frac;
  logic replica_prepared;
  logic replica_start;
  logic replica_idle;
  logic mixer_cmd_valid;
  logic mixer_cmd_ready;
  logic [MixerPhaseWidth-1:0] mixer_frequency;
  logic [AcqBlockWidth-1:0] mixer_block;
  logic mixer_idle;
  logic tag_push;
  mgb_acq_tag_t tag_in;
  logic replica_done;
  logic signal_done;
  logic pipeline_idle;

  mgb_acq_seq #(
      .Cfg         (Cfg),
      .signal_t    (signal_t),
      .code_t      (mgb_acq_code_t),
      .search_cfg_t(mgb_acq_search_cfg_t),
      .tag_t       (mgb_acq_tag_t)
  ) u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (search_start),
      .abort_i             (search_abort),
      .cfg_i               (search_cfg),
      .signals_i           (signals_i),
      .start_length_i      (start_length),
      .code_index_o        (code_index),
      .code_i              (code),
      .replica_setup_o     (replica_setup),
      .replica_rate_o      (replica_rate),
      .replica_decimation_o(replica_decimation),
      .replica_ready_i     (replica_ready),
      .replica_step_i      (replica_step),
      .replica_prepare_o   (replica_prepare),
      .replica_signal_o    (replica_signal),
      .replica_code_o      (replica_code),
      .replica_segmented_o (replica_segmented),
      .replica_index_o     (replica_index),
      .replica_frac_o      (replica_frac),
      .replica_prepared_i  (replica_prepared),
      .replica_start_o     (replica_start),
      .replica_idle_i      (replica_idle),
      .mixer_valid_o       (mixer_cmd_valid),
      .mixer_ready_i       (mixer_cmd_ready),
      .mixer_frequency_o   (mixer_frequency),
      .mixer_block_o       (mixer_block),
      .mixer_idle_i        (mixer_idle),
      .tag_valid_o         (tag_push),
      .tag_o               (tag_in),
      .replica_done_i      (replica_done),
      .signal_done_i       (signal_done),
      .pipeline_idle_i     (pipeline_idle),
      .result_valid_i      (result_valid),
      .busy_o              (search_busy),
      .end_o               (search_end),
      .aborted_o           (search_aborted),
      .codes_done_o        (codes_done),
      .cycles_o            (search_cycles)
  );

  // Frame sources
  logic mixer_valid;
  mgb_fft_req_t mixer_point;
  logic replica_valid;
  mgb_fft_req_t replica_point;

  mgb_acq_mixer #(
      .req_t(mgb_fft_req_t)
  ) u_mixer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (mixer_cmd_valid),
      .cmd_ready_o    (mixer_cmd_ready),
      .cmd_frequency_i(mixer_frequency),
      .cmd_block_i    (mixer_block),
      .abort_i        (search_abort),
      .ram_req_o      (mixer_ram_req),
      .ram_addr_o     (mixer_ram_addr),
      .ram_rdata_i    (snapshot_rdata),
      .out_valid_o    (mixer_valid),
      .out_o          (mixer_point),
      .idle_o         (mixer_idle)
  );

  mgb_acq_replica #(
      .signal_t    (signal_t),
      .code_t      (mgb_acq_code_t),
      .cm_acq_req_t(cm_acq_req_t),
      .cm_acq_rsp_t(cm_acq_rsp_t),
      .req_t       (mgb_fft_req_t)
  ) u_replica (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .setup_i       (replica_setup),
      .rate_i        (replica_rate),
      .decimation_i  (replica_decimation),
      .ready_o       (replica_ready),
      .step_o        (replica_step),
      .prepare_i     (replica_prepare),
      .signal_i      (replica_signal),
      .code_i        (replica_code),
      .segmented_i   (replica_segmented),
      .start_index_i (replica_index),
      .start_frac_i  (replica_frac),
      .prepared_o    (replica_prepared),
      .start_i       (replica_start),
      .abort_i       (search_abort),
      .cm_req_valid_o(cm_req_valid_o),
      .cm_req_ready_i(cm_req_ready_i),
      .cm_req_o      (cm_req_o),
      .cm_rsp_valid_i(cm_rsp_valid_i),
      .cm_rsp_i      (cm_rsp_i),
      .out_valid_o   (replica_valid),
      .out_o         (replica_point),
      .idle_o        (replica_idle)
  );

  // Forward FFT and its tag queue
  logic forward_in_valid;
  mgb_fft_req_t forward_in;
  logic forward_out_valid;
  mgb_fft_rsp_t forward_out;
  logic forward_tag_valid;
  logic forward_tag_ready;
  mgb_acq_tag_t forward_tag;
  logic [TagLevelWidth-1:0] forward_tag_level;

  assign forward_in_valid = mixer_valid || replica_valid;
  assign forward_in = mixer_valid ? mixer_point : replica_point;

  mgb_acq_fft #(
      .Inverse(1'b0),
      .req_t  (mgb_fft_req_t),
      .rsp_t  (mgb_fft_rsp_t)
  ) u_forward (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (forward_in_valid),
      .in_i       (forward_in),
      .out_valid_o(forward_out_valid),
      .out_o      (forward_out)
  );

  mgb_fifo #(
      .data_t(mgb_acq_tag_t),
      .Depth (TagDepth)
  ) u_forward_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tag_push),
      .in_ready_o (forward_tag_ready),
      .in_data_i  (tag_in),
      .out_valid_o(forward_tag_valid),
      .out_ready_i(forward_out_valid && forward_out.first),
      .out_data_o (forward_tag),
      .level_o    (forward_tag_level)
  );

  // Code multiply
  logic product_valid;
  mgb_fft_req_t product_point;
  mgb_acq_tag_t product_tag;
  logic code_overflow_valid;
  logic code_overflow;
  logic product_idle;

  mgb_acq_product #(
      .req_t(mgb_fft_req_t),
      .rsp_t(mgb_fft_rsp_t),
      .tag_t(mgb_acq_tag_t)
  ) u_product (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .in_valid_i           (forward_out_valid),
      .in_i                 (forward_out),
      .tag_i                (forward_tag),
      .out_valid_o          (product_valid),
      .out_o                (product_point),
      .tag_o                (product_tag),
      .replica_done_o       (replica_done),
      .code_overflow_valid_o(code_overflow_valid),
      .code_overflow_o      (code_overflow),
      .idle_o               (product_idle)
  );

  // Inverse FFT and its tag queue
  logic inverse_out_valid;
  mgb_fft_rsp_t inverse_out;
  logic inverse_tag_valid;
  logic inverse_tag_ready;
  mgb_acq_tag_t inverse_tag;
  logic [TagLevelWidth-1:0] inverse_tag_level;

  mgb_acq_fft #(
      .Inverse(1'b1),
      .req_t  (mgb_fft_req_t),
      .rsp_t  (mgb_fft_rsp_t)
  ) u_inverse (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (product_valid),
      .in_i       (product_point),
      .out_valid_o(inverse_out_valid),
      .out_o      (inverse_out)
  );

  mgb_fifo #(
      .data_t(mgb_acq_tag_t),
      .Depth (TagDepth)
  ) u_inverse_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (product_valid && product_point.first),
      .in_ready_o (inverse_tag_ready),
      .in_data_i  (product_tag),
      .out_valid_o(inverse_tag_valid),
      .out_ready_i(inverse_out_valid && inverse_out.first),
      .out_data_o (inverse_tag),
      .level_o    (inverse_tag_level)
  );

  // Sums and peaks
  logic cell_valid;
  mgb_acq_cell_t cell_data;
  logic inverse_overflow;
  logic sums_idle;
  logic peaks_idle;

  mgb_acq_sums #(
      .rsp_t (mgb_fft_rsp_t),
      .tag_t (mgb_acq_tag_t),
      .cell_t(mgb_acq_cell_t)
  ) u_sums (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (inverse_out_valid),
      .in_i        (inverse_out),
      .tag_i       (inverse_tag),
      .cell_valid_o(cell_valid),
      .cell_o      (cell_data),
      .frame_done_o(signal_done),
      .overflow_o  (inverse_overflow),
      .idle_o      (sums_idle)
  );

  mgb_acq_peaks #(
      .cell_t  (mgb_acq_cell_t),
      .peak_t  (mgb_acq_peak_t),
      .result_t(mgb_acq_result_t)
  ) u_peaks (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_valid_i      (cell_valid),
      .cell_i            (cell_data),
      .code_overflow_i   (code_overflow),
      .inverse_overflow_i(inverse_overflow),
      .abort_i           (search_abort),
      .result_valid_o    (result_valid),
      .result_code_o     (result_code),
      .result_o          (result),
      .idle_o            (peaks_idle)
  );

  // Event records: code results, the end of a search and capture events
  logic result_pending_q;
  mgb_record_t result_record_q;
  logic end_pending_q;
  mgb_record_t end_record_q;
  mgb_record_t result_record;
  mgb_record_t end_record;
  mgb_record_t capture_record;
  mgb_record_t dump_record;

  function automatic mgb_record_t acq_event(input logic [7:0] event_code, input logic [7:0] flags,
                                            input logic [BlockIndexWidth-1:0] block,
                                            input logic [63:0] detail);
    mgb_record_t record;
    record = '0;
    record.header.rec_type = RecEvent;
    record.header.flags = flags;
    record.beat1 = 64'(block);
    record.beat2 = 64'(event_code);
    record.beat3 = detail;
    acq_event = record;
  endfunction

  always_comb begin
    result_record = acq_event(
      EvAcqResult,
      8'd0,
      snapshot_block,
      {
        result.noise, 15'd0, result.overflow, 5'd0, result.count, 3'd0, result_code
      }
    );
    result_record.beat4 = {10'd0, result.peaks[0].bin, result.peaks[0].lag, result.peaks[0].value};
    result_record.beat5 = {10'd0, result.peaks[1].bin, result.peaks[1].lag, result.peaks[1].value};
    result_record.beat6 = {10'd0, result.peaks[2].bin, result.peaks[2].lag, result.peaks[2].value};
    result_record.beat7 = {10'd0, result.peaks[3].bin, result.peaks[3].lag, result.peaks[3].value};
    end_record =
        acq_event(EvAcqSearchEnd, 8'd0, snapshot_block, {55'd0, search_aborted, 2'd0, codes_done});
    end_record.beat4 = 64'(search_cycles);
    capture_record = acq_event(capture_event_code, capture_event_flags, capture_event_block,
                               capture_event_detail);
    dump_record = acq_event(EvSnapshotDumped, 8'd0, snapshot_block, dump_event_detail);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_pending_q <= 1'b0;
      result_record_q  <= '0;
      end_pending_q    <= 1'b0;
      end_record_q     <= '0;
    end else begin
      if (rec_ready_i && result_pending_q) begin
        result_pending_q <= 1'b0;
      end
      if (rec_ready_i && !result_pending_q && end_pending_q) begin
        end_pending_q <= 1'b0;
      end
      if (result_valid) begin
        result_pending_q <= 1'b1;
        result_record_q  <= result_record;
      end
      if (search_end) begin
        end_pending_q <= 1'b1;
        end_record_q  <= end_record;
      end
    end
  end

  assign rec_valid_o = result_pending_q || end_pending_q || capture_event_valid || dump_event_valid;
  assign capture_event_ready = rec_ready_i && !result_pending_q && !end_pending_q;
  assign dump_event_ready = capture_event_ready && !capture_event_valid;
  always_comb begin
    rec_o = '0;
    rec_o.ring = RingEvent;
    if (result_pending_q) begin
      rec_o.record = result_record_q;
    end else if (end_pending_q) begin
      rec_o.record = end_record_q;
    end else if (capture_event_valid) begin
      rec_o.record = capture_record;
    end else begin
      rec_o.record = dump_record;
    end
  end

  assign pipeline_idle = mixer_idle && replica_idle && product_idle && sums_idle && peaks_idle &&
      !forward_tag_valid && !inverse_tag_valid && !result_pending_q;
  assign done_o = search_end;
  assign idle_o = !search_busy && !capture_armed && !capture_running && !dumping && !rec_valid_o;

  logic unused_acq;
  assign unused_acq = ^{forward_tag_level, inverse_tag_level, code_overflow_valid};

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mixer_valid && replica_valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {capture_ram_req, mixer_ram_req, dump_ram_req}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) dumping |-> !search_busy &&
                   !capture_armed && !capture_running && snapshot_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_push |-> forward_tag_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      product_valid && product_point.first |-> inverse_tag_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      forward_out_valid && forward_out.first |-> forward_tag_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inverse_out_valid && inverse_out.first |-> inverse_tag_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> !result_pending_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_end |-> !end_pending_q);
`endif

endmodule
