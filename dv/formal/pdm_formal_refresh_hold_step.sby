[options]
# Bounded, because PDR was undecided after 15 minutes at TREFI 12 to 15, 8
# minutes at TREFI 12 with POSTPONE up to 11 and 7 minutes at TREFI 10 with
# POSTPONE up to 9, and k-induction to depth 24 failed its induction step,
# with and without lemmas on the open banks and the tick count.
mode bmc
depth 100

[engines]
abc bmc3

[script]
read_slang -I rtl/include -G STEP=3 -G MODE=1 -G TREFI_MIN=12 -G TREFI_MAX=12 -G POSTPONE_MAX=11 --top pdm_formal_refresh_hold rtl/pdm_refresh_rank.v rtl/pdm_refresh_maint.v rtl/pdm_refresh.v pdm_formal_refresh_setup.sv pdm_formal_refresh_quiet.sv pdm_formal_refresh_last.sv pdm_formal_refresh_engine.sv pdm_formal_refresh_unit.sv pdm_formal_refresh_hold.sv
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
