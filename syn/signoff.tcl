source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef_file $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef_file]} {
  read_spef $spef_file
} else {
  error "signoff: no extracted parasitics in $spef_file"
}
set_propagated_clock [all_clocks]

# one line of name and value for each figure
set report [open $::env(REPORTS_DIR)/signoff.txt w]

# routing
# A net with two or more pins and no wire is unrouted. Power nets are left to
# the grid.
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} { continue }
  if {[$net getITermCount] + [$net getBTermCount] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted } else { incr routed }
}
puts $report "routed_nets $routed"
puts $report "unrouted_nets $unrouted"

# setup and hold at each corner
foreach corner $::env(CORNERS) {
  puts $report "setup_wns_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $report "hold_wns_$corner [format %.1f [worst_slack -min -corner $corner]]"
  report_checks -corner $corner -path_delay max -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -corner $corner -path_delay max -fields {fanout cap slew} \
    >> $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
  report_checks -corner $corner -path_delay min -fields {fanout cap slew} \
    >> $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}

close $report
