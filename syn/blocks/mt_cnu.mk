# The check-node array holds some 26,000 registers and 36 register-file macros.
# Every port input is held against the insertion delay of its clock tree, and
# on the common 40% die the wire of the tree alone added some 60 ps to it, so
# the die is made denser.
export CORE_UTILIZATION = 60

PNR_LARGE_UNITS += mt_cnu
