[options]
# Bounded, because the unbounded run of the same harness was undecided after
# twenty minutes. The strengthening assertions are removed, so each frame
# checks only the property. A slot fault of the ROB read first fails in
# step 12, and frame 13 ran for more than three minutes without an answer.
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang -D PDM_FORMAL_DATA -I rtl/include --top pdm_formal_port rtl/wrap/pdm_fifo.v pdm_formal_ram_tag.sv rtl/pdm_port_decode.v rtl/pdm_port_beat.v rtl/pdm_port_rob.v rtl/pdm_port_wrap.v rtl/pdm_port_rd.v pdm_formal_port.sv
prep -top pdm_formal_port
flatten
techmap t:$shiftx
setundef -anyseq
chformal -assert -remove t:$check n:*a_r_own_data %d n:*a_request_free_slot %d

[files]
rtl rtl
pdm_formal_port.sv dv/formal/pdm_formal_port.sv
pdm_formal_ram_tag.sv dv/formal/pdm_formal_ram_tag.sv
