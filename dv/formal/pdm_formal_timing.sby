[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --top pdm_formal_timing rtl/pdm_timing_cnt.v rtl/pdm_timing_bank.v rtl/pdm_timing.v pdm_formal_permit.sv pdm_formal_timing.sv
prep -top pdm_formal_timing
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_permit.sv dv/formal/pdm_formal_permit.sv
pdm_formal_timing.sv dv/formal/pdm_formal_timing.sv
