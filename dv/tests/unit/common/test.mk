UNIT_TESTS += dv/tests/unit/common/tb_mt_eb
UNIT_TESTS += dv/tests/unit/common/tb_mt_ram_sp
UNIT_TESTS += dv/tests/unit/common/tb_mt_ram_1r1w

# the same testbenches on the macro tiling with the project's own macro models
UNIT_TESTS += dv/tests/unit/common/tb_mt_ram_sp_macros
UNIT_TESTS += dv/tests/unit/common/tb_mt_ram_1r1w_macros
tb_mt_ram_sp_macros_TOP := tb_mt_ram_sp
tb_mt_ram_1r1w_macros_TOP := tb_mt_ram_1r1w

# the clock gate, behavioural and on the gate cell's model
UNIT_TESTS += dv/tests/unit/common/tb_mt_clk_gate
UNIT_TESTS += dv/tests/unit/common/tb_mt_clk_gate_macros
tb_mt_clk_gate_macros_TOP := tb_mt_clk_gate
