-f rtl/mt_common.f
dv/tests/unit/common/tb_mt_clk_gate.sv
