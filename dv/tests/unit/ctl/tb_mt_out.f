-f rtl/mt_out.f
dv/checkers/mt_chan_chk.sv
dv/checkers/mt_eb_chk.sv
dv/checkers/mt_eb_bind.sv
dv/checkers/mt_out_chk.sv
dv/tests/unit/ctl/tb_mt_out_bind.sv
dv/tests/unit/ctl/tb_mt_out.sv
