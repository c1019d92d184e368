+incdir+rtl/include
rtl/common/mt_eb.v
rtl/ctl/mt_out.v
