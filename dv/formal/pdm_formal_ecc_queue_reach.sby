[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --top pdm_formal_ecc_queue rtl/sim/fakeregfile_64x64.v rtl/wrap/pdm_ram_1r1w.v rtl/pdm_ecc_data.v pdm_formal_ecc_queue.sv
prep -top pdm_formal_ecc_queue
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_ecc_queue.sv dv/formal/pdm_formal_ecc_queue.sv
