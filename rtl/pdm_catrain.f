// =============================================================================
// pdm_catrain.f : CA training engine and the wrappers it uses
// =============================================================================
+incdir+rtl/include
rtl/wrap/pdm_ram_1r1w.v
rtl/pdm_catrain.v
