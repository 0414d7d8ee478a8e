# Corner timing and routing check of a finished unit layout
#
# Runs in OpenROAD through the flow's "run" target. Writes pnr_timing.rpt,
# which syn/pnr_summary.py reads. Any missing input is an error.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

proc fail {message} {
  puts "pnr timing: $message"
  exit 1
}

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  fail "missing $spef"
}
read_spef $spef

# Worst slack of each check at each corner
set lines {}
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $ends] == 0} {
      fail "no $check path at corner $corner"
    }
    set worst [[lindex $ends 0] slack]
    foreach end $ends {
      if {[$end slack] < $worst} {
        set worst [$end slack]
      }
    }
    lappend lines [format "slack %s %s %.1f" $corner $check [expr {$worst * 1e12}]]
  }
}

# Signal nets with more than one pin and no wire
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
if {$nets == 0} {
  fail "no signal nets"
}
lappend lines "nets $nets"
lappend lines "unrouted $unrouted"

set report [open $::env(REPORTS_DIR)/pnr_timing.rpt w]
foreach line $lines {
  puts $report $line
  puts $line
}
close $report
