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

sta::redirect_file_begin $::env(REPORTS_DIR)/6_signoff.rpt
puts "cells $logic_cells"
puts "unrouted_nets $unrouted_nets"
puts "wiring_faults [check_wiring]"
report_design_area
foreach corner $::env(CORNERS) {
  puts "== setup $corner"
  report_checks -path_delay max -corner $corner -format end -group_path_count 1 -digits 1
  puts "== hold $corner"
  report_checks -path_delay min -corner $corner -format end -group_path_count 1 -digits 1
}
sta::redirect_file_end
