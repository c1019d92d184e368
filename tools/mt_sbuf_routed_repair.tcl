# repair on extracted wires
# Without it the sign-off finds the paths from det_lrd_req_data into the clash
# table of the LLR array up to 54 ps late at the slow corner, behind the hold
# cells on the same request input. They are repaired on the routed layout, with
# hold kept in hand at the fast corner.
set_propagated_clock [all_clocks]
repair_routed_timing -hold_margin 5 -extract_args [list -ext_model_file $::env(RCX_RULES)]
