-f dv/tests/unit/common/macro_models.f
-f dv/tests/unit/common/tb_mt_clk_gate.f
