# row M40 of the mutant table: a wider zero extension of a reader's distance is cut back to the same bits on assignment

[gold]
read_verilog -I rtl/include rtl/det/mt_det_bm.v
read_verilog -lib -I rtl/include rtl/det/mt_det_distance.v
prep -top mt_det_bm

[gate]
read_verilog -I rtl/include mutant/mt_det_bm.v
read_verilog -lib -I rtl/include rtl/det/mt_det_distance.v
prep -top mt_det_bm

[strategy sat]
use sat
depth 1
