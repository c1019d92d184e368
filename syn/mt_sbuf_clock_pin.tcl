# The clock enters on M7 at the centre of the die, above the blockages of the
# macros, so that no branch of the tree has to cross the die from an edge.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set x [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set y [expr {([$die yMin] + [$die yMax]) / 2.0 / $dbu}]
place_pin -pin_name clk -layer M7 -location [list $x $y]
