// Programmable Fibonacci LFSR that takes a fixed eight steps per cycle
//
// The state is kept left-justified, so stage N (the output) is always bit 31
// and the new bit enters at the one-hot insert position. Reloads inside a
// chunk never add a variable step count to the feedback: the states that
// follow a reload are the precomputed init sequence, and the last reload
// position is decoded from the counters beside the chained steps.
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
    input  logic                                       step_i,
    input  logic [     Width-1:0]                      taps_i,
    input  logic [     Width-1:0]                      insert_i,
    input  logic [CountWidth-1:0]                      reload_i,
    input  logic [     Steps-1:0][          Width-1:0] init_states_i,
    input  logic [       Steps:0][SmallCountWidth-1:0] init_counts_i,
    input  logic [       Steps:1]                      period_end_i,
    output logic [     Steps-1:0]                      chips_o,
    output logic [     Width-1:0]                      state_o,
    output logic [CountWidth-1:0]                      count_o
);

  logic [Width-1:0] state_q;
  logic [CountWidth-1:0] count_q;
  logic [Steps:0][Width-1:0] plain;
  logic [Steps:0][Width-1:0] states;
  logic [CountWidth-1:0] remaining;
  logic [Steps:1] short_cycle;
  logic [Steps:1] reload_event;
  logic [CountWidth-1:0] count_next;

  // Chained plain steps
  assign plain[0] = state_q;

  for (genvar j = 1; j <= Steps; j++) begin : gen_step
    assign plain[j] = {plain[j-1][Width-2:0], 1'b0} | (insert_i & {Width{^(plain[j-1] & taps_i)}});
  end

  // Reload positions from the counters
  assign remaining = reload_i - count_q;

  always_comb begin
    logic period_seen;
    period_seen = 1'b0;
    for (int j = 1; j <= Steps; j++) begin
      short_cycle[j] = (reload_i != '0) && (remaining == CountWidth'(j)) && !period_seen;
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
          selected = selected | init_states_i[m];
        end
      end
      seen = seen || reload_event[j];
      states[j] = seen ? selected : plain[j];
    end
  end

  // Count after the chunk
  always_comb begin
    count_next = count_q + CountWidth'(Steps);
    for (int x = 1; x <= Steps; x++) begin
      if (reload_event[x]) begin
        count_next = CountWidth'(init_counts_i[Steps-x]);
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
    end else if (load_i) begin
      state_q <= load_state_i;
      count_q <= load_count_i;
    end else if (step_i) begin
      state_q <= states[Steps];
      count_q <= count_next;
    end
  end

  assign state_o = state_q;
  assign count_o = count_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_i && step_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> $onehot0(period_end_i));
`endif

endmodule
