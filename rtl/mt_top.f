+incdir+rtl/include
+incdir+rtl/ctl
rtl/common/mt_rst_sync.v
rtl/common/mt_clk_gate.v
rtl/common/mt_eb.v
rtl/common/mt_ram_sp.v
rtl/common/mt_ram_1r1w.v
rtl/common/mt_gf_mul.v
rtl/sbuf/mt_sbuf_queue.v
rtl/sbuf/mt_sbuf_in.v
rtl/sbuf/mt_sbuf_smp.v
rtl/sbuf/mt_sbuf_llr.v
rtl/sbuf/mt_sbuf_hd.v
rtl/sbuf/mt_sbuf.v
rtl/det/mt_det_delay.v
rtl/det/mt_det_distance.v
rtl/det/mt_det_bm.v
rtl/det/mt_det_acs.v
rtl/det/mt_det_llr.v
rtl/det/mt_det_engine.v
rtl/det/mt_det_fetch.v
rtl/det/mt_det_write.v
rtl/det/mt_det.v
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
rtl/enc/mt_enc_in.v
rtl/enc/mt_enc_acc.v
rtl/enc/mt_enc_out.v
rtl/enc/mt_enc_grp.v
rtl/enc/mt_enc_sum.v
rtl/enc/mt_enc.v
rtl/ctl/mt_reg_tags.v
rtl/ctl/mt_reg_rec.v
rtl/ctl/mt_reg_oec.v
rtl/ctl/mt_reg_lms.v
rtl/ctl/mt_reg.v
rtl/ctl/mt_sched_slot.v
rtl/ctl/mt_sched_go.v
rtl/ctl/mt_sched.v
rtl/ctl/mt_out_table.v
rtl/ctl/mt_out_oec.v
rtl/ctl/mt_out.v
rtl/ctl/mt_rec.v
rtl/ctl/mt_oec_sums.v
rtl/ctl/mt_oec_rbd.v
rtl/ctl/mt_oec.v
rtl/ctl/mt_lms_fifo.v
rtl/ctl/mt_lms_path.v
rtl/ctl/mt_lms_upd.v
rtl/ctl/mt_lms.v
rtl/top/mt_top.v
