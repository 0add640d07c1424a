[options]
mode prove
depth 11
vcd off

[engines]
smtbmc yices

[script]
read_slang -I rtl/include -G LIMITS=0 --top pdm_formal_sched_head rtl/pdm_age_matrix.v rtl/pdm_sched_adm.v rtl/pdm_sched_pick.v rtl/pdm_sched.v pdm_formal_permit.sv pdm_formal_sched.sv pdm_formal_sched_starve.sv pdm_formal_sched_head.sv
prep -top pdm_formal_sched_head
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_permit.sv dv/formal/pdm_formal_permit.sv
pdm_formal_sched.sv dv/formal/pdm_formal_sched.sv
pdm_formal_sched_starve.sv dv/formal/pdm_formal_sched_starve.sv
pdm_formal_sched_head.sv dv/formal/pdm_formal_sched_head.sv
