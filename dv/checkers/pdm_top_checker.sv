// =============================================================================
// pdm_top_checker.sv : DRAM reset rule and cross-unit cover points
// =============================================================================

module pdm_top_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        regs_fsw_req,
    input logic        fsw_busy,
    input logic        fsw_pullin_req,
    input logic [31:0] ref_debt,
    input logic [31:0] chan0_valid,
    input logic [31:0] chan0_write,
    input logic [31:0] chan1_valid,
    input logic [31:0] chan1_write,
    input logic        phy0_cmd_valid,
    input logic [ 3:0] phy0_cmd,
    input logic        phy0_cmd_rank,
    input logic        phy0_reset_n,
    input logic [ 1:0] phy0_cke,
    input logic        phy1_cmd_valid,
    input logic [ 3:0] phy1_cmd,
    input logic        phy1_cmd_rank,
    input logic        phy1_reset_n,
    input logic [ 1:0] phy1_cke
);

  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // DRAM reset and CKE
  // ===========================================================================
  // CBTENTER and CBTEXIT are the only commands allowed to a rank with CKE
  // low, and none is allowed while RESET_n is low.
  logic phy0_cbt;
  logic phy1_cbt;

  assign phy0_cbt = (phy0_cmd == PDM_CMD_CBTENTER) || (phy0_cmd == PDM_CMD_CBTEXIT);
  assign phy1_cbt = (phy1_cmd == PDM_CMD_CBTENTER) || (phy1_cmd == PDM_CMD_CBTEXIT);

  a_phy0_cmd_powered :
  assert property (@(posedge clk) disable iff (!armed)
      phy0_cmd_valid |-> phy0_reset_n && (phy0_cbt || phy0_cke[phy0_cmd_rank]));

  a_phy1_cmd_powered :
  assert property (@(posedge clk) disable iff (!armed)
      phy1_cmd_valid |-> phy1_reset_n && (phy1_cbt || phy1_cke[phy1_cmd_rank]));

  // ===========================================================================
  // Cover points
  // ===========================================================================
  logic cv_owed;
  logic cv_writes;
  logic cv_request_q;

  // Debt of each rank, signed, positive when refresh is owed
  always_comb begin
    cv_owed = 1'b0;
    for (int r = 0; r < 4; r++) begin
      if ($signed(ref_debt[8*r+:8]) > 0) cv_owed = 1'b1;
    end
  end

  assign cv_writes = |(chan0_valid & chan0_write) || |(chan1_valid & chan1_write);

  // Each request decides afresh, so a refused one is forgotten at the next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv_request_q <= 1'b0;
    end else if (regs_fsw_req && !fsw_busy) begin
      cv_request_q <= cv_owed && cv_writes;
    end
  end

  c_switch_owed_writes_pending :
  cover property (@(posedge clk) disable iff (!armed)
      cv_request_q && fsw_busy && fsw_pullin_req && !$past(
      fsw_pullin_req
  ));

endmodule

bind pdm_top pdm_top_checker u_pdm_top_checker (
    .clk           (clk),
    .rst_n         (sync_rst_n),
    .regs_fsw_req  (regs_fsw_req),
    .fsw_busy      (fsw_busy),
    .fsw_pullin_req(fsw_pullin_req),
    .ref_debt      (ref_debt),
    .chan0_valid   (u_chan0.u_sched.sched_valid_q),
    .chan0_write   (u_chan0.u_sched.sched_write_q),
    .chan1_valid   (u_chan1.u_sched.sched_valid_q),
    .chan1_write   (u_chan1.u_sched.sched_write_q),
    .phy0_cmd_valid(phy0_cmd_valid),
    .phy0_cmd      (phy0_cmd),
    .phy0_cmd_rank (phy0_cmd_rank),
    .phy0_reset_n  (phy0_reset_n),
    .phy0_cke      (phy0_cke),
    .phy1_cmd_valid(phy1_cmd_valid),
    .phy1_cmd      (phy1_cmd),
    .phy1_cmd_rank (phy1_cmd_rank),
    .phy1_reset_n  (phy1_reset_n),
    .phy1_cke      (phy1_cke)
);
