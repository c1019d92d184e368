# repair on extracted wires
# The sign-off found the long paths from dec_lwr_valid into the decoder's LLR
# queue up to 17 ps late at the slow corner, behind the delay cells that hold
# the short paths from dec_lwr_data on the same cells. They are repaired on the
# routed layout, with hold kept in hand at the fast corner.
set_propagated_clock [all_clocks]
repair_routed_timing -hold_margin 5 -extract_args [list -ext_model_file $::env(RCX_RULES)]
