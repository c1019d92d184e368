# Grid of a parent that places its units as abstracts. Each unit covers M1 to
# M7 and has its supply pins on M7 straps (syn/pdn_unit.tcl), so the parent's
# M8 straps pass over the units and land on those pins.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# cell grid, as the platform's, with M7 and M8 on top
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M8}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.16} -spacing {0.224} -pitch {10.8} -offset {1.0} \
  -snap_to_grid
add_pdn_stripe -grid {top} -layer {M8} -width {0.32} -spacing {0.32} -pitch {10.8} -offset {1.0}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}
add_pdn_connect -grid {top} -layers {M7 M8}

# units, from M8 onto their M7 pins
set unit_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict set unit_masters [$master getName] 1
  }
}
define_pdn_grid -name {units} -voltage_domains {CORE} -macro -cells [dict keys $unit_masters] \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {units} -layers {M7 M8}
