+incdir+rtl/include
rtl/common/mt_eb.v
rtl/common/mt_ram_sp.v
rtl/sbuf/mt_sbuf_queue.v
rtl/sbuf/mt_sbuf_in.v
rtl/sbuf/mt_sbuf_smp.v
rtl/sbuf/mt_sbuf_llr.v
rtl/sbuf/mt_sbuf_hd.v
rtl/sbuf/mt_sbuf.v
