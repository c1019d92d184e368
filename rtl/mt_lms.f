+incdir+rtl/include
rtl/ctl/mt_lms_fifo.v
rtl/ctl/mt_lms_path.v
rtl/ctl/mt_lms_upd.v
rtl/ctl/mt_lms.v
