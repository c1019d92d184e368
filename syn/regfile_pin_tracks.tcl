# Every pin of the register files is a 24 nm M4 stub on one edge, and the
# macro's own M4 supply straps end 24 nm inside it. Where an M5 track ran within
# about 10 nm of the middle of the stubs, the router came down onto them with a
# via whose M4 landing reached into that gap, and left hundreds of spacing faults
# at that edge. The macros are moved by at most 72 nm, so that each stub lies
# midway between two M5 tracks, as far from the M3 tracks as that allows, and
# on an M4 track.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
lassign [[$block findTrackGrid [$tech findLayer M5]] getGridPatternX 0] m5_origin m5_count m5_step
lassign [[$block findTrackGrid [$tech findLayer M3]] getGridPatternX 0] m3_origin m3_count m3_step
lassign [[$block findTrackGrid [$tech findLayer M4]] getGridPatternY 0] m4_origin m4_count m4_step
set core [$block getCoreArea]

proc track_distance {value origin step} {
  set offset [expr {($value - $origin) % $step}]
  return [expr {min($offset, $step - $offset)}]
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
  set box [$inst getBBox]

  # horizontal shift
  set best_dx ""
  set best_score ""
  for {set dx -72} {$dx < 72} {incr dx} {
    if {[$box xMin] + $dx < [$core xMin] || [$box xMax] + $dx > [$core xMax]} {
      continue
    }
    set m5_distance [track_distance [expr {$pin_x + $dx}] $m5_origin $m5_step]
    set m3_distance [track_distance [expr {$pin_x + $dx}] $m3_origin $m3_step]
    set score [expr {1000000 * $m5_distance + 1000 * $m3_distance - abs($dx)}]
    if {$best_score eq "" || $score > $best_score} {
      set best_score $score
      set best_dx $dx
    }
  }
  if {$best_dx eq ""} {
    error "macro placement: [$inst getName] has no room to move"
  }

  # vertical shift
  set dy [expr {($m4_origin - $pin_y) % $m4_step}]
  if {2 * $dy > $m4_step} {
    incr dy -$m4_step
  }
  if {[$box yMax] + $dy > [$core yMax]} { incr dy -$m4_step }
  if {[$box yMin] + $dy < [$core yMin]} { incr dy $m4_step }

  # the placer leaves its macros locked
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $best_dx}] [expr {$y + $dy}]
  $inst setPlacementStatus $status
  puts "macro placement: [$inst getName] [$inst getOrient] moved by $best_dx $dy"
}
