# Timing constraints for mgb_top and each of its units (times in ps, as in
# the ASAP7 libraries)

# Clocks
# The core clock comes first because the flow takes the first period it
# finds here as the synthesis target. Only the units with front-end ports
# have fe_clk_i.
set clk_period 2083
set fe_clk_period 24414

create_clock -name clk_i -period $clk_period [get_ports clk_i]
set has_fe_clk [expr {[llength [get_ports -quiet fe_clk_i]] > 0}]
if {$has_fe_clk} {
  create_clock -name fe_clk_i -period $fe_clk_period [get_ports fe_clk_i]
}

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

# Front-end domain ports of the top and of the ingest and timebase units
set fe_input_names {fe_rst_ni fe_valid_i fe_i_i* fe_q_i* fe_accept_i fe_index_i* time_mark_i}
set fe_output_names {pulse_o fe_accept_o fe_index_o*}

proc mgb_matches {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set core_inputs {}
set fe_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[mgb_matches [get_full_name $port] $fe_input_names]} {
    lappend fe_inputs $port
  } else {
    lappend core_inputs $port
  }
}
set core_outputs {}
set fe_outputs {}
foreach port [all_outputs] {
  if {[mgb_matches [get_full_name $port] $fe_output_names]} {
    lappend fe_outputs $port
  } else {
    lappend core_outputs $port
  }
}
if {!$has_fe_clk && [llength $fe_inputs] + [llength $fe_outputs] > 0} {
  error "front-end ports without fe_clk_i"
}

set_input_delay -clock clk_i -max $clk_io_max $core_inputs
set_input_delay -clock clk_i -min $clk_io_min $core_inputs
set_output_delay -clock clk_i -max $clk_io_max $core_outputs
set_output_delay -clock clk_i -min $clk_io_min $core_outputs
if {[llength $fe_inputs] > 0} {
  set_input_delay -clock fe_clk_i -max $fe_io_max $fe_inputs
  set_input_delay -clock fe_clk_i -min $fe_io_min $fe_inputs
}
if {[llength $fe_outputs] > 0} {
  set_output_delay -clock fe_clk_i -max $fe_io_max $fe_outputs
  set_output_delay -clock fe_clk_i -min $fe_io_min $fe_outputs
}

# Clock crossing
# The front-end clock has no phase or frequency relation to the core clock.
# Every path between them ends in a synchronizer, or in a register that the
# Gray-pointer FIFO or the handshake reads only after its synchronized
# pointer or request says the value has settled. -allow_paths keeps the
# bounds below in force, which a plain asynchronous group would cancel.
if {$has_fe_clk} {
  set_clock_groups -asynchronous -allow_paths -group clk_i -group fe_clk_i

  # The crossing bound is one core period on the data path alone, both ways.
  # That keeps the Gray pointer bits within one read-side step of each other,
  # and FIFO words and handshake values settle well before the two or three
  # synchronizer stages let the other side use them. OpenSTA has no
  # -datapath_only, so clock latency is ignored here and hold is cut instead,
  # because no edge of one clock has a fixed relation to the other.
  set_max_delay -ignore_clock_latency -from [get_clocks clk_i] -to [get_clocks fe_clk_i] \
      $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks fe_clk_i] -to [get_clocks clk_i] \
      $clk_period
  set_false_path -hold -from [get_clocks clk_i] -to [get_clocks fe_clk_i]
  set_false_path -hold -from [get_clocks fe_clk_i] -to [get_clocks clk_i]
}

# Asynchronous inputs
# time_mark_i may change at any time and only feeds the two-flop
# synchronizer in the timebase. Its capture point is defined in samples
# after that synchronizer, so no arrival time is meaningful.
set time_mark [get_ports -quiet time_mark_i]
if {[llength $time_mark] > 0} {
  set_false_path -from $time_mark
}

# Resets
# Reset assertion is asynchronous at every flop and needs no timing, so the
# falling edges of rst_ni and fe_rst_ni are cut. Their rising edges keep the
# port delays of their clocks, so recovery and removal are checked wherever
# they land. In mgb_top, and in the ingest and timebase units, that is the
# first stage of a reset synchronizer. In the other units rst_ni stands for
# the synchronized core reset of mgb_top and reaches every control flop.
set_false_path -fall_from [get_ports rst_ni]
set fe_reset [get_ports -quiet fe_rst_ni]
if {[llength $fe_reset] > 0} {
  set_false_path -fall_from $fe_reset
}
