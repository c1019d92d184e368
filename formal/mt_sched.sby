# Slot table of the scheduler at three slots, every input free but for the
# channel rules. The prove task is unbounded (abc pdr, about thirteen minutes),
# with the progress bounds counted in cycles in the property file. The release
# properties (a_rel_frees, a_rel_grant) took the unbounded proof past 45
# minutes, so the grant task checks them, with every other property, to a
# bounded depth, and the checker of the scheduler asserts them in simulation.
[tasks]
prove
grant
cover

[options]
prove: mode prove
grant: mode bmc
grant: depth 16
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
grant: smtbmc yices
cover: smtbmc yices

[script]
grant: read_slang -D SCHED_GRANT -G NUM_SLOTS=3 mt_eb.v mt_sched_slot.v mt_sched_go.v mt_sched.v mt_sched_formal.sv --top mt_sched
~grant: read_slang -G NUM_SLOTS=3 mt_eb.v mt_sched_slot.v mt_sched_go.v mt_sched.v mt_sched_formal.sv --top mt_sched
prep -top mt_sched

[files]
../rtl/include/mt_params.vh
../rtl/ctl/mt_sched_states.vh
../rtl/common/mt_eb.v
../rtl/ctl/mt_sched_slot.v
../rtl/ctl/mt_sched_go.v
../rtl/ctl/mt_sched.v
mt_sched_formal.sv
