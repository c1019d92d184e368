# The macros are kept out of a ring along the die edge. Over 3,000 input
# bits end at registers beside their pins, and each needs room there for the
# delay cells that hold it against the clock tree.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set ring $::env(MT_SBUF_MACRO_RING)
set ::env(RTLMP_FENCE_LX) [expr {[$core xMin] / double($dbu) + $ring}]
set ::env(RTLMP_FENCE_LY) [expr {[$core yMin] / double($dbu) + $ring}]
set ::env(RTLMP_FENCE_UX) [expr {[$core xMax] / double($dbu) - $ring}]
set ::env(RTLMP_FENCE_UY) [expr {[$core yMax] / double($dbu) - $ring}]
