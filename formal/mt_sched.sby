# Slot table of the scheduler at three slots, every input free but for the
# channel rules. The properties are proved in three unbounded tasks that run in
# parallel (abc pdr), each on one group of the property file, with the
# progress bounds counted in cycles there.
[tasks]
prove_once
prove_progress
prove_slots
cover

[options]
prove_once: mode prove
prove_progress: mode prove
prove_slots: mode prove
cover: mode cover
cover: depth 40

[engines]
prove_once: abc pdr
prove_progress: abc pdr
prove_slots: abc pdr
cover: smtbmc yices

[script]
prove_once: read_slang -D PROPS_ONCE -G NUM_SLOTS=3 mt_eb.v mt_sched_slot.v mt_sched_go.v mt_sched.v mt_sched_formal.sv --top mt_sched
prove_progress: read_slang -D PROPS_PROGRESS -G NUM_SLOTS=3 mt_eb.v mt_sched_slot.v mt_sched_go.v mt_sched.v mt_sched_formal.sv --top mt_sched
prove_slots: read_slang -D PROPS_SLOTS -G NUM_SLOTS=3 mt_eb.v mt_sched_slot.v mt_sched_go.v mt_sched.v mt_sched_formal.sv --top mt_sched
cover: read_slang -G NUM_SLOTS=3 mt_eb.v mt_sched_slot.v mt_sched_go.v mt_sched.v mt_sched_formal.sv --top mt_sched
prep -top mt_sched

[files]
../rtl/include/mt_params.vh
../rtl/ctl/mt_sched_states.vh
../rtl/common/mt_eb.v
../rtl/ctl/mt_sched_slot.v
../rtl/ctl/mt_sched_go.v
../rtl/ctl/mt_sched.v
mt_sched_formal.sv
