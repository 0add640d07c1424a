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
    input  wire [15:0] cfg_tgt_vref_default,
    input  wire [15:0] cfg_tgt_period,
    input  wire [15:0] cfg_tgt_tfc,
    input  wire        regs_fsw_req,
    input  wire [ 1:0] cfg_fsw_target,
    input  wire [ 3:0] cfg_fsw_usable,
    input  wire [ 1:0] cfg_fsw_recovery,
    input  wire [31:0] cfg_fsw_timeout0,
    input  wire [23:0] cfg_fsw_timeout1,
    input  wire        regs_cat_start,
    input  wire [ 1:0] cfg_cat_target,
    input  wire [ 3:0] cfg_cat_needs,
    input  wire [ 3:0] cfg_cat_trained,
    output wire [ 1:0] fsw_run_sp,
    output wire [ 1:0] fsw_tgt_sp,
    output wire        fsw_tim_load,
    output wire        fsw_traffic_en,
    output wire        fsw_init_done,
    output wire        fsw_init_busy,
    output wire        fsw_init_seq_busy,
    output wire        fsw_pullin_req,
    output wire        fsw_ref_hold,
    output wire        fsw_freq_window,
    output wire [31:0] fsw_status,
    output wire        fsw_busy,
    output wire        fsw_irq_done,
    output wire        fsw_irq_abort,
    output wire        fsw_irq_fatal,
    output wire        fsw_irq_refused,
    output wire        fsw_cat_start,
    output wire        fsw_cat_rank,
    output wire        fsw_cat_run,
    output wire        fsw_cat_commit,
    output wire [ 1:0] fsw_cat_sp,
    output wire [ 7:0] fsw_cat_status,
    output wire        fsw_irq_cat_done,
    output wire        fsw_irq_cat_fail,
    output wire        fsw_cat_fail_valid,
    output wire [ 1:0] fsw_cat_fail_sp,
    output wire [ 1:0] fsw_cat_fail_chan,
    output wire        fsw_cat_fail_rank,
    output wire        fsw_cat_fail_retry,
    input  wire [ 1:0] chan_cat_session_end,
    input  wire [ 1:0] chan_cat_rank_done,
    input  wire [ 1:0] chan_cat_rank_fail,
    input  wire [ 1:0] chan_cat_attempt_fail,
    input  wire [ 1:0] chan_ref_margin_ok,
    input  wire [13:0] chan_cat_res_vref,
    output reg         seq_cmd_valid,
    output reg  [ 3:0] seq_cmd,
    output reg         seq_cmd_rank,
    output reg  [ 3:0] seq_cmd_mrf,
    output reg  [15:0] seq_cmd_mrv,
    output wire [ 1:0] fsw_seq_valid,
    output wire [ 3:0] fsw_seq_cmd,
    output wire        fsw_seq_rank,
    output wire [ 3:0] fsw_seq_mrf,
    output wire [15:0] fsw_seq_mrv,
    input  wire [ 1:0] chan_seq_accept,
    input  wire [ 1:0] chan_pullin_done,
    input  wire [ 1:0] chan_ref_quiet,
    input  wire [ 1:0] chan_tim_idle,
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
    input  wire [ 1:0] phy_freq_ready_sp,
    input  wire        cfg_dqt_en,
    input  wire        cfg_drift_en,
    input  wire [ 3:0] cfg_dqt_valid,
    input  wire [ 3:0] cfg_dqt_stale,
    input  wire [27:0] cfg_tgt_vref_dq,
    input  wire        cfg_tgt_dq_valid,
    input  wire        regs_dqt_retrain,
    input  wire [ 1:0] chan_dqt_rank_done,
    input  wire [ 1:0] chan_dqt_rank_fail,
    input  wire [ 1:0] chan_dqt_attempt_fail,
    input  wire [ 3:0] chan_dqt_fail_step,
    input  wire [ 1:0] chan_dqt_fail_lane,
    input  wire [ 3:0] chan_drift_measured,
    input  wire [ 1:0] chan_drift_limit,
    output wire        fsw_dqt_start,
    output wire        fsw_dqt_rank,
    output wire        fsw_dqt_run,
    output wire        fsw_dqt_busy,
    output wire        fsw_dq_retraining,
    output wire        fsw_dqt_hold,
    output wire        fsw_dqt_commit,
    output wire        fsw_dqt_stale,
    output wire [ 3:0] fsw_dqt_unusable,
    output wire [ 1:0] fsw_dqt_sp,
    output wire        fsw_init_fail,
    output wire        fsw_irq_dqt_fail,
    output wire        fsw_dqt_fail_valid,
    output wire [ 1:0] fsw_dqt_fail_sp,
    output wire        fsw_dqt_fail_chan,
    output wire        fsw_dqt_fail_rank,
    output wire [ 1:0] fsw_dqt_fail_step,
    output wire        fsw_dqt_fail_lane,
    output wire        fsw_dqt_fail_retry
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  `include "pdm_fsw_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TFC_W = PDM_NS_W + 1;
  localparam integer RANKS = PDM_NUM_RANKS;
  localparam integer VIEWS = PDM_NUM_CHANNELS * RANKS;

  wire [RANKS-1:0] fsw_ranks = {cfg_two_ranks, 1'b1};

  // ===========================================================================
  // VREF(DQ) of the target's slot writes
  // ===========================================================================
  // While the target has valid DQ results its trained code replaces the
  // MR_RANKn field, channel c rank r at index 2c + r. Initialization, the
  // slot writes of a switch and of a CA training, and the write-back after a
  // failed retraining all take these codes.
  wire [VIEWS*PDM_VREF_W-1:0] fsw_vref_dq;

  genvar vref_view;
  generate
    for (vref_view = 0; vref_view < VIEWS; vref_view = vref_view + 1) begin : g_vref_dq
      localparam integer RANK = vref_view % RANKS;

      wire [PDM_VREF_W-1:0] fsw_mr_vref_dq = (RANK != 0) ?
          cfg_tgt_mr_rank1[PDM_MR_VREF_DQ+:PDM_VREF_W] : cfg_tgt_mr_rank0[PDM_MR_VREF_DQ+:PDM_VREF_W];

      assign fsw_vref_dq[PDM_VREF_W*vref_view+:PDM_VREF_W] = cfg_tgt_dq_valid ?
          cfg_tgt_vref_dq[PDM_VREF_W*vref_view+:PDM_VREF_W] : fsw_mr_vref_dq;
    end
  endgenerate

  // ===========================================================================
  // VREF(CA) of the target's slot writes
  // ===========================================================================
  // Channel c rank r at index 2c + r, as for VREF(DQ)
  localparam integer VREF_CA_CHANNEL = 16;

  wire [VIEWS*PDM_VREF_W-1:0] fsw_vref_ca;

  generate
    for (vref_view = 0; vref_view < VIEWS; vref_view = vref_view + 1) begin : g_vref_ca
      localparam integer CHANNEL = vref_view / RANKS;
      localparam integer FIELD = VREF_CA_CHANNEL * CHANNEL +
          (((vref_view % RANKS) != 0) ? PDM_VREFCA_RANK1 : PDM_VREFCA_RANK0);

      assign fsw_vref_ca[PDM_VREF_W*vref_view+:PDM_VREF_W] = cfg_tgt_vref_ca[FIELD+:PDM_VREF_W];
    end
  endgenerate

  // Bits 7 and 15 of each channel's half are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire fsw_vref_ca_unused = |{
    cfg_tgt_vref_ca[31],
    cfg_tgt_vref_ca[23],
    cfg_tgt_vref_ca[15],
    cfg_tgt_vref_ca[7]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Sequencer state
  // ===========================================================================
  wire [FSW_STATE_W-1:0] fsw_state_q;
  wire fsw_wait_done;
  wire fsw_answer_ok;
  wire [RANKS-1:0] fsw_guard_clear;
  wire [RANKS-1:0] fsw_todo_q;
  wire fsw_drained_q;
  wire fsw_req_q;
  wire [PDM_SP_W-1:0] fsw_req_sp_q;
  wire fsw_ack_low_q;
  wire fsw_ack_now;
  wire fsw_wrong_tag_q;
  wire [PDM_SP_W-1:0] fsw_new_sp_q;
  wire fsw_new_slot_q;
  wire fsw_aborting_q;
  wire fsw_fspop_begun_q;
  wire fsw_pullin_q;

  wire fsw_all_closed;
  wire fsw_all_pulled;
  wire fsw_all_quiet;
  wire fsw_all_idle;
  wire fsw_drain_ok;
  wire fsw_tfc_done;
  wire fsw_out_expired;
  wire fsw_op_slot;
  wire fsw_slot_done;

  // ===========================================================================
  // Training record and step decode
  // ===========================================================================
  wire fsw_ct_busy;
  wire fsw_ct_switch;
  wire fsw_ct_first;
  wire fsw_ct_session_end;
  wire fsw_ct_rank_done;
  wire fsw_ct_rank_fail;
  wire [1:0] fsw_ct_rank_pass;
  wire [RANKS-1:0] fsw_field_todo;
  wire [PDM_MRF_W-1:0] fsw_field_mrf0;
  wire [2*PDM_MRV_W-1:0] fsw_field_mrv0;
  wire [PDM_MRF_W-1:0] fsw_field_mrf1;
  wire [2*PDM_MRV_W-1:0] fsw_field_mrv1;

  wire fsw_issue;
  wire fsw_issue_rank;
  wire [RANKS-1:0] fsw_issue_bit;
  wire fsw_issue_last;
  wire [PDM_CMD_W-1:0] fsw_issue_cmd;
  wire [PDM_MRF_W-1:0] fsw_issue_mrf;
  wire [2*PDM_MRV_W-1:0] fsw_issue_mrv;
  wire fsw_abort_before;
  wire fsw_abort_after;
  wire fsw_fatal_now;
  wire [PDM_FSW_STEP_W-1:0] fsw_abort_step;
  wire [1:0] fsw_abort_cause;
  wire [1:0] fsw_fatal_step;

  pdm_fsw_step u_step (
      .clk             (clk),
      .rst_n           (rst_n),
      .chan_pullin_done(chan_pullin_done),
      .chan_ref_quiet  (chan_ref_quiet),
      .chan_tim_idle   (chan_tim_idle),
      .chan_drained    (chan_drained),
      .chan_prea_ready (chan_prea_ready),
      .chan_mr_ready   (chan_mr_ready),
      .chan_rank_closed(chan_rank_closed),
      .fsw_ranks       (fsw_ranks),
      .fsw_answer_ok   (fsw_answer_ok),
      .fsw_drained     (fsw_drained_q),
      .fsw_all_closed  (fsw_all_closed),
      .fsw_all_pulled  (fsw_all_pulled),
      .fsw_all_quiet   (fsw_all_quiet),
      .fsw_all_idle    (fsw_all_idle),
      .fsw_drain_ok    (fsw_drain_ok),
      .fsw_state       (fsw_state_q),
      .fsw_out_expired (fsw_out_expired),
      .fsw_tfc_done    (fsw_tfc_done),
      .fsw_todo        (fsw_todo_q),
      .fsw_field_todo  (fsw_field_todo),
      .fsw_guard_clear (fsw_guard_clear),
      .fsw_fspop_begun (fsw_fspop_begun_q),
      .fsw_aborting    (fsw_aborting_q),
      .fsw_ack_low     (fsw_ack_low_q),
      .fsw_wrong_tag   (fsw_wrong_tag_q),
      .fsw_new_slot    (fsw_new_slot_q),
      .fsw_op_slot     (fsw_op_slot),
      .fsw_field_mrf0  (fsw_field_mrf0),
      .fsw_field_mrv0  (fsw_field_mrv0),
      .fsw_field_mrf1  (fsw_field_mrf1),
      .fsw_field_mrv1  (fsw_field_mrv1),
      .fsw_issue       (fsw_issue),
      .fsw_issue_rank  (fsw_issue_rank),
      .fsw_issue_bit   (fsw_issue_bit),
      .fsw_issue_last  (fsw_issue_last),
      .fsw_issue_cmd   (fsw_issue_cmd),
      .fsw_issue_mrf   (fsw_issue_mrf),
      .fsw_issue_mrv   (fsw_issue_mrv),
      .fsw_abort_before(fsw_abort_before),
      .fsw_abort_after (fsw_abort_after),
      .fsw_fatal_now   (fsw_fatal_now),
      .fsw_abort_step  (fsw_abort_step),
      .fsw_abort_cause (fsw_abort_cause),
      .fsw_fatal_step  (fsw_fatal_step)
  );

  // ===========================================================================
  // DQ training record
  // ===========================================================================
  wire fsw_dq_switch;
  wire fsw_dq_retrain_go;
  wire fsw_dq_at_init;
  wire fsw_dq_pass;
  wire fsw_dq_fail;
  wire fsw_dq_abort;
  wire fsw_init_hold;
  wire fsw_init_done_raw;
  wire fsw_init_busy_raw;

  // Initialization ends with the DQ training of the boot set point, when it
  // is enabled. The channels see only the DRAM reset sequence as busy,
  // because refresh must run beside that training.
  assign fsw_init_done     = fsw_init_done_raw && !fsw_init_hold;
  assign fsw_init_busy     = fsw_init_busy_raw || fsw_dq_at_init;
  assign fsw_init_seq_busy = fsw_init_busy_raw;

  // ===========================================================================
  // Events
  // ===========================================================================
  wire fsw_idle = (fsw_state_q == FSW_IDLE);
  wire fsw_init_go = fsw_idle && regs_init_start;
  wire fsw_req_open = regs_fsw_req && fsw_idle && fsw_init_done && !regs_init_start &&
      cfg_fsw_usable[cfg_fsw_target];
  wire fsw_req_accept = fsw_req_open && (cfg_fsw_target != fsw_run_sp);
  wire fsw_req_same = fsw_req_open && (cfg_fsw_target == fsw_run_sp);
  wire fsw_req_refuse = regs_fsw_req && !fsw_req_open;

  // A switch to a set point that needs training trains it first.
  wire fsw_req_train = fsw_req_accept && cfg_cat_needs[cfg_fsw_target] &&
      !cfg_cat_trained[cfg_fsw_target];
  wire fsw_cat_open = regs_cat_start && !regs_fsw_req && fsw_idle && fsw_init_done &&
      !regs_init_start;
  wire fsw_cat_refuse = regs_cat_start && !fsw_cat_open;
  wire fsw_retrain_open = fsw_idle && fsw_init_done && !regs_init_start && !regs_fsw_req &&
      !regs_cat_start;
  wire fsw_retrain_refuse = regs_dqt_retrain && !(fsw_retrain_open && cfg_dqt_en);
  wire fsw_solo_end = (fsw_state_q == FSW_SW_ON) && (fsw_dq_retraining || fsw_dq_at_init);
  wire fsw_train_go = fsw_cat_open || fsw_req_train;
  wire [PDM_SP_W-1:0] fsw_accept_sp = fsw_cat_open ? cfg_cat_target : cfg_fsw_target;

  wire fsw_init_load;
  wire fsw_init_cmd_valid;
  wire [PDM_CMD_W-1:0] fsw_init_cmd;
  wire fsw_init_cmd_rank;
  wire [PDM_MRF_W-1:0] fsw_init_cmd_mrf;
  wire [2*PDM_MRV_W-1:0] fsw_init_cmd_mrv;
  wire fsw_init_end;

  // The slot writer is started and stopped in the cycle of the decision. A
  // switch waits here while the WR hold of the first drift measurement after
  // the last timing load is up, because held WRs would otherwise stop traffic
  // for the slot write, paydown and drain and lengthen the blackout.
  wire fsw_meas_wait;
  wire fsw_slot_start = (fsw_state_q == FSW_SW_SETTLE) && fsw_wait_done && !fsw_out_expired &&
      !fsw_meas_wait;

  // A time-out in the settle cycles ends step 1 before its first MRW, and the
  // slot still reads invalid, as for any abort in the step.
  wire fsw_settle_abort = (fsw_state_q == FSW_SW_SETTLE) && fsw_out_expired;

  wire fsw_slot_abort = ((fsw_state_q == FSW_SW_SLOT) || (fsw_state_q == FSW_CT_VREF)) &&
      fsw_out_expired;
  wire fsw_slot_written = (fsw_state_q == FSW_SW_SLOT) && fsw_slot_done && !fsw_out_expired;
  wire fsw_op_new = (fsw_state_q == FSW_SW_FSPOP) && fsw_issue && fsw_issue_last;
  wire fsw_op_old = (fsw_state_q == FSW_RC_WRITE) && fsw_issue && fsw_issue_last;

  // Session events
  wire fsw_drain_end = (fsw_state_q == FSW_SW_DRAIN) && !fsw_out_expired &&
      (fsw_todo_q == {RANKS{1'b0}}) && fsw_all_closed;
  wire fsw_ct_slot_begin = fsw_drain_end && fsw_ct_busy && fsw_ct_first;
  wire fsw_ct_slot_done = (fsw_state_q == FSW_CT_SLOT) && !fsw_out_expired &&
      (fsw_field_todo == {RANKS{1'b0}});
  wire fsw_ct_exit = (fsw_state_q == FSW_CT_EXIT) && fsw_issue;
  // A rank that passed on one channel only still gets that channel's code,
  // because its TRAINED flag and results are committed.
  wire fsw_vref_start = fsw_ct_exit && !fsw_aborting_q && fsw_ct_rank_done &&
      (fsw_ct_rank_pass != 2'b00);
  wire fsw_vref_done = ((fsw_state_q == FSW_CT_VREF) || (fsw_state_q == FSW_DQ_VREF)) &&
      fsw_slot_done;
  wire fsw_ct_vref_done = (fsw_state_q == FSW_CT_VREF) && fsw_slot_done;
  wire fsw_dq_vref_start = (fsw_state_q == FSW_DQ_TRAIN) && fsw_dq_fail && fsw_dq_retraining;
  wire fsw_slot_begin = fsw_slot_start || fsw_settle_abort || fsw_ct_slot_begin || fsw_vref_start;
  wire fsw_ct_resume = (fsw_state_q == FSW_CT_NEXT) && fsw_guard_clear[fsw_cat_rank] &&
      !fsw_aborting_q;
  wire fsw_ct_commit = fsw_ct_resume && fsw_ct_rank_done;
  wire fsw_ct_session_taken = (fsw_state_q == FSW_CT_RUN) && fsw_answer_ok && fsw_ct_session_end;
  wire fsw_ct_more = !fsw_ct_rank_fail && cfg_two_ranks && !fsw_cat_rank;
  wire fsw_ct_next_rank = fsw_ct_commit && fsw_ct_more;
  wire fsw_ct_finish = fsw_ct_commit && !fsw_ct_more;
  wire fsw_ct_end = fsw_ct_finish || (fsw_ct_busy && ((fsw_state_q == FSW_SW_ON) || fsw_fatal_now));
  wire fsw_ct_decide = (fsw_state_q == FSW_CT_END) && fsw_wait_done;
  wire fsw_ct_go_on = fsw_ct_switch && cfg_fsw_usable[fsw_new_sp_q] &&
      cfg_cat_trained[fsw_new_sp_q];

  // ===========================================================================
  // Time base controls
  // ===========================================================================
  wire fsw_period_start_q;
  wire fsw_period_req_load_q;
  wire [PDM_NS_W-1:0] fsw_period_cur_q;
  wire [PDM_NS_W-1:0] fsw_period_req_q;
  wire fsw_period_known_q;
  wire fsw_period_unknown_q;
  wire fsw_tfc_load_q;
  wire fsw_out_load_q;
  wire [PDM_FSW_TO_W-1:0] fsw_out_value_q;
  wire fsw_out_stop_q;
  wire [TFC_W-1:0] fsw_tfc_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  pdm_fsw_seq u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_two_ranks        (cfg_two_ranks),
      .cfg_boot_sp          (cfg_boot_sp),
      .cfg_period           (cfg_period),
      .cfg_tgt_period       (cfg_tgt_period),
      .cfg_tgt_tfc          (cfg_tgt_tfc),
      .cfg_fsw_recovery     (cfg_fsw_recovery),
      .cfg_fsw_timeout0     (cfg_fsw_timeout0),
      .cfg_fsw_timeout1     (cfg_fsw_timeout1),
      .phy_freq_ack         (phy_freq_ack),
      .phy_freq_ready       (phy_freq_ready),
      .phy_freq_ready_sp    (phy_freq_ready_sp),
      .fsw_init_go          (fsw_init_go),
      .fsw_req_accept       (fsw_req_accept),
      .fsw_cat_open         (fsw_cat_open),
      .fsw_train_go         (fsw_train_go),
      .fsw_accept_sp        (fsw_accept_sp),
      .fsw_op_slot          (fsw_op_slot),
      .fsw_slot_start       (fsw_slot_start),
      .fsw_slot_written     (fsw_slot_written),
      .fsw_drain_end        (fsw_drain_end),
      .fsw_op_new           (fsw_op_new),
      .fsw_op_old           (fsw_op_old),
      .fsw_ct_slot_done     (fsw_ct_slot_done),
      .fsw_ct_exit          (fsw_ct_exit),
      .fsw_vref_start       (fsw_vref_start),
      .fsw_vref_done        (fsw_vref_done),
      .fsw_ct_resume        (fsw_ct_resume),
      .fsw_ct_finish        (fsw_ct_finish),
      .fsw_ct_decide        (fsw_ct_decide),
      .fsw_ct_go_on         (fsw_ct_go_on),
      .fsw_init_load        (fsw_init_load),
      .fsw_init_end         (fsw_init_end),
      .fsw_all_pulled       (fsw_all_pulled),
      .fsw_all_quiet        (fsw_all_quiet),
      .fsw_all_idle         (fsw_all_idle),
      .fsw_drain_ok         (fsw_drain_ok),
      .fsw_issue            (fsw_issue),
      .fsw_issue_rank       (fsw_issue_rank),
      .fsw_issue_bit        (fsw_issue_bit),
      .fsw_abort_before     (fsw_abort_before),
      .fsw_abort_after      (fsw_abort_after),
      .fsw_fatal_now        (fsw_fatal_now),
      .fsw_tfc_done         (fsw_tfc_done),
      .fsw_out_expired      (fsw_out_expired),
      .fsw_ct_busy          (fsw_ct_busy),
      .fsw_ct_first         (fsw_ct_first),
      .fsw_ct_session_end   (fsw_ct_session_end),
      .fsw_cat_rank         (fsw_cat_rank),
      .fsw_dq_switch        (fsw_dq_switch),
      .fsw_dq_retrain_go    (fsw_dq_retrain_go),
      .fsw_dq_retraining    (fsw_dq_retraining),
      .fsw_dq_pass          (fsw_dq_pass),
      .fsw_dq_fail          (fsw_dq_fail),
      .fsw_dq_at_init       (fsw_dq_at_init),
      .fsw_state_q          (fsw_state_q),
      .fsw_run_sp           (fsw_run_sp),
      .fsw_tgt_sp           (fsw_tgt_sp),
      .fsw_tim_load         (fsw_tim_load),
      .fsw_traffic_en       (fsw_traffic_en),
      .fsw_ref_hold         (fsw_ref_hold),
      .fsw_freq_window      (fsw_freq_window),
      .fsw_cat_run          (fsw_cat_run),
      .fsw_req_q            (fsw_req_q),
      .fsw_req_sp_q         (fsw_req_sp_q),
      .fsw_pullin_q         (fsw_pullin_q),
      .fsw_todo_q           (fsw_todo_q),
      .fsw_drained_q        (fsw_drained_q),
      .fsw_fspop_begun_q    (fsw_fspop_begun_q),
      .fsw_aborting_q       (fsw_aborting_q),
      .fsw_ack_low_q        (fsw_ack_low_q),
      .fsw_wrong_tag_q      (fsw_wrong_tag_q),
      .fsw_new_slot_q       (fsw_new_slot_q),
      .fsw_new_sp_q         (fsw_new_sp_q),
      .fsw_period_start_q   (fsw_period_start_q),
      .fsw_period_cur_q     (fsw_period_cur_q),
      .fsw_period_req_load_q(fsw_period_req_load_q),
      .fsw_period_req_q     (fsw_period_req_q),
      .fsw_period_known_q   (fsw_period_known_q),
      .fsw_period_unknown_q (fsw_period_unknown_q),
      .fsw_tfc_load_q       (fsw_tfc_load_q),
      .fsw_tfc_q            (fsw_tfc_q),
      .fsw_out_load_q       (fsw_out_load_q),
      .fsw_out_value_q      (fsw_out_value_q),
      .fsw_out_stop_q       (fsw_out_stop_q),
      .fsw_wait_done        (fsw_wait_done),
      .fsw_answer_ok        (fsw_answer_ok),
      .fsw_guard_clear      (fsw_guard_clear),
      .fsw_ack_now          (fsw_ack_now),
      .fsw_dq_abort         (fsw_dq_abort)
  );

  // ===========================================================================
  // Direct command path
  // ===========================================================================
  // A direct command of the switch or session wins over initialization,
  // which never runs beside it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cmd_valid <= 1'b0;
      seq_cmd       <= PDM_CMD_NOP;
      seq_cmd_rank  <= 1'b0;
      seq_cmd_mrf   <= {PDM_MRF_W{1'b0}};
      seq_cmd_mrv   <= {(2 * PDM_MRV_W) {1'b0}};
    end else begin
      seq_cmd_valid <= 1'b0;
      if (fsw_init_cmd_valid) begin
        seq_cmd_valid <= 1'b1;
        seq_cmd       <= fsw_init_cmd;
        seq_cmd_rank  <= fsw_init_cmd_rank;
        seq_cmd_mrf   <= fsw_init_cmd_mrf;
        seq_cmd_mrv   <= fsw_init_cmd_mrv;
      end
      if (fsw_issue) begin
        seq_cmd_valid <= 1'b1;
        seq_cmd       <= fsw_issue_cmd;
        seq_cmd_rank  <= fsw_issue_rank;
        seq_cmd_mrf   <= fsw_issue_mrf;
        seq_cmd_mrv   <= fsw_issue_mrv;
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
      .chan_drained      (chan_drained),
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
      .fsw_vref_ca       (fsw_vref_ca),
      .fsw_vref_dq       (fsw_vref_dq),
      .fsw_init_load     (fsw_init_load),
      .fsw_init_cmd_valid(fsw_init_cmd_valid),
      .fsw_init_cmd      (fsw_init_cmd),
      .fsw_init_cmd_rank (fsw_init_cmd_rank),
      .fsw_init_cmd_mrf  (fsw_init_cmd_mrf),
      .fsw_init_cmd_mrv  (fsw_init_cmd_mrv),
      .fsw_init_end      (fsw_init_end),
      .fsw_init_done     (fsw_init_done_raw),
      .fsw_init_busy     (fsw_init_busy_raw),
      .fsw_reset_n       (fsw_reset_n),
      .fsw_cke           (fsw_cke)
  );

  pdm_fsw_slot u_slot (
      .clk                (clk),
      .rst_n              (rst_n),
      .fsw_slot_start     (fsw_slot_start),
      .fsw_slot_abort     (fsw_slot_abort),
      .fsw_slot_index     (fsw_new_slot_q),
      .fsw_slot_vref_start(fsw_vref_start),
      .fsw_slot_vref_rank (fsw_cat_rank),
      .fsw_slot_vref_chan (fsw_ct_rank_pass),
      .chan_cat_res_vref  (chan_cat_res_vref),
      .fsw_slot_dq_start  (fsw_dq_vref_start),
      .fsw_vref_dq        (fsw_vref_dq),
      .cfg_two_ranks      (cfg_two_ranks),
      .cfg_tgt_mr_rank0   (cfg_tgt_mr_rank0),
      .cfg_tgt_mr_rank1   (cfg_tgt_mr_rank1),
      .fsw_vref_ca        (fsw_vref_ca),
      .chan_seq_accept    (chan_seq_accept),
      .fsw_seq_valid      (fsw_seq_valid),
      .fsw_seq_cmd        (fsw_seq_cmd),
      .fsw_seq_rank       (fsw_seq_rank),
      .fsw_seq_mrf        (fsw_seq_mrf),
      .fsw_seq_mrv        (fsw_seq_mrv),
      .fsw_slot_done      (fsw_slot_done)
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

  pdm_fsw_train u_train (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ct_begin             (fsw_idle && fsw_train_go && !fsw_init_go),
      .ct_begin_sp          (fsw_accept_sp),
      .ct_begin_switch      (!fsw_cat_open),
      .ct_session           (fsw_state_q == FSW_CT_SESSION),
      .ct_field_issue       ((fsw_state_q == FSW_CT_SLOT) && fsw_issue),
      .ct_field_rank        (fsw_issue_rank),
      .ct_slot_done         (fsw_ct_slot_done),
      .ct_next_rank         (fsw_ct_next_rank),
      .ct_commit            (fsw_ct_commit),
      .ct_session_taken     (fsw_ct_session_taken),
      .ct_resume            (fsw_ct_resume),
      .ct_aborting          (fsw_aborting_q),
      .ct_end               (fsw_ct_end),
      .ct_end_trained       (fsw_ct_finish && !fsw_ct_rank_fail),
      .fsw_slot_index       (fsw_new_slot_q),
      .cfg_two_ranks        (cfg_two_ranks),
      .cfg_tgt_mr_rank0     (cfg_tgt_mr_rank0),
      .cfg_tgt_mr_rank1     (cfg_tgt_mr_rank1),
      .cfg_tgt_vref_default (cfg_tgt_vref_default),
      .fsw_vref_dq          (fsw_vref_dq),
      .chan_cat_session_end (chan_cat_session_end),
      .chan_cat_rank_done   (chan_cat_rank_done),
      .chan_cat_rank_fail   (chan_cat_rank_fail),
      .chan_cat_attempt_fail(chan_cat_attempt_fail),
      .chan_ref_margin_ok   (chan_ref_margin_ok),
      .ct_busy              (fsw_ct_busy),
      .ct_switch            (fsw_ct_switch),
      .ct_first             (fsw_ct_first),
      .ct_session_end       (fsw_ct_session_end),
      .ct_rank_done         (fsw_ct_rank_done),
      .ct_rank_fail         (fsw_ct_rank_fail),
      .ct_rank_pass         (fsw_ct_rank_pass),
      .ct_field_todo        (fsw_field_todo),
      .ct_field_mrf0        (fsw_field_mrf0),
      .ct_field_mrv0        (fsw_field_mrv0),
      .ct_field_mrf1        (fsw_field_mrf1),
      .ct_field_mrv1        (fsw_field_mrv1),
      .fsw_cat_start        (fsw_cat_start),
      .fsw_cat_rank         (fsw_cat_rank),
      .fsw_cat_commit       (fsw_cat_commit),
      .fsw_cat_sp           (fsw_cat_sp),
      .fsw_cat_status       (fsw_cat_status),
      .fsw_irq_cat_done     (fsw_irq_cat_done),
      .fsw_irq_cat_fail     (fsw_irq_cat_fail),
      .fsw_cat_fail_valid   (fsw_cat_fail_valid),
      .fsw_cat_fail_sp      (fsw_cat_fail_sp),
      .fsw_cat_fail_chan    (fsw_cat_fail_chan),
      .fsw_cat_fail_rank    (fsw_cat_fail_rank),
      .fsw_cat_fail_retry   (fsw_cat_fail_retry)
  );

  pdm_fsw_status u_status (
      .clk(clk),
      .rst_n(rst_n),
      .fsw_ev_init_start(fsw_init_go),
      .fsw_ev_init_end(fsw_init_end),
      .fsw_ev_init_sp(fsw_run_sp),
      .fsw_ev_accept(fsw_req_accept || fsw_cat_open),
      .fsw_ev_same(fsw_req_same),
      .fsw_ev_refuse(fsw_req_refuse || fsw_cat_refuse || fsw_retrain_refuse),
      .fsw_ev_target(fsw_accept_sp),
      .fsw_ev_release(fsw_ct_decide && !fsw_ct_switch),
      .fsw_ev_refuse_end(fsw_ct_decide && fsw_ct_switch && !fsw_ct_go_on),
      .fsw_ev_slot_begin(fsw_slot_begin),
      .fsw_ev_slot_done(fsw_slot_written || (fsw_ct_slot_done && fsw_ct_first) || fsw_ct_vref_done),
      .fsw_ev_slot(fsw_new_slot_q),
      .fsw_ev_slot_sp(fsw_new_sp_q),
      .fsw_ev_op_new(fsw_op_new),
      .fsw_ev_op_old(fsw_op_old),
      .fsw_ev_abort(fsw_abort_before || fsw_abort_after || fsw_dq_abort),
      .fsw_ev_abort_step(fsw_dq_abort ? PDM_FSW_STEP_DQT : fsw_abort_step),
      .fsw_ev_abort_cause(fsw_dq_abort ? PDM_FSW_CAUSE_DQT_FAIL : fsw_abort_cause),
      .fsw_ev_end((fsw_state_q == FSW_SW_ON) && !fsw_solo_end),
      .fsw_ev_fatal(fsw_fatal_now),
      .fsw_ev_fatal_step(fsw_fatal_step),
      .fsw_status(fsw_status),
      .fsw_busy(fsw_busy),
      .fsw_op_slot(fsw_op_slot),
      .fsw_irq_done(fsw_irq_done),
      .fsw_irq_abort(fsw_irq_abort),
      .fsw_irq_fatal(fsw_irq_fatal),
      .fsw_irq_refused(fsw_irq_refused)
  );

  pdm_fsw_dq u_dq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_dqt_en           (cfg_dqt_en),
      .cfg_drift_en         (cfg_drift_en),
      .cfg_two_ranks        (cfg_two_ranks),
      .cfg_dqt_valid        (cfg_dqt_valid),
      .cfg_dqt_stale        (cfg_dqt_stale),
      .fsw_state            (fsw_state_q),
      .fsw_run_sp           (fsw_run_sp),
      .fsw_init_go          (fsw_init_go),
      .fsw_tim_load         (fsw_tim_load),
      .fsw_switch_go        (fsw_req_accept),
      .fsw_switch_sp        (cfg_fsw_target),
      .fsw_switch_end       ((fsw_state_q == FSW_SW_ON) && !fsw_solo_end),
      .fsw_retrain_open     (fsw_retrain_open),
      .fsw_aborting         (fsw_aborting_q),
      .regs_dqt_retrain     (regs_dqt_retrain),
      .chan_dqt_rank_done   (chan_dqt_rank_done),
      .chan_dqt_rank_fail   (chan_dqt_rank_fail),
      .chan_dqt_attempt_fail(chan_dqt_attempt_fail),
      .chan_dqt_fail_step   (chan_dqt_fail_step),
      .chan_dqt_fail_lane   (chan_dqt_fail_lane),
      .chan_drift_measured  (chan_drift_measured),
      .chan_drift_limit     (chan_drift_limit),
      .dq_switch_todo       (fsw_dq_switch),
      .dq_meas_wait         (fsw_meas_wait),
      .dq_retrain_go        (fsw_dq_retrain_go),
      .dq_retraining        (fsw_dq_retraining),
      .dq_at_init           (fsw_dq_at_init),
      .dq_pass              (fsw_dq_pass),
      .dq_fail              (fsw_dq_fail),
      .fsw_dqt_start        (fsw_dqt_start),
      .fsw_dqt_rank         (fsw_dqt_rank),
      .fsw_dqt_run          (fsw_dqt_run),
      .fsw_dqt_busy         (fsw_dqt_busy),
      .fsw_dqt_hold         (fsw_dqt_hold),
      .fsw_dqt_commit       (fsw_dqt_commit),
      .fsw_dqt_stale        (fsw_dqt_stale),
      .fsw_dqt_unusable     (fsw_dqt_unusable),
      .fsw_dqt_sp           (fsw_dqt_sp),
      .fsw_init_hold        (fsw_init_hold),
      .fsw_init_fail        (fsw_init_fail),
      .fsw_irq_dqt_fail     (fsw_irq_dqt_fail),
      .fsw_dqt_fail_valid   (fsw_dqt_fail_valid),
      .fsw_dqt_fail_sp      (fsw_dqt_fail_sp),
      .fsw_dqt_fail_chan    (fsw_dqt_fail_chan),
      .fsw_dqt_fail_rank    (fsw_dqt_fail_rank),
      .fsw_dqt_fail_step    (fsw_dqt_fail_step),
      .fsw_dqt_fail_lane    (fsw_dqt_fail_lane),
      .fsw_dqt_fail_retry   (fsw_dqt_fail_retry)
  );

endmodule
