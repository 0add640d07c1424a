// =============================================================================
// pdm_catrain.f : CA training engine and the units it uses
// =============================================================================
+incdir+rtl/include
rtl/wrap/pdm_ram_1r1w.v
rtl/pdm_train_sweep.v
rtl/pdm_catrain.v
