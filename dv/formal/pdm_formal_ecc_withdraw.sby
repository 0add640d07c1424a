[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -I rtl/include -G ENTRIES=10 -G INDEX_W=4 --top pdm_formal_ecc_withdraw rtl/pdm_age_matrix.v rtl/pdm_sched_adm.v rtl/pdm_sched_pick.v rtl/pdm_sched.v pdm_formal_ecc_withdraw.sv
prep -top pdm_formal_ecc_withdraw
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_ecc_withdraw.sv dv/formal/pdm_formal_ecc_withdraw.sv
