# repair on extracted wires
# The sign-off found the long paths from s3_pos into s4_q_q 10 to 13 ps later
# than the estimate of global routing had, behind the hold cells that their
# short paths from s3_post share. They are repaired on the routed layout, with
# hold kept in hand at the fast corner.
set_propagated_clock [all_clocks]
repair_routed_timing -hold_margin 5 -extract_args [list -ext_model_file $::env(RCX_RULES)]
