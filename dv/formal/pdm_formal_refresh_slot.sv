// =============================================================================
// pdm_formal_refresh_slot.sv : command slot of scheduler, trainer and refresh
// =============================================================================

module pdm_formal_refresh_slot (
    input  wire       ref_cmd_valid,
    input  wire       ref_cmd_urgent,
    input  wire [3:0] ref_cmd,
    input  wire       ref_cmd_rank,
    input  wire [2:0] ref_cmd_bank,
    input  wire       sched_valid,
    input  wire [3:0] sched_cmd,
    input  wire       sched_rank,
    input  wire [2:0] sched_bank,
    input  wire       sched_accept,
    input  wire       dqt_valid,
    input  wire       dqt_mpc,
    input  wire       dqt_rank,
    output wire       ref_accept,
    output wire       acc_valid,
    output wire [3:0] acc_cmd,
    output wire       acc_rank,
    output wire [2:0] acc_bank
);

  `include "pdm_defs.vh"

  // The scheduler's commands are ACT, RD, WR and PRE. The trainer's commands
  // take the sequencer path, which goes ahead of everything. The arbiter of
  // the PHY port takes an urgent refresh command ahead of the scheduler and
  // any other one only into a free slot.
  wire [3:0] dqt_cmd = dqt_mpc ? PDM_CMD_MPC : PDM_CMD_MRW;

  assign ref_accept = ref_cmd_valid && !dqt_valid && (ref_cmd_urgent || !sched_valid);
  assign acc_valid  = ref_accept || dqt_valid || (sched_valid && sched_accept);
  assign acc_cmd    = ref_accept ? ref_cmd : dqt_valid ? dqt_cmd : sched_cmd;
  assign acc_rank   = ref_accept ? ref_cmd_rank : dqt_valid ? dqt_rank : sched_rank;
  assign acc_bank   = ref_accept ? ref_cmd_bank : dqt_valid ? 3'd0 : sched_bank;

  always @(*) begin
    assume ((sched_cmd == PDM_CMD_ACT) || (sched_cmd == PDM_CMD_RD) || (sched_cmd == PDM_CMD_WR) ||
            (sched_cmd == PDM_CMD_PRE));
    if (ref_accept || dqt_valid) begin
      assume (!sched_accept);
    end
  end

endmodule
