# gatesyn script for make synth

if {[llength $argv] < 9 || [llength $argv] > 11} {
  puts stderr "synth.tcl: expected 9 to 11 words, got [llength $argv]"
  exit 2
}
lassign $argv top reset file_list sdc_file out_dir threads dont_use lef_files lib_files stages_dir seed

# Libraries, macros last
foreach lib $lib_files {
  read_liberty $lib
}
foreach lef $lef_files {
  read_lef $lef
}
set_dont_use $dont_use
set_thread_count $threads

# File list
set include_options {}
set rtl_files {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
    foreach dir [split [string trimright $dirs +] +] {
      lappend include_options -include $dir
    }
    continue
  }
  lappend rtl_files $line
}
close $list_channel

# Registers keep their polarity for the equivalence check
set_design_rules -same_polarity
set_reset_inputs $reset

read_rtl -top $top {*}$include_options {*}$rtl_files
read_sdc $sdc_file

# Inner stages guide the equivalence check and leave the netlist as it is
set synth_options {-effort medium}
if {$seed ne ""} {
  lappend synth_options -seed $seed
}
if {$stages_dir ne ""} {
  file mkdir $stages_dir
  lappend synth_options -stages $stages_dir
}
synthesize {*}$synth_options

# Reports
report_results > $out_dir/results.rpt
report_worst_slack -max -digits 1 > $out_dir/worst_slack.rpt
report_tns -max -digits 1 > $out_dir/tns.rpt
report_checks -path_count 10 -digits 1 > $out_dir/timing.rpt
report_checks -path_count 1000000 -slack_max 0 -format end -digits 1 > $out_dir/violators.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt

write_netlist -flat $out_dir/$top.v
