-f rtl/mt_reg.f
dv/checkers/mt_chan_chk.sv
dv/checkers/mt_reg_tags_chk.sv
dv/checkers/mt_reg_oec_chk.sv
dv/checkers/mt_reg_lms_chk.sv
dv/tests/unit/reg/tb_mt_reg_bind.sv
