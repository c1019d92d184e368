# row M58 of the mutant table: the default of the record's fields is overwritten bit for bit by the assignments below it

[gold]
read_verilog -I rtl/include rtl/ctl/mt_reg_rec.v
prep -top mt_reg_rec

[gate]
read_verilog -I rtl/include mutant/mt_reg_rec.v
prep -top mt_reg_rec

[strategy sat]
use sat
depth 1
