# sample buffer
PNR_LARGE_UNITS += mt_sbuf

# The 236 macros take nine tenths of the area. They are fenced off a ring of
# 30 um along the die edge, where the port registers and their hold cells are
# placed. The two-reader buffer has some 17,000 ends to hold against the clock
# tree, and in a trial at 44% and a density of 0.5 the hold repair found the
# rows beside them packed, so the core is grown and the cells spread further.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.40
export MT_SBUF_MACRO_RING = 30
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))mt_sbuf_macro_fence.tcl

# clock pin at the centre of the die
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))mt_sbuf_clock_pin.tcl

# Repairs keep setup and hold margins, since routed wires took 65 ps of setup
# and 5 ps of hold at the fast corner from what global routing foretold.
export SETUP_SLACK_MARGIN = 80
export HOLD_SLACK_MARGIN = 10
