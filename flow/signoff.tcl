# Sign-off figures of the routed unit for the report script

set block [ord::get_db_block]
set physical_only [find_physical_only_masters]

set logic_cells 0
foreach inst [$block getInsts] {
  if {[lsearch -exact $physical_only [[$inst getMaster] getName]] < 0} {
    incr logic_cells
  }
}

# A signal net with two or more pins and no wire is unrouted
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}

# Soonest and last arrival of clk at the registers and macros of one corner
proc tree_arrival {corner} {
  sta::redirect_string_begin
  report_clock_latency -clock clk -corner $corner -digits 3
  set text [sta::redirect_string_end]
  set early {}
  set late {}
  foreach line [split $text "\n"] {
    if {[regexp {^\s*([-0-9.]+)\s+([-0-9.]+) latency\s*$} $line -> min max]} {
      lappend early $min
      lappend late $max
    }
  }
  if {[llength $early] == 0} {
    error "signoff.tcl: no clock latency of clk at $corner"
  }
  return [list [tcl::mathfunc::min {*}$early] [tcl::mathfunc::max {*}$late]]
}

# The port delays start from clk_io. Each corner gets the arrival of its own
# tree there, because one latency for both corners would carry the slow
# tree's delay into the fast corner's hold checks and the reverse into the
# slow corner's setup checks.
unset_propagated_clock [get_clocks clk_io]
foreach corner $::env(CORNERS) {
  set arrival($corner) [tree_arrival $corner]
}

proc time_ports_from {early late} {
  set_clock_latency -source -early $early [get_clocks clk_io]
  set_clock_latency -source -late $late [get_clocks clk_io]
}

sta::redirect_file_begin $::env(REPORTS_DIR)/6_signoff.rpt
puts "cells $logic_cells"
puts "unrouted_nets $unrouted_nets"
puts "wiring_faults [check_wiring]"
report_design_area
foreach corner $::env(CORNERS) {
  lassign $arrival($corner) early late
  time_ports_from $early $late
  puts "port_clock_latency $corner [format %.1f $early] [format %.1f $late]"
  puts "== setup $corner"
  report_checks -path_delay max -corner $corner -format end -group_path_count 1 -digits 1
  puts "== hold $corner"
  report_checks -path_delay min -corner $corner -format end -group_path_count 1 -digits 1
}
sta::redirect_file_end

# Every failing endpoint, for the paths left to mend
sta::redirect_file_begin $::env(REPORTS_DIR)/6_signoff_violators.rpt
foreach corner $::env(CORNERS) {
  time_ports_from {*}$arrival($corner)
  puts "== setup $corner"
  report_checks -path_delay max -corner $corner -format end -group_path_count 100000 -slack_max 0 -digits 1
  puts "== hold $corner"
  report_checks -path_delay min -corner $corner -format end -group_path_count 100000 -slack_max 0 -digits 1
}
sta::redirect_file_end
