[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --top pdm_formal_rdret rtl/pdm_ecc_enc.v rtl/pdm_ecc_dec.v rtl/wrap/pdm_fifo.v rtl/pdm_dfi_rdret.v pdm_formal_rdret.sv
prep -top pdm_formal_rdret
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_rdret.sv dv/formal/pdm_formal_rdret.sv
