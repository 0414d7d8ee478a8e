// Visit setup of the code generator: two slots of per-visit constants
//
// A load fills the free slot in turn. Over the next few cycles the setup forms the rate
// multiples, the restored window, the left-justified LFSR words and, two steps a cycle, the
// LFSR init sequence and leap-forward feedback masks. The slot is then ready for the phase
// pipeline, runs, and is freed when its last group issues.
module mgb_codegen_setup #(
    parameter int unsigned NumSignals = 8,
    parameter int unsigned Slots = 2,
    parameter type load_t = mgb_pkg::mgb_cg_load_t,
    parameter type visit_t = mgb_pkg::mgb_cg_visit_t,
    parameter type slot_t = mgb_pkg::mgb_cg_slot_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  mgb_pkg::mgb_signal_t [NumSignals-1:0] signals_i,
    input  logic                                  load_valid_i,
    output logic                                  load_ready_o,
    input  load_t                                 load_i,
    output logic                 [     Slots-1:0] slot_clear_o,
    output logic                 [     Slots-1:0] slot_prepared_o,
    output slot_t                [     Slots-1:0] slot_o,
    output visit_t               [     Slots-1:0] visit_o,
    output logic                                  start_valid_o,
    output logic                                  start_slot_o,
    input  logic                                  start_ready_i,
    input  logic                                  release_i,
    input  logic                                  release_slot_i
);

  import mgb_pkg::*;

  localparam int unsigned Registers = CgRegisters;
  localparam int unsigned Steps = CgSteps;
  localparam int unsigned WindowWidth = CgWindowWidth;
  localparam int unsigned FillWidth = CgFillWidth;
  localparam int unsigned SmallCountWidth = CgSmallCountWidth;
  localparam int unsigned SetupChain = 2;
  localparam int unsigned SetupChunks = (Steps + SetupChain - 2) / SetupChain;
  localparam logic [2:0] LastSetupStep = 3'(2 + SetupChunks);
  localparam int unsigned RelWidth = CgRelWidth;

  typedef enum logic [1:0] {
    SlotFree,
    SlotSetup,
    SlotReady,
    SlotRunning
  } slot_state_e;

  // Justification of LFSR words
  function automatic logic [LfsrWidth-1:0] left_justify(input logic [LfsrWidth-1:0] value,
                                                        input logic [LfsrLengthWidth-1:0] length);
    logic [LfsrWidth-1:0] result;
    if (length == '0) begin
      result = '0;
    end else if (length >= LfsrLengthWidth'(LfsrWidth)) begin
      result = value;
    end else begin
      result = value << (LfsrLengthWidth'(LfsrWidth) - length);
    end
    return result;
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
  visit_t build_visit_q;
  slot_t [Slots-1:0] slot_q;
  visit_t [Slots-1:0] visit_q;
  logic load_slot_q;
  logic start_slot_q;
  logic setup_slot_q;
  logic [2:0] setup_step_q;
  logic load_accept;

  // Load
  assign load_ready_o = (slot_state_q[load_slot_q] == SlotFree) && (setup_step_q == '0);
  assign load_accept  = load_valid_i && load_ready_o;

  always_comb begin
    slot_clear_o = '0;
    slot_clear_o[load_slot_q] = load_accept;
    for (int s = 0; s < Slots; s++) begin
      slot_prepared_o[s] = (slot_state_q[s] == SlotReady) || (slot_state_q[s] == SlotRunning);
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
  visit_t setup_visit;
  slot_t setup_slot_d;
  visit_t setup_visit_d;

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

  assign slot_o = slot_q;
  assign visit_o = visit_q;

  // Slot control
  assign start_valid_o = (slot_state_q[start_slot_q] == SlotReady);
  assign start_slot_o = start_slot_q;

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
      if (start_valid_o && start_ready_i) begin
        slot_state_q[start_slot_q] <= SlotRunning;
        start_slot_q <= !start_slot_q;
      end
      if (release_i) begin
        slot_state_q[release_slot_i] <= SlotFree;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (load_valid_i && !load_ready_o |=> load_valid_i && $stable(load_i));
  assert property (load_accept |-> 32'(load_i.cfg.signal) < NumSignals);
  assert property (load_accept |-> signals_i[load_i.cfg.signal].code_length >= CodeIndexWidth'(64));
  assert property (load_accept |-> load_i.ctx.code_index <
                   signals_i[load_i.cfg.signal].code_length);
  assert property (load_accept |->
                   signals_i[load_i.cfg.signal].lfsr1_length <= LfsrLengthWidth'(LfsrWidth) &&
                   signals_i[load_i.cfg.signal].lfsr2_length <= LfsrLengthWidth'(LfsrWidth));
  assert property (load_accept && !load_i.fresh |-> load_i.ctx.window_fill <= 8'(WindowWidth));
  for (genvar t = 0; t < NumTaps; t++) begin : gen_tap_check
    assert property (load_accept |-> (load_i.cfg.tap_offset[t] >= -10'sd256) &&
                     (load_i.cfg.tap_offset[t] <= 10'sd256));
  end

  // A slot is released only while it runs
  assert property (release_i |-> slot_state_q[release_slot_i] == SlotRunning);
`endif

endmodule
