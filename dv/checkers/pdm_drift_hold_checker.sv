// =============================================================================
// pdm_drift_hold_checker.sv : drift-limit WR hold for the starvation count
// =============================================================================

module pdm_drift_hold_checker;

  // Scheduler starvation count
  // The hold is modelled once, in the DFI checker, and copied here into the
  // scheduler checker, which cannot see the lane's inputs. Without this
  // checker (the scheduler unit bench) it keeps its initial low value.
  always @* u_sched.u_pdm_sched_checker.starve_hold = u_dfi.u_pdm_dfi_checker.stale_hold;

endmodule

bind pdm_chan pdm_drift_hold_checker u_pdm_drift_hold_checker ();
