// Front-end sample source

module mgb_fe_model #(
  parameter real SampleRateHz = 40.96e6,
  parameter int unsigned Seed = 1
) (
  input  logic       fe_clk_i,
  input  logic       fe_rst_ni,
  output logic       fe_valid_o,
  output logic [3:0] fe_i_o,
  output logic [3:0] fe_q_o
);
  timeunit 1ns;
  timeprecision 1ps;
  import mgb_fe_pkg::*;

  int handle = mgb_fe_create(SampleRateHz, Seed);

  // valid control, set by the test
  bit enable = 1'b1;
  bit reset_valid = 1'b0;
  int unsigned release_cycles = 31;
  int unsigned gap_percent = 0;
  int unsigned gap_on = 1;
  int unsigned gap_period = 1;
  int unsigned gap_hold = 0;

  int unsigned settle;
  int unsigned gap_phase;
  int unsigned random_state = Seed ^ 32'h5eed_fe00;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void set_gap_random(int unsigned percent);
    gap_percent = percent;
  endfunction

  function automatic void set_gap_periodic(int unsigned on, int unsigned period);
    gap_on = on;
    gap_period = period;
  endfunction

  function automatic void hold_gap(int unsigned cycles);
    gap_hold = cycles;
  endfunction

  function automatic longint sample_count();
    return mgb_fe_count(handle);
  endfunction

  initial begin
    fe_valid_o = 1'b0;
    fe_i_o = '0;
    fe_q_o = '0;
  end

  // A reset pulse shorter than a clock period still restarts the count
  always @(negedge fe_rst_ni) begin
    mgb_fe_restart(handle);
    settle = 0;
  end

  // The sample presented since the last edge is taken at this edge if the
  // port is counting, then the next one is chosen.
  always @(posedge fe_clk_i) begin
    bit counting_next;
    bit gap;
    int packed_sample;

    if (!fe_rst_ni) settle = 0;
    else if (settle < release_cycles) settle++;
    else if (fe_valid_o) mgb_fe_accept(handle);

    counting_next = fe_rst_ni && settle >= release_cycles;
    gap = !enable || (!counting_next && !reset_valid);
    if (gap_hold > 0) begin
      gap = 1'b1;
      gap_hold--;
    end
    if (gap_period > 1 && gap_phase >= gap_on) gap = 1'b1;
    if (gap_percent > 0 && (next_random() % 100) < gap_percent) gap = 1'b1;
    gap_phase = gap_phase + 1 >= gap_period ? 0 : gap_phase + 1;

    if (gap) begin
      packed_sample = int'(next_random());
      fe_valid_o <= 1'b0;
    end else begin
      packed_sample = mgb_fe_next(handle);
      fe_valid_o <= 1'b1;
    end
    fe_i_o <= packed_sample[7:4];
    fe_q_o <= packed_sample[3:0];
  end

endmodule
