+incdir+rtl/include
rtl/common/mt_eb.v
rtl/common/mt_ram_sp.v
rtl/common/mt_ram_1r1w.v
rtl/common/mt_gf_mul.v
rtl/enc/mt_enc_in.v
rtl/enc/mt_enc_acc.v
rtl/enc/mt_enc_out.v
rtl/enc/mt_enc_grp.v
rtl/enc/mt_enc_sum.v
rtl/enc/mt_enc.v
