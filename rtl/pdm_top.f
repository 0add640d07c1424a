+incdir+rtl/include
rtl/wrap/pdm_fifo.v
rtl/wrap/pdm_ram_1r1w.v
rtl/wrap/pdm_rst_sync.v
rtl/pdm_age_matrix.v
rtl/pdm_arb.v
rtl/pdm_catrain.v
rtl/pdm_chan.v
rtl/pdm_dfi.v
rtl/pdm_dqdrift.v
rtl/pdm_dqtrain_data.v
rtl/pdm_dqtrain.v
rtl/pdm_dfi_check.v
rtl/pdm_dfi_lane.v
rtl/pdm_dfi_merge.v
rtl/pdm_dfi_rdret.v
rtl/pdm_dfi_wdata.v
rtl/pdm_ecc.v
rtl/pdm_ecc_data.v
rtl/pdm_ecc_dec.v
rtl/pdm_ecc_enc.v
rtl/pdm_ecc_mode.v
rtl/pdm_ecc_tags.v
rtl/pdm_fsw_dq.v
rtl/pdm_fsw_init.v
rtl/pdm_fsw_seq.v
rtl/pdm_fsw_slot.v
rtl/pdm_fsw_status.v
rtl/pdm_fsw_step.v
rtl/pdm_fsw_train.v
rtl/pdm_fsw_time.v
rtl/pdm_fsw.v
rtl/pdm_port.v
rtl/pdm_port_beat.v
rtl/pdm_port_decode.v
rtl/pdm_port_rd.v
rtl/pdm_port_rob.v
rtl/pdm_port_wr.v
rtl/pdm_port_wrap.v
rtl/pdm_refresh_maint.v
rtl/pdm_refresh_rank.v
rtl/pdm_refresh.v
rtl/pdm_regs.v
rtl/pdm_regs_dq.v
rtl/pdm_regs_global.v
rtl/pdm_regs_irq.v
rtl/pdm_regs_log.v
rtl/pdm_regs_sp.v
rtl/pdm_sched.v
rtl/pdm_sched_adm.v
rtl/pdm_sched_pick.v
rtl/pdm_scrub.v
rtl/pdm_timing.v
rtl/pdm_timing_bank.v
rtl/pdm_timing_cnt.v
rtl/pdm_train_sweep.v
rtl/pdm_top.v
