[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --top pdm_formal_ecc_tags rtl/pdm_ecc_tags.v pdm_formal_ecc_tags.sv
prep -top pdm_formal_ecc_tags
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_ecc_tags.sv dv/formal/pdm_formal_ecc_tags.sv
