// =============================================================================
// pdm_dqt_seed.vh : seed sequence of the DQ training FIFO lines
// =============================================================================

localparam [7:0] PDM_DQT_SEED_INIT = 8'h01;

// Maximal-length x^8 + x^6 + x^5 + x^4 + 1 sequence, one step per line
function automatic [7:0] pdm_dqt_seed_next(input [7:0] state);
  pdm_dqt_seed_next = {state[6:0], state[7] ^ state[5] ^ state[4] ^ state[3]};
endfunction
