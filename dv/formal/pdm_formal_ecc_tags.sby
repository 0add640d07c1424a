[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include --top pdm_formal_ecc_tags rtl/pdm_ecc_tags.v pdm_formal_ecc_tags.sv
prep -top pdm_formal_ecc_tags
flatten
techmap t:$shiftx
setundef -anyseq
chformal -assert -remove t:$check n:*a_tags_copy_owed* n:*a_tags_owed_dirty* %u %i

[files]
rtl rtl
pdm_formal_ecc_tags.sv dv/formal/pdm_formal_ecc_tags.sv
