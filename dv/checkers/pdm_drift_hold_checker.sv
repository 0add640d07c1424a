// =============================================================================
// pdm_drift_hold_checker.sv : drift-limit WR hold for the starvation count
// =============================================================================

module pdm_drift_hold_checker (
    input logic clk,
    input logic rst_n,
    input logic fsw_tim_load,
    input logic drift_limit,
    input logic chan_peer_limit,
    input logic cfg_dq_stale
);

  // Hold rule
  // A limit pulse of either channel raises the hold, and the next timing load
  // or a fall of the running set point's STALE bit ends it. The load wins a
  // pulse in the same cycle.
  logic hold_q;
  logic stale_q;
  logic hold_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q  <= 1'b0;
      stale_q <= 1'b0;
    end else begin
      stale_q <= cfg_dq_stale;
      if (fsw_tim_load) hold_q <= 1'b0;
      else if (drift_limit || chan_peer_limit) hold_q <= 1'b1;
      else if (stale_q && !cfg_dq_stale) hold_q <= 1'b0;
    end
  end

  assign hold_up = !fsw_tim_load && (drift_limit || chan_peer_limit || hold_q);

  // Scheduler starvation count
  // The scheduler checker cannot see the lane's inputs, so the hold is
  // written into it here. Without this checker (the scheduler unit bench)
  // it keeps its initial low value.
  always @* u_sched.u_pdm_sched_checker.starve_hold = hold_up;

endmodule

bind pdm_chan pdm_drift_hold_checker u_pdm_drift_hold_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .fsw_tim_load   (fsw_tim_load),
    .drift_limit    (drift_limit),
    .chan_peer_limit(chan_peer_limit),
    .cfg_dq_stale   (cfg_dq_stale)
);
