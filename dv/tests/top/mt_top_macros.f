-f dv/tests/unit/common/macro_models.f
-f dv/tests/unit/common/cell_models.f
-f rtl/mt_top.f
