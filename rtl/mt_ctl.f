+incdir+rtl/include
+incdir+rtl/ctl
rtl/ctl/mt_reg_tags.v
rtl/ctl/mt_reg_rec.v
rtl/ctl/mt_reg_oec.v
rtl/ctl/mt_reg_lms.v
rtl/ctl/mt_reg.v
rtl/ctl/mt_sched_slot.v
rtl/ctl/mt_sched_go.v
rtl/ctl/mt_sched.v
rtl/ctl/mt_out_table.v
rtl/ctl/mt_out_oec.v
rtl/ctl/mt_out.v
rtl/ctl/mt_rec.v
