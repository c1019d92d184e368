-f rtl/mt_common.f
-f rtl/mt_ctl.f
dv/checkers/mt_chan_chk.sv
dv/checkers/mt_ctl_chk.sv
dv/checkers/mt_sched_abort_chk.sv
dv/checkers/mt_out_chk.sv
dv/checkers/mt_reg_tags_chk.sv
dv/checkers/mt_reg_lms_chk.sv
dv/tests/unit/ctl/tb_mt_ctl_bind.sv
dv/tests/unit/ctl/tb_mt_ctl.sv
