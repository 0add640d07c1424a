[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --top pdm_formal_refresh_level rtl/pdm_refresh_rank.v pdm_formal_refresh_level.sv
prep -top pdm_formal_refresh_level
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_refresh_level.sv dv/formal/pdm_formal_refresh_level.sv
