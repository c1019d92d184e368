# options
set top ""
set file_list ""
set sdc_file ""
set out_dir ""
set threads 4
set effort medium
set libs {}
set dont_use {}
set defines {}
set resets {}
set parameters {}
set blackboxes {}
set placed_cells {}

set words $argv
while {[llength $words] > 0} {
  set words [lassign $words option value]
  switch -- $option {
    -top { set top $value }
    -f { set file_list $value }
    -sdc { set sdc_file $value }
    -out { set out_dir $value }
    -threads { set threads $value }
    -effort { set effort $value }
    -lib { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -define { lappend defines $value }
    -reset { lappend resets $value }
    -param { lappend parameters $value }
    -blackbox { lappend blackboxes $value }
    -placed_cell { lappend placed_cells $value }
    default { error "synth.tcl: unknown option $option" }
  }
}
foreach {name value} [list -top $top -f $file_list -sdc $sdc_file -out $out_dir] {
  if {$value eq ""} { error "synth.tcl: $name is needed" }
}

# file lists, nested with -f, paths from the current folder
proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  while {[llength $words] > 0} {
    set words [lassign $words word]
    if {$word eq "-f" || $word eq "-F"} {
      set words [lassign $words nested]
      read_file_list $nested sources includes
    } elseif {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne "" && [lsearch -exact $includes $dir] < 0} { lappend includes $dir }
      }
    } elseif {[lsearch -exact $sources $word] < 0} {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
read_file_list $file_list sources includes

file mkdir $out_dir
set_thread_count $threads

# libraries, cells before macros, as the first sets the units
read_liberty {*}$libs
if {[llength $dont_use] > 0} {
  set_dont_use [get_lib_cells $dont_use]
}

set rtl_options [list -top $top]
foreach dir $includes { lappend rtl_options -include $dir }
foreach name $defines { lappend rtl_options -define $name }
foreach setting $parameters { lappend rtl_options -parameter $setting }
foreach module $blackboxes { lappend rtl_options -blackbox $module }
read_rtl {*}$rtl_options {*}$sources
set_design_rules -same_polarity
if {[llength $resets] > 0} {
  set_reset_inputs $resets
}
link_design $top
read_sdc $sdc_file

synthesize -effort $effort -stages $out_dir/stages

write_netlist $out_dir/$top.v

# Synthesis keeps a barred cell where a source places one, with warning
# OUT-012. Only the cells of -placed_cell may come in that way, and the
# report counts them.
proc barred_cell {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} { return 1 }
  }
  return 0
}
array set placed_count {}
array set barred_seen {}
set foreign_barred {}
foreach pattern $dont_use {
  foreach cell [get_cells -hierarchical -quiet -filter "ref_name =~ $pattern" *] {
    set instance [get_full_name $cell]
    if {[info exists barred_seen($instance)]} { continue }
    set barred_seen($instance) 1
    set name [get_property $cell ref_name]
    if {[barred_cell $name $placed_cells]} {
      incr placed_count($name)
    } else {
      lappend foreign_barred "$instance ($name)"
    }
  }
}
set channel [open $out_dir/placed_cells.rpt w]
foreach name [lsort [array names placed_count]] {
  puts $channel "$name\t$placed_count($name)"
}
close $channel
if {[llength $foreign_barred] > 0} {
  error "synth.tcl: barred cells in the netlist that no -placed_cell allows: [join $foreign_barred {, }]"
}

# reports
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 10 -digits 1 > $out_dir/paths.rpt
report_checks -path_count 1000 -format end -digits 1 > $out_dir/endpoints.rpt
report_worst_slack -max -digits 1 > $out_dir/worst_slack.rpt
report_tns -max -digits 1 > $out_dir/tns.rpt

# Paths from an input to an output cross the unit border without a register.
# The reset inputs are left out: a unit's reset comes from the synchronizer's
# register, and the clear arcs of the registers are timed as recovery and removal.
set feed_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_property $port name]
  if {[lsearch -exact $resets $name] < 0} { lappend feed_inputs $name }
}
report_checks -from [get_ports $feed_inputs] -to [all_outputs] -path_count 200 -format end -digits 1 \
    > $out_dir/feedthrough.rpt

# summary rows
proc read_lines {path} {
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

# worst paths by the estimate of the layout, which buffers wide nets as the
# router will; the first row of a path is its start register or input buffer
set path_rows {}
set path ""
foreach line [concat [read_lines $out_dir/estimate.rpt] {""}] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} $line -> startpoint endpoint slack]} {
    set path [list $top [format %.1f $slack] $startpoint $endpoint]
    set depth -1
  } elseif {$path ne "" && [regexp {^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9]+\s+\S} $line]} {
    incr depth
  } elseif {$path ne "" && [string trim $line] eq ""} {
    lappend path_rows [join [concat $path [list $depth]] "\t"]
    set path ""
  }
}
set path_rows [lsort -real -index 1 [lmap row $path_rows { split $row "\t" }]]
set estimate_slack [lindex $path_rows 0 1]
# a design without a timed path through logic, such as a lone clock gate
if {$estimate_slack eq ""} {
  set estimate_text -
} else {
  set estimate_text [format %.1f $estimate_slack]
}
set path_rows [lmap row $path_rows { join $row "\t" }]

set feedthrough_count 0
foreach line [read_lines $out_dir/feedthrough.rpt] {
  if {[regexp {^Endpoint \S+, slack} $line]} { incr feedthrough_count }
}

set macro_count 0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} { incr macro_count }
}

array set result {}
foreach line [read_lines $out_dir/results.rpt] {
  if {[regexp {^(cells|registers|area) (\S+)$} $line -> name value]} {
    set result($name) $value
  }
}

set channel [open $out_dir/summary.tsv w]
puts $channel [join [list $top $result(cells) $result(registers) $macro_count $result(area) \
    $estimate_text [format %.1f [worst_slack -max]] [format %.1f [total_negative_slack -max]] \
    $feedthrough_count] "\t"]
close $channel

set channel [open $out_dir/worst_paths.tsv w]
foreach row $path_rows { puts $channel $row }
close $channel

# Ideal-clock misses, grouped by start and end with the bit indexes taken out,
# so that a wide bus counts once. Each group gets the full path of its worst
# endpoint, where the fanout of every stage tells a net that layout buffers
# from a path that is too deep.
report_checks -path_count 1000000 -slack_max 0 -format end -digits 1 > $out_dir/ideal_misses.rpt
proc group_name {name} { regsub -all {\[[0-9]+\]} $name {[*]} }
set groups {}
foreach line [read_lines $out_dir/ideal_misses.rpt] {
  if {$line eq "" || $line eq "no path is found"} { continue }
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> endpoint slack startpoint]} {
    error "synth.tcl: unparsed line in ideal_misses.rpt: $line"
  }
  if {$slack >= 0} { continue }
  set key [list [group_name $startpoint] [group_name $endpoint]]
  if {![dict exists $groups $key]} {
    dict set groups $key [list $slack $endpoint 1]
  } else {
    lassign [dict get $groups $key] worst worst_endpoint count
    if {$slack < $worst} { set worst $slack; set worst_endpoint $endpoint }
    dict set groups $key [list $worst $worst_endpoint [expr {$count + 1}]]
  }
}
set group_rows {}
dict for {key value} $groups { lappend group_rows [concat $key $value] }
set group_rows [lsort -real -index 2 $group_rows]

set ideal_limit 100
set shown [lrange $group_rows 0 [expr {$ideal_limit - 1}]]
set ends {}
foreach group $shown {
  set endpoint [lindex $group 3]
  set pin [get_pins -quiet $endpoint]
  if {[llength $pin] == 0} { set pin [get_ports -quiet $endpoint] }
  if {[llength $pin] != 1} { error "synth.tcl: no single pin or port $endpoint" }
  lappend ends $pin
}

# one timing pass for the paths of every group
set paths [dict create]
if {[llength $ends] > 0} {
  report_checks -to $ends -path_count [llength $ends] -digits 1 > $out_dir/ideal_paths.rpt
  set endpoint ""
  foreach line [read_lines $out_dir/ideal_paths.rpt] {
    if {[regexp {^Endpoint (\S+), slack} $line -> endpoint]} {
      dict set paths $endpoint [list $line]
    } elseif {$endpoint ne ""} {
      dict lappend paths $endpoint $line
    }
  }
} else {
  set channel [open $out_dir/ideal_paths.rpt w]
  close $channel
}

# cells after the start register or input port, the largest fanout, and the
# delay of the stages that drive 16 pins or more
set ideal_rows {}
foreach group $shown {
  lassign $group start_group end_group worst endpoint count
  if {![dict exists $paths $endpoint]} { error "synth.tcl: no ideal-clock path to $endpoint" }
  set depth 0
  set largest 0
  set wide_delay 0.0
  set startpoint ""
  set slack ""
  foreach line [dict get $paths $endpoint] {
    if {[regexp {^Startpoint (\S+),} $line -> name]} {
      set startpoint $name
    } elseif {[regexp {^\s+(-?[0-9.]+)\s+-?[0-9.]+\s+[v^]\s+([0-9]+)\s+\S+\s+\S+\s+(\S+)} $line -> delay fanout pin]} {
      if {$fanout > $largest} { set largest $fanout }
      if {$fanout >= 16} { set wide_delay [expr {$wide_delay + $delay}] }
      if {[string first " -> " $line] >= 0 && $pin ne $startpoint} { incr depth }
    } elseif {[regexp {^\s+(-?[0-9.]+)\s+slack} $line -> value]} {
      set slack $value
    }
  }
  if {$slack eq "" || $startpoint eq ""} { error "synth.tcl: unparsed ideal-clock path to $endpoint" }
  lappend ideal_rows [join [list $top $slack $startpoint $endpoint $count $depth $largest \
      [format %.1f $wide_delay]] "\t"]
}
set channel [open $out_dir/ideal_paths.tsv w]
foreach row $ideal_rows { puts $channel $row }
if {[llength $group_rows] > $ideal_limit} {
  puts $channel [join [list $top - further_groups - [expr {[llength $group_rows] - $ideal_limit}] - - -] "\t"]
}
close $channel
