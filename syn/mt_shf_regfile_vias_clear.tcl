# remove the V4 blockages of mt_shf_regfile_vias.tcl
set block [ord::get_db_block]
set count 0
foreach obstruction [$block getObstructions] {
  if {[[[$obstruction getBBox] getTechLayer] getName] eq "V4"} {
    odb::dbObstruction_destroy $obstruction
    incr count
  }
}
puts "mt_shf: removed $count V4 blockages"
