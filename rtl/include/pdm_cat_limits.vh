// =============================================================================
// pdm_cat_limits.vh : CA training session limits
// =============================================================================

// Consecutive sessions without a completed point that fail an attempt
localparam integer PDM_CAT_STALL_W        = 3;
localparam [2:0]   PDM_CAT_STALL_SESSIONS = 3'd4;
