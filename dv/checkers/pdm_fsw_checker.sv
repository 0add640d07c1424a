// =============================================================================
// pdm_fsw_checker.sv : set-point sequencer assertions
// =============================================================================

module pdm_fsw_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fsw_init_done,
    input logic [ 1:0] fsw_run_sp,
    input logic        fsw_tim_load,
    input logic        fsw_traffic_en,
    input logic        fsw_ref_hold,
    input logic        fsw_freq_window,
    input logic [31:0] fsw_status,
    input logic        fsw_busy,
    input logic        fsw_irq_done,
    input logic        fsw_irq_abort,
    input logic        fsw_irq_fatal,
    input logic        fsw_irq_refused,
    input logic        seq_cmd_valid,
    input logic [ 3:0] seq_cmd,
    input logic [ 3:0] seq_cmd_mrf,
    input logic [ 1:0] fsw_seq_valid,
    input logic        fsw_seq_rank,
    input logic [ 3:0] fsw_seq_mrf,
    input logic [15:0] fsw_seq_mrv,
    input logic [ 1:0] chan_seq_accept,
    input logic        phy_freq_req,
    input logic [ 1:0] phy_freq_sp,
    input logic        phy_freq_ack,
    input logic        phy_freq_ready,
    input logic [ 1:0] phy_freq_ready_sp,
    input logic        fsw_cat_run,
    input logic        fsw_cat_commit,
    input logic [ 1:0] fsw_cat_sp,
    input logic [ 7:0] fsw_cat_status,
    input logic        fsw_cat_fail_valid,
    input logic [ 1:0] fsw_cat_fail_sp,
    input logic [ 1:0] fsw_cat_fail_chan,
    input logic        fsw_cat_fail_rank,
    input logic        fsw_cat_fail_retry,
    input logic        fsw_cat_start,
    input logic [ 1:0] chan_cat_rank_done,
    input logic [ 1:0] chan_cat_rank_fail,
    input logic [ 1:0] chan_cat_attempt_fail,
    input logic [ 1:0] chan_ref_margin_ok,
    input logic        fsw_dqt_busy,
    input logic        fsw_init_seq_busy,
    input logic [ 1:0] chan_ref_quiet
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Status fields
  // ===========================================================================
  logic       st_busy;
  logic       st_done;
  logic       st_aborted;
  logic       st_fatal;
  logic       st_refused;
  logic [2:0] st_step;
  logic [1:0] st_cause;
  logic [1:0] st_slot_sp    [0:1];
  logic       st_slot_valid [0:1];
  logic       st_op_slot;
  logic [1:0] st_fatal_step;

  assign st_busy          = fsw_status[PDM_FSW_ST_BUSY];
  assign st_done          = fsw_status[PDM_FSW_ST_DONE];
  assign st_aborted       = fsw_status[PDM_FSW_ST_ABORTED];
  assign st_fatal         = fsw_status[PDM_FSW_ST_FATAL];
  assign st_refused       = fsw_status[PDM_FSW_ST_REFUSED];
  assign st_step          = fsw_status[PDM_FSW_ST_STEP+:3];
  assign st_cause         = fsw_status[PDM_FSW_ST_CAUSE+:2];
  assign st_slot_sp[0]    = fsw_status[PDM_FSW_ST_SLOT0_SP+:2];
  assign st_slot_valid[0] = fsw_status[PDM_FSW_ST_SLOT0_VALID];
  assign st_slot_sp[1]    = fsw_status[PDM_FSW_ST_SLOT1_SP+:2];
  assign st_slot_valid[1] = fsw_status[PDM_FSW_ST_SLOT1_VALID];
  assign st_op_slot       = fsw_status[PDM_FSW_ST_OP_SLOT];
  assign st_fatal_step    = fsw_status[PDM_FSW_ST_FATAL_STEP+:2];

  a_busy_port :
  assert property (@(posedge clk) disable iff (!armed) fsw_busy == st_busy);

  a_outcomes_exclusive :
  assert property (@(posedge clk) disable iff (!armed)
      !(st_done && st_aborted) && !(st_busy && (st_done || st_aborted || st_fatal)) &&
      !(st_fatal && (st_done || st_aborted)));

  a_fatal_step :
  assert property (@(posedge clk) disable iff (!armed) st_fatal == (st_fatal_step != 2'd0));

  a_abort_step_and_cause :
  assert property (@(posedge clk) disable iff (!armed)
      ((st_step != 3'd0) == (st_cause != 2'd0)) &&
      ((st_step == PDM_FSW_STEP_DQT) == (st_cause == PDM_FSW_CAUSE_DQT_FAIL)) &&
      (st_aborted -> (st_step != 3'd0)) && (st_done -> (st_step == 3'd0)));

  a_busy_after_init :
  assert property (@(posedge clk) disable iff (!armed) st_busy |-> fsw_init_done);

  // Between switches the operating slot holds the set point being clocked.
  a_operating_slot :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_init_done && !st_busy && !st_fatal |->
      st_slot_valid[st_op_slot] && (st_slot_sp[st_op_slot] == fsw_run_sp));

  a_irq_status :
  assert property (@(posedge clk) disable iff (!armed)
      (fsw_irq_done -> st_done) && (fsw_irq_abort -> st_aborted) &&
      (fsw_irq_fatal -> st_fatal) && (fsw_irq_refused -> st_refused));

  // ===========================================================================
  // Frequency handshake
  // ===========================================================================
  a_sp_stable :
  assert property (@(posedge clk) disable iff (!armed) phy_freq_req && $past(
      phy_freq_req
  ) |-> phy_freq_sp == $past(
      phy_freq_sp
  ));

  // A withdrawn request leaves a need to see the acknowledge low.
  logic need_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_low_q <= 1'b0;
    end else if ($fell(phy_freq_req)) begin
      need_low_q <= 1'b1;
    end else if (!phy_freq_req && !phy_freq_ack) begin
      need_low_q <= 1'b0;
    end
  end

  a_req_after_ack_low :
  assert property (@(posedge clk) disable iff (!armed) $rose(phy_freq_req) |-> !need_low_q);

  a_no_traffic_with_req :
  assert property (@(posedge clk) disable iff (!armed) !(fsw_traffic_en && phy_freq_req));

  a_window_in_blackout :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_freq_window |-> fsw_busy && !fsw_traffic_en && fsw_ref_hold);

  // Refresh runs while the DQ trainer owns the command slot, and beside the
  // VREF(DQ) write-back and the paydown that end a training.
  a_stop_holds_refresh :
  assert property (@(posedge clk) disable iff (!armed)
      (fsw_busy || st_fatal) && !fsw_traffic_en && !fsw_dqt_busy |-> fsw_ref_hold);

  // ===========================================================================
  // Commands around FSP-OP
  // ===========================================================================
  logic seq_fspop;
  logic fspop_open_q;

  assign seq_fspop = seq_cmd_valid && (seq_cmd == PDM_CMD_MRW) && (seq_cmd_mrf == PDM_MRF_FSP_OP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fspop_open_q <= 1'b0;
    end else if (fsw_tim_load) begin
      fspop_open_q <= 1'b0;
    end else if (seq_fspop && fsw_init_done) begin
      fspop_open_q <= 1'b1;
    end
  end

  // From an FSP-OP write to the next timing load only FSP-OP writes pass.
  a_blackout_quiet :
  assert property (@(posedge clk) disable iff (!armed)
      fspop_open_q |-> (fsw_seq_valid == 2'b00) && (!seq_cmd_valid || seq_fspop) &&
      !fsw_traffic_en);

  // An FSP-OP write with a request up is the write-back at the recovery clock.
  a_writeback_at_clock :
  assert property (@(posedge clk) disable iff (!armed)
      seq_fspop && phy_freq_req |-> phy_freq_ready && (phy_freq_ready_sp == phy_freq_sp));

  a_load_at_clock :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_tim_load && phy_freq_req |-> phy_freq_ready && (phy_freq_ready_sp == phy_freq_sp) &&
      (fsw_run_sp == phy_freq_sp));

  // The register views need three cycles to follow fsw_run_sp.
  a_load_settled :
  assert property (@(posedge clk) disable iff (!armed) fsw_tim_load |-> $stable(
      fsw_run_sp
  ) && $past(
      $stable(fsw_run_sp), 1
  ) && $past(
      $stable(fsw_run_sp), 2
  ));

  // Refresh quiet before loads and requests
  // Outside the DRAM reset steps, every timing load and every frequency
  // request comes after both channels were quiet under an unbroken hold-off,
  // also at the end of a DQ training, which runs beside refresh.
  logic quiet_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_seen_q <= 1'b0;
    end else if (!fsw_ref_hold) begin
      quiet_seen_q <= 1'b0;
    end else if (chan_ref_quiet == 2'b11) begin
      quiet_seen_q <= 1'b1;
    end
  end

  a_load_after_quiet :
  assert property (@(posedge clk) disable iff (!armed)
      (fsw_tim_load && !fsw_init_seq_busy) || $rose(phy_freq_req) |-> quiet_seen_q);

  // Each channel takes the load a cycle late, so traffic and refresh resume
  // after its copy.
  a_resume_after_load :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_tim_load || $past(fsw_tim_load) |-> !$rose(fsw_traffic_en) && !$fell(fsw_ref_hold));

  // ===========================================================================
  // Channel port
  // ===========================================================================
  // With traffic stopped the port carries only the trained VREF(CA) code,
  // or the VREF(DQ) code written back after a failed DQ retraining.
  a_port_with_traffic :
  assert property (@(posedge clk) disable iff (!armed)
      (fsw_seq_valid != 2'b00) |-> (fsw_busy &&
      (fsw_traffic_en || (cat_busy && (fsw_seq_mrf == PDM_MRF_VREF_CA)))) ||
      (fsw_dqt_busy && !fsw_traffic_en && (fsw_seq_mrf == PDM_MRF_VREF_DQ)));

  for (genvar c = 0; c < 2; c++) begin : g_port
    a_port_drop :
    assert property (@(posedge clk) disable iff (!armed)
        fsw_seq_valid[c] && chan_seq_accept[c] |=> !fsw_seq_valid[c]);

    a_port_stable :
    assert property (@(posedge clk) disable iff (!armed)
        fsw_seq_valid[c] && !chan_seq_accept[c] ##1 fsw_seq_valid[c] |->
        $stable(
        fsw_seq_rank
    ) && $stable(
        fsw_seq_mrf
    ) && $stable(
        fsw_seq_mrv[8*c+:8]
    ));

    a_port_accept_valid :
    assert property (@(posedge clk) disable iff (!armed) chan_seq_accept[c] |-> fsw_seq_valid[c]);
  end

  // ===========================================================================
  // Training sessions
  // ===========================================================================
  logic       cat_busy;
  logic [1:0] cat_target;
  logic [1:0] cat_home_q;
  logic       cat_away;
  logic       seq_cbt;

  assign cat_busy = fsw_cat_status[PDM_CAT_ST_BUSY];
  assign cat_target = fsw_cat_status[PDM_CAT_ST_TARGET+:2];
  assign seq_cbt = seq_cmd_valid && ((seq_cmd == PDM_CMD_CBTENTER) || (seq_cmd == PDM_CMD_CBTEXIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cat_home_q <= 2'd0;
    end else if (!cat_busy) begin
      cat_home_q <= fsw_run_sp;
    end
  end

  // Away from the old clock: a request up, the clock unknown, or another set
  // point clocked.
  assign cat_away = cat_busy && (phy_freq_req || fsw_freq_window || (fsw_run_sp != cat_home_q));

  a_session_silent :
  assert property (@(posedge clk) disable iff (!armed)
      cat_away |-> !seq_cmd_valid && (fsw_seq_valid == 2'b00) && !fsw_traffic_en);

  a_cbt_at_old_clock :
  assert property (@(posedge clk) disable iff (!armed)
      seq_cbt |-> cat_busy && !cat_away && !fsw_traffic_en && fsw_ref_hold);

  a_session_stopped :
  assert property (@(posedge clk) disable iff (!armed)
      cat_busy && !fsw_traffic_en |-> fsw_ref_hold);

  a_run_at_target :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_cat_run |-> cat_busy && (fsw_run_sp == cat_target) && !phy_freq_req &&
      !fsw_freq_window && !fsw_traffic_en && phy_freq_ready && (phy_freq_ready_sp == cat_target));

  a_commit_of_training :
  assert property (@(posedge clk) disable iff (!armed) fsw_cat_commit |-> $past(
      cat_busy
  ) && (fsw_cat_sp == cat_target) && !fsw_cat_run);

  a_cat_busy_in_fsw_busy :
  assert property (@(posedge clk) disable iff (!armed) cat_busy |-> fsw_busy);

  // ===========================================================================
  // Failure log
  // ===========================================================================
  a_fail_log_entry :
  assert property (@(posedge clk) disable iff (!armed) fsw_cat_fail_valid |-> $past(
      cat_busy
  ) && (fsw_cat_fail_sp == cat_target) && (fsw_cat_fail_chan != 2'b00) &&
      (fsw_cat_fail_rank == fsw_cat_status[PDM_CAT_ST_RANK]));

  a_fail_log_retry :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_cat_fail_valid && fsw_cat_fail_retry |-> cat_busy && !fsw_cat_run);

  a_fail_log_first :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_cat_fail_valid && !fsw_cat_fail_retry |-> $past(
      chan_cat_attempt_fail, 2
  ) == fsw_cat_fail_chan);

  // The log takes the two kinds of entry apart only because an engine never
  // ends its first attempt with its rank done.
  a_attempt_not_done :
  assert property (@(posedge clk) disable iff (!armed)
      (chan_cat_attempt_fail & chan_cat_rank_done) == 2'b00);

  // First attempts that end one cycle apart give entries back to back.
  a_fail_log_pulse :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_cat_fail_valid && fsw_cat_fail_retry |=> !fsw_cat_fail_valid);

  a_fail_log_held :
  assert property (@(posedge clk) disable iff (!armed) !fsw_cat_fail_valid |-> $stable(
      {fsw_cat_fail_sp, fsw_cat_fail_chan, fsw_cat_fail_rank, fsw_cat_fail_retry}
  ));

  // A rank committed as failed has had its RETRY entry, at the latest in the
  // cycle of the commit.
  logic retry_logged_q;
  logic retry_entry;
  logic commit_failed;

  assign retry_entry   = fsw_cat_fail_valid && fsw_cat_fail_retry;
  assign commit_failed = fsw_cat_commit && ((chan_cat_rank_fail & chan_cat_rank_done) != 2'b00);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_logged_q <= 1'b0;
    end else if (fsw_cat_start) begin
      retry_logged_q <= 1'b0;
    end else if (retry_entry) begin
      retry_logged_q <= 1'b1;
    end
  end

  a_failed_rank_logged :
  assert property (@(posedge clk) disable iff (!armed)
      commit_failed |-> retry_logged_q || retry_entry);

  // ===========================================================================
  // Margin of a finished channel
  // ===========================================================================
  localparam int MARGIN_LOST_MAX = 6;

  int margin_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_lost_q <= 0;
    end else if (fsw_cat_run && ((chan_cat_rank_done & ~chan_ref_margin_ok) != 2'b00)) begin
      margin_lost_q <= margin_lost_q + 1;
    end else begin
      margin_lost_q <= 0;
    end
  end

  a_margin_lost_ends_run :
  assert property (@(posedge clk) disable iff (!armed) margin_lost_q <= MARGIN_LOST_MAX);

  // ===========================================================================
  // Cover points
  // ===========================================================================
  localparam logic [1:0] CV_TOP_SP = 2'd0;

  logic [1:0] cv_from_q;
  logic       cv_done_q;
  logic       cv_aborted_q;
  logic       cv_done;
  logic       cv_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv_from_q    <= 2'd0;
      cv_done_q    <= 1'b0;
      cv_aborted_q <= 1'b0;
    end else begin
      if (!st_busy) cv_from_q <= fsw_run_sp;
      cv_done_q    <= st_done;
      cv_aborted_q <= st_aborted;
    end
  end

  assign cv_done  = st_done && !cv_done_q;
  assign cv_abort = st_aborted && !cv_aborted_q;

  // Switches completed, by ordered pair of set points
  c_switch_sp0_sp1 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd0) && (fsw_run_sp == 2'd1));

  c_switch_sp0_sp2 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd0) && (fsw_run_sp == 2'd2));

  c_switch_sp0_sp3 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd0) && (fsw_run_sp == 2'd3));

  c_switch_sp1_sp0 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd1) && (fsw_run_sp == 2'd0));

  c_switch_sp1_sp2 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd1) && (fsw_run_sp == 2'd2));

  c_switch_sp1_sp3 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd1) && (fsw_run_sp == 2'd3));

  c_switch_sp2_sp0 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd2) && (fsw_run_sp == 2'd0));

  c_switch_sp2_sp1 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd2) && (fsw_run_sp == 2'd1));

  c_switch_sp2_sp3 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd2) && (fsw_run_sp == 2'd3));

  c_switch_sp3_sp0 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd3) && (fsw_run_sp == 2'd0));

  c_switch_sp3_sp1 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd3) && (fsw_run_sp == 2'd1));

  c_switch_sp3_sp2 :
  cover property (@(posedge clk) disable iff (!armed)
      cv_done && (cv_from_q == 2'd3) && (fsw_run_sp == 2'd2));

  // Aborts, by step and cause
  c_abort_mrw_timeout :
  cover property (@(posedge clk) disable iff (!armed)
      cv_abort && st_step == PDM_FSW_STEP_MRW && st_cause == PDM_FSW_CAUSE_TIMEOUT);

  c_abort_paydown_timeout :
  cover property (@(posedge clk) disable iff (!armed)
      cv_abort && st_step == PDM_FSW_STEP_PAYDOWN && st_cause == PDM_FSW_CAUSE_TIMEOUT);

  c_abort_ref_wait_timeout :
  cover property (@(posedge clk) disable iff (!armed)
      cv_abort && st_step == PDM_FSW_STEP_REF_WAIT && st_cause == PDM_FSW_CAUSE_TIMEOUT);

  c_abort_drain_timeout :
  cover property (@(posedge clk) disable iff (!armed)
      cv_abort && st_step == PDM_FSW_STEP_DRAIN && st_cause == PDM_FSW_CAUSE_TIMEOUT);

  c_abort_ack_timeout :
  cover property (@(posedge clk) disable iff (!armed)
      cv_abort && st_step == PDM_FSW_STEP_ACK && st_cause == PDM_FSW_CAUSE_TIMEOUT);

  c_abort_ready_timeout :
  cover property (@(posedge clk) disable iff (!armed)
      cv_abort && st_step == PDM_FSW_STEP_READY && st_cause == PDM_FSW_CAUSE_TIMEOUT);

  c_abort_ready_wrong_tag :
  cover property (@(posedge clk) disable iff (!armed)
      cv_abort && st_step == PDM_FSW_STEP_READY && st_cause == PDM_FSW_CAUSE_WRONG_TAG);

  // Trainings
  c_training_fails_at_top :
  cover property (@(posedge clk) disable iff (!armed)
      fsw_cat_fail_valid && fsw_cat_fail_retry && fsw_cat_fail_sp == CV_TOP_SP);

  // The reset itself is the event, so this point has no disable.
  c_reset_in_training :
  cover property (@(posedge clk) rst_n && cat_busy ##1 !rst_n);

endmodule

bind pdm_fsw pdm_fsw_checker u_pdm_fsw_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fsw_init_done        (fsw_init_done),
    .fsw_run_sp           (fsw_run_sp),
    .fsw_tim_load         (fsw_tim_load),
    .fsw_traffic_en       (fsw_traffic_en),
    .fsw_ref_hold         (fsw_ref_hold),
    .fsw_freq_window      (fsw_freq_window),
    .fsw_status           (fsw_status),
    .fsw_busy             (fsw_busy),
    .fsw_irq_done         (fsw_irq_done),
    .fsw_irq_abort        (fsw_irq_abort),
    .fsw_irq_fatal        (fsw_irq_fatal),
    .fsw_irq_refused      (fsw_irq_refused),
    .seq_cmd_valid        (seq_cmd_valid),
    .seq_cmd              (seq_cmd),
    .seq_cmd_mrf          (seq_cmd_mrf),
    .fsw_seq_valid        (fsw_seq_valid),
    .fsw_seq_rank         (fsw_seq_rank),
    .fsw_seq_mrf          (fsw_seq_mrf),
    .fsw_seq_mrv          (fsw_seq_mrv),
    .chan_seq_accept      (chan_seq_accept),
    .phy_freq_req         (phy_freq_req),
    .phy_freq_sp          (phy_freq_sp),
    .phy_freq_ack         (phy_freq_ack),
    .phy_freq_ready       (phy_freq_ready),
    .phy_freq_ready_sp    (phy_freq_ready_sp),
    .fsw_cat_run          (fsw_cat_run),
    .fsw_cat_commit       (fsw_cat_commit),
    .fsw_cat_sp           (fsw_cat_sp),
    .fsw_cat_status       (fsw_cat_status),
    .fsw_cat_fail_valid   (fsw_cat_fail_valid),
    .fsw_cat_fail_sp      (fsw_cat_fail_sp),
    .fsw_cat_fail_chan    (fsw_cat_fail_chan),
    .fsw_cat_fail_rank    (fsw_cat_fail_rank),
    .fsw_cat_fail_retry   (fsw_cat_fail_retry),
    .fsw_cat_start        (fsw_cat_start),
    .chan_cat_rank_done   (chan_cat_rank_done),
    .chan_cat_rank_fail   (chan_cat_rank_fail),
    .chan_cat_attempt_fail(chan_cat_attempt_fail),
    .chan_ref_margin_ok   (chan_ref_margin_ok),
    .fsw_dqt_busy         (fsw_dqt_busy),
    .fsw_init_seq_busy    (fsw_init_seq_busy),
    .chan_ref_quiet       (chan_ref_quiet)
);
