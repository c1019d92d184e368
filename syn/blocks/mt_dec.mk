# The decoder places its four units as abstracts, and its own logic is one OR
# of two stops. Each unit has its pins on all four edges, so the 13,000 nets
# between the shifter and the check node array run round both units. The die
# is made about 1,280 um wide to give those nets channels of 200 um, and the
# units are placed by hand.
export CORE_UTILIZATION = 15
export MACRO_PLACE_HALO = 10 10
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))mt_dec_unit_place.tcl

# The parent's own cells are the port buffers, so placement is neither timed
# nor spread for routing. The repair after placement buffers the long nets.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
