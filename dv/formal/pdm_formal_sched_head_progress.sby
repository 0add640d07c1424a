# Bounded run of the head step count, outside make formal. The other
# assertions are proven by pdm_formal_sched_head.sby, so they are removed.
[options]
mode bmc
depth 39

[engines]
abc bmc3

[script]
read_slang -I rtl/include --top pdm_formal_sched_head rtl/pdm_age_matrix.v rtl/pdm_sched_adm.v rtl/pdm_sched_pick.v rtl/pdm_sched.v pdm_formal_sched.sv pdm_formal_sched_starve.sv pdm_formal_sched_head.sv
prep -top pdm_formal_sched_head
flatten
techmap t:$shiftx
setundef -anyseq
chformal -assert -remove t:$check n:*a_sched_head_progress* %d

[files]
rtl rtl
pdm_formal_sched.sv dv/formal/pdm_formal_sched.sv
pdm_formal_sched_starve.sv dv/formal/pdm_formal_sched_starve.sv
pdm_formal_sched_head.sv dv/formal/pdm_formal_sched_head.sv
