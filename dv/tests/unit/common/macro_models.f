+define+MT_USE_MACROS
dv/tests/unit/common/mt_model_fakeram.sv
dv/tests/unit/common/mt_model_fakeregfile.sv
dv/tests/unit/common/fakeram7_256x256.sv
dv/tests/unit/common/fakeram7_64x256.sv
dv/tests/unit/common/fakeram7_2048x39.sv
dv/tests/unit/common/fakeram7_256x32.sv
dv/tests/unit/common/fakeram7_128x64.sv
dv/tests/unit/common/fakeregfile_64x64.sv
dv/tests/unit/common/fakeregfile_128x64.sv
dv/tests/unit/common/fakeregfile_32x46.sv
dv/tests/unit/common/ICGx1_ASAP7_75t_R.sv
