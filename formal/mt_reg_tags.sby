# Tag bookkeeping of the register block at three slots, for one tag chosen
# freely, with models of the APB writes, the scheduler's slots and the output
# unit's records in mt_reg_tags_formal.sv. Bounded: every property and lemma
# is checked to a depth of 7 cycles.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 7
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -G NUM_SLOTS=3 mt_eb.v mt_reg_tags.v mt_reg_tags_chk.sv mt_reg_tags_formal.sv --top mt_reg_tags_formal
prep -top mt_reg_tags_formal

[files]
../rtl/include/mt_params.vh
../rtl/common/mt_eb.v
../rtl/ctl/mt_reg_tags.v
../dv/checkers/mt_reg_tags_chk.sv
mt_reg_tags_formal.sv
