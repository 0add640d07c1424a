[options]
# The debt run at a per-bank interval of two cycles, the shortest of the
# leveling harness, where three ticks fall between an exit and the rank's
# first refresh. With the count after the exit cut to 5 or 4 cycles the debt
# passes POSTPONE in frame 26 or 24.
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang -I rtl/include -G TREFI_MIN=8 -G TREFI_MAX=8 --top pdm_formal_refresh_lev rtl/pdm_refresh_rank.v rtl/pdm_refresh_maint.v rtl/pdm_refresh.v pdm_formal_refresh_setup.sv pdm_formal_refresh_trainer.sv pdm_formal_refresh_quiet.sv pdm_formal_refresh_last.sv pdm_formal_refresh_engine.sv pdm_formal_refresh_unit.sv pdm_formal_refresh_lev.sv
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
