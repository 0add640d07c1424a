// =============================================================================
// pdm_fsw.v : initialization and set-point sequencer
// =============================================================================

module pdm_fsw (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        regs_init_start,
    input  wire        cfg_two_ranks,
    input  wire [ 1:0] cfg_boot_sp,
    input  wire [23:0] cfg_init_reset,
    input  wire [23:0] cfg_init_cke,
    input  wire [23:0] cfg_init_cmd,
    input  wire [ 7:0] cfg_tmrw,
    input  wire [ 7:0] cfg_tmrd,
    input  wire [ 7:0] cfg_tzqlat,
    input  wire [15:0] cfg_tzqcal,
    input  wire [15:0] cfg_period,
    input  wire [31:0] cfg_tgt_mr_rank0,
    input  wire [31:0] cfg_tgt_mr_rank1,
    input  wire [31:0] cfg_tgt_vref_ca,
    input  wire [15:0] cfg_tgt_period,
    input  wire [15:0] cfg_tgt_tfc,
    input  wire        regs_fsw_req,
    input  wire [ 1:0] cfg_fsw_target,
    input  wire [ 3:0] cfg_fsw_usable,
    input  wire [ 1:0] cfg_fsw_recovery,
    input  wire [31:0] cfg_fsw_timeout0,
    input  wire [23:0] cfg_fsw_timeout1,
    output reg  [ 1:0] fsw_run_sp,
    output reg  [ 1:0] fsw_tgt_sp,
    output reg         fsw_tim_load,
    output reg         fsw_traffic_en,
    output wire        fsw_init_done,
    output wire        fsw_init_busy,
    output wire        fsw_pullin_req,
    output reg         fsw_ref_hold,
    output reg         fsw_freq_window,
    output wire [31:0] fsw_status,
    output wire        fsw_busy,
    output wire        fsw_irq_done,
    output wire        fsw_irq_abort,
    output wire        fsw_irq_fatal,
    output wire        fsw_irq_refused,
    output reg         seq_cmd_valid,
    output reg  [ 3:0] seq_cmd,
    output reg         seq_cmd_rank,
    output reg  [ 3:0] seq_cmd_mrf,
    output reg  [ 7:0] seq_cmd_mrv,
    output wire [ 1:0] fsw_seq_valid,
    output wire [ 3:0] fsw_seq_cmd,
    output wire        fsw_seq_rank,
    output wire [ 3:0] fsw_seq_mrf,
    output wire [15:0] fsw_seq_mrv,
    input  wire [ 1:0] chan_seq_accept,
    input  wire [ 1:0] chan_pullin_done,
    input  wire [ 1:0] chan_ref_quiet,
    input  wire [ 1:0] chan_drained,
    input  wire [ 3:0] chan_prea_ready,
    input  wire [ 3:0] chan_mr_ready,
    input  wire [ 3:0] chan_rank_closed,
    output wire        fsw_reset_n,
    output wire [ 1:0] fsw_cke,
    output wire        phy_freq_req,
    output wire [ 1:0] phy_freq_sp,
    input  wire        phy_freq_ack,
    input  wire        phy_freq_ready,
    input  wire [ 1:0] phy_freq_ready_sp
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // States
  // ===========================================================================
  localparam integer STATE_W = 5;
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_INIT = 5'd1;
  localparam [STATE_W-1:0] ST_SW_SETTLE = 5'd2;
  localparam [STATE_W-1:0] ST_SW_SLOT = 5'd3;
  localparam [STATE_W-1:0] ST_SW_PULLIN = 5'd4;
  localparam [STATE_W-1:0] ST_SW_QUIET = 5'd5;
  localparam [STATE_W-1:0] ST_SW_DRAIN = 5'd6;
  localparam [STATE_W-1:0] ST_SW_FSPOP = 5'd7;
  localparam [STATE_W-1:0] ST_SW_ACK = 5'd8;
  localparam [STATE_W-1:0] ST_SW_READY = 5'd9;
  localparam [STATE_W-1:0] ST_SW_RESUME = 5'd10;
  localparam [STATE_W-1:0] ST_SW_ON = 5'd11;
  localparam [STATE_W-1:0] ST_RC_WITHDRAW = 5'd12;
  localparam [STATE_W-1:0] ST_RC_REQ = 5'd13;
  localparam [STATE_W-1:0] ST_RC_LOAD = 5'd14;
  localparam [STATE_W-1:0] ST_RC_WRITE = 5'd15;
  localparam [STATE_W-1:0] ST_RC_TFC = 5'd16;
  localparam [STATE_W-1:0] ST_FATAL = 5'd17;

  // The register views are registered behind fsw_run_sp and fsw_tgt_sp, so
  // every use of a view waits three cycles for it to follow a change.
  localparam integer WAIT_W = 2;
  localparam [WAIT_W-1:0] SETTLE_CYCLES = 2'd3;

  // Ready and closed bits lag their accept by up to two cycles, and the copy
  // taken here adds one more.
  localparam integer GUARD_W = 2;
  localparam [GUARD_W-1:0] GUARD_CYCLES = 2'd3;

  localparam integer TFC_W = PDM_NS_W + 1;
  localparam integer RANKS = PDM_NUM_RANKS;

  reg  [STATE_W-1:0] fsw_state_q;
  reg  [ WAIT_W-1:0] fsw_wait_q;

  wire               fsw_wait_done = (fsw_wait_q <= 2'd1);

  // ===========================================================================
  // Channel answers
  // ===========================================================================
  reg  [        1:0] fsw_pullin_done_q;
  reg  [        1:0] fsw_quiet_q;
  reg  [        1:0] fsw_drained_in_q;
  reg  [        3:0] fsw_prea_ready_q;
  reg  [        3:0] fsw_mr_ready_q;
  reg  [        3:0] fsw_closed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsw_pullin_done_q <= 2'b00;
      fsw_quiet_q       <= 2'b00;
      fsw_drained_in_q  <= 2'b00;
      fsw_prea_ready_q  <= 4'd0;
      fsw_mr_ready_q    <= 4'd0;
      fsw_closed_q      <= 4'd0;
    end else begin
      fsw_pullin_done_q <= chan_pullin_done;
      fsw_quiet_q       <= chan_ref_quiet;
      fsw_drained_in_q  <= chan_drained;
      fsw_prea_ready_q  <= chan_prea_ready;
      fsw_mr_ready_q    <= chan_mr_ready;
      fsw_closed_q      <= chan_rank_closed;
    end
  end

  reg [GUARD_W-1:0] fsw_answer_guard_q;
  reg [RANKS*GUARD_W-1:0] fsw_rank_guard_q;
  reg [RANKS-1:0] fsw_todo_q;
  reg fsw_drained_q;

  wire [RANKS-1:0] fsw_ranks = {cfg_two_ranks, 1'b1};
  wire fsw_answer_ok = (fsw_answer_guard_q == {GUARD_W{1'b0}});
  wire [RANKS-1:0] fsw_guard_clear = {
    fsw_rank_guard_q[GUARD_W+:GUARD_W] == {GUARD_W{1'b0}},
    fsw_rank_guard_q[0+:GUARD_W] == {GUARD_W{1'b0}}
  };

  // Channel c rank r at bit 2c + r
  wire [RANKS-1:0] fsw_prea_both = fsw_prea_ready_q[1:0] & fsw_prea_ready_q[3:2];
  wire [RANKS-1:0] fsw_mr_both = fsw_mr_ready_q[1:0] & fsw_mr_ready_q[3:2];
  wire [RANKS-1:0] fsw_closed_both = fsw_closed_q[1:0] & fsw_closed_q[3:2];
  wire fsw_all_closed = &(~fsw_ranks | (fsw_closed_both & fsw_guard_clear));
  wire fsw_all_pulled = &fsw_pullin_done_q && fsw_answer_ok;
  wire fsw_all_quiet = &fsw_quiet_q && fsw_answer_ok;
  wire fsw_drain_ok = fsw_drained_q || (&fsw_drained_in_q && fsw_answer_ok);

  // ===========================================================================
  // Switch record
  // ===========================================================================
  reg fsw_req_q;
  reg [PDM_SP_W-1:0] fsw_req_sp_q;
  reg fsw_ack_seen_q;
  reg fsw_ack_low_q;
  reg fsw_wrong_tag_q;
  reg [PDM_SP_W-1:0] fsw_old_sp_q;
  reg [PDM_SP_W-1:0] fsw_new_sp_q;
  reg [PDM_SP_W-1:0] fsw_rec_sp_q;
  reg fsw_new_slot_q;
  reg fsw_aborting_q;
  reg fsw_return_q;
  reg fsw_skip_q;
  reg fsw_fspop_begun_q;
  reg fsw_pullin_q;
  reg [PDM_NS_W-1:0] fsw_old_period_q;
  reg [TFC_W-1:0] fsw_tfc_q;

  wire fsw_tfc_done;
  wire fsw_out_expired;
  wire fsw_op_slot;
  wire fsw_slot_done;
  wire fsw_tagged = phy_freq_ready && (phy_freq_ready_sp == fsw_req_sp_q) && fsw_ack_seen_q;
  wire fsw_other_tag = phy_freq_ready && (phy_freq_ready_sp != fsw_req_sp_q) && fsw_ack_seen_q;
  wire fsw_ack_now = phy_freq_ack && !fsw_ack_seen_q;

  // ===========================================================================
  // Direct commands of the switch
  // ===========================================================================
  // PREA in the drain, FSP-OP in step 4 and its write-back, one rank a cycle
  reg [RANKS-1:0] fsw_issue_ok;

  always @(*) begin
    fsw_issue_ok = {RANKS{1'b0}};
    case (fsw_state_q)
      ST_SW_DRAIN: begin
        if (fsw_drain_ok) begin
          fsw_issue_ok = fsw_todo_q & fsw_prea_both & fsw_guard_clear;
        end
      end
      ST_SW_FSPOP: begin
        fsw_issue_ok = fsw_todo_q & fsw_mr_both & fsw_guard_clear;
      end
      ST_RC_WRITE: begin
        if (fsw_tfc_done) begin
          fsw_issue_ok = fsw_todo_q & fsw_mr_both & fsw_guard_clear;
        end
      end
      default: begin
        fsw_issue_ok = {RANKS{1'b0}};
      end
    endcase
  end

  wire fsw_issue = |fsw_issue_ok && !fsw_out_expired;
  wire fsw_issue_rank = !fsw_issue_ok[0];
  wire [RANKS-1:0] fsw_issue_bit = fsw_issue_rank ? 2'b10 : 2'b01;
  wire fsw_issue_last = ((fsw_todo_q & ~fsw_issue_bit) == {RANKS{1'b0}});

  // ===========================================================================
  // Events
  // ===========================================================================
  wire fsw_idle = (fsw_state_q == ST_IDLE);
  wire fsw_init_go = fsw_idle && regs_init_start;
  wire fsw_req_open = regs_fsw_req && fsw_idle && fsw_init_done && !regs_init_start &&
      cfg_fsw_usable[cfg_fsw_target];
  wire fsw_req_accept = fsw_req_open && (cfg_fsw_target != fsw_run_sp);
  wire fsw_req_same = fsw_req_open && (cfg_fsw_target == fsw_run_sp);
  wire fsw_req_refuse = regs_fsw_req && !fsw_req_open;

  wire fsw_init_load;
  wire fsw_init_cmd_valid;
  wire [PDM_CMD_W-1:0] fsw_init_cmd;
  wire fsw_init_cmd_rank;
  wire [PDM_MRF_W-1:0] fsw_init_cmd_mrf;
  wire [PDM_MRV_W-1:0] fsw_init_cmd_mrv;
  wire fsw_init_end;

  // The slot writer is started and stopped in the cycle of the decision.
  wire fsw_slot_start = (fsw_state_q == ST_SW_SETTLE) && fsw_wait_done && !fsw_out_expired;
  wire fsw_slot_abort = (fsw_state_q == ST_SW_SLOT) && fsw_out_expired;
  wire fsw_slot_written = (fsw_state_q == ST_SW_SLOT) && fsw_slot_done && !fsw_out_expired;
  wire fsw_op_new = (fsw_state_q == ST_SW_FSPOP) && fsw_issue && fsw_issue_last;
  wire fsw_op_old = (fsw_state_q == ST_RC_WRITE) && fsw_issue && fsw_issue_last;

  // Time-outs before the first FSP-OP write leave the clock alone.
  reg fsw_abort_before;
  reg fsw_abort_after;
  reg fsw_fatal_now;
  reg [PDM_FSW_STEP_W-1:0] fsw_abort_step;
  reg [1:0] fsw_fatal_step;

  always @(*) begin
    fsw_abort_before = 1'b0;
    fsw_abort_after  = 1'b0;
    fsw_fatal_now    = 1'b0;
    fsw_abort_step   = PDM_FSW_STEP_NONE;
    fsw_fatal_step   = PDM_FSW_FATAL_WITHDRAW;
    case (fsw_state_q)
      ST_SW_SETTLE, ST_SW_SLOT: begin
        fsw_abort_before = fsw_out_expired;
        fsw_abort_step   = PDM_FSW_STEP_MRW;
      end
      ST_SW_PULLIN: begin
        fsw_abort_before = fsw_out_expired;
        fsw_abort_step   = PDM_FSW_STEP_PAYDOWN;
      end
      ST_SW_QUIET: begin
        fsw_abort_before = fsw_out_expired;
        fsw_abort_step   = PDM_FSW_STEP_REF_WAIT;
      end
      ST_SW_DRAIN: begin
        fsw_abort_before = fsw_out_expired;
        fsw_abort_step   = PDM_FSW_STEP_DRAIN;
      end
      ST_SW_FSPOP: begin
        fsw_abort_before = fsw_out_expired && !fsw_fspop_begun_q;
        fsw_abort_after  = fsw_out_expired && fsw_fspop_begun_q;
        fsw_abort_step   = PDM_FSW_STEP_DRAIN;
      end
      ST_SW_ACK: begin
        fsw_abort_after = fsw_out_expired && !fsw_aborting_q;
        fsw_fatal_now   = fsw_out_expired && fsw_aborting_q;
        fsw_abort_step  = PDM_FSW_STEP_ACK;
        fsw_fatal_step  = PDM_FSW_FATAL_ACK;
      end
      ST_SW_READY: begin
        fsw_abort_after = fsw_out_expired && !fsw_aborting_q;
        fsw_fatal_now   = fsw_out_expired && fsw_aborting_q;
        fsw_abort_step  = PDM_FSW_STEP_READY;
        fsw_fatal_step  = PDM_FSW_FATAL_READY;
      end
      ST_RC_WITHDRAW: begin
        fsw_fatal_now = fsw_out_expired;
      end
      default: begin
        fsw_fatal_now = 1'b0;
      end
    endcase
  end

  wire [1:0] fsw_abort_cause = ((fsw_state_q == ST_SW_READY) && fsw_wrong_tag_q) ?
      PDM_FSW_CAUSE_WRONG_TAG : PDM_FSW_CAUSE_TIMEOUT;

  // ===========================================================================
  // Time base controls
  // ===========================================================================
  reg fsw_period_start_q;
  reg fsw_period_req_load_q;
  reg [PDM_NS_W-1:0] fsw_period_cur_q;
  reg [PDM_NS_W-1:0] fsw_period_req_q;
  reg fsw_period_known_q;
  reg fsw_period_unknown_q;
  reg fsw_tfc_load_q;
  reg fsw_out_load_q;
  reg [PDM_FSW_TO_W-1:0] fsw_out_value_q;
  reg fsw_out_stop_q;

  wire [PDM_FSW_TO_W-1:0] fsw_to_mrw = cfg_fsw_timeout0[PDM_FSW_TO_MRW+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_paydown = cfg_fsw_timeout0[PDM_FSW_TO_PAYDOWN+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_ref_wait = cfg_fsw_timeout0[PDM_FSW_TO_REF_WAIT+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_drain = cfg_fsw_timeout0[PDM_FSW_TO_DRAIN+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_ack = cfg_fsw_timeout1[PDM_FSW_TO_ACK+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_ready = cfg_fsw_timeout1[PDM_FSW_TO_READY+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_withdraw = cfg_fsw_timeout1[PDM_FSW_TO_WITHDRAW+:PDM_FSW_TO_W];

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsw_state_q           <= ST_IDLE;
      fsw_wait_q            <= {WAIT_W{1'b0}};
      fsw_run_sp            <= {PDM_SP_W{1'b0}};
      fsw_tgt_sp            <= {PDM_SP_W{1'b0}};
      fsw_tim_load          <= 1'b0;
      fsw_traffic_en        <= 1'b0;
      seq_cmd_valid         <= 1'b0;
      seq_cmd               <= PDM_CMD_NOP;
      seq_cmd_rank          <= 1'b0;
      seq_cmd_mrf           <= {PDM_MRF_W{1'b0}};
      seq_cmd_mrv           <= {PDM_MRV_W{1'b0}};
      fsw_pullin_q          <= 1'b0;
      fsw_ref_hold          <= 1'b0;
      fsw_freq_window       <= 1'b0;
      fsw_answer_guard_q    <= {GUARD_W{1'b0}};
      fsw_rank_guard_q      <= {(RANKS * GUARD_W) {1'b0}};
      fsw_todo_q            <= {RANKS{1'b0}};
      fsw_drained_q         <= 1'b0;
      fsw_req_q             <= 1'b0;
      fsw_req_sp_q          <= {PDM_SP_W{1'b0}};
      fsw_ack_seen_q        <= 1'b0;
      fsw_ack_low_q         <= 1'b0;
      fsw_wrong_tag_q       <= 1'b0;
      fsw_old_sp_q          <= {PDM_SP_W{1'b0}};
      fsw_new_sp_q          <= {PDM_SP_W{1'b0}};
      fsw_rec_sp_q          <= {PDM_SP_W{1'b0}};
      fsw_new_slot_q        <= 1'b0;
      fsw_aborting_q        <= 1'b0;
      fsw_return_q          <= 1'b0;
      fsw_skip_q            <= 1'b0;
      fsw_fspop_begun_q     <= 1'b0;
      fsw_old_period_q      <= {PDM_NS_W{1'b1}};
      fsw_tfc_q             <= {TFC_W{1'b0}};
      fsw_period_start_q    <= 1'b0;
      fsw_period_req_load_q <= 1'b0;
      fsw_period_cur_q      <= {PDM_NS_W{1'b1}};
      fsw_period_req_q      <= {PDM_NS_W{1'b1}};
      fsw_period_known_q    <= 1'b0;
      fsw_period_unknown_q  <= 1'b0;
      fsw_tfc_load_q        <= 1'b0;
      fsw_out_load_q        <= 1'b0;
      fsw_out_value_q       <= {PDM_FSW_TO_W{1'b0}};
      fsw_out_stop_q        <= 1'b0;
    end else begin
      fsw_tim_load          <= 1'b0;
      seq_cmd_valid         <= 1'b0;
      fsw_period_start_q    <= 1'b0;
      fsw_period_req_load_q <= 1'b0;
      fsw_period_known_q    <= 1'b0;
      fsw_period_unknown_q  <= 1'b0;
      fsw_tfc_load_q        <= 1'b0;
      fsw_out_load_q        <= 1'b0;
      fsw_out_stop_q        <= 1'b0;
      if (!fsw_wait_done) begin
        fsw_wait_q <= fsw_wait_q - 1'b1;
      end

      // Guards and handshake history
      if (!fsw_answer_ok) begin
        fsw_answer_guard_q <= fsw_answer_guard_q - 1'b1;
      end
      if (!fsw_guard_clear[0]) begin
        fsw_rank_guard_q[0+:GUARD_W] <= fsw_rank_guard_q[0+:GUARD_W] - 1'b1;
      end
      if (!fsw_guard_clear[1]) begin
        fsw_rank_guard_q[GUARD_W+:GUARD_W] <= fsw_rank_guard_q[GUARD_W+:GUARD_W] - 1'b1;
      end
      if (phy_freq_ack) begin
        fsw_ack_seen_q <= 1'b1;
      end
      if (!fsw_req_q && !phy_freq_ack) begin
        fsw_ack_low_q <= 1'b1;
      end

      // Initialization commands and timing copy
      if (fsw_init_load) begin
        fsw_tim_load       <= 1'b1;
        fsw_period_start_q <= 1'b1;
        fsw_period_cur_q   <= cfg_period;
        fsw_period_req_q   <= cfg_period;
      end
      if (fsw_init_cmd_valid) begin
        seq_cmd_valid <= 1'b1;
        seq_cmd       <= fsw_init_cmd;
        seq_cmd_rank  <= fsw_init_cmd_rank;
        seq_cmd_mrf   <= fsw_init_cmd_mrf;
        seq_cmd_mrv   <= fsw_init_cmd_mrv;
      end

      // Direct command of the switch
      if (fsw_issue) begin
        seq_cmd_valid <= 1'b1;
        seq_cmd       <= (fsw_state_q == ST_SW_DRAIN) ? PDM_CMD_PREA : PDM_CMD_MRW;
        seq_cmd_rank  <= fsw_issue_rank;
        seq_cmd_mrf   <= PDM_MRF_FSP_OP;
        seq_cmd_mrv   <= {7'd0, (fsw_state_q == ST_RC_WRITE) ? !fsw_new_slot_q : fsw_new_slot_q};
        fsw_todo_q    <= fsw_todo_q & ~fsw_issue_bit;
        if (fsw_issue_rank) begin
          fsw_rank_guard_q[GUARD_W+:GUARD_W] <= GUARD_CYCLES;
        end else begin
          fsw_rank_guard_q[0+:GUARD_W] <= GUARD_CYCLES;
        end
      end

      case (fsw_state_q)
        // Start of initialization or of a switch
        ST_IDLE: begin
          if (fsw_init_go) begin
            fsw_run_sp     <= cfg_boot_sp;
            fsw_tgt_sp     <= cfg_boot_sp;
            fsw_traffic_en <= 1'b0;
            fsw_state_q    <= ST_INIT;
          end else if (fsw_req_accept) begin
            fsw_tgt_sp        <= cfg_fsw_target;
            fsw_new_sp_q      <= cfg_fsw_target;
            fsw_old_sp_q      <= fsw_run_sp;
            fsw_new_slot_q    <= !fsw_op_slot;
            fsw_aborting_q    <= 1'b0;
            fsw_return_q      <= 1'b0;
            fsw_fspop_begun_q <= 1'b0;
            fsw_ack_seen_q    <= 1'b0;
            fsw_wait_q        <= SETTLE_CYCLES;
            fsw_out_load_q    <= 1'b1;
            fsw_out_value_q   <= fsw_to_mrw;
            fsw_state_q       <= ST_SW_SETTLE;
          end
        end

        ST_INIT: begin
          if (fsw_init_end) begin
            fsw_traffic_en <= 1'b1;
            fsw_state_q    <= ST_IDLE;
          end
        end

        // ---------------------------------------------------------------------
        // Step 1: slot write
        // ---------------------------------------------------------------------
        ST_SW_SETTLE: begin
          if (fsw_slot_start) begin
            fsw_period_start_q <= 1'b1;
            fsw_period_cur_q   <= cfg_period;
            fsw_period_req_q   <= cfg_tgt_period;
            fsw_old_period_q   <= cfg_period;
            fsw_tfc_q          <= {1'b0, cfg_tgt_tfc} - 1'b1;
            fsw_state_q        <= ST_SW_SLOT;
          end
        end

        ST_SW_SLOT: begin
          if (fsw_slot_written) begin
            fsw_pullin_q       <= 1'b1;
            fsw_answer_guard_q <= GUARD_CYCLES;
            fsw_out_load_q     <= 1'b1;
            fsw_out_value_q    <= fsw_to_paydown;
            fsw_state_q        <= ST_SW_PULLIN;
          end
        end

        // ---------------------------------------------------------------------
        // Step 2: refresh paydown and hold-off
        // ---------------------------------------------------------------------
        ST_SW_PULLIN: begin
          if (!fsw_out_expired && fsw_all_pulled) begin
            fsw_pullin_q       <= 1'b0;
            fsw_ref_hold       <= 1'b1;
            fsw_answer_guard_q <= GUARD_CYCLES;
            fsw_out_load_q     <= 1'b1;
            fsw_out_value_q    <= fsw_to_ref_wait;
            fsw_state_q        <= ST_SW_QUIET;
          end
        end

        ST_SW_QUIET: begin
          if (!fsw_out_expired && fsw_all_quiet) begin
            fsw_traffic_en     <= 1'b0;
            fsw_answer_guard_q <= GUARD_CYCLES;
            fsw_drained_q      <= 1'b0;
            fsw_todo_q         <= fsw_ranks;
            fsw_out_load_q     <= 1'b1;
            fsw_out_value_q    <= fsw_to_drain;
            fsw_state_q        <= ST_SW_DRAIN;
          end
        end

        // ---------------------------------------------------------------------
        // Step 3: drain and precharge
        // ---------------------------------------------------------------------
        ST_SW_DRAIN: begin
          fsw_drained_q <= fsw_drain_ok;
          if (!fsw_out_expired && (fsw_todo_q == {RANKS{1'b0}}) && fsw_all_closed) begin
            fsw_todo_q  <= fsw_ranks;
            fsw_state_q <= ST_SW_FSPOP;
          end
        end

        // ---------------------------------------------------------------------
        // Step 4: FSP-OP, then the frequency request
        // ---------------------------------------------------------------------
        ST_SW_FSPOP: begin
          if (fsw_issue) begin
            fsw_fspop_begun_q <= 1'b1;
          end
          if (fsw_op_new) begin
            fsw_req_sp_q    <= fsw_new_sp_q;
            fsw_tfc_load_q  <= 1'b1;
            fsw_out_load_q  <= 1'b1;
            fsw_out_value_q <= fsw_to_ack;
            fsw_state_q     <= ST_SW_ACK;
          end
        end

        // ---------------------------------------------------------------------
        // Step 5: clock change, also for the requests of a recovery
        // ---------------------------------------------------------------------
        ST_SW_ACK: begin
          if (!fsw_out_expired && !fsw_req_q) begin
            if (fsw_ack_low_q) begin
              fsw_req_q      <= 1'b1;
              fsw_ack_seen_q <= 1'b0;
              fsw_ack_low_q  <= 1'b0;
            end
          end else if (!fsw_out_expired && fsw_ack_now) begin
            fsw_freq_window <= 1'b1;
            fsw_wrong_tag_q <= 1'b0;
            fsw_out_load_q  <= 1'b1;
            fsw_out_value_q <= fsw_to_ready;
            fsw_state_q     <= ST_SW_READY;
          end
        end

        ST_SW_READY: begin
          if (!fsw_out_expired && fsw_tagged) begin
            fsw_freq_window    <= 1'b0;
            fsw_period_known_q <= 1'b1;
            fsw_out_stop_q     <= 1'b1;
            fsw_run_sp         <= fsw_req_sp_q;
            fsw_wait_q         <= SETTLE_CYCLES;
            if (fsw_aborting_q && !fsw_return_q) begin
              fsw_state_q <= ST_RC_LOAD;
            end else begin
              fsw_state_q <= ST_SW_RESUME;
            end
          end else if (!fsw_out_expired && fsw_other_tag) begin
            fsw_wrong_tag_q <= 1'b1;
          end
        end

        // The request is withdrawn with the timing load, so traffic never
        // runs while a request is up.
        ST_SW_RESUME: begin
          if (fsw_wait_done && fsw_tfc_done) begin
            fsw_req_q    <= 1'b0;
            fsw_tim_load <= 1'b1;
            fsw_state_q  <= ST_SW_ON;
          end
        end

        // Outcome, also of an abort before FSP-OP
        ST_SW_ON: begin
          fsw_traffic_en  <= 1'b1;
          fsw_ref_hold    <= 1'b0;
          fsw_pullin_q    <= 1'b0;
          fsw_freq_window <= 1'b0;
          fsw_state_q     <= ST_IDLE;
        end

        // ---------------------------------------------------------------------
        // Abort after FSP-OP
        // ---------------------------------------------------------------------
        // Once an acknowledge has been seen the clock is not known until a
        // tagged ready, so the shorter period is counted.
        ST_RC_WITHDRAW: begin
          if (!fsw_return_q && (fsw_ack_seen_q || phy_freq_ack)) begin
            fsw_period_unknown_q <= 1'b1;
            fsw_freq_window      <= 1'b1;
          end
          if (!fsw_out_expired && fsw_ack_low_q && fsw_wait_done) begin
            fsw_out_stop_q        <= 1'b1;
            fsw_period_req_load_q <= 1'b1;
            if (fsw_return_q) begin
              fsw_period_req_q <= fsw_old_period_q;
            end else begin
              fsw_period_req_q <= cfg_tgt_period;
              fsw_tfc_q        <= {1'b0, cfg_tgt_tfc} - 1'b1;
            end
            fsw_skip_q <= !fsw_return_q && (fsw_rec_sp_q == fsw_old_sp_q) && phy_freq_ready &&
                (phy_freq_ready_sp == fsw_old_sp_q);
            fsw_wait_q <= SETTLE_CYCLES;
            fsw_state_q <= ST_RC_REQ;
          end
        end

        // The request waits for the shorter period of the new pair.
        ST_RC_REQ: begin
          if (fsw_wait_done) begin
            if (fsw_skip_q) begin
              fsw_period_known_q <= 1'b1;
              fsw_freq_window    <= 1'b0;
              fsw_tfc_load_q     <= 1'b1;
              fsw_todo_q         <= fsw_ranks;
              fsw_state_q        <= ST_RC_WRITE;
            end else begin
              fsw_req_q       <= 1'b1;
              fsw_req_sp_q    <= fsw_return_q ? fsw_old_sp_q : fsw_rec_sp_q;
              fsw_ack_seen_q  <= 1'b0;
              fsw_ack_low_q   <= 1'b0;
              fsw_tfc_load_q  <= !fsw_return_q;
              fsw_out_load_q  <= 1'b1;
              fsw_out_value_q <= fsw_to_ack;
              fsw_state_q     <= ST_SW_ACK;
            end
          end
        end

        // Recovery clock runs
        ST_RC_LOAD: begin
          if (fsw_wait_done) begin
            fsw_tim_load     <= 1'b1;
            fsw_rank_guard_q <= {RANKS{GUARD_CYCLES}};
            fsw_todo_q       <= fsw_ranks;
            fsw_state_q      <= ST_RC_WRITE;
          end
        end

        // FSP-OP back to the old slot once tFC has run out
        ST_RC_WRITE: begin
          if (fsw_op_old) begin
            fsw_tfc_load_q <= 1'b1;
            fsw_state_q    <= ST_RC_TFC;
          end
        end

        ST_RC_TFC: begin
          if (fsw_tfc_done) begin
            if (fsw_rec_sp_q != fsw_old_sp_q) begin
              fsw_req_q       <= 1'b0;
              fsw_return_q    <= 1'b1;
              fsw_tgt_sp      <= fsw_old_sp_q;
              fsw_wait_q      <= SETTLE_CYCLES;
              fsw_out_load_q  <= 1'b1;
              fsw_out_value_q <= fsw_to_withdraw;
              fsw_state_q     <= ST_RC_WITHDRAW;
            end else begin
              fsw_state_q <= ST_SW_RESUME;
            end
          end
        end

        // Traffic stays off and the hold stays on until reset.
        ST_FATAL: begin
          fsw_state_q <= ST_FATAL;
        end

        default: begin
          fsw_state_q <= ST_IDLE;
        end
      endcase

      // Time-outs, after the steps so that they take precedence
      // Abort after FSP-OP: withdraw, then return through the recovery clock
      if (fsw_abort_after) begin
        fsw_req_q       <= 1'b0;
        fsw_aborting_q  <= 1'b1;
        fsw_rec_sp_q    <= cfg_fsw_recovery;
        fsw_tgt_sp      <= cfg_fsw_recovery;
        fsw_wait_q      <= SETTLE_CYCLES;
        fsw_out_load_q  <= 1'b1;
        fsw_out_value_q <= fsw_to_withdraw;
        fsw_state_q     <= ST_RC_WITHDRAW;
      end

      if (fsw_abort_before) begin
        fsw_state_q <= ST_SW_ON;
      end

      if (fsw_fatal_now) begin
        fsw_req_q       <= 1'b0;
        fsw_freq_window <= 1'b0;
        fsw_state_q     <= ST_FATAL;
      end
    end
  end

  assign fsw_pullin_req = fsw_pullin_q;
  assign phy_freq_req   = fsw_req_q;
  assign phy_freq_sp    = fsw_req_sp_q;

  // ===========================================================================
  // Units
  // ===========================================================================
  pdm_fsw_init u_init (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsw_init_go       (fsw_init_go),
      .cfg_two_ranks     (cfg_two_ranks),
      .cfg_init_reset    (cfg_init_reset),
      .cfg_init_cke      (cfg_init_cke),
      .cfg_init_cmd      (cfg_init_cmd),
      .cfg_tmrw          (cfg_tmrw),
      .cfg_tmrd          (cfg_tmrd),
      .cfg_tzqlat        (cfg_tzqlat),
      .cfg_tzqcal        (cfg_tzqcal),
      .cfg_tgt_mr_rank0  (cfg_tgt_mr_rank0),
      .cfg_tgt_mr_rank1  (cfg_tgt_mr_rank1),
      .cfg_tgt_vref_ca   (cfg_tgt_vref_ca[15:0]),
      .fsw_init_load     (fsw_init_load),
      .fsw_init_cmd_valid(fsw_init_cmd_valid),
      .fsw_init_cmd      (fsw_init_cmd),
      .fsw_init_cmd_rank (fsw_init_cmd_rank),
      .fsw_init_cmd_mrf  (fsw_init_cmd_mrf),
      .fsw_init_cmd_mrv  (fsw_init_cmd_mrv),
      .fsw_init_end      (fsw_init_end),
      .fsw_init_done     (fsw_init_done),
      .fsw_init_busy     (fsw_init_busy),
      .fsw_reset_n       (fsw_reset_n),
      .fsw_cke           (fsw_cke)
  );

  pdm_fsw_slot u_slot (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_slot_start  (fsw_slot_start),
      .fsw_slot_abort  (fsw_slot_abort),
      .fsw_slot_index  (fsw_new_slot_q),
      .cfg_two_ranks   (cfg_two_ranks),
      .cfg_tgt_mr_rank0(cfg_tgt_mr_rank0),
      .cfg_tgt_mr_rank1(cfg_tgt_mr_rank1),
      .cfg_tgt_vref_ca (cfg_tgt_vref_ca),
      .chan_seq_accept (chan_seq_accept),
      .fsw_seq_valid   (fsw_seq_valid),
      .fsw_seq_cmd     (fsw_seq_cmd),
      .fsw_seq_rank    (fsw_seq_rank),
      .fsw_seq_mrf     (fsw_seq_mrf),
      .fsw_seq_mrv     (fsw_seq_mrv),
      .fsw_slot_done   (fsw_slot_done)
  );

  // The cycle after a tagged ready still counts the shorter period, because
  // the new current period is taken one cycle later.
  pdm_fsw_time u_time (
      .clk                (clk),
      .rst_n              (rst_n),
      .fsw_period_start   (fsw_period_start_q),
      .fsw_period_cur     (fsw_period_cur_q),
      .fsw_period_req_load(fsw_period_req_load_q),
      .fsw_period_req     (fsw_period_req_q),
      .fsw_period_known   (fsw_period_known_q),
      .fsw_period_unknown (fsw_period_unknown_q),
      .fsw_period_window  (fsw_freq_window || fsw_period_known_q),
      .fsw_period_ack_now (fsw_ack_now),
      .fsw_tfc_load       (fsw_tfc_load_q),
      .fsw_tfc_value      (fsw_tfc_q),
      .fsw_out_load       (fsw_out_load_q),
      .fsw_out_value      (fsw_out_value_q),
      .fsw_out_stop       (fsw_out_stop_q),
      .fsw_tfc_done       (fsw_tfc_done),
      .fsw_out_expired    (fsw_out_expired)
  );

  pdm_fsw_status u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsw_ev_init_start (fsw_init_go),
      .fsw_ev_init_end   (fsw_init_end),
      .fsw_ev_init_sp    (fsw_run_sp),
      .fsw_ev_accept     (fsw_req_accept),
      .fsw_ev_same       (fsw_req_same),
      .fsw_ev_refuse     (fsw_req_refuse),
      .fsw_ev_target     (cfg_fsw_target),
      .fsw_ev_slot_begin (fsw_slot_start),
      .fsw_ev_slot_done  (fsw_slot_written),
      .fsw_ev_slot       (fsw_new_slot_q),
      .fsw_ev_slot_sp    (fsw_new_sp_q),
      .fsw_ev_op_new     (fsw_op_new),
      .fsw_ev_op_old     (fsw_op_old),
      .fsw_ev_abort      (fsw_abort_before || fsw_abort_after),
      .fsw_ev_abort_step (fsw_abort_step),
      .fsw_ev_abort_cause(fsw_abort_cause),
      .fsw_ev_end        (fsw_state_q == ST_SW_ON),
      .fsw_ev_fatal      (fsw_fatal_now),
      .fsw_ev_fatal_step (fsw_fatal_step),
      .fsw_status        (fsw_status),
      .fsw_busy          (fsw_busy),
      .fsw_op_slot       (fsw_op_slot),
      .fsw_irq_done      (fsw_irq_done),
      .fsw_irq_abort     (fsw_irq_abort),
      .fsw_irq_fatal     (fsw_irq_fatal),
      .fsw_irq_refused   (fsw_irq_refused)
  );

endmodule
