# row M28 of the mutant table: the wider sign extension of a tap is cut back to the same value

[gold]
read_verilog -I rtl/include rtl/det/mt_det.v
read_verilog -lib -I rtl/include rtl/common/mt_eb.v rtl/det/mt_det_fetch.v rtl/det/mt_det_engine.v rtl/det/mt_det_write.v
prep -top mt_det

[gate]
read_verilog -I rtl/include mutant/mt_det.v
read_verilog -lib -I rtl/include rtl/common/mt_eb.v rtl/det/mt_det_fetch.v rtl/det/mt_det_engine.v rtl/det/mt_det_write.v
prep -top mt_det

[strategy sat]
use sat
depth 1
