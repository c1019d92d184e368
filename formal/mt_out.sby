# Completion table and packet engine of the output unit at three slots, with
# models of the scheduler and of the rebuild in mt_out_formal.sv and the
# properties of the unit's checkers. The prove task is unbounded: k-induction over every property and
# every lemma of the harness at once, so the lemmas are proved with them.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -G NUM_SLOTS=3 mt_eb.v mt_out_table.v mt_out_oec.v mt_out.v mt_out_chk.sv mt_out_formal.sv --top mt_out_formal
prep -top mt_out_formal

[files]
../rtl/include/mt_params.vh
../rtl/common/mt_eb.v
../rtl/ctl/mt_out_table.v
../rtl/ctl/mt_out_oec.v
../rtl/ctl/mt_out.v
../dv/checkers/mt_out_chk.sv
mt_out_formal.sv
