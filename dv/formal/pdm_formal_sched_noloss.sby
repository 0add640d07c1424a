[options]
mode prove
depth 5
# An induction trace of this harness takes minutes to write as VCD, longer
# than the time-out, so a failure keeps only its witness file.
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include --top pdm_formal_sched rtl/pdm_age_matrix.v rtl/pdm_sched_adm.v rtl/pdm_sched_pick.v rtl/pdm_sched.v pdm_formal_sched.sv
prep -top pdm_formal_sched
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_sched.sv dv/formal/pdm_formal_sched.sv
