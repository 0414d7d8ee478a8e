// Code generator: replica chips per lane and tap, code epochs and the code
// phase at the measurement latch, for one correlator visit at a time
//
// A visit is loaded into one of two slots while the other streams, and a
// short setup forms its constants. Two LFSRs (or the code memory) append
// eight chips per cycle to a 64-chip window whenever it has room, and the
// code NCO takes zero to eight chips from it per group, so a restored visit
// streams right behind the previous one.
//
// Code context fields owned here:
//   window       chips from the one behind the prompt of sample 0 onwards,
//                bit 0 first, with the odd-BOC chip parity already applied
//   window_fill  valid chips in window (0 to 64), higher bits zero
//   gen_index    chip index in the period of the next chip to generate; the
//                LFSR states and counts belong to this chip
//   spare[0]     sample 0 holds a code epoch (code_index is then 0 and the
//                wrap came from the last sample of the previous block)
//   spare[23:1]  zero
module mgb_codegen #(
    parameter mgb_pkg::mgb_cfg_t Cfg = mgb_pkg::MgbDefaultCfg,
    parameter type load_t = mgb_pkg::mgb_cg_load_t,
    parameter type group_t = mgb_pkg::mgb_cg_group_t,
    parameter type ctx_t = mgb_pkg::mgb_code_ctx_t,
    parameter type cm_host_req_t = mgb_pkg::mgb_cm_host_req_t,
    parameter type cm_host_rsp_t = mgb_pkg::mgb_cm_host_rsp_t,
    parameter type cm_acq_req_t = mgb_pkg::mgb_cm_acq_req_t,
    parameter type cm_acq_rsp_t = mgb_pkg::mgb_cm_acq_rsp_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  mgb_pkg::mgb_signal_t [       Cfg.NumSignals-1:0] signals_i,
    input  logic                                             load_valid_i,
    output logic                                             load_ready_o,
    input  load_t                                            load_i,
    output logic                                             group_valid_o,
    input  logic                                             group_ready_i,
    output group_t                                           group_o,
    output logic                                             store_valid_o,
    output logic                 [mgb_pkg::ChannelWidth-1:0] store_channel_o,
    output ctx_t                                             store_o,
    input  logic                                             cm_host_req_valid_i,
    output logic                                             cm_host_req_ready_o,
    input  cm_host_req_t                                     cm_host_req_i,
    output logic                                             cm_host_rsp_valid_o,
    output cm_host_rsp_t                                     cm_host_rsp_o,
    input  logic                                             cm_acq_req_valid_i,
    output logic                                             cm_acq_req_ready_o,
    input  cm_acq_req_t                                      cm_acq_req_i,
    output logic                                             cm_acq_rsp_valid_o,
    output cm_acq_rsp_t                                      cm_acq_rsp_o
);

  import mgb_pkg::*;

  localparam int unsigned Slots = 2;
  localparam int unsigned Registers = CgRegisters;
  localparam int unsigned Steps = CgSteps;
  localparam int unsigned WindowWidth = CgWindowWidth;
  localparam int unsigned FillWidth = CgFillWidth;
  localparam int unsigned SmallCountWidth = CgSmallCountWidth;
  localparam int unsigned RelWidth = CgRelWidth;
  localparam logic [FillWidth-1:0] RoomLimit = FillWidth'(WindowWidth - Steps);

  typedef mgb_cg_slot_t slot_t;

  function automatic logic [LfsrWidth-1:0] right_justify(input logic [LfsrWidth-1:0] value,
                                                         input logic [LfsrLengthWidth-1:0] length);
    logic [LfsrWidth-1:0] result;
    if (length == '0) begin
      result = '0;
    end else if (length >= LfsrLengthWidth'(LfsrWidth)) begin
      result = value;
    end else begin
      result = value >> (LfsrLengthWidth'(LfsrWidth) - length);
    end
    return result;
  endfunction

  // Slots
  slot_t [Slots-1:0] slot_q;
  mgb_cg_visit_t [Slots-1:0] visit_q;
  logic start_slot;
  logic [Slots-1:0] slot_clear;
  logic [Slots-1:0] slot_prepared;

  // Phase pipeline
  logic start_valid;
  logic start_ready;
  logic stage_valid;
  logic stage_ready;
  mgb_cg_stage_t stage;

  // Window and chip generator
  logic active_q;
  logic active_slot_q;
  logic next_slot_q;
  logic active_d;
  logic active_slot_d;
  logic next_slot_d;
  logic [Slots-1:0] mem_active_q;
  logic mem_slot_q;
  logic active_mem_code_q;
  logic active_boc_odd_q;
  logic [CodeIndexWidth-1:0] active_length_less_q;
  logic [WindowWidth-1:0] window_q;
  logic [FillWidth-1:0] fill_q;
  logic [CodeIndexWidth-1:0] position_q;
  logic [CodeIndexWidth-1:0] distance_q;
  logic [Steps-1:0] chunk_q;
  logic chunk_valid_q;
  logic issue;
  logic issue_last;
  logic output_free;
  logic activate;
  logic activate_slot;
  logic generate_chunk;
  logic [WindowWidth-1:0] window_filled;
  logic [FillWidth-1:0] fill_filled;
  logic [WindowWidth-1:0] window_after;
  logic [FillWidth-1:0] fill_after;
  logic [Steps:1] period_end;
  logic [Registers-1:0][Steps-1:0] lfsr_chips;
  logic [Registers-1:0][LfsrWidth-1:0] lfsr_state;
  logic [Registers-1:0][LfsrCountWidth-1:0] lfsr_count;
  logic [Steps-1:0] memory_chips;
  logic memory_ready;
  logic [Steps-1:0] chips;
  logic [Slots-1:0] fetch;
  logic [Slots-1:0][CodeMemAddrWidth-1:0] fetch_base;
  logic [Slots-1:0][RelWidth-1:0] fetch_last_word;
  logic [Slots-1:0][CodeIndexWidth-1:0] fetch_position;

  ctx_t store_q;
  logic [ChannelWidth-1:0] store_channel_q;

  // Visit setup
  mgb_codegen_setup #(
      .NumSignals(Cfg.NumSignals),
      .Slots     (Slots),
      .load_t    (load_t),
      .visit_t   (mgb_cg_visit_t),
      .slot_t    (slot_t)
  ) u_setup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .signals_i      (signals_i),
      .load_valid_i   (load_valid_i),
      .load_ready_o   (load_ready_o),
      .load_i         (load_i),
      .slot_clear_o   (slot_clear),
      .slot_prepared_o(slot_prepared),
      .slot_o         (slot_q),
      .visit_o        (visit_q),
      .start_valid_o  (start_valid),
      .start_slot_o   (start_slot),
      .start_ready_i  (start_ready),
      .release_i      (issue_last),
      .release_slot_i (active_slot_q)
  );

  // Phase pipeline
  mgb_codegen_phase #(
      .Slots  (Slots),
      .visit_t(mgb_cg_visit_t),
      .stage_t(mgb_cg_stage_t)
  ) u_phase (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .visit_i      (visit_q),
      .start_valid_i(start_valid),
      .start_slot_i (start_slot),
      .start_ready_o(start_ready),
      .out_valid_o  (stage_valid),
      .out_ready_i  (stage_ready),
      .out_o        (stage)
  );

  // Group issue
  assign output_free = !group_valid_o || group_ready_i;
  assign issue = stage_valid && active_q && (active_slot_q == stage.slot) &&
      (fill_q >= FillWidth'(stage.need)) && output_free;
  assign issue_last = issue && stage.last;
  assign stage_ready = issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_o <= 1'b0;
    end else if (output_free) begin
      group_valid_o <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      for (int t = 0; t < NumTaps; t++) begin
        for (int i = 0; i < Lanes; i++) begin
          group_o.replica[t][i] <= window_q[6'(stage.chip_select[t][i])] ^ stage.subcarrier[t][i];
        end
      end
      group_o.epoch <= stage.epoch;
      group_o.epoch_lane <= stage.epoch_lane;
      group_o.latch <= stage.latch;
      group_o.latch_code_index <= stage.latch_index;
      group_o.latch_code_frac <= stage.latch_frac;
      group_o.last <= stage.last;
    end
  end

  // Window
  assign window_filled = chunk_valid_q ? window_q | (WindowWidth'(chunk_q) << fill_q) : window_q;
  assign fill_filled = fill_q + (chunk_valid_q ? FillWidth'(Steps) : '0);
  assign window_after = issue ? window_filled >> stage.advance : window_filled;
  assign fill_after = issue ? fill_filled - FillWidth'(stage.advance) : fill_filled;

  // The generator switches slots in the cycle the last group issues, or
  // later from idle once the next slot is prepared.
  always_comb begin
    activate_slot = next_slot_q;
    activate = slot_prepared[next_slot_q] && (!active_q || issue_last);
  end

  // Slot decode for the code memory, registered from the next state
  assign active_d = activate || (active_q && !issue_last);
  assign active_slot_d = activate ? activate_slot : active_slot_q;
  assign next_slot_d = activate ? !activate_slot : next_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_active_q <= '0;
      mem_slot_q   <= 1'b0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        mem_active_q[s] <= active_d && (active_slot_d == 1'(s));
      end
      mem_slot_q <= active_d ? active_slot_d : next_slot_d;
    end
  end

  // Chip generator
  assign generate_chunk = active_q && !issue_last &&
      ((fill_q + (chunk_valid_q ? FillWidth'(Steps) : '0)) <= RoomLimit) &&
      (!active_mem_code_q || memory_ready);

  always_comb begin
    for (int j = 1; j <= Steps; j++) begin
      period_end[j] = (distance_q == CodeIndexWidth'(j));
    end
  end

  for (genvar r = 0; r < Registers; r++) begin : gen_lfsr
    mgb_codegen_lfsr #(
        .Width          (LfsrWidth),
        .CountWidth     (LfsrCountWidth),
        .Steps          (Steps),
        .SmallCountWidth(SmallCountWidth)
    ) u_lfsr (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .load_i            (activate),
        .load_state_i      (slot_q[activate_slot].lfsr[r].state),
        .load_count_i      (slot_q[activate_slot].lfsr[r].count),
        .load_remaining_i  (slot_q[activate_slot].lfsr[r].remaining),
        .load_insert_i     (slot_q[activate_slot].lfsr[r].insert),
        .load_reload_i     (slot_q[activate_slot].lfsr[r].reload),
        .load_masks_i      (slot_q[activate_slot].lfsr[r].masks),
        .load_init_states_i(slot_q[activate_slot].lfsr[r].init_states),
        .load_init_counts_i(slot_q[activate_slot].lfsr[r].init_counts),
        .step_i            (generate_chunk),
        .period_end_i      (period_end),
        .chips_o           (lfsr_chips[r]),
        .state_o           (lfsr_state[r]),
        .count_o           (lfsr_count[r])
    );
  end

  // Chip parity for odd BOC
  always_comb begin
    for (int j = 0; j < Steps; j++) begin
      logic parity;
      if (CodeIndexWidth'(j) < distance_q) begin
        parity = position_q[0] ^ j[0];
      end else begin
        parity = distance_q[0] ^ j[0];
      end
      chips[j] = (active_mem_code_q ? memory_chips[j] : lfsr_chips[0][j] ^ lfsr_chips[1][j]) ^
          (active_boc_odd_q & parity);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      active_slot_q <= 1'b0;
      next_slot_q <= 1'b0;
      active_mem_code_q <= 1'b0;
      active_boc_odd_q <= 1'b0;
      active_length_less_q <= '0;
      window_q <= '0;
      fill_q <= '0;
      position_q <= '0;
      distance_q <= '0;
      chunk_valid_q <= 1'b0;
      chunk_q <= '0;
    end else begin
      chunk_valid_q <= generate_chunk;
      if (generate_chunk) begin
        chunk_q <= chips;
        if (distance_q <= CodeIndexWidth'(Steps)) begin
          position_q <= CodeIndexWidth'(Steps) - distance_q;
          distance_q <= active_length_less_q + distance_q;
        end else begin
          position_q <= position_q + CodeIndexWidth'(Steps);
          distance_q <= distance_q - CodeIndexWidth'(Steps);
        end
      end
      window_q <= window_after;
      fill_q   <= fill_after;
      if (issue_last) begin
        active_q <= 1'b0;
      end
      if (activate) begin
        active_q <= 1'b1;
        active_slot_q <= activate_slot;
        next_slot_q <= !activate_slot;
        active_mem_code_q <= slot_q[activate_slot].mem_code;
        active_boc_odd_q <= slot_q[activate_slot].boc_odd;
        active_length_less_q <= slot_q[activate_slot].length_less;
        window_q <= slot_q[activate_slot].window;
        fill_q <= slot_q[activate_slot].fill;
        position_q <= slot_q[activate_slot].position;
        distance_q <= slot_q[activate_slot].distance;
        chunk_valid_q <= 1'b0;
      end
    end
  end

  // Code memory
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      fetch[s] = slot_prepared[s] && slot_q[s].mem_code;
      fetch_base[s] = slot_q[s].mem_base;
      fetch_last_word[s] = slot_q[s].last_word;
      fetch_position[s] = mem_active_q[s] ? position_q : slot_q[s].position;
    end
  end

  mgb_codegen_mem #(
      .Cfg          (Cfg),
      .cm_host_req_t(cm_host_req_t),
      .cm_host_rsp_t(cm_host_rsp_t),
      .cm_acq_req_t (cm_acq_req_t),
      .cm_acq_rsp_t (cm_acq_rsp_t),
      .Slots        (Slots)
  ) u_mem (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (slot_clear),
      .fetch_i            (fetch),
      .base_i             (fetch_base),
      .last_word_i        (fetch_last_word),
      .position_i         (fetch_position),
      .active_slot_i      (mem_slot_q),
      .distance_i         (distance_q),
      .chips_o            (memory_chips),
      .chips_ready_o      (memory_ready),
      .cm_host_req_valid_i(cm_host_req_valid_i),
      .cm_host_req_ready_o(cm_host_req_ready_o),
      .cm_host_req_i      (cm_host_req_i),
      .cm_host_rsp_valid_o(cm_host_rsp_valid_o),
      .cm_host_rsp_o      (cm_host_rsp_o),
      .cm_acq_req_valid_i (cm_acq_req_valid_i),
      .cm_acq_req_ready_o (cm_acq_req_ready_o),
      .cm_acq_req_i       (cm_acq_req_i),
      .cm_acq_rsp_valid_o (cm_acq_rsp_valid_o),
      .cm_acq_rsp_o       (cm_acq_rsp_o)
  );

  // Store
  always_ff @(posedge clk_i) begin
    if (issue_last) begin
      store_channel_q <= slot_q[active_slot_q].channel;
      store_q.code_index <= stage.next_index;
      store_q.code_frac <= stage.next_frac;
      store_q.code_rate <= slot_q[active_slot_q].rate;
      store_q.gen_index <= position_q;
      store_q.lfsr1_state <= right_justify(lfsr_state[0], slot_q[active_slot_q].lfsr[0].length);
      store_q.lfsr2_state <= right_justify(lfsr_state[1], slot_q[active_slot_q].lfsr[1].length);
      store_q.lfsr1_count <= lfsr_count[0];
      store_q.lfsr2_count <= lfsr_count[1];
      store_q.window <= window_after;
      store_q.window_fill <= 8'(fill_after);
      store_q.spare <= {23'd0, stage.next_epoch};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_o <= 1'b0;
    end else begin
      store_valid_o <= group_valid_o && group_ready_i && group_o.last;
    end
  end

  assign store_o = store_q;
  assign store_channel_o = store_channel_q;

`ifndef SYNTHESIS
  // Assertions
  logic [3:0] deepest;
  always_comb begin
    deepest = '0;
    for (int t = 0; t < NumTaps; t++) begin
      for (int i = 0; i < Lanes; i++) begin
        if (stage.chip_select[t][i] > deepest) begin
          deepest = stage.chip_select[t][i];
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_o && !group_ready_i |=> group_valid_o && $stable(
      group_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_o |-> (group_o.epoch || (group_o.epoch_lane == '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> fill_q > FillWidth'(deepest));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= FillWidth'(WindowWidth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) chunk_valid_q |-> fill_q <= RoomLimit);
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_valid_o |-> $past(
      group_valid_o && group_ready_i && group_o.last
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_o && group_ready_i && group_o.last |=> store_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) activate |-> !(active_q && !issue_last));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_slot_q == (active_q ? active_slot_q : next_slot_q));
  for (genvar s = 0; s < Slots; s++) begin : gen_mem_active_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mem_active_q[s] == (active_q && (active_slot_q == 1'(s))));
  end
`endif

endmodule
