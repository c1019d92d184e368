# Every pin of the register files is a 24 nm M4 stub on one edge, and the
# macro's own M4 supply straps end 24 nm inside it. On the macros whose stubs
# had a vertical track through them, the router ended wires in that gap and left
# hundreds of spacing faults. The macros are moved by less than half a pitch, so
# that each stub lies midway between two vertical tracks and on an M4 track.
set block [ord::get_db_block]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M4]]
lassign [$grid getGridPatternX 0] x_origin x_count x_step
lassign [$grid getGridPatternY 0] y_origin y_count y_step
set core [$block getCoreArea]

proc mt_det_engine_offset {value target step} {
  set offset [expr {($target - $value) % $step}]
  if {2 * $offset > $step} {
    set offset [expr {$offset - $step}]
  }
  return $offset
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # first signal pin
  set pin ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      break
    }
  }
  if {$pin eq ""} {
    error "macro placement: [$inst getName] has no signal pin"
  }
  set pin_x [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set pin_y [expr {([$pin yMin] + [$pin yMax]) / 2}]

  set dx [mt_det_engine_offset $pin_x [expr {$x_origin + $x_step / 2}] $x_step]
  set dy [mt_det_engine_offset $pin_y $y_origin $y_step]

  # stay inside the core
  set box [$inst getBBox]
  if {[$box xMin] + $dx < [$core xMin]} { incr dx $x_step }
  if {[$box xMax] + $dx > [$core xMax]} { incr dx -$x_step }
  if {[$box yMin] + $dy < [$core yMin]} { incr dy $y_step }
  if {[$box yMax] + $dy > [$core yMax]} { incr dy -$y_step }

  # the placer leaves its macros locked
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
  $inst setPlacementStatus $status
  puts "macro placement: [$inst getName] [$inst getOrient] moved by $dx $dy"
}
