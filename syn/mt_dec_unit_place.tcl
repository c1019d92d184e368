# The decoder's units are placed by hand. Some 13,000 nets run between the
# shifter and the check node array, which face each other across a 60 um
# channel. The sequencer, which takes every port of the decoder, sits above
# the shifter, and the syndrome unit above the check node array.
# Every origin is a multiple of 0.192 um, a pitch common to the tracks of M4 to
# M7, so that the units' pins lie on the parent's tracks. The placer's own
# alignment refused the check node array (MPL-0005).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set step [expr {round(0.192 * $dbu)}]

foreach {name x y} {u_shf 40 40 u_cnu 476 106 u_lseq 126 476 u_synd 560 560} {
  set inst [$block findInst $name]
  if {$inst eq "NULL"} {
    error "no unit $name to place"
  }
  $inst setOrient R0
  $inst setLocation [expr {round($x * $dbu) / $step * $step}] [expr {round($y * $dbu) / $step * $step}]
  $inst setPlacementStatus FIRM
}
