+incdir+rtl/include
rtl/common/mt_eb.v
rtl/ctl/mt_out_table.v
rtl/ctl/mt_out_oec.v
rtl/ctl/mt_out.v
