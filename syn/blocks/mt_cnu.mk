# The check-node array holds some 26,000 registers and 36 register-file macros.
# Every port input is held against the insertion delay of its clock tree, and
# on the common 40% die the wire of the tree alone added some 60 ps to it, so
# the die is made denser.
export CORE_UTILIZATION = 60

PNR_LARGE_UNITS += mt_cnu

# The repair after the clock tree is left to the hold hook of the large units,
# which may use the delay cells. The repair of the flow pads with buffers alone,
# and its 26,000 buffers filled the rows beside the port inputs before the
# delay cells were allowed. Setup is repaired again after global routing.
export SKIP_CTS_REPAIR_TIMING = 1

# register-file pins off the vertical tracks
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))regfile_pin_tracks.tcl

# The inputs met hold after global routing with nothing in hand, and the
# sign-off times the extracted wires, so the repair keeps a little slack. The
# short paths from s3_post into s4_q_q share their last cells with the long
# ones through the offset subtraction, and padding these cost setup, so setup
# keeps some slack in hand too.
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 20
