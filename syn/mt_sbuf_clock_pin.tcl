# The clock enters on M7 at the centre of the die, above the blockages of the
# macros, so that no branch of the tree has to cross the die from an edge.
# The pin sits on a crossing of the layer's tracks, as the router takes wires
# of M7 on its tracks only.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M7]]

proc mt_sbuf_on_track { centre origin step } {
  return [expr {$origin + round(($centre - $origin) / double($step)) * $step}]
}
lassign [$grid getGridPatternX 0] x_origin x_count x_step
lassign [$grid getGridPatternY 0] y_origin y_count y_step
set x [mt_sbuf_on_track [expr {([$die xMin] + [$die xMax]) / 2}] $x_origin $x_step]
set y [mt_sbuf_on_track [expr {([$die yMin] + [$die yMax]) / 2}] $y_origin $y_step]
place_pin -pin_name clk -layer M7 -location [list [expr {$x / double($dbu)}] [expr {$y / double($dbu)}]]
