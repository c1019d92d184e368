# row M70 of the mutant table: the stream's code flag is loaded at every stream start, before any read of it

[gold]
read_verilog -I rtl/include rtl/ctl/mt_lms.v
read_verilog -lib -I rtl/include rtl/ctl/mt_lms_path.v rtl/ctl/mt_lms_upd.v rtl/ctl/mt_lms_fifo.v rtl/common/mt_eb.v
prep -top mt_lms

[gate]
read_verilog -I rtl/include mutant/mt_lms.v
read_verilog -lib -I rtl/include rtl/ctl/mt_lms_path.v rtl/ctl/mt_lms_upd.v rtl/ctl/mt_lms_fifo.v rtl/common/mt_eb.v
prep -top mt_lms

[strategy sat]
use sat
depth 3
