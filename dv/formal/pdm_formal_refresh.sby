[options]
mode prove

[engines]
# sby runs pdr with its anytime schedule (-l), whose search order and run
# time change from run to run; the second -l turns it off again.
abc pdr -l

[script]
read_slang -I rtl/include --top pdm_formal_refresh rtl/pdm_refresh_rank.v rtl/pdm_refresh_maint.v rtl/pdm_refresh.v pdm_formal_refresh_setup.sv pdm_formal_refresh_slot.sv pdm_formal_refresh_unit.sv pdm_formal_refresh.sv
prep -top pdm_formal_refresh
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_refresh_setup.sv dv/formal/pdm_formal_refresh_setup.sv
pdm_formal_refresh_slot.sv dv/formal/pdm_formal_refresh_slot.sv
pdm_formal_refresh_unit.sv dv/formal/pdm_formal_refresh_unit.sv
pdm_formal_refresh.sv dv/formal/pdm_formal_refresh.sv
