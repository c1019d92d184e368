# The decoder places its four units as abstracts, and its own logic is one OR
# of two stops. The units are placed by hand with channels of 60 um or more
# between them.
export MACRO_PLACE_HALO = 10 10
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))mt_dec_unit_place.tcl
