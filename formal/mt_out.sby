# Completion table and packet engine of the output unit at three slots, with
# a scheduler model in mt_out_formal.sv and the properties of the unit's
# checker. The prove task is unbounded (abc pdr) for the properties that it
# settles. The bmc task checks every property, the lemmas of the harness
# included, to a depth of 20 cycles, which reaches status-only packets but
# no data packet of 264 beats.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -G NUM_SLOTS=3 mt_eb.v mt_out.v mt_out_chk.sv mt_out_formal.sv --top mt_out_formal
prep -top mt_out_formal
prove: chformal -remove mt_out_formal/*.a_rec_once mt_out_formal/*.a_killed_rec mt_out_formal/*.a_oldest_first mt_out_formal/*.a_in_order_sequence mt_out_formal/a_in_order_oldest_live mt_out_formal/l_* mt_out_formal/g_lemma*

[files]
../rtl/include/mt_params.vh
../rtl/common/mt_eb.v
../rtl/ctl/mt_out.v
../dv/checkers/mt_out_chk.sv
mt_out_formal.sv
