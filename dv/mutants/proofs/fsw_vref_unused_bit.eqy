# =============================================================================
# fsw_vref_unused_bit.eqy : equivalence of the sequencer top with its mutant
# =============================================================================
# The mutant changes a line of pdm_fsw.v only, so its own units are read as
# black boxes and only the logic of the sequencer top is compared.
[gold]
read_verilog -lib -I@GOLD@/rtl/include @GOLD@/rtl/pdm_fsw_dq.v @GOLD@/rtl/pdm_fsw_init.v @GOLD@/rtl/pdm_fsw_slot.v @GOLD@/rtl/pdm_fsw_time.v @GOLD@/rtl/pdm_fsw_status.v @GOLD@/rtl/pdm_fsw_step.v @GOLD@/rtl/pdm_fsw_train.v @GOLD@/rtl/pdm_fsw_seq.v
read_verilog -I@GOLD@/rtl/include @GOLD@/rtl/pdm_fsw.v
prep -top pdm_fsw

[gate]
read_verilog -lib -I@GATE@/rtl/include @GATE@/rtl/pdm_fsw_dq.v @GATE@/rtl/pdm_fsw_init.v @GATE@/rtl/pdm_fsw_slot.v @GATE@/rtl/pdm_fsw_time.v @GATE@/rtl/pdm_fsw_status.v @GATE@/rtl/pdm_fsw_step.v @GATE@/rtl/pdm_fsw_train.v @GATE@/rtl/pdm_fsw_seq.v
read_verilog -I@GATE@/rtl/include @GATE@/rtl/pdm_fsw.v
prep -top pdm_fsw

[strategy sat]
use sat
depth 2
