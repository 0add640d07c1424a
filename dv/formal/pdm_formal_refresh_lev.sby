[options]
# Bounded, because PDR was undecided after 5 minutes at a load above 20.
# Without the leveling exemption the engine share passes its limit in frame
# 16.
mode bmc
depth 32

[engines]
abc bmc3

[script]
read_slang -I rtl/include -G DEBT=0 --top pdm_formal_refresh_lev rtl/pdm_refresh_rank.v rtl/pdm_refresh_maint.v rtl/pdm_refresh.v pdm_formal_refresh_setup.sv pdm_formal_refresh_trainer.sv pdm_formal_refresh_quiet.sv pdm_formal_refresh_last.sv pdm_formal_refresh_engine.sv pdm_formal_refresh_unit.sv pdm_formal_refresh_lev.sv
prep -top pdm_formal_refresh_lev
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
pdm_formal_refresh_setup.sv dv/formal/pdm_formal_refresh_setup.sv
pdm_formal_refresh_trainer.sv dv/formal/pdm_formal_refresh_trainer.sv
pdm_formal_refresh_quiet.sv dv/formal/pdm_formal_refresh_quiet.sv
pdm_formal_refresh_last.sv dv/formal/pdm_formal_refresh_last.sv
pdm_formal_refresh_engine.sv dv/formal/pdm_formal_refresh_engine.sv
pdm_formal_refresh_unit.sv dv/formal/pdm_formal_refresh_unit.sv
pdm_formal_refresh_lev.sv dv/formal/pdm_formal_refresh_lev.sv
