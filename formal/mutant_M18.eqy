# row M18 of the mutant table: the reset value of the drain count is never read

# The sequencer state and the drain count start from their reset values and
# are left unmatched, with the idle flags decoded from the state, so that the
# proof follows them from reset. Every other register is matched and starts
# anywhere.

[gold]
read_verilog -I rtl/include rtl/det/mt_det.v
read_verilog -lib -I rtl/include rtl/common/mt_eb.v rtl/det/mt_det_fetch.v rtl/det/mt_det_engine.v rtl/det/mt_det_write.v
prep -top mt_det
setattr -set init 3'b000 w:state_q
setattr -set init 5'b00000 w:drain_q

[gate]
read_verilog -I rtl/include mutant/mt_det.v
read_verilog -lib -I rtl/include rtl/common/mt_eb.v rtl/det/mt_det_fetch.v rtl/det/mt_det_engine.v rtl/det/mt_det_write.v
prep -top mt_det
setattr -set init 3'b000 w:state_q
setattr -set init 5'b11111 w:drain_q

[match mt_det]
gold-nomatch state_q
gate-nomatch state_q
gold-nomatch drain_q
gate-nomatch drain_q
gold-nomatch detector_idle
gate-nomatch detector_idle
gold-nomatch idle_next
gate-nomatch idle_next

[strategy pdr]
use sby
depth 40
engine abc pdr
