// Loop engine unit testbench

`timescale 1ns / 100ps

module tb_loop;
  import mgb_pkg::*;
  import mgb_model_pkg::*;

  localparam mgb_cfg_t Cfg = MgbDefaultCfg;
  localparam int Channels = Cfg.NumChannels;
  localparam int CommandLimit = 48;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Engine ports
  logic item_valid = 1'b0;
  logic item_ready;
  mgb_loop_item_t item = '0;
  mgb_loop_profile_t [NumProfiles-1:0] profiles = '0;
  logic cmd_valid;
  mgb_loop_cmd_t cmd;
  logic rec_valid;
  logic rec_ready = 1'b1;
  mgb_rec_item_t rec;
  logic idle;

  mgb_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .item_valid_i(item_valid),
      .item_ready_o(item_ready),
      .item_i      (item),
      .profiles_i  (profiles),
      .cmd_valid_o (cmd_valid),
      .cmd_o       (cmd),
      .rec_valid_o (rec_valid),
      .rec_ready_i (rec_ready),
      .rec_o       (rec),
      .idle_o      (idle)
  );

  // Simulator hooks and the signal model
  import "DPI-C" function void tb_exit(int code);
  import "DPI-C" function int tb_error_count();
  import "DPI-C" function chandle plant_new(int seed);
  import "DPI-C" function void plant_config(
    chandle handle,
    real fs,
    real cn0,
    real sigma,
    int samples,
    int bit_period
  );
  import "DPI-C" function void plant_truth(
    chandle handle,
    real doppler,
    real doppler_rate,
    real phase_error,
    real code_error
  );
  import "DPI-C" function int plant_carrier_word(
    chandle handle,
    real hz
  );
  import "DPI-C" function int plant_code_word(
    chandle handle,
    real chips_per_second
  );
  import "DPI-C" function real plant_signal_code(chandle handle);
  import "DPI-C" function void plant_nco(
    chandle handle,
    int carrier_rate,
    int code_rate,
    int delay_blocks
  );
  import "DPI-C" function void plant_integrate(
    chandle handle,
    input real offsets[5],
    output int taps[10],
    int noise
  );
  import "DPI-C" function void plant_integrate_periods(
    chandle handle,
    int periods,
    input real offsets[5],
    output int taps[10],
    input int noise
  );
  import "DPI-C" function void plant_periods(
    chandle handle,
    int period_samples,
    int bit_periods,
    int offset
  );
  import "DPI-C" function void plant_wander(
    chandle handle,
    real peak_cycles,
    int steps
  );
  import "DPI-C" function int plant_edge_phase(chandle handle);
  import "DPI-C" function int plant_last_bit(chandle handle);
  import "DPI-C" function void plant_errors(
    chandle handle,
    output real phase_error,
    output real freq_error,
    output real code_error
  );

  // Drivers, checkers and tests live in a class, so each becomes its own function
  class tb_env;
    `include "tb_loop_env.svh"
    `include "tb_loop_profiles.svh"
    `include "tb_loop_tests.svh"
  endclass

  tb_env env = new();

  // One process per edge, so that the order of checks, outputs and accepts is fixed
  always @(posedge clk) begin
    env.edge_checks();
    if (rst_n && rec_valid && rec_ready) env.take_record(rec);
    if (rst_n && cmd_valid) env.take_command(cmd);
    if (item_valid && item_ready) env.take_item(item);
    env.drive();
  end

  // Output handshake rules
  property p_rec_held;
    @(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready |=> rec_valid && $stable(
        rec
    );
  endproperty
  a_rec_held :
  assert property (p_rec_held)
  else $error("rec_o changed or rec_valid_o fell before rec_ready_i");

  // from the second edge of a reset, because a reset that is low from time zero has no edge
  int reset_edges = 0;

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  property p_quiet_in_reset;
    @(posedge clk) !rst_n && reset_edges > 0 |-> !item_ready && !rec_valid && !cmd_valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("a port is active while rst_ni is low");

  property p_idle_quiet;
    @(posedge clk) disable iff (!rst_n) idle |-> !rec_valid && !cmd_valid;
  endproperty
  a_idle_quiet :
  assert property (p_idle_quiet)
  else $error("idle_o with an output valid");

  property p_busy_after_accept;
    @(posedge clk) disable iff (!rst_n) item_valid && item_ready |=> !idle;
  endproperty
  a_busy_after_accept :
  assert property (p_busy_after_accept)
  else $error("idle_o in the cycle after an accept");

  initial env.main();

endmodule
