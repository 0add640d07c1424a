// =============================================================================
// pdm_fsw_seq.v : switch, training and recovery step sequence
// =============================================================================

module pdm_fsw_seq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cfg_two_ranks,
    input  wire [ 1:0] cfg_boot_sp,
    input  wire [15:0] cfg_period,
    input  wire [15:0] cfg_tgt_period,
    input  wire [15:0] cfg_tgt_tfc,
    input  wire [ 1:0] cfg_fsw_recovery,
    input  wire [31:0] cfg_fsw_timeout0,
    input  wire [23:0] cfg_fsw_timeout1,
    input  wire        phy_freq_ack,
    input  wire        phy_freq_ready,
    input  wire [ 1:0] phy_freq_ready_sp,
    input  wire        fsw_init_go,
    input  wire        fsw_req_accept,
    input  wire        fsw_cat_open,
    input  wire        fsw_train_go,
    input  wire [ 1:0] fsw_accept_sp,
    input  wire        fsw_op_slot,
    input  wire        fsw_slot_start,
    input  wire        fsw_slot_written,
    input  wire        fsw_drain_end,
    input  wire        fsw_op_new,
    input  wire        fsw_op_old,
    input  wire        fsw_ct_slot_done,
    input  wire        fsw_ct_exit,
    input  wire        fsw_vref_start,
    input  wire        fsw_vref_done,
    input  wire        fsw_ct_resume,
    input  wire        fsw_ct_finish,
    input  wire        fsw_ct_decide,
    input  wire        fsw_ct_go_on,
    input  wire        fsw_init_load,
    input  wire        fsw_init_end,
    input  wire        fsw_all_pulled,
    input  wire        fsw_all_quiet,
    input  wire        fsw_all_idle,
    input  wire        fsw_drain_ok,
    input  wire        fsw_issue,
    input  wire        fsw_issue_rank,
    input  wire [ 1:0] fsw_issue_bit,
    input  wire        fsw_abort_before,
    input  wire        fsw_abort_after,
    input  wire        fsw_fatal_now,
    input  wire        fsw_tfc_done,
    input  wire        fsw_out_expired,
    input  wire        fsw_ct_busy,
    input  wire        fsw_ct_first,
    input  wire        fsw_ct_session_end,
    input  wire        fsw_cat_rank,
    input  wire        fsw_dq_switch,
    input  wire        fsw_dq_retrain_go,
    input  wire        fsw_dq_retraining,
    input  wire        fsw_dq_pass,
    input  wire        fsw_dq_fail,
    input  wire        fsw_dq_at_init,
    output reg  [ 4:0] fsw_state_q,
    output reg  [ 1:0] fsw_run_sp,
    output reg  [ 1:0] fsw_tgt_sp,
    output reg         fsw_tim_load,
    output reg         fsw_traffic_en,
    output reg         fsw_ref_hold,
    output reg         fsw_freq_window,
    output reg         fsw_cat_run,
    output reg         fsw_req_q,
    output reg  [ 1:0] fsw_req_sp_q,
    output reg         fsw_pullin_q,
    output reg  [ 1:0] fsw_todo_q,
    output reg         fsw_drained_q,
    output reg         fsw_fspop_begun_q,
    output reg         fsw_aborting_q,
    output reg         fsw_ack_low_q,
    output reg         fsw_wrong_tag_q,
    output reg         fsw_new_slot_q,
    output reg  [ 1:0] fsw_new_sp_q,
    output reg         fsw_period_start_q,
    output reg  [15:0] fsw_period_cur_q,
    output reg         fsw_period_req_load_q,
    output reg  [15:0] fsw_period_req_q,
    output reg         fsw_period_known_q,
    output reg         fsw_period_unknown_q,
    output reg         fsw_tfc_load_q,
    output reg  [16:0] fsw_tfc_q,
    output reg         fsw_out_load_q,
    output reg  [ 7:0] fsw_out_value_q,
    output reg         fsw_out_stop_q,
    output wire        fsw_wait_done,
    output wire        fsw_answer_ok,
    output wire [ 1:0] fsw_guard_clear,
    output wire        fsw_ack_now,
    output wire        fsw_dq_abort
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  `include "pdm_fsw_states.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  // Step after the refresh quiet wait
  localparam integer QUIET_W = 2;
  localparam [QUIET_W-1:0] QUIET_DRAIN = 2'd0;
  localparam [QUIET_W-1:0] QUIET_RESUME = 2'd1;
  localparam [QUIET_W-1:0] QUIET_RETURN = 2'd2;

  // ===========================================================================
  // Waits and guards
  // ===========================================================================
  reg [WAIT_W-1:0] fsw_wait_q;
  reg [GUARD_W-1:0] fsw_answer_guard_q;
  reg [RANKS*GUARD_W-1:0] fsw_rank_guard_q;

  wire [RANKS-1:0] fsw_ranks = {cfg_two_ranks, 1'b1};
  wire [RANKS-1:0] fsw_cat_rank_bit = fsw_cat_rank ? 2'b10 : 2'b01;

  assign fsw_wait_done = (fsw_wait_q <= 2'd1);
  assign fsw_answer_ok = (fsw_answer_guard_q == {GUARD_W{1'b0}});
  assign fsw_guard_clear = {
    fsw_rank_guard_q[GUARD_W+:GUARD_W] == {GUARD_W{1'b0}},
    fsw_rank_guard_q[0+:GUARD_W] == {GUARD_W{1'b0}}
  };

  // ===========================================================================
  // Switch record
  // ===========================================================================
  reg fsw_ack_seen_q;
  reg [PDM_SP_W-1:0] fsw_old_sp_q;
  reg [PDM_SP_W-1:0] fsw_rec_sp_q;
  reg fsw_return_q;
  reg fsw_skip_q;
  reg fsw_back_q;
  reg [QUIET_W-1:0] fsw_quiet_next_q;
  reg [PDM_NS_W-1:0] fsw_old_period_q;

  wire fsw_tagged = phy_freq_ready && (phy_freq_ready_sp == fsw_req_sp_q) && fsw_ack_seen_q;
  wire fsw_other_tag = phy_freq_ready && (phy_freq_ready_sp != fsw_req_sp_q) && fsw_ack_seen_q;
  assign fsw_ack_now = phy_freq_ack && !fsw_ack_seen_q;

  // ===========================================================================
  // Step time-outs
  // ===========================================================================
  wire [PDM_FSW_TO_W-1:0] fsw_to_mrw = cfg_fsw_timeout0[PDM_FSW_TO_MRW+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_paydown = cfg_fsw_timeout0[PDM_FSW_TO_PAYDOWN+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_ref_wait = cfg_fsw_timeout0[PDM_FSW_TO_REF_WAIT+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_drain = cfg_fsw_timeout0[PDM_FSW_TO_DRAIN+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_ack = cfg_fsw_timeout1[PDM_FSW_TO_ACK+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_ready = cfg_fsw_timeout1[PDM_FSW_TO_READY+:PDM_FSW_TO_W];
  wire [PDM_FSW_TO_W-1:0] fsw_to_withdraw = cfg_fsw_timeout1[PDM_FSW_TO_WITHDRAW+:PDM_FSW_TO_W];

  // ===========================================================================
  // Shared step entries
  // ===========================================================================
  wire fsw_retrain_begin = fsw_dq_retrain_go;
  wire fsw_period_begin = ((fsw_state_q == FSW_SW_SETTLE) && fsw_slot_start) ||
      ((fsw_state_q == FSW_CT_BEGIN) && fsw_wait_done);
  wire fsw_paydown_begin = ((fsw_state_q == FSW_SW_SLOT) && fsw_slot_written) ||
      (fsw_state_q == FSW_CT_SESSION) || fsw_retrain_begin;

  // A retraining of the running set point stops traffic as a switch does and
  // keeps its clock. A failed DQ training of a switch target takes the abort
  // path that follows an FSP-OP write.
  assign fsw_dq_abort = (fsw_state_q == FSW_DQ_TRAIN) && fsw_dq_fail && !fsw_dq_retraining &&
      !fsw_dq_at_init;
  wire fsw_abort_taken = fsw_abort_after || fsw_dq_abort;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsw_state_q           <= FSW_IDLE;
      fsw_wait_q            <= {WAIT_W{1'b0}};
      fsw_run_sp            <= {PDM_SP_W{1'b0}};
      fsw_tgt_sp            <= {PDM_SP_W{1'b0}};
      fsw_tim_load          <= 1'b0;
      fsw_traffic_en        <= 1'b0;
      fsw_pullin_q          <= 1'b0;
      fsw_back_q            <= 1'b0;
      fsw_quiet_next_q      <= QUIET_DRAIN;
      fsw_cat_run           <= 1'b0;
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

      // Direct command of the switch or session
      if (fsw_issue) begin
        fsw_todo_q <= fsw_todo_q & ~fsw_issue_bit;
        if (fsw_issue_rank) begin
          fsw_rank_guard_q[GUARD_W+:GUARD_W] <= GUARD_CYCLES;
        end else begin
          fsw_rank_guard_q[0+:GUARD_W] <= GUARD_CYCLES;
        end
      end

      case (fsw_state_q)
        // Start of initialization or of a switch
        FSW_IDLE: begin
          if (fsw_init_go) begin
            fsw_run_sp     <= cfg_boot_sp;
            fsw_tgt_sp     <= cfg_boot_sp;
            fsw_traffic_en <= 1'b0;
            fsw_state_q    <= FSW_INIT;
          end else if (fsw_req_accept || fsw_cat_open) begin
            fsw_tgt_sp        <= fsw_accept_sp;
            fsw_new_sp_q      <= fsw_accept_sp;
            fsw_old_sp_q      <= fsw_run_sp;
            fsw_new_slot_q    <= !fsw_op_slot;
            fsw_aborting_q    <= 1'b0;
            fsw_return_q      <= 1'b0;
            fsw_fspop_begun_q <= 1'b0;
            fsw_ack_seen_q    <= 1'b0;
            fsw_wait_q        <= SETTLE_CYCLES;
            if (fsw_train_go) begin
              fsw_state_q <= FSW_CT_BEGIN;
            end else begin
              fsw_out_load_q  <= 1'b1;
              fsw_out_value_q <= fsw_to_mrw;
              fsw_state_q     <= FSW_SW_SETTLE;
            end
          end else if (fsw_retrain_begin) begin
            fsw_old_sp_q      <= fsw_run_sp;
            fsw_new_sp_q      <= fsw_run_sp;
            fsw_aborting_q    <= 1'b0;
            fsw_return_q      <= 1'b0;
            fsw_fspop_begun_q <= 1'b0;
            fsw_state_q       <= FSW_SW_PULLIN;
          end
        end

        // Traffic waits for the DQ training of the boot set point. Refresh
        // starts with the end of the reset steps, so it is held off until the
        // FSP_WR writes have gone, whose ready inputs lag its accepts.
        FSW_INIT: begin
          if (fsw_init_end) begin
            if (fsw_dq_at_init) begin
              fsw_todo_q   <= fsw_ranks;
              fsw_ref_hold <= 1'b1;
              fsw_state_q  <= FSW_DQ_WRITE;
            end else begin
              fsw_traffic_en <= 1'b1;
              fsw_state_q    <= FSW_IDLE;
            end
          end
        end

        // ---------------------------------------------------------------------
        // Step 1: slot write
        // ---------------------------------------------------------------------
        FSW_SW_SETTLE: begin
          if (fsw_slot_start) begin
            fsw_tfc_q   <= {1'b0, cfg_tgt_tfc} - 1'b1;
            fsw_state_q <= FSW_SW_SLOT;
          end
        end

        FSW_SW_SLOT: begin
          if (fsw_slot_written) begin
            fsw_state_q <= FSW_SW_PULLIN;
          end
        end

        // ---------------------------------------------------------------------
        // Step 2: refresh paydown and hold-off
        // ---------------------------------------------------------------------
        // Also the paydown at the end of a DQ training, which has no time-out
        // and keeps the step after the quiet wait.
        FSW_SW_PULLIN: begin
          if (!fsw_out_expired && fsw_all_pulled) begin
            fsw_pullin_q       <= 1'b0;
            fsw_ref_hold       <= 1'b1;
            fsw_answer_guard_q <= GUARD_CYCLES;
            fsw_out_load_q     <= (fsw_quiet_next_q == QUIET_DRAIN);
            fsw_out_value_q    <= fsw_to_ref_wait;
            fsw_state_q        <= FSW_SW_QUIET;
          end
        end

        // Also the wait at the end of a DQ training, before its timing load
        // or the clock change of its abort. There it also waits for every
        // spacing rule to run out, because the load clears the counters of a
        // rule still running. In step 2 traffic still runs, and tFC covers
        // the rules at the load of a switch.
        FSW_SW_QUIET: begin
          if (!fsw_out_expired && fsw_all_quiet &&
              (fsw_all_idle || (fsw_quiet_next_q == QUIET_DRAIN))) begin
            case (fsw_quiet_next_q)
              QUIET_RESUME: begin
                fsw_wait_q  <= SETTLE_CYCLES;
                fsw_state_q <= FSW_SW_RESUME;
              end
              QUIET_RETURN: begin
                fsw_wait_q      <= SETTLE_CYCLES;
                fsw_out_load_q  <= 1'b1;
                fsw_out_value_q <= fsw_to_withdraw;
                fsw_state_q     <= FSW_RC_WITHDRAW;
              end
              default: begin
                fsw_traffic_en     <= 1'b0;
                fsw_answer_guard_q <= GUARD_CYCLES;
                fsw_drained_q      <= 1'b0;
                fsw_todo_q         <= fsw_ranks;
                fsw_out_load_q     <= 1'b1;
                fsw_out_value_q    <= fsw_to_drain;
                fsw_state_q        <= FSW_SW_DRAIN;
              end
            endcase
          end
        end

        // ---------------------------------------------------------------------
        // Step 3: drain and precharge
        // ---------------------------------------------------------------------
        FSW_SW_DRAIN: begin
          fsw_drained_q <= fsw_drain_ok;
          if (fsw_drain_end) begin
            fsw_todo_q  <= fsw_ranks;
            fsw_state_q <= FSW_SW_FSPOP;
            if (fsw_ct_busy) begin
              fsw_period_req_load_q <= 1'b1;
              fsw_period_req_q      <= cfg_tgt_period;
              fsw_todo_q            <= fsw_cat_rank_bit;
              fsw_state_q           <= fsw_ct_first ? FSW_CT_SLOT : FSW_CT_ENTER;
            end
            if (fsw_dq_retraining) begin
              fsw_out_stop_q <= 1'b1;
              fsw_state_q    <= FSW_DQ_WRITE;
            end
          end
        end

        // ---------------------------------------------------------------------
        // Step 4: FSP-OP, then the frequency request
        // ---------------------------------------------------------------------
        FSW_SW_FSPOP: begin
          if (fsw_issue) begin
            fsw_fspop_begun_q <= 1'b1;
          end
          if (fsw_op_new) begin
            fsw_req_sp_q    <= fsw_new_sp_q;
            fsw_tfc_load_q  <= 1'b1;
            fsw_out_load_q  <= 1'b1;
            fsw_out_value_q <= fsw_to_ack;
            fsw_state_q     <= FSW_SW_ACK;
          end
        end

        // ---------------------------------------------------------------------
        // Step 5: clock change, also for the requests of a recovery
        // ---------------------------------------------------------------------
        FSW_SW_ACK: begin
          if (!fsw_out_expired && !fsw_req_q) begin
            if (fsw_ack_low_q) begin
              fsw_req_q      <= 1'b1;
              fsw_ack_seen_q <= 1'b0;
              fsw_ack_low_q  <= 1'b0;
              fsw_tfc_load_q <= fsw_ct_busy;
            end
          end else if (!fsw_out_expired && fsw_ack_now) begin
            fsw_freq_window <= 1'b1;
            fsw_wrong_tag_q <= 1'b0;
            fsw_out_load_q  <= 1'b1;
            fsw_out_value_q <= fsw_to_ready;
            fsw_state_q     <= FSW_SW_READY;
          end
        end

        FSW_SW_READY: begin
          if (!fsw_out_expired && fsw_tagged) begin
            fsw_freq_window    <= 1'b0;
            fsw_period_known_q <= 1'b1;
            fsw_out_stop_q     <= 1'b1;
            fsw_run_sp         <= fsw_req_sp_q;
            fsw_wait_q         <= SETTLE_CYCLES;
            if (fsw_ct_busy) begin
              fsw_state_q <= FSW_CT_LOAD;
            end else if (fsw_aborting_q && !fsw_return_q) begin
              fsw_state_q <= FSW_RC_LOAD;
            end else begin
              fsw_state_q <= FSW_SW_RESUME;
            end
          end else if (!fsw_out_expired && fsw_other_tag) begin
            fsw_wrong_tag_q <= 1'b1;
          end
        end

        // The request is withdrawn with the timing load, so traffic never
        // runs while a request is up. The outcome follows one cycle after the
        // load, because each channel takes its copy of the load a cycle late.
        // The guard keeps the first MRW of a DQ training out of the cycles in
        // which the channels take the load.
        FSW_SW_RESUME: begin
          if (fsw_tim_load && fsw_dq_switch && !fsw_aborting_q) begin
            fsw_todo_q       <= fsw_ranks;
            fsw_rank_guard_q <= {RANKS{GUARD_CYCLES}};
            fsw_state_q      <= FSW_DQ_WRITE;
          end else if (fsw_tim_load) begin
            fsw_state_q <= FSW_SW_ON;
          end else if (fsw_wait_done && fsw_tfc_done) begin
            fsw_req_q    <= 1'b0;
            fsw_tim_load <= 1'b1;
          end
        end

        // Outcome, also of an abort before FSP-OP
        FSW_SW_ON: begin
          fsw_traffic_en  <= 1'b1;
          fsw_ref_hold    <= 1'b0;
          fsw_pullin_q    <= 1'b0;
          fsw_freq_window <= 1'b0;
          fsw_state_q     <= FSW_IDLE;
        end

        // ---------------------------------------------------------------------
        // Abort after FSP-OP
        // ---------------------------------------------------------------------
        // Once an acknowledge has been seen the clock is not known until a
        // tagged ready, so the shorter period is counted.
        FSW_RC_WITHDRAW: begin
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
            fsw_state_q <= FSW_RC_REQ;
          end
        end

        // The request waits for the shorter period of the new pair.
        FSW_RC_REQ: begin
          if (fsw_wait_done) begin
            if (fsw_skip_q) begin
              fsw_period_known_q <= 1'b1;
              fsw_freq_window    <= 1'b0;
              fsw_tfc_load_q     <= 1'b1;
              fsw_todo_q         <= fsw_ranks;
              fsw_state_q        <= FSW_RC_WRITE;
            end else begin
              fsw_req_q       <= 1'b1;
              fsw_req_sp_q    <= fsw_return_q ? fsw_old_sp_q : fsw_rec_sp_q;
              fsw_ack_seen_q  <= 1'b0;
              fsw_ack_low_q   <= 1'b0;
              fsw_tfc_load_q  <= !fsw_return_q || fsw_ct_busy;
              fsw_out_load_q  <= 1'b1;
              fsw_out_value_q <= fsw_to_ack;
              fsw_state_q     <= FSW_SW_ACK;
            end
          end
        end

        // Recovery clock runs. This load does not wait for tFC, so it waits
        // for every spacing rule to run out.
        FSW_RC_LOAD: begin
          if (fsw_wait_done && fsw_all_idle) begin
            fsw_tim_load     <= 1'b1;
            fsw_rank_guard_q <= {RANKS{GUARD_CYCLES}};
            fsw_todo_q       <= fsw_ranks;
            fsw_state_q      <= FSW_RC_WRITE;
          end
        end

        // FSP-OP back to the old slot once tFC has run out
        FSW_RC_WRITE: begin
          if (fsw_op_old) begin
            fsw_tfc_load_q <= 1'b1;
            fsw_state_q    <= FSW_RC_TFC;
          end
        end

        FSW_RC_TFC: begin
          if (fsw_tfc_done) begin
            if (fsw_rec_sp_q != fsw_old_sp_q) begin
              fsw_req_q       <= 1'b0;
              fsw_return_q    <= 1'b1;
              fsw_tgt_sp      <= fsw_old_sp_q;
              fsw_wait_q      <= SETTLE_CYCLES;
              fsw_out_load_q  <= 1'b1;
              fsw_out_value_q <= fsw_to_withdraw;
              fsw_state_q     <= FSW_RC_WITHDRAW;
            end else begin
              fsw_state_q <= FSW_SW_RESUME;
            end
          end
        end

        // ---------------------------------------------------------------------
        // Training sessions
        // ---------------------------------------------------------------------
        FSW_CT_BEGIN: begin
          if (fsw_wait_done) begin
            fsw_state_q <= FSW_CT_SESSION;
          end
        end

        // Paydown, quiet and drain are those of a switch.
        FSW_CT_SESSION: begin
          fsw_tgt_sp   <= fsw_new_sp_q;
          fsw_back_q   <= 1'b0;
          fsw_return_q <= 1'b0;
          fsw_state_q  <= FSW_SW_PULLIN;
        end

        FSW_CT_SLOT: begin
          if (fsw_ct_slot_done) begin
            fsw_todo_q  <= fsw_cat_rank_bit;
            fsw_state_q <= FSW_CT_ENTER;
          end
        end

        // The ACK time-out runs from the cycle after CBTENTER, and tFC from
        // the request.
        FSW_CT_ENTER: begin
          if (fsw_issue) begin
            fsw_tfc_q       <= {1'b0, cfg_tgt_tfc} - 1'b1;
            fsw_req_sp_q    <= fsw_new_sp_q;
            fsw_out_load_q  <= 1'b1;
            fsw_out_value_q <= fsw_to_ack;
            fsw_state_q     <= FSW_SW_ACK;
          end
        end

        // Tagged ready seen: once tFC has run out the request is withdrawn
        // with the timing load of the running clock.
        FSW_CT_LOAD: begin
          if (fsw_wait_done && fsw_tfc_done) begin
            fsw_req_q        <= 1'b0;
            fsw_tim_load     <= 1'b1;
            fsw_rank_guard_q <= {RANKS{GUARD_CYCLES}};
            if (fsw_back_q) begin
              fsw_todo_q  <= fsw_cat_rank_bit;
              fsw_state_q <= FSW_CT_EXIT;
            end else begin
              fsw_cat_run        <= 1'b1;
              fsw_answer_guard_q <= GUARD_CYCLES;
              fsw_out_load_q     <= 1'b1;
              fsw_out_value_q    <= fsw_to_withdraw;
              fsw_state_q        <= FSW_CT_RUN;
            end
          end
        end

        FSW_CT_RUN: begin
          if (fsw_ack_low_q) begin
            fsw_out_stop_q <= 1'b1;
          end
          if (fsw_answer_ok && fsw_ct_session_end) begin
            fsw_cat_run <= 1'b0;
            fsw_back_q  <= 1'b1;
            fsw_tgt_sp  <= fsw_old_sp_q;
            fsw_wait_q  <= SETTLE_CYCLES;
            fsw_state_q <= FSW_CT_BACK;
          end
        end

        // Return to the old clock. After an acknowledge without its ready
        // the clock is not known, so the shorter period is counted.
        FSW_CT_BACK: begin
          if (fsw_aborting_q && (fsw_ack_seen_q || phy_freq_ack)) begin
            fsw_period_unknown_q <= 1'b1;
            fsw_freq_window      <= 1'b1;
          end
          if (fsw_wait_done && fsw_ack_low_q) begin
            fsw_out_stop_q        <= 1'b1;
            fsw_period_req_load_q <= 1'b1;
            fsw_period_req_q      <= cfg_tgt_period;
            fsw_tfc_q             <= {1'b0, cfg_tgt_tfc} - 1'b1;
            fsw_return_q          <= 1'b1;
            fsw_skip_q            <= 1'b0;
            fsw_wait_q            <= SETTLE_CYCLES;
            fsw_state_q           <= FSW_RC_REQ;
          end
        end

        FSW_CT_EXIT: begin
          if (fsw_ct_exit) begin
            if (fsw_vref_start) begin
              fsw_out_load_q  <= 1'b1;
              fsw_out_value_q <= fsw_to_mrw;
              fsw_state_q     <= FSW_CT_VREF;
            end else begin
              fsw_state_q <= FSW_CT_NEXT;
            end
          end
        end

        FSW_CT_VREF: begin
          if (fsw_vref_done) begin
            fsw_state_q <= FSW_CT_NEXT;
          end
        end

        // Traffic resumes after the guard of the CBT exit.
        FSW_CT_NEXT: begin
          if (fsw_guard_clear[fsw_cat_rank] && fsw_aborting_q) begin
            fsw_state_q <= FSW_SW_ON;
          end else if (fsw_ct_resume) begin
            fsw_traffic_en  <= 1'b1;
            fsw_ref_hold    <= 1'b0;
            fsw_freq_window <= 1'b0;
            fsw_wait_q      <= SETTLE_CYCLES;
            fsw_state_q     <= fsw_ct_finish ? FSW_CT_END : FSW_CT_SESSION;
          end
        end

        // The commit has reached the registers before the switch decides.
        FSW_CT_END: begin
          if (fsw_ct_decide) begin
            if (fsw_ct_go_on) begin
              fsw_tgt_sp      <= fsw_new_sp_q;
              fsw_wait_q      <= SETTLE_CYCLES;
              fsw_out_load_q  <= 1'b1;
              fsw_out_value_q <= fsw_to_mrw;
              fsw_state_q     <= FSW_SW_SETTLE;
            end else begin
              fsw_state_q <= FSW_IDLE;
            end
          end
        end

        // ---------------------------------------------------------------------
        // DQ training
        // ---------------------------------------------------------------------
        // FSP_WR points at the operating slot, so the trainer's MRWs take
        // effect at once. Refresh runs again from the first rank on.
        FSW_DQ_WRITE: begin
          if (fsw_issue && ((fsw_todo_q & ~fsw_issue_bit) == {RANKS{1'b0}})) begin
            fsw_ref_hold <= 1'b0;
            fsw_state_q  <= FSW_DQ_TRAIN;
          end
        end

        // The results reach the lane ports with a timing load of the running
        // set point, once refresh has been paid down and is quiet.
        FSW_DQ_TRAIN: begin
          if (fsw_dq_pass) begin
            fsw_pullin_q       <= 1'b1;
            fsw_answer_guard_q <= GUARD_CYCLES;
            fsw_quiet_next_q   <= QUIET_RESUME;
            fsw_out_stop_q     <= 1'b1;
            fsw_state_q        <= FSW_SW_PULLIN;
          end else if (fsw_dq_fail && fsw_dq_at_init) begin
            fsw_state_q <= FSW_IDLE;
          end else if (fsw_dq_fail && fsw_dq_retraining) begin
            fsw_state_q <= FSW_DQ_VREF;
          end
        end

        // VREF(DQ) written back after a failed retraining, with refresh
        // running beside it as in the training
        FSW_DQ_VREF: begin
          if (fsw_vref_done) begin
            fsw_pullin_q       <= 1'b1;
            fsw_answer_guard_q <= GUARD_CYCLES;
            fsw_quiet_next_q   <= QUIET_RESUME;
            fsw_out_stop_q     <= 1'b1;
            fsw_state_q        <= FSW_SW_PULLIN;
          end
        end

        // Traffic stays off and the hold stays on until reset.
        FSW_FATAL: begin
          fsw_state_q <= FSW_FATAL;
        end

        default: begin
          fsw_state_q <= FSW_IDLE;
        end
      endcase

      // Period and tFC record of a switch or session
      if (fsw_period_begin) begin
        fsw_period_start_q <= 1'b1;
        fsw_period_cur_q   <= cfg_period;
        fsw_period_req_q   <= cfg_tgt_period;
        fsw_old_period_q   <= cfg_period;
      end

      // Paydown of a switch or session
      if (fsw_paydown_begin) begin
        fsw_pullin_q       <= 1'b1;
        fsw_quiet_next_q   <= QUIET_DRAIN;
        fsw_answer_guard_q <= GUARD_CYCLES;
        fsw_out_load_q     <= 1'b1;
        fsw_out_value_q    <= fsw_to_paydown;
      end

      // Time-outs, after the steps so that they take precedence. A session
      // withdraws and returns to the old clock, since its FSP-OP never
      // changed. A switch withdraws and returns through the recovery clock.
      if (fsw_abort_taken) begin
        fsw_req_q       <= 1'b0;
        fsw_aborting_q  <= 1'b1;
        fsw_wait_q      <= SETTLE_CYCLES;
        fsw_out_load_q  <= 1'b1;
        fsw_out_value_q <= fsw_to_withdraw;
        if (fsw_ct_busy) begin
          fsw_back_q  <= 1'b1;
          fsw_tgt_sp  <= fsw_old_sp_q;
          fsw_state_q <= FSW_CT_BACK;
        end else begin
          fsw_ref_hold <= 1'b1;
          fsw_rec_sp_q <= cfg_fsw_recovery;
          fsw_tgt_sp   <= cfg_fsw_recovery;
          fsw_state_q  <= FSW_RC_WITHDRAW;
        end

        // Refresh runs beside DQ training, so its abort pays refresh down and
        // waits for quiet as step 2 does before the clock changes. Without the
        // paydown an all-bank rank enters the return at up to URGENT, which
        // leaves too few intervals for two handshakes and two tFC.
        if (fsw_dq_abort) begin
          fsw_ref_hold       <= 1'b0;
          fsw_pullin_q       <= 1'b1;
          fsw_answer_guard_q <= GUARD_CYCLES;
          fsw_quiet_next_q   <= QUIET_RETURN;
          fsw_out_load_q     <= 1'b0;
          fsw_out_stop_q     <= 1'b1;
          fsw_state_q        <= FSW_SW_PULLIN;
        end
      end

      if (fsw_abort_before) begin
        fsw_state_q <= FSW_SW_ON;
      end

      if (fsw_fatal_now) begin
        fsw_req_q       <= 1'b0;
        fsw_cat_run     <= 1'b0;
        fsw_freq_window <= 1'b0;
        fsw_state_q     <= FSW_FATAL;
      end
    end
  end

endmodule
