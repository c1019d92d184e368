# Kill and completion bookkeeping of the outer code's rebuild engine at two
# words a payload, with a model of the output unit's out_rdone in
# mt_oec_rbd_formal.sv and the properties of the engine's checker. The read
# data, stops and kills are free.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -G WORDS=2 mt_eb.v mt_gf_mul.v mt_oec_rbd.v mt_oec_chk.sv mt_oec_rbd_formal.sv --top mt_oec_rbd_formal
prep -top mt_oec_rbd_formal

[files]
../rtl/include/mt_params.vh
../rtl/include/mt_gf_tables.vh
../rtl/common/mt_eb.v
../rtl/common/mt_gf_mul.v
../rtl/ctl/mt_oec_rbd.v
../dv/checkers/mt_oec_chk.sv
mt_oec_rbd_formal.sv
