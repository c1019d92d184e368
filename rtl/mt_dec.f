+incdir+rtl/include
rtl/common/mt_eb.v
rtl/common/mt_ram_sp.v
rtl/common/mt_ram_1r1w.v
rtl/dec/mt_dec_queue.v
rtl/dec/mt_shf.v
rtl/dec/mt_cnu.v
rtl/dec/mt_synd.v
rtl/dec/mt_lseq_rd.v
rtl/dec/mt_lseq_wr.v
rtl/dec/mt_lseq_pf.v
rtl/dec/mt_lseq_ul.v
rtl/dec/mt_lseq.v
rtl/dec/mt_dec.v
