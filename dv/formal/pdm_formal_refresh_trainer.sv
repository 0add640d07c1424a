// =============================================================================
// pdm_formal_refresh_trainer.sv : DQ trainer and leveling state model
// =============================================================================

module pdm_formal_refresh_trainer (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       fsw_dqt_busy,
    input  wire       dqt_valid,
    input  wire       dqt_mpc,
    input  wire       dqt_rank,
    input  wire       dqt_enter,
    input  wire       acc_valid,
    input  wire       ref_pending,
    output reg  [1:0] lev_q,
    output reg        pending_q,
    output reg        dqt_busy_q,
    output wire       lev_entry,
    output wire       lev_exit,
    output wire [1:0] lev_hold,
    output wire [1:0] lev_rank
);

  // ===========================================================================
  // Leveling state
  // ===========================================================================
  // A rank is in leveling from the cycle of its entry MRW to the cycle of its
  // exit MRW, as dqt_lev_hold marks it.
  reg  [2:0] acc_hist_q;
  wire       dqt_mrw = dqt_valid && !dqt_mpc;

  assign lev_entry = dqt_mrw && dqt_enter;
  assign lev_exit  = dqt_mrw && !dqt_enter && lev_q[dqt_rank];
  assign lev_hold  = lev_q | ({1'b0, lev_entry} << dqt_rank);
  assign lev_rank  = lev_hold & {2{fsw_dqt_busy}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_q      <= 2'b00;
      acc_hist_q <= 3'd0;
      pending_q  <= 1'b0;
      dqt_busy_q <= 1'b0;
    end else begin
      if (lev_entry) begin
        lev_q[dqt_rank] <= 1'b1;
      end else if (lev_exit) begin
        lev_q[dqt_rank] <= 1'b0;
      end
      acc_hist_q <= {acc_hist_q[1:0], acc_valid};
      pending_q  <= ref_pending;
      dqt_busy_q <= fsw_dqt_busy;
    end
  end

  // ===========================================================================
  // Trainer contract
  // ===========================================================================
  always @(*) begin
    // "The trainer's commands take the direct sequencer path of pdm_dfi while
    // fsw_dqt_run is high."
    if (!fsw_dqt_busy) begin
      assume (!dqt_valid);
    end

    // "The trainer keeps every bank closed and issues a command only when its
    // permit is up and no command was accepted on the channel in the three
    // cycles before." A command leaves one cycle after its decision.
    if (dqt_valid) begin
      assume (acc_hist_q == 3'd0);
    end

    // "It issues no command while ref_pending is high, except the MRW that
    // leaves leveling in a cycle in which ref_margin_ok is low." The margin
    // half of the rule is left to the harness.
    if (dqt_valid && !lev_exit) begin
      assume (!pending_q);
    end

    // "While a rank is in leveling, the device accepts no command to it except
    // the MRW that leaves leveling." One rank is trained at a time.
    if (dqt_valid && (lev_q != 2'b00)) begin
      assume (dqt_mrw && !dqt_enter && lev_q[dqt_rank]);
    end
  end

endmodule
