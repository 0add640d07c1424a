# The copy count alone with the one-hot victim lemma, because the count's lemma
# slows the induction of the other tag assertions past the time-out. Those are
# proven by pdm_formal_ecc_tags.sby.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --top pdm_formal_ecc_tags rtl/pdm_ecc_tags.v pdm_formal_ecc_tags.sv
prep -top pdm_formal_ecc_tags
flatten
techmap t:$shiftx
setundef -anyseq
chformal -assert -remove t:$check n:*a_tags_copy_owed* n:*a_tags_owed_dirty* %u n:*a_tags_victim_hot* %u %d

[files]
rtl rtl
pdm_formal_ecc_tags.sv dv/formal/pdm_formal_ecc_tags.sv
