// =============================================================================
// checkers.f : bound interface and unit checkers
// =============================================================================
dv/checkers/pdm_check_arm.sv
dv/checkers/pdm_apb_checker.sv
dv/checkers/pdm_arb_checker.sv
dv/checkers/pdm_arbif_checker.sv
dv/checkers/pdm_axi_checker.sv
dv/checkers/pdm_catrain_checker.sv
dv/checkers/pdm_dfi_checker.sv
dv/checkers/pdm_dqdrift_checker.sv
dv/checkers/pdm_dqtrain_checker.sv
dv/checkers/pdm_drift_hold_checker.sv
dv/checkers/pdm_ecc_checker.sv
dv/checkers/pdm_ecc_hold_checker.sv
dv/checkers/pdm_ecc_mode_checker.sv
dv/checkers/pdm_fifo_checker.sv
dv/checkers/pdm_fsw_checker.sv
dv/checkers/pdm_phyif_checker.sv
dv/checkers/pdm_port_checker.sv
dv/checkers/pdm_ram_checker.sv
dv/checkers/pdm_rdret_checker.sv
dv/checkers/pdm_refresh_checker.sv
dv/checkers/pdm_sched_checker.sv
dv/checkers/pdm_scrub_checker.sv
dv/checkers/pdm_timing_checker.sv
dv/checkers/pdm_top_checker.sv
