# A delay cell gives about three times the delay of the smallest buffer in
# use, so far fewer cells pad the inputs. The delay cells stay out of
# synthesis and of every other step.
unset_dont_use [get_lib_cells {*/HB2xp67_ASAP7_75t_R */HB3xp67_ASAP7_75t_R */HB4xp67_ASAP7_75t_R}]
source [file join [file dirname [info script]] cts_hold.tcl]
