-f rtl/mt_sched.f
dv/checkers/mt_chan_chk.sv
dv/checkers/mt_eb_chk.sv
dv/checkers/mt_eb_bind.sv
dv/checkers/mt_ctl_chk.sv
dv/checkers/mt_sched_lms_chk.sv
dv/checkers/mt_sched_lms_bind.sv
dv/tests/unit/sched/tb_mt_sched_bind.sv
