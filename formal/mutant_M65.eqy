# row M65 of the mutant table: the prefetch's code register is loaded by every go before a prefetch can run, so its reset value never reaches an output

[gold]
read_verilog -I rtl/include rtl/dec/mt_lseq_pf.v
read_verilog -lib rtl/common/mt_eb.v
prep -top mt_lseq_pf

[gate]
read_verilog -I rtl/include mutant/mt_lseq_pf.v
read_verilog -lib rtl/common/mt_eb.v
prep -top mt_lseq_pf

[strategy sat]
use sat
depth 3
