[options]
# Known issue. With quiesces, a channel handed back at a debt of POSTPONE
# takes a tick before its first forced command, and the debt passes POSTPONE
# in frame 111. PDR found the same at TREFI 12 to 15 after twelve minutes.
mode bmc
depth 120
vcd off

[engines]
abc bmc3

[script]
read_slang -I rtl/include -G QUIESCE=1 -G TREFI_MIN=12 -G TREFI_MAX=12 -G POSTPONE_MAX=8 --top pdm_formal_refresh_hold rtl/pdm_refresh_rank.v rtl/pdm_refresh_maint.v rtl/pdm_refresh.v pdm_formal_refresh_setup.sv pdm_formal_refresh_quiet.sv pdm_formal_refresh_last.sv pdm_formal_refresh_engine.sv pdm_formal_refresh_unit.sv pdm_formal_refresh_hold.sv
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
