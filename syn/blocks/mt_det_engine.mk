# The engine takes some 1,500 port inputs, every one held against the latency
# of its clock tree.
PNR_LARGE_UNITS += mt_det_engine

# register-file pins off the vertical tracks
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))regfile_pin_tracks.tcl
