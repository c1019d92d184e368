# The register-file macros carry their signal pins 0.024 um wide on M4, one
# spacing away from their own M4 supply straps. A via dropped into such a pin
# lands its M4 pad on the strap's spacing, and the router kept doing so, so the
# route did not close. A V4 blockage over the pin column makes every pin be
# entered by an M4 wire from outside the macro. The blockages are removed again
# after detailed routing (mt_shf_regfile_vias_clear.tcl).
set block [ord::get_db_block]
set v4 [[ord::get_db_tech] findLayer V4]
set depth [ord::microns_to_dbu 0.1]
set count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![string match fakeregfile* [$master getName]]} {
    continue
  }
  set box [$inst getBBox]
  # pins lie on the master's left edge
  switch [$inst getOrient] {
    R0 - MX {
      set x1 [$box xMin]
      set x2 [expr {[$box xMin] + $depth}]
    }
    MY - R180 {
      set x1 [expr {[$box xMax] - $depth}]
      set x2 [$box xMax]
    }
    default {
      error "mt_shf: [$inst getName] is turned to [$inst getOrient]"
    }
  }
  odb::dbObstruction_create $block $v4 $x1 [$box yMin] $x2 [$box yMax]
  incr count
}
puts "mt_shf: V4 blockage over the pins of $count register-file macros"
