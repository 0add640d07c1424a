[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -D PDM_FORMAL_START -D PDM_FORMAL_REACH -I rtl/include --top pdm_formal_port rtl/wrap/pdm_fifo.v pdm_formal_ram_tag.sv rtl/pdm_port_decode.v rtl/pdm_port_beat.v rtl/pdm_port_rob.v rtl/pdm_port_wrap.v rtl/pdm_port_rd.v pdm_formal_port.sv
prep -top pdm_formal_port
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_port.sv dv/formal/pdm_formal_port.sv
pdm_formal_ram_tag.sv dv/formal/pdm_formal_ram_tag.sv
