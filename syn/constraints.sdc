# Timing constraints for mgb_top (times in ps, as in the ASAP7 libraries)

# Clocks
# The core clock comes first because the flow takes the first period it
# finds here as the synthesis target.
set clk_period 2083
set fe_clk_period 24414

create_clock -name clk_i -period $clk_period [get_ports clk_i]
create_clock -name fe_clk_i -period $fe_clk_period [get_ports fe_clk_i]

# Port budgets
# We give the logic outside the block 30% of its clock period before an
# input arrives and after an output leaves. The minimum delays stand for the
# fastest register-to-register path outside, so hold is checked at the ports.
set io_max_share 0.3
set io_min_share 0.05

set clk_io_max [expr {$clk_period * $io_max_share}]
set clk_io_min [expr {$clk_period * $io_min_share}]
set fe_io_max [expr {$fe_clk_period * $io_max_share}]
set fe_io_min [expr {$fe_clk_period * $io_min_share}]

set fe_input_names {fe_rst_ni fe_valid_i fe_i_i* fe_q_i* time_mark_i}
set fe_output_names {pulse_o}
set fe_inputs [get_ports $fe_input_names]
set fe_outputs [get_ports $fe_output_names]

proc mgb_matches {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {![mgb_matches [get_full_name $port] $fe_input_names]} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {![mgb_matches [get_full_name $port] $fe_output_names]} {
    lappend core_outputs $port
  }
}

set_input_delay -clock clk_i -max $clk_io_max $core_inputs
set_input_delay -clock clk_i -min $clk_io_min $core_inputs
set_output_delay -clock clk_i -max $clk_io_max $core_outputs
set_output_delay -clock clk_i -min $clk_io_min $core_outputs
set_input_delay -clock fe_clk_i -max $fe_io_max $fe_inputs
set_input_delay -clock fe_clk_i -min $fe_io_min $fe_inputs
set_output_delay -clock fe_clk_i -max $fe_io_max $fe_outputs
set_output_delay -clock fe_clk_i -min $fe_io_min $fe_outputs

# Clock crossing
# The front-end clock has no phase or frequency relation to the core clock.
# Every path between them ends in a synchronizer, or in a register that the
# Gray-pointer FIFO or the handshake reads only after its synchronized
# pointer or request says the value has settled. -allow_paths keeps the
# bounds below in force, which a plain asynchronous group would cancel.
set_clock_groups -asynchronous -allow_paths -group clk_i -group fe_clk_i

# The crossing bound is one core period on the data path alone, both ways.
# That keeps the Gray pointer bits within one read-side step of each other,
# and FIFO words and handshake values settle well before the two or three
# synchronizer stages let the other side use them. OpenSTA has no
# -datapath_only, so clock latency is ignored here and hold is cut instead,
# because no edge of one clock has a fixed relation to the other.
set_max_delay -ignore_clock_latency -from [get_clocks clk_i] -to [get_clocks fe_clk_i] $clk_period
set_max_delay -ignore_clock_latency -from [get_clocks fe_clk_i] -to [get_clocks clk_i] $clk_period
set_false_path -hold -from [get_clocks clk_i] -to [get_clocks fe_clk_i]
set_false_path -hold -from [get_clocks fe_clk_i] -to [get_clocks clk_i]

# Asynchronous inputs
# time_mark_i may change at any time and only feeds the two-flop
# synchronizer in the timebase. Its capture point is defined in samples
# after that synchronizer, so no arrival time is meaningful.
set_false_path -from [get_ports time_mark_i]

# fe_rst_ni only reaches the clear pins of the front-end reset
# synchronizers, which take it asynchronously and release it on fe_clk_i.
set_false_path -from [get_ports fe_rst_ni]

# rst_ni reaches only the clear pins of the core reset synchronizers (the one
# in mgb_top and those in the ingest and the timebase). Every other core flop
# is reset by a synchronizer output. The assertion clears the synchronizers
# asynchronously and needs no timing, so its falling edge is cut. The rising
# edge keeps the clk_i input delay, so recovery and removal are still checked
# at the first stage of each synchronizer.
set_false_path -fall_from [get_ports rst_ni]
