+incdir+rtl/include
+incdir+rtl/ctl
rtl/common/mt_eb.v
rtl/ctl/mt_sched_slot.v
rtl/ctl/mt_sched_go.v
rtl/ctl/mt_sched.v
