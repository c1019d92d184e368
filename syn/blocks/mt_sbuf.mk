# sample buffer
PNR_LARGE_UNITS += mt_sbuf

# The 204 macros take nine tenths of the area. They are fenced off a ring of
# 30 um along the die edge, where the port registers and their hold cells are
# placed, and the core is grown to keep them at the same density.
export CORE_UTILIZATION = 44
export PLACE_DENSITY = 0.50
export MT_SBUF_MACRO_RING = 30
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))mt_sbuf_macro_fence.tcl

# clock pin at the centre of the die
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))mt_sbuf_clock_pin.tcl

# Repairs keep setup and hold margins, since routed wires took 65 ps of setup
# and 5 ps of hold at the fast corner from what global routing foretold.
export SETUP_SLACK_MARGIN = 80
export HOLD_SLACK_MARGIN = 10
