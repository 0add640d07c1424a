[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang -I rtl/include -G COVERS=1 -G STEP=1 --top pdm_formal_refresh_hold rtl/pdm_refresh_rank.v rtl/pdm_refresh_maint.v rtl/pdm_refresh.v pdm_formal_refresh_setup.sv pdm_formal_refresh_quiet.sv pdm_formal_refresh_last.sv pdm_formal_refresh_engine.sv pdm_formal_refresh_unit.sv pdm_formal_refresh_hold.sv
prep -top pdm_formal_refresh_hold
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_refresh_setup.sv dv/formal/pdm_formal_refresh_setup.sv
pdm_formal_refresh_quiet.sv dv/formal/pdm_formal_refresh_quiet.sv
pdm_formal_refresh_last.sv dv/formal/pdm_formal_refresh_last.sv
pdm_formal_refresh_engine.sv dv/formal/pdm_formal_refresh_engine.sv
pdm_formal_refresh_unit.sv dv/formal/pdm_formal_refresh_unit.sv
pdm_formal_refresh_hold.sv dv/formal/pdm_formal_refresh_hold.sv
