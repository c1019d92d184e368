# The decoder's units are placed by hand. The shifter and the check node array
# face each other across a channel of 200 um in the middle of the die, with
# as much room above and below them. The sequencer, which takes every port of
# the decoder, sits below the channel, and the syndrome unit beside it.
# Every origin is a multiple of 0.192 um, a pitch common to the tracks of M4 to
# M7, so that the units' pins lie on the parent's tracks. The placer's own
# alignment refused the check node array.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set step [expr {round(0.192 * $dbu)}]

foreach {name x y} {u_shf 200 450 u_cnu 776 516 u_lseq 575 130 u_synd 1000 200} {
  set inst [$block findInst $name]
  if {$inst eq "NULL"} {
    error "no unit $name to place"
  }
  $inst setOrient R0
  $inst setLocation [expr {round($x * $dbu) / $step * $step}] [expr {round($y * $dbu) / $step * $step}]
  $inst setPlacementStatus FIRM
}
