# Every port input reaches its first register well before the clock does, by
# the insertion delay of the tree, so each input bit needs several hold
# buffers. The repair of the flow stops at a fifth of the cell count, so the
# rest is added here.
repair_timing -hold -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
