// =============================================================================
// pdm_fsw_step.v : channel answers, direct commands and time-outs
// =============================================================================

module pdm_fsw_step (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] chan_pullin_done,
    input  wire [ 1:0] chan_ref_quiet,
    input  wire [ 1:0] chan_tim_idle,
    input  wire [ 1:0] chan_drained,
    input  wire [ 3:0] chan_prea_ready,
    input  wire [ 3:0] chan_mr_ready,
    input  wire [ 3:0] chan_rank_closed,
    input  wire [ 1:0] fsw_ranks,
    input  wire        fsw_answer_ok,
    input  wire        fsw_drained,
    output wire        fsw_all_closed,
    output wire        fsw_all_pulled,
    output wire        fsw_all_quiet,
    output wire        fsw_all_idle,
    output wire        fsw_drain_ok,
    input  wire [ 4:0] fsw_state,
    input  wire        fsw_out_expired,
    input  wire        fsw_tfc_done,
    input  wire [ 1:0] fsw_todo,
    input  wire [ 1:0] fsw_field_todo,
    input  wire [ 1:0] fsw_guard_clear,
    input  wire        fsw_fspop_begun,
    input  wire        fsw_aborting,
    input  wire        fsw_ack_low,
    input  wire        fsw_wrong_tag,
    input  wire        fsw_new_slot,
    input  wire        fsw_op_slot,
    input  wire [ 3:0] fsw_field_mrf0,
    input  wire [15:0] fsw_field_mrv0,
    input  wire [ 3:0] fsw_field_mrf1,
    input  wire [15:0] fsw_field_mrv1,
    output wire        fsw_issue,
    output wire        fsw_issue_rank,
    output wire [ 1:0] fsw_issue_bit,
    output wire        fsw_issue_last,
    output reg  [ 3:0] fsw_issue_cmd,
    output reg  [ 3:0] fsw_issue_mrf,
    output reg  [15:0] fsw_issue_mrv,
    output reg         fsw_abort_before,
    output reg         fsw_abort_after,
    output reg         fsw_fatal_now,
    output reg  [ 2:0] fsw_abort_step,
    output wire [ 1:0] fsw_abort_cause,
    output reg  [ 1:0] fsw_fatal_step
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  `include "pdm_fsw_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RANKS = PDM_NUM_RANKS;

  // ===========================================================================
  // Channel answers
  // ===========================================================================
  reg [1:0] step_pullin_done_q;
  reg [1:0] step_quiet_q;
  reg [1:0] step_idle_q;
  reg [1:0] step_drained_q;
  reg [3:0] step_prea_ready_q;
  reg [3:0] step_mr_ready_q;
  reg [3:0] step_closed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pullin_done_q <= 2'b00;
      step_quiet_q       <= 2'b00;
      step_idle_q        <= 2'b00;
      step_drained_q     <= 2'b00;
      step_prea_ready_q  <= 4'd0;
      step_mr_ready_q    <= 4'd0;
      step_closed_q      <= 4'd0;
    end else begin
      step_pullin_done_q <= chan_pullin_done;
      step_quiet_q       <= chan_ref_quiet;
      step_idle_q        <= chan_tim_idle;
      step_drained_q     <= chan_drained;
      step_prea_ready_q  <= chan_prea_ready;
      step_mr_ready_q    <= chan_mr_ready;
      step_closed_q      <= chan_rank_closed;
    end
  end

  // Channel c rank r at bit 2c + r
  wire [RANKS-1:0] fsw_prea_both = step_prea_ready_q[1:0] & step_prea_ready_q[3:2];
  wire [RANKS-1:0] fsw_mr_both = step_mr_ready_q[1:0] & step_mr_ready_q[3:2];
  wire [RANKS-1:0] step_closed_both = step_closed_q[1:0] & step_closed_q[3:2];

  assign fsw_all_closed = &(~fsw_ranks | (step_closed_both & fsw_guard_clear));
  assign fsw_all_pulled = &step_pullin_done_q && fsw_answer_ok;
  assign fsw_all_quiet  = &step_quiet_q && fsw_answer_ok;
  assign fsw_all_idle   = &step_idle_q && fsw_answer_ok;
  assign fsw_drain_ok   = fsw_drained || (&step_drained_q && fsw_answer_ok);

  // ===========================================================================
  // Direct commands
  // ===========================================================================
  // One rank a cycle, rank 0 first, each gated by its readiness on both
  // channels and by the guard after the rank's last command.
  reg [RANKS-1:0] step_issue_ok;

  always @(*) begin
    step_issue_ok = {RANKS{1'b0}};
    case (fsw_state)
      FSW_SW_DRAIN: begin
        if (fsw_drain_ok) begin
          step_issue_ok = fsw_todo & fsw_prea_both & fsw_guard_clear;
        end
      end
      FSW_SW_FSPOP, FSW_CT_ENTER, FSW_CT_EXIT, FSW_DQ_WRITE: begin
        step_issue_ok = fsw_todo & fsw_mr_both & fsw_guard_clear;
      end
      FSW_CT_SLOT: begin
        step_issue_ok = fsw_field_todo & fsw_mr_both & fsw_guard_clear;
      end
      FSW_RC_WRITE: begin
        if (fsw_tfc_done) begin
          step_issue_ok = fsw_todo & fsw_mr_both & fsw_guard_clear;
        end
      end
      default: begin
        step_issue_ok = {RANKS{1'b0}};
      end
    endcase
  end

  assign fsw_issue      = |step_issue_ok && !fsw_out_expired;
  assign fsw_issue_rank = !step_issue_ok[0];
  assign fsw_issue_bit  = fsw_issue_rank ? 2'b10 : 2'b01;
  assign fsw_issue_last = ((fsw_todo & ~fsw_issue_bit) == {RANKS{1'b0}});

  always @(*) begin
    fsw_issue_cmd = PDM_CMD_MRW;
    fsw_issue_mrf = PDM_MRF_FSP_OP;
    fsw_issue_mrv = {2{7'd0, fsw_new_slot}};
    case (fsw_state)
      FSW_SW_DRAIN: fsw_issue_cmd = PDM_CMD_PREA;
      FSW_CT_ENTER: fsw_issue_cmd = PDM_CMD_CBTENTER;
      FSW_CT_EXIT: fsw_issue_cmd = PDM_CMD_CBTEXIT;
      FSW_RC_WRITE: fsw_issue_mrv = {2{7'd0, !fsw_new_slot}};
      FSW_DQ_WRITE: begin
        fsw_issue_mrf = PDM_MRF_FSP_WR;
        fsw_issue_mrv = {2{7'd0, fsw_op_slot}};
      end
      FSW_CT_SLOT: begin
        fsw_issue_mrf = fsw_issue_rank ? fsw_field_mrf1 : fsw_field_mrf0;
        fsw_issue_mrv = fsw_issue_rank ? fsw_field_mrv1 : fsw_field_mrv0;
      end
      default: fsw_issue_cmd = PDM_CMD_MRW;
    endcase
  end

  // ===========================================================================
  // Time-out outcomes
  // ===========================================================================
  // Time-outs before the first FSP-OP write or the first frequency request
  // leave the clock alone.
  always @(*) begin
    fsw_abort_before = 1'b0;
    fsw_abort_after  = 1'b0;
    fsw_fatal_now    = 1'b0;
    fsw_abort_step   = PDM_FSW_STEP_NONE;
    fsw_fatal_step   = PDM_FSW_FATAL_WITHDRAW;
    case (fsw_state)
      FSW_SW_SETTLE, FSW_SW_SLOT, FSW_CT_VREF: begin
        fsw_abort_before = fsw_out_expired;
        fsw_abort_step   = PDM_FSW_STEP_MRW;
      end
      FSW_SW_PULLIN: begin
        fsw_abort_before = fsw_out_expired;
        fsw_abort_step   = PDM_FSW_STEP_PAYDOWN;
      end
      FSW_SW_QUIET: begin
        fsw_abort_before = fsw_out_expired;
        fsw_abort_step   = PDM_FSW_STEP_REF_WAIT;
      end
      FSW_SW_DRAIN, FSW_CT_SLOT, FSW_CT_ENTER: begin
        fsw_abort_before = fsw_out_expired;
        fsw_abort_step   = PDM_FSW_STEP_DRAIN;
      end
      FSW_SW_FSPOP: begin
        fsw_abort_before = fsw_out_expired && !fsw_fspop_begun;
        fsw_abort_after  = fsw_out_expired && fsw_fspop_begun;
        fsw_abort_step   = PDM_FSW_STEP_DRAIN;
      end
      FSW_SW_ACK: begin
        fsw_abort_after = fsw_out_expired && !fsw_aborting;
        fsw_fatal_now   = fsw_out_expired && fsw_aborting;
        fsw_abort_step  = PDM_FSW_STEP_ACK;
        fsw_fatal_step  = PDM_FSW_FATAL_ACK;
      end
      FSW_SW_READY: begin
        fsw_abort_after = fsw_out_expired && !fsw_aborting;
        fsw_fatal_now   = fsw_out_expired && fsw_aborting;
        fsw_abort_step  = PDM_FSW_STEP_READY;
        fsw_fatal_step  = PDM_FSW_FATAL_READY;
      end
      FSW_RC_WITHDRAW: begin
        fsw_fatal_now = fsw_out_expired;
      end
      FSW_CT_BACK: begin
        fsw_fatal_now = fsw_out_expired && !fsw_ack_low;
      end
      default: begin
        fsw_fatal_now = 1'b0;
      end
    endcase
  end

  assign fsw_abort_cause = ((fsw_state == FSW_SW_READY) && fsw_wrong_tag) ?
      PDM_FSW_CAUSE_WRONG_TAG : PDM_FSW_CAUSE_TIMEOUT;

endmodule
