// Programmable Fibonacci LFSR that takes a fixed eight steps per cycle
//
// The state is kept left-justified, so stage N (the output) is always bit 31
// and the new bit enters at the one-hot insert position. Each of the eight
// new bits is the parity of the current state under its own feedback mask,
// which the setup forms once per visit, so the loop is one XOR tree deep.
// Reloads inside a chunk never add a variable step count to the feedback:
// the states that follow a reload are the precomputed init sequence, and the
// last reload position is decoded from the steps left to the reload count.
// The constants of a visit are copied in with its start state, so nothing in
// the loop goes through the slot select of the code generator.
module mgb_codegen_lfsr #(
    parameter int unsigned Width = 32,
    parameter int unsigned CountWidth = 24,
    parameter int unsigned Steps = 8,
    parameter int unsigned SmallCountWidth = 4
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       load_i,
    input  logic [     Width-1:0]                      load_state_i,
    input  logic [CountWidth-1:0]                      load_count_i,
    input  logic [CountWidth-1:0]                      load_remaining_i,
    input  logic [     Width-1:0]                      load_insert_i,
    input  logic [CountWidth-1:0]                      load_reload_i,
    input  logic [     Steps-1:0][          Width-1:0] load_masks_i,
    input  logic [     Steps-1:0][          Width-1:0] load_init_states_i,
    input  logic [       Steps:0][SmallCountWidth-1:0] load_init_counts_i,
    input  logic                                       step_i,
    input  logic [       Steps:1]                      period_end_i,
    output logic [     Steps-1:0]                      chips_o,
    output logic [     Width-1:0]                      state_o,
    output logic [CountWidth-1:0]                      count_o
);

  // Visit constants
  logic [Width-1:0] insert_q;
  logic [CountWidth-1:0] reload_q;
  logic reload_on_q;
  logic [Steps-1:0][Width-1:0] masks_q;
  logic [Steps-1:0][Width-1:0] init_states_q;
  logic [Steps:0][SmallCountWidth-1:0] init_counts_q;

  // Running state
  logic [Width-1:0] state_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] remaining_q;

  logic [Steps:1] feedback;
  logic [Steps:0][Width-1:0] plain;
  logic [Steps:0][Width-1:0] states;
  logic [Steps:1] short_cycle;
  logic [Steps:1] reload_event;
  logic [Steps:0][CountWidth-1:0] reload_less;
  logic [CountWidth-1:0] count_next;
  logic [CountWidth-1:0] remaining_next;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      insert_q <= load_insert_i;
      masks_q <= load_masks_i;
      init_states_q <= load_init_states_i;
      init_counts_q <= load_init_counts_i;
    end
  end

  // Leap-forward feedback bits
  always_comb begin
    for (int j = 1; j <= Steps; j++) begin
      feedback[j] = ^(state_q & masks_q[j-1]);
    end
  end

  // Plain states after j steps
  always_comb begin
    for (int j = 0; j <= Steps; j++) begin
      plain[j] = state_q << j;
      for (int i = 1; i <= j; i++) begin
        plain[j] = plain[j] | ((insert_q << (j - i)) & {Width{feedback[i]}});
      end
    end
  end

  // Reload positions from the steps left
  always_comb begin
    logic period_seen;
    period_seen = 1'b0;
    for (int j = 1; j <= Steps; j++) begin
      short_cycle[j] = reload_on_q && (remaining_q == CountWidth'(j)) && !period_seen;
      period_seen = period_seen || period_end_i[j];
      reload_event[j] = period_end_i[j] || short_cycle[j];
    end
  end

  // State after j steps: plain, or the init sequence from the last reload
  always_comb begin
    logic seen;
    states[0] = state_q;
    seen = 1'b0;
    for (int j = 1; j <= Steps; j++) begin
      logic [Width-1:0] selected;
      logic later;
      selected = '0;
      later = 1'b0;
      for (int m = 0; m < j; m++) begin
        // reload at step j-m and none after it up to step j
        later = 1'b0;
        for (int k = j - m + 1; k <= j; k++) begin
          later = later || reload_event[k];
        end
        if (reload_event[j-m] && !later) begin
          selected = selected | init_states_q[m];
        end
      end
      seen = seen || reload_event[j];
      states[j] = seen ? selected : plain[j];
    end
  end

  // Count and steps left after the chunk
  always_comb begin
    for (int m = 0; m <= Steps; m++) begin
      reload_less[m] = reload_q - CountWidth'(init_counts_q[m]);
    end
  end

  always_comb begin
    count_next = count_q + CountWidth'(Steps);
    remaining_next = remaining_q - CountWidth'(Steps);
    for (int x = 1; x <= Steps; x++) begin
      if (reload_event[x]) begin
        count_next = CountWidth'(init_counts_q[Steps-x]);
        remaining_next = reload_less[Steps-x];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < Steps; j++) begin
      chips_o[j] = states[j][Width-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      count_q <= '0;
      remaining_q <= '0;
      reload_q <= '0;
      reload_on_q <= 1'b0;
    end else if (load_i) begin
      reload_q <= load_reload_i;
      reload_on_q <= (load_reload_i != '0);
      state_q <= load_state_i;
      count_q <= load_count_i;
      remaining_q <= load_remaining_i;
    end else if (step_i) begin
      state_q <= states[Steps];
      count_q <= count_next;
      remaining_q <= remaining_next;
    end
  end

  assign state_o = state_q;
  assign count_o = count_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_i && step_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> $onehot0(period_end_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) remaining_q == reload_q - count_q);
`endif

endmodule
