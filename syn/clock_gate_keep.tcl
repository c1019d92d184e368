# Sizing and the clock tree leave the integrated clock gates as they are. The
# tree is then built below each gate, from its output.
set clock_gates [get_cells -quiet -filter "is_clock_gate == 1" *]
if {[llength $clock_gates] > 0} {
  puts "clock gates kept: [llength $clock_gates]"
  set_dont_touch $clock_gates
}
