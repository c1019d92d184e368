# Tag bookkeeping of the register block at three slots, for one tag chosen
# freely, with models of the APB writes, the scheduler's slots and the output
# unit's records in mt_reg_tags_formal.sv. The prove task is unbounded:
# k-induction over every property and every lemma of the harness at once.
# The induction runs on Bitwuzla, because Yices did not settle it within half
# an hour.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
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
