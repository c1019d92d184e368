+incdir+rtl/include
rtl/common/mt_eb.v
rtl/common/mt_clk_gate.v
rtl/common/mt_ram_1r1w.v
rtl/det/mt_det_delay.v
rtl/det/mt_det_distance.v
rtl/det/mt_det_bm.v
rtl/det/mt_det_acs.v
rtl/det/mt_det_llr.v
rtl/det/mt_det_engine.v
rtl/det/mt_det_fetch.v
rtl/det/mt_det_write.v
rtl/det/mt_det.v
