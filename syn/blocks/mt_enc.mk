# The sums of the write groups are register-file macros, whose pins are placed
# on the tracks as in the other units with register files. Without it the route
# left some 1,400 spacing faults and shorts on M4 at the macros' pin edges.
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))regfile_pin_tracks.tcl

# Hold repair keeps a margin, since the routed block lost up to 7 ps of hold at
# the fast corner against what the repair after the clock tree saw.
export HOLD_SLACK_MARGIN = 10
