[options]
mode cover
depth 13

[engines]
smtbmc yices

[script]
# The order of bursts never depends on read data, so the ROB RAMs are cut
# out and their read data is free.
read_slang -I rtl/include --top pdm_formal_port rtl/wrap/pdm_fifo.v pdm_formal_ram_cut.sv rtl/pdm_port_decode.v rtl/pdm_port_beat.v rtl/pdm_port_rob.v rtl/pdm_port_rd.v pdm_formal_port.sv
prep -top pdm_formal_port
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_port.sv dv/formal/pdm_formal_port.sv
pdm_formal_ram_cut.sv dv/formal/pdm_formal_ram_cut.sv
