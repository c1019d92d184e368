# The engine takes some 1,500 port inputs, every one held against the latency
# of its clock tree.
PNR_LARGE_UNITS += mt_det_engine
