+incdir+rtl/include
rtl/common/mt_eb.v
rtl/ctl/mt_reg_tags.v
rtl/ctl/mt_reg_rec.v
rtl/ctl/mt_reg_oec.v
rtl/ctl/mt_reg_lms.v
rtl/ctl/mt_reg.v
