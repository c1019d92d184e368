-f rtl/mt_sbuf.f
dv/checkers/mt_chan_chk.sv
dv/checkers/mt_eb_chk.sv
dv/checkers/mt_eb_bind.sv
dv/checkers/mt_sbuf_chk.sv
dv/checkers/mt_sbuf_bind.sv
