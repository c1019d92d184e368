# Blocks of the layout. A block is laid out from its own file list
# (rtl/<block>.f) unless PNR_LIST_<block> names another, and
# PNR_PARAMS_<block> gives parameters of its top as name=value words.
PNR_ALL_BLOCKS := mt_enc mt_rec mt_reg mt_sched mt_out mt_sbuf \
	mt_cnu mt_shf mt_synd mt_lseq mt_det_engine

# decoder and detector unit by unit
PNR_LIST_mt_cnu := rtl/mt_dec.f
PNR_LIST_mt_shf := rtl/mt_dec.f
PNR_LIST_mt_synd := rtl/mt_dec.f
PNR_LIST_mt_lseq := rtl/mt_dec.f
PNR_LIST_mt_det_engine := rtl/mt_det.f
