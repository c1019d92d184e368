+incdir+rtl/include
rtl/common/mt_rst_sync.v
rtl/common/mt_eb.v
rtl/common/mt_ram_sp.v
rtl/common/mt_ram_1r1w.v
rtl/common/mt_clk_gate.v
rtl/common/mt_gf_mul.v
