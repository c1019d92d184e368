-f rtl/mt_common.f
dv/tests/unit/common/mt_ram_1r1w_tester.sv
dv/tests/unit/common/tb_mt_ram_1r1w.sv
