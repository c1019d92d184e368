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

# clock gates
# A gate counts as checked at a corner when a setup and a hold check end at
# one of its inputs other than the clock. The test input is tied low, so the
# checks are those of the enable.
set gates [get_cells -quiet -filter "is_clock_gate == 1" *]
puts $report "clock_gates [llength $gates]"
if {[llength $gates] > 0} {
  set gate_inputs {}
  foreach gate $gates {
    set inputs {}
    foreach pin [get_pins -of_objects $gate -filter "direction == input"] {
      if {![get_property [get_property $pin liberty_port] is_clock]} { lappend inputs $pin }
    }
    lappend gate_inputs $inputs
  }
  foreach corner $::env(CORNERS) {
    foreach {delay name} {max setup min hold} {
      set checked 0
      set worst ""
      foreach inputs $gate_inputs {
        set paths [find_timing_paths -to $inputs -path_delay $delay -corner $corner]
        if {[llength $paths] == 0} { continue }
        incr checked
        foreach path $paths {
          set slack [get_property $path slack]
          if {$worst eq "" || $slack < $worst} { set worst $slack }
        }
      }
      puts $report "gating_${name}_checked_$corner $checked"
      if {$worst ne ""} {
        puts $report "gating_${name}_$corner [format %.1f $worst]"
      }
    }
    report_checks -corner $corner -path_delay min_max -to [concat {*}$gate_inputs] \
      -fields {fanout cap slew} > $::env(REPORTS_DIR)/signoff_gating_$corner.rpt
  }
}

close $report

# idle power at the slow corner (WC)
# A gated unit names the input port of its gate's enable in PNR_CLOCK_ENABLE.
# The clock runs, every other input is still and the reset is released. The
# enable is held at 1 and then at 0, both as a constant for timing and as the
# duty of the port for the activity that the power analysis propagates, since
# that analysis takes no constant through the gate's latch.
if {[info exists ::env(PNR_CLOCK_ENABLE)] && $::env(PNR_CLOCK_ENABLE) ne ""} {
  set enable [get_ports $::env(PNR_CLOCK_ENABLE)]
  set_power_activity -input -activity 0
  if {[llength [get_ports -quiet rst_n]] > 0} {
    set_case_analysis 1 [get_ports rst_n]
    set_power_activity -input_ports [get_ports rst_n] -activity 0 -duty 1
  }
  foreach {state value} {open 1 closed 0} {
    set_case_analysis $value $enable
    set_power_activity -input_ports $enable -activity 0 -duty $value
    report_power -corner WC -format json -digits 5 > $::env(REPORTS_DIR)/idle_power_$state.json
    report_power -corner WC -digits 5 > $::env(REPORTS_DIR)/idle_power_$state.rpt
    if {[llength $gates] > 0} {
      report_power -corner WC -instances $gates -digits 5 >> $::env(REPORTS_DIR)/idle_power_$state.rpt
    }
  }
}
