// =============================================================================
// pdm_dqtrain.f : DQ training engine and the units it uses
// =============================================================================
+incdir+rtl/include
rtl/wrap/pdm_ram_1r1w.v
rtl/pdm_train_sweep.v
rtl/pdm_dqtrain_data.v
rtl/pdm_dqtrain.v
