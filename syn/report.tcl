# Slow-corner timing of the synthesized netlist and a summary of the run
#
# Runs in OpenROAD through the flow's "run" target, which supplies the design
# variables. Any missing report, unparsed line or empty result is an error.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC
set paths_per_unit 3
set top_paths 10
# Endpoints under this slack are listed as tight. We keep it before
# placement for the wire delay and clock skew that layout adds.
set margin 300e-12
set report_file $::env(REPORTS_DIR)/synth_timing.rpt
set stat_file $::env(REPORTS_DIR)/synth_stat.txt

proc fail {message} {
  puts "synth report: $message"
  exit 1
}

proc ps {seconds} {
  return [format "%.0f" [expr {$seconds * 1e12}]]
}

# Unit of a pin: the instance name up to its first hierarchy separator.
# Cells that synthesis left unnamed (mapped register arrays) get "".
proc unit_of {pin} {
  if {[$pin is_top_level_port]} {
    return "(ports)"
  }
  set name [get_full_name [$pin instance]]
  regsub {^\\} $name {} name
  set cut [string first "." $name]
  if {$cut < 0} {
    return ""
  }
  return [string range $name 0 [expr {$cut - 1}]]
}

# Endpoints
# Before placement the reset nets are unbuffered, so we time data pins only:
# register data inputs, macro inputs other than the clock, and outputs.
set block [ord::get_db_block]
set macro_pins {}
set macros {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  lappend macros [$inst getName]
  set found 0
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getIoType] == "INPUT" && [$mterm getSigType] == "SIGNAL"} {
      set pin [get_pins -quiet "[$inst getName]/[$mterm getName]"]
      if {$pin != "" && ![sta::is_clock_src $pin] &&
          [lsearch -exact {clk rclk wclk} [$mterm getName]] < 0} {
        lappend macro_pins $pin
        incr found
      }
    }
  }
  if {$found == 0} {
    fail "no data pins found on macro [$inst getName]"
  }
}
set async_pins {}
foreach pin [all_registers -async_pins] {
  dict set async_pins [get_full_name $pin] 1
}
set register_pins {}
foreach pin [all_registers -data_pins] {
  if {![dict exists $async_pins [get_full_name $pin]]} {
    lappend register_pins $pin
  }
}
set endpoints [concat $register_pins $macro_pins [all_outputs]]
if {[llength $endpoints] == 0} {
  fail "no endpoints found"
}

# Worst path to every endpoint
set ends [find_timing_paths -path_delay max -corner $corner -to $endpoints \
    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
if {[llength $ends] == 0} {
  fail "no timed paths"
}

array set group_slack {}
array set group_failing {}
array set unit_slack {}
array set unit_failing {}
array set unit_paths {}
array set unit_tight {}
set tight_lines {}
set top_lines {}
foreach end $ends {
  set path [$end path]
  set slack [$end slack]
  set end_pin [$path pin]
  set start_pin [[$path start_path] pin]
  if {[$end is_path_delay]} {
    set group "crossing bound"
  } else {
    set group [get_name [$end target_clk]]
  }
  if {![info exists group_slack($group)] || $slack < $group_slack($group)} {
    set group_slack($group) $slack
  }
  if {$slack < 0} {
    incr group_failing($group)
  }
  # A path to an unnamed register is charged to the unit that launches it
  set unit [unit_of $end_pin]
  if {$unit == ""} {
    set unit [unit_of $start_pin]
  }
  if {$unit == ""} {
    set unit "(unnamed)"
  }
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
  }
  if {$slack < 0} {
    incr unit_failing($unit)
  }
  set line [format "    %8s  %-14s %s -> %s" [ps $slack] $unit [get_full_name $start_pin] \
      [get_full_name $end_pin]]
  if {$slack < $margin} {
    incr unit_tight($unit)
    lappend tight_lines $line
  }
  if {[llength $top_lines] < $top_paths} {
    lappend top_lines $line
  }
  if {![info exists unit_paths($unit)] || [llength $unit_paths($unit)] < $paths_per_unit} {
    lappend unit_paths($unit) [list $slack [get_full_name $start_pin] [get_full_name $end_pin]]
  }
}

# Named checks
# Loops and adds that the pipeline was planned around. Each pattern must
# match registers of the netlist, so a renamed register fails the report.
set checks {
  {"LFSR feedback" {u_codegen.gen_lfsr*.u_lfsr.state_o*}}
  {"Carrier NCO" {u_correlator.u_datapath.phase_low_q* u_correlator.u_datapath.phase_high_q*
                  u_correlator.u_datapath.s2_sector_q* u_correlator.u_datapath.s2_end_low_q*
                  u_correlator.u_datapath.s2_latch_low_q*}}
  {"Tap accumulators" {u_correlator.u_datapath.acc_q*}}
}
set check_lines {}
foreach check $checks {
  lassign $check label patterns
  set pins {}
  foreach pin $register_pins {
    set name [get_full_name $pin]
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend pins $pin
        break
      }
    }
  }
  if {[llength $pins] == 0} {
    fail "no registers match the $label check"
  }
  set worst [find_timing_paths -path_delay max -corner $corner -to $pins -group_path_count 1]
  if {[llength $worst] != 1} {
    fail "no timed path for the $label check"
  }
  set path [[lindex $worst 0] path]
  lappend check_lines [format "%-20s %10s %8d  %s -> %s" $label [ps [[lindex $worst 0] slack]] \
      [llength $pins] [get_full_name [[$path start_path] pin]] [get_full_name [$path pin]]]
}

# Full report for reading
report_checks -path_delay max -corner $corner -to $endpoints -group_path_count 50 \
    -endpoint_path_count 1 -format full_clock_expanded > $report_file
if {![file exists $report_file] || [file size $report_file] == 0} {
  fail "timing report $report_file was not written"
}

# Cell count and area from the synthesis statistics
if {![file exists $stat_file]} {
  fail "missing $stat_file"
}
set stat [open $stat_file r]
set cells ""
set area ""
set cell_sum 0
set stat_macros 0
set line_number 0
set number {[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?}
set counters {wires|wire bits|public wires|public wire bits|ports|port bits|memories|memory bits|processes|submodules}
while {[gets $stat line] >= 0} {
  incr line_number
  set text [string trim $line]
  if {$text == "" || [regexp {^\|[ |]*$} $text] || $text == "=== mgb_top ===" ||
      [regexp {^\d+\. Printing statistics\.$} $text] ||
      [regexp {^Found gzip magic in file .*, decompressing using zlib\.$} $text] ||
      [regexp {^(\+-+|\|\s+\+-)(Local Count|Local Area), excluding submodules\.$} $text] ||
      [regexp "^\\d+\\s+-\\s+($counters)\$" $text] ||
      [regexp "^of which used for sequential elements: $number \\($number%\\)\$" $text]} {
    continue
  }
  if {[regexp "^(\\d+)\\s+$number\\s+cells\$" $text -> count]} {
    set cells $count
  } elseif {[regexp "^Chip area for module '\\\\mgb_top': ($number)\$" $text -> value]} {
    set area $value
  } elseif {[regexp "^(\\d+)\\s+$number\\s+(\\S+)\$" $text -> count cell]} {
    incr cell_sum $count
    if {[string match fake* $cell]} {
      incr stat_macros $count
    }
  } else {
    fail "unparsed line $line_number of $stat_file: $text"
  }
}
close $stat
if {$cells == "" || $area == ""} {
  fail "no cell count or area in $stat_file"
}
if {$cell_sum != $cells} {
  fail "cell types in $stat_file add up to $cell_sum, not $cells"
}
if {$stat_macros != [llength $macros]} {
  fail "macro count differs: $stat_macros in $stat_file, [llength $macros] in the netlist"
}

# Summary
puts ""
puts "Synthesis of mgb_top at the $corner corner (times in ps)"
puts ""
puts [format "%-16s %10s %8s" "Path group" "Worst" "Failing"]
foreach group [lsort [array names group_slack]] {
  set failing [expr {[info exists group_failing($group)] ? $group_failing($group) : 0}]
  puts [format "%-16s %10s %8d" $group [ps $group_slack($group)] $failing]
}
puts ""
puts [format "%-20s %10s %8s %8s" "Unit" "Worst" "Failing" "Tight"]
set units {}
foreach unit [array names unit_slack] {
  lappend units [list $unit $unit_slack($unit)]
}
foreach entry [lsort -real -index 1 $units] {
  set unit [lindex $entry 0]
  set failing [expr {[info exists unit_failing($unit)] ? $unit_failing($unit) : 0}]
  set tight [expr {[info exists unit_tight($unit)] ? $unit_tight($unit) : 0}]
  puts [format "%-20s %10s %8d %8d" $unit [ps $unit_slack($unit)] $failing $tight]
  foreach path $unit_paths($unit) {
    puts [format "    %8s  %s -> %s" [ps [lindex $path 0]] [lindex $path 1] [lindex $path 2]]
  }
}
puts ""
puts "Worst $top_paths endpoints"
foreach line $top_lines {
  puts $line
}
puts ""
puts "Endpoints under [ps $margin] ps: [llength $tight_lines]"
foreach line $tight_lines {
  puts $line
}
puts ""
puts [format "%-20s %10s %8s" "Check" "Worst" "Pins"]
foreach line $check_lines {
  puts $line
}
puts ""
puts "Cells: $cells"
puts "Area: $area um2"
puts "Macros: [llength $macros]"
foreach master [lsort -unique [lmap name $macros {[[$block findInst $name] getMaster] getName}]] {
  set count [llength [lsearch -all [lmap name $macros {[[$block findInst $name] getMaster] getName}] $master]]
  puts "    $count $master"
}
puts "Endpoints timed: [llength $ends]"
puts "Full paths: $report_file"
