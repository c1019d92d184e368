+incdir+rtl/include
rtl/common/mt_eb.v
rtl/common/mt_ram_1r1w.v
rtl/common/mt_gf_mul.v
rtl/ctl/mt_oec_sums.v
rtl/ctl/mt_oec_rbd.v
rtl/ctl/mt_oec.v
