# The sums of the four contexts are 48 register-file macros, whose pins are
# placed on the tracks as in the other units with register files.
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))regfile_pin_tracks.tcl
