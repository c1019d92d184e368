# Slot table of the scheduler at three slots, every input free but for the
# channel rules. The prove task is unbounded (abc pdr, about twenty-five minutes),
# with the progress bounds counted in cycles in the property file.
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
read_slang -G NUM_SLOTS=3 mt_eb.v mt_sched_slot.v mt_sched_go.v mt_sched.v mt_sched_formal.sv --top mt_sched
prep -top mt_sched

[files]
../rtl/include/mt_params.vh
../rtl/ctl/mt_sched_states.vh
../rtl/common/mt_eb.v
../rtl/ctl/mt_sched_slot.v
../rtl/ctl/mt_sched_go.v
../rtl/ctl/mt_sched.v
mt_sched_formal.sv
