-f rtl/mt_common.f
dv/tests/unit/common/mt_ram_sp_tester.sv
dv/tests/unit/common/tb_mt_ram_sp.sv
