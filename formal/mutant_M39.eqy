# row M39 of the mutant table: a wider sign extension of the oldest noise term is cut back to the same bits on assignment

[gold]
read_verilog -I rtl/include rtl/det/mt_det_distance.v

prep -top mt_det_distance

[gate]
read_verilog -I rtl/include mutant/mt_det_distance.v

prep -top mt_det_distance

[strategy sat]
use sat
depth 1
