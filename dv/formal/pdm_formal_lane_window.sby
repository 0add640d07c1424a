[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --top pdm_formal_lane rtl/pdm_dfi_lane.v pdm_formal_lane.sv
prep -top pdm_formal_lane
flatten
setundef -anyseq

[files]
rtl rtl
pdm_formal_lane.sv dv/formal/pdm_formal_lane.sv
