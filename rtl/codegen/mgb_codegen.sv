// Code generator: replica chips per lane and tap, code epochs and the code
// phase at the measurement latch, for one correlator visit at a time
//
// A visit is loaded into one of two slots while the other streams, and a
// short setup forms the rate multiples, the LFSR feedback masks and init
// sequences, and the restored window. Two LFSRs (or the code memory) append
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
  localparam int unsigned Registers = 2;
  localparam int unsigned Steps = 8;
  localparam int unsigned WindowWidth = 64;
  localparam int unsigned FillWidth = 7;
  localparam int unsigned SmallCountWidth = 4;
  localparam int unsigned SetupChain = 2;
  localparam int unsigned SetupChunks = (Steps + SetupChain - 2) / SetupChain;
  localparam logic [2:0] LastSetupStep = 3'(2 + SetupChunks);
  localparam int unsigned RelWidth = CodeIndexWidth - 8;
  localparam logic [FillWidth-1:0] RoomLimit = FillWidth'(WindowWidth - Steps);

  typedef enum logic [1:0] {
    SlotFree,
    SlotSetup,
    SlotReady,
    SlotRunning
  } slot_state_e;

  // Per-register constants of a visit
  typedef struct packed {
    logic [LfsrLengthWidth-1:0]          length;
    logic [LfsrWidth-1:0]                taps;
    logic [LfsrWidth-1:0]                insert;
    logic [LfsrCountWidth-1:0]           reload;
    logic [LfsrWidth-1:0]                state;
    logic [LfsrCountWidth-1:0]           count;
    logic [LfsrCountWidth-1:0]           remaining;
    logic [Steps-1:0][LfsrWidth-1:0]     masks;
    logic [Steps-1:0][LfsrWidth-1:0]     init_states;
    logic [Steps:0][SmallCountWidth-1:0] init_counts;
  } register_t;

  // Per-slot constants of the chip generator
  typedef struct packed {
    logic [ChannelWidth-1:0]     channel;
    logic [CodeRateWidth-1:0]    rate;
    logic                        mem_code;
    logic [CodeMemAddrWidth-1:0] mem_base;
    logic [RelWidth-1:0]         last_word;
    logic                        boc_odd;
    logic                        epoch;
    logic [CodeIndexWidth-1:0]   position;
    logic [CodeIndexWidth-1:0]   distance;
    logic [CodeIndexWidth-1:0]   length_less;
    logic [WindowWidth-1:0]      window;
    logic [FillWidth-1:0]        fill;
    register_t [Registers-1:0]   lfsr;
  } slot_t;

  // Justification of LFSR words
  function automatic logic [LfsrWidth-1:0] left_justify(input logic [LfsrWidth-1:0] value,
                                                        input logic [LfsrLengthWidth-1:0] length);
    if (length == '0) begin
      return '0;
    end else if (length >= LfsrLengthWidth'(LfsrWidth)) begin
      return value;
    end
    return value << (LfsrLengthWidth'(LfsrWidth) - length);
  endfunction

  function automatic logic [LfsrWidth-1:0] right_justify(input logic [LfsrWidth-1:0] value,
                                                         input logic [LfsrLengthWidth-1:0] length);
    if (length == '0) begin
      return '0;
    end else if (length >= LfsrLengthWidth'(LfsrWidth)) begin
      return value;
    end
    return value >> (LfsrLengthWidth'(LfsrWidth) - length);
  endfunction

  function automatic logic [LfsrWidth-1:0] lfsr_step(input logic [LfsrWidth-1:0] value,
                                                     input logic [LfsrWidth-1:0] taps,
                                                     input logic [LfsrWidth-1:0] insert);
    return {value[LfsrWidth-2:0], 1'b0} | (insert & {LfsrWidth{^(value & taps)}});
  endfunction

  // Slots
  slot_state_e [Slots-1:0] slot_state_q;
  load_t raw_q;
  mgb_signal_t signal_q;
  slot_t build_q;
  mgb_cg_visit_t build_visit_q;
  slot_t [Slots-1:0] slot_q;
  mgb_cg_visit_t [Slots-1:0] visit_q;
  logic load_slot_q;
  logic start_slot_q;
  logic setup_slot_q;
  logic [2:0] setup_step_q;
  logic load_accept;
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

  // Load
  assign load_ready_o = (slot_state_q[load_slot_q] == SlotFree) && (setup_step_q == '0);
  assign load_accept  = load_valid_i && load_ready_o;

  always_comb begin
    slot_clear = '0;
    slot_clear[load_slot_q] = load_accept;
    for (int s = 0; s < Slots; s++) begin
      slot_prepared[s] = (slot_state_q[s] == SlotReady) || (slot_state_q[s] == SlotRunning);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_accept) begin
      raw_q <= load_i;
      signal_q <= signals_i[load_i.cfg.signal];
    end
  end

  // Setup of the slot just loaded
  // The steps run on their own register and the result is written to the
  // slot once, so no step reads through the slot select.
  load_t setup_raw;
  mgb_signal_t setup_signal;
  slot_t setup_slot;
  mgb_cg_visit_t setup_visit;
  slot_t setup_slot_d;
  mgb_cg_visit_t setup_visit_d;

  assign setup_raw = raw_q;
  assign setup_signal = signal_q;
  assign setup_slot = build_q;
  assign setup_visit = build_visit_q;

  always_comb begin
    logic [CodeRateWidth+3:0] rate;
    logic [CodeIndexWidth-1:0] length;
    logic [CodeIndexWidth-1:0] index;
    logic [LfsrLengthWidth-1:0] width;
    logic hit;
    logic [LfsrWidth-1:0] chain_state;
    logic [LfsrWidth-1:0] chain_mask;
    width = '0;
    hit = 1'b0;
    chain_state = '0;
    chain_mask = '0;
    setup_slot_d = setup_slot;
    setup_visit_d = setup_visit;
    rate = (CodeRateWidth + 4)'(setup_raw.ctx.code_rate);
    length = setup_signal.code_length;
    index = setup_raw.ctx.code_index;
    unique case (setup_step_q)
      3'd1: begin
        setup_visit_d.multiple[0] = rate;
        setup_visit_d.multiple[1] = rate << 1;
        setup_visit_d.multiple[2] = rate + (rate << 1);
        setup_visit_d.multiple[3] = rate << 2;
        setup_visit_d.multiple[4] = rate + (rate << 2);
        setup_visit_d.multiple[5] = (rate << 1) + (rate << 2);
        setup_visit_d.multiple[6] = (rate << 3) - rate;
        setup_visit_d.multiple[7] = rate << 3;
        setup_visit_d.frac = setup_raw.ctx.code_frac;
        setup_visit_d.length = length;
        setup_visit_d.tap_offset = setup_raw.cfg.tap_offset;
        setup_visit_d.boc_k = setup_signal.boc_k;
        for (int t = 0; t < NumTaps; t++) begin
          setup_visit_d.boc_offset[t] = (setup_signal.boc_k == '0) ? '0 :
              9'(setup_signal.boc_k) * 9'(setup_raw.cfg.tap_offset[t]) +
              (setup_signal.boc_cos ? 9'd128 : 9'd0);
        end
        setup_visit_d.latch = setup_raw.latch;
        setup_visit_d.latch_offset = setup_raw.latch_offset;

        setup_slot_d.channel = setup_raw.channel;
        setup_slot_d.rate = setup_raw.ctx.code_rate;
        setup_slot_d.mem_code = setup_signal.mem_code;
        setup_slot_d.mem_base = setup_raw.cfg.mem_base;
        setup_slot_d.last_word = RelWidth'((length - 1'b1) >> 8);
        setup_slot_d.boc_odd = setup_signal.boc_k[0];
        setup_slot_d.length_less = length - CodeIndexWidth'(Steps);
        // A commit at chip 0 holds an epoch on sample 0 when one sample
        // earlier, at the committed rate, lay in the previous period.
        if (setup_raw.fresh) begin
          setup_slot_d.epoch = (index == '0) && (setup_raw.ctx.code_frac < setup_raw.ctx.code_rate);
          setup_slot_d.position = (index == '0) ? length - 1'b1 : index - 1'b1;
          setup_slot_d.window = '0;
          setup_slot_d.fill = '0;
        end else begin
          setup_slot_d.epoch = setup_raw.ctx.spare[0];
          setup_slot_d.position = setup_raw.ctx.gen_index;
          setup_slot_d.fill = FillWidth'(setup_raw.ctx.window_fill);
          setup_slot_d.window = setup_raw.ctx.window &
              ~({WindowWidth{1'b1}} << setup_raw.ctx.window_fill);
          if (setup_raw.ctx.window_fill >= 8'(WindowWidth)) begin
            setup_slot_d.window = setup_raw.ctx.window;
          end
        end
        setup_slot_d.distance = length - index;
        setup_slot_d.lfsr[0].length = setup_signal.lfsr1_length;
        setup_slot_d.lfsr[0].taps = setup_signal.lfsr1_taps;
        setup_slot_d.lfsr[0].reload = setup_signal.lfsr1_reload;
        setup_slot_d.lfsr[0].state = setup_raw.ctx.lfsr1_state;
        setup_slot_d.lfsr[0].count = setup_raw.ctx.lfsr1_count;
        setup_slot_d.lfsr[0].init_states[0] = setup_raw.cfg.lfsr1_init;
        setup_slot_d.lfsr[1].length = setup_signal.lfsr2_length;
        setup_slot_d.lfsr[1].taps = setup_signal.lfsr2_taps;
        setup_slot_d.lfsr[1].reload = setup_signal.lfsr2_reload;
        setup_slot_d.lfsr[1].state = setup_raw.ctx.lfsr2_state;
        setup_slot_d.lfsr[1].count = setup_raw.ctx.lfsr2_count;
        setup_slot_d.lfsr[1].init_states[0] = setup_raw.cfg.lfsr2_init;
      end
      3'd2: begin
        setup_visit_d.index = setup_slot.epoch ? setup_visit.length : index;
        setup_visit_d.distance = setup_slot.epoch ? '0 : setup_slot.distance;
        setup_slot_d.distance = setup_visit.length - setup_slot.position;
        for (int r = 0; r < Registers; r++) begin
          width = setup_slot.lfsr[r].length;
          setup_slot_d.lfsr[r].taps = left_justify(setup_slot.lfsr[r].taps, width);
          setup_slot_d.lfsr[r].state = left_justify(setup_slot.lfsr[r].state, width);
          setup_slot_d.lfsr[r].init_states[0] =
              left_justify(setup_slot.lfsr[r].init_states[0], width);
          setup_slot_d.lfsr[r].insert = left_justify(LfsrWidth'(1), width);
          setup_slot_d.lfsr[r].masks[0] = setup_slot_d.lfsr[r].taps;
          setup_slot_d.lfsr[r].remaining = setup_slot.lfsr[r].reload - setup_slot.lfsr[r].count;
          // The count m steps after a reload is m modulo the reload
          // count, taken from a table because only counts up to Steps matter.
          for (int m = 0; m <= Steps; m++) begin
            setup_slot_d.lfsr[r].init_counts[m] = SmallCountWidth'(m);
            for (int count = 1; count <= Steps; count++) begin
              if (setup_slot.lfsr[r].reload == LfsrCountWidth'(count)) begin
                setup_slot_d.lfsr[r].init_counts[m] = SmallCountWidth'(m % count);
              end
            end
          end
        end
      end
      3'd3, 3'd4, 3'd5, 3'd6: begin
        // Init sequence and feedback masks, SetupChain steps per cycle
        // Each cycle starts its chain from the register, so no path runs
        // through the steps of the other cycles.
        for (int r = 0; r < Registers; r++) begin
          for (int chunk = 0; chunk < SetupChunks; chunk++) begin
            chain_state = setup_slot.lfsr[r].init_states[chunk*SetupChain];
            chain_mask  = setup_slot.lfsr[r].masks[chunk*SetupChain];
            for (int m = chunk * SetupChain; m < (chunk + 1) * SetupChain; m++) begin
              if (m < Steps - 1) begin
                hit = (setup_slot.lfsr[r].reload ==
                       LfsrCountWidth'(setup_slot.lfsr[r].init_counts[m]) + 1'b1);
                chain_state = hit ? setup_slot.lfsr[r].init_states[0] :
                    lfsr_step(chain_state, setup_slot.lfsr[r].taps, setup_slot.lfsr[r].insert);
                // The mask of step m+2 is the transposed step of the mask of
                // step m+1, so feedback bit m+2 is a parity of the state at
                // the start of the chunk.
                chain_mask = (chain_mask >> 1) ^ (setup_slot.lfsr[r].taps &
                    {LfsrWidth{^(chain_mask & setup_slot.lfsr[r].insert)}});
                if (32'(setup_step_q) == chunk + 3) begin
                  setup_slot_d.lfsr[r].init_states[m+1] = chain_state;
                  setup_slot_d.lfsr[r].masks[m+1] = chain_mask;
                end
              end
            end
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (setup_step_q != '0) begin
      build_q <= setup_slot_d;
      build_visit_q <= setup_visit_d;
    end
    if (setup_step_q == LastSetupStep) begin
      slot_q[setup_slot_q]  <= setup_slot_d;
      visit_q[setup_slot_q] <= setup_visit_d;
    end
  end

  // Slot control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= {Slots{SlotFree}};
      load_slot_q  <= 1'b0;
      start_slot_q <= 1'b0;
      setup_slot_q <= 1'b0;
      setup_step_q <= '0;
    end else begin
      if (setup_step_q == LastSetupStep) begin
        setup_step_q <= '0;
        slot_state_q[setup_slot_q] <= SlotReady;
      end else if (setup_step_q != '0) begin
        setup_step_q <= setup_step_q + 1'b1;
      end
      if (load_accept) begin
        slot_state_q[load_slot_q] <= SlotSetup;
        setup_slot_q <= load_slot_q;
        setup_step_q <= 3'd1;
        load_slot_q <= !load_slot_q;
      end
      if (start_valid && start_ready) begin
        slot_state_q[start_slot_q] <= SlotRunning;
        start_slot_q <= !start_slot_q;
      end
      if (issue_last) begin
        slot_state_q[active_slot_q] <= SlotFree;
      end
    end
  end

  // Phase pipeline
  assign start_valid = (slot_state_q[start_slot_q] == SlotReady);

  mgb_codegen_phase #(
      .Slots  (Slots),
      .visit_t(mgb_cg_visit_t),
      .stage_t(mgb_cg_stage_t)
  ) u_phase (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .visit_i      (visit_q),
      .start_valid_i(start_valid),
      .start_slot_i (start_slot_q),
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
      load_valid_i && !load_ready_o |=> load_valid_i && $stable(
      load_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_o |-> (group_o.epoch || (group_o.epoch_lane == '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> fill_q > FillWidth'(deepest));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= FillWidth'(WindowWidth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) chunk_valid_q |-> fill_q <= RoomLimit);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_accept |-> 32'(load_i.cfg.signal) < Cfg.NumSignals);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_accept |-> signals_i[load_i.cfg.signal].code_length >= CodeIndexWidth'(64));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_accept |-> load_i.ctx.code_index < signals_i[load_i.cfg.signal].code_length);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_accept |-> signals_i[load_i.cfg.signal].lfsr1_length <= LfsrLengthWidth'(LfsrWidth) &&
      signals_i[load_i.cfg.signal].lfsr2_length <= LfsrLengthWidth'(LfsrWidth));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_accept && !load_i.fresh |-> load_i.ctx.window_fill <= 8'(WindowWidth));
  for (genvar t = 0; t < NumTaps; t++) begin : gen_tap_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_accept |-> (load_i.cfg.tap_offset[t] >= -10'sd256) &&
        (load_i.cfg.tap_offset[t] <= 10'sd256));
  end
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
