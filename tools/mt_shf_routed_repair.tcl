# repair on extracted wires
# The fast corner lost up to 27 ps of hold slack on the routed wires against
# the estimate of global routing, on port inputs into the posterior RAM pins
# and on sign registers. The via blockage of detailed routing is removed
# first, then hold and setup are repaired on the routed layout.
source [file join [file dirname [info script]] .. syn mt_shf_regfile_vias_clear.tcl]
set_propagated_clock [all_clocks]
repair_routed_timing -hold_margin 5 -extract_args [list -ext_model_file $::env(RCX_RULES)]
