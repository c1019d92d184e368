-f rtl/mt_common.f
dv/checkers/mt_chan_chk.sv
dv/checkers/mt_eb_chk.sv
dv/checkers/mt_eb_bind.sv
dv/tests/unit/common/tb_mt_eb.sv
