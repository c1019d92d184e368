-f dv/tests/unit/common/macro_models.f
-f dv/tests/unit/common/tb_mt_ram_1r1w.f
