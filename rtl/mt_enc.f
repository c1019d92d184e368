+incdir+rtl/include
rtl/common/mt_eb.v
rtl/common/mt_ram_sp.v
rtl/enc/mt_enc_in.v
rtl/enc/mt_enc_acc.v
rtl/enc/mt_enc_out.v
rtl/enc/mt_enc.v
