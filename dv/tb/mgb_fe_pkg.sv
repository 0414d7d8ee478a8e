// Front-end model DPI imports

package mgb_fe_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  // setup
  import "DPI-C" function int mgb_fe_create(input real sample_rate_hz, input int unsigned seed);
  import "DPI-C" function void mgb_fe_set_clock(input int handle, input real ppm);
  import "DPI-C" function void mgb_fe_set_carrier(input int handle, input real carrier_hz, input real if_hz);
  import "DPI-C" function void mgb_fe_set_levels(input int handle, input real noise_sigma, input real gain,
                                                 input int noise_on);
  import "DPI-C" function void mgb_fe_set_pattern(input int handle, input int on, input int unsigned seed);

  // codes
  import "DPI-C" function int mgb_fe_ca_g2_init(input int prn);
  import "DPI-C" function int mgb_fe_sat_ca(input int handle, input int sat, input int prn);
  import "DPI-C" function int mgb_fe_sat_ca_init(input int handle, input int sat, input int g2_init);
  import "DPI-C" function int mgb_fe_sat_lfsr(input int handle, input int sat, input int length1,
                                              input int unsigned taps1, input int unsigned init1, input int reload1,
                                              input int length2, input int unsigned taps2,
                                              input int unsigned init2, input int reload2, input int code_length);
  import "DPI-C" function int mgb_fe_sat_memory(input int handle, input int sat, input int code_length);
  import "DPI-C" function int mgb_fe_sat_memory_word(input int handle, input int sat, input int word,
                                                     input int unsigned bits);
  import "DPI-C" function int mgb_fe_sat_boc(input int handle, input int sat, input int halves, input int cosine);
  import "DPI-C" function int mgb_fe_code_bit(input int handle, input int sat, input int chip);
  import "DPI-C" function int mgb_fe_code_length(input int handle, input int sat);

  // signal and dynamics
  import "DPI-C" function int mgb_fe_sat_signal(input int handle, input int sat, input real cn0_dbhz,
                                                input real chip_rate_hz, input real code_phase_chips,
                                                input real carrier_phase_cycles, input int data_on,
                                                input int chips_per_bit);
  import "DPI-C" function int mgb_fe_sat_power(input int handle, input int sat, input real cn0_dbhz);
  import "DPI-C" function int mgb_fe_sat_dynamics(input int handle, input int sat, input real doppler_hz,
                                                  input real rate_hz_s, input real jerk_hz_s2,
                                                  input longint at_index);
  import "DPI-C" function int mgb_fe_sat_enable(input int handle, input int sat, input int on);
  import "DPI-C" function real mgb_fe_sat_amplitude(input int handle, input int sat);

  // sample stream, called by mgb_fe_model
  import "DPI-C" function int mgb_fe_next(input int handle);
  import "DPI-C" function void mgb_fe_accept(input int handle);
  import "DPI-C" function void mgb_fe_restart(input int handle);

  // queries
  import "DPI-C" function longint mgb_fe_count(input int handle);
  import "DPI-C" function int mgb_fe_get_sample(input int handle, input longint index);
  import "DPI-C" function int mgb_fe_truth(input int handle, input int sat, input longint index,
                                           output real code_phase, output real code_chips,
                                           output real carrier_phase, output real doppler_hz,
                                           output real code_rate_hz, output int data_bit);

  localparam real CaChipRate = 1.023e6;
  localparam int CaChipsPerBit = 20460;

endpackage
