// =============================================================================
// pdm_refresh_checker.sv : refresh engine assertions
// =============================================================================

module pdm_refresh_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fsw_traffic_en,
    input logic        fsw_dqt_busy,
    input logic        fsw_init_busy,
    input logic [ 1:0] dqt_lev_hold,
    input logic        fsw_pullin_req,
    input logic        fsw_ref_hold,
    input logic        fsw_freq_window,
    input logic        fsw_tim_load,
    input logic [15:0] ref_trefi,
    input logic [15:0] cfg_tgt_trefi,
    input logic        fsw_seq_valid,
    input logic [ 3:0] fsw_seq_cmd,
    input logic        fsw_seq_rank,
    input logic [ 3:0] fsw_seq_mrf,
    input logic [ 7:0] fsw_seq_mrv,
    input logic        cfg_two_ranks,
    input logic        cfg_ref_en,
    input logic        cfg_mr4_en,
    input logic        cfg_zq_en,
    input logic [ 6:0] cfg_postpone,
    input logic [ 6:0] cfg_urgent,
    input logic        ref_all_bank,
    input logic        sched_head_valid,
    input logic        sched_head_rank,
    input logic [ 1:0] rank_yield,
    input logic [ 6:0] cfg_cat_margin,
    input logic [15:0] tim_refpb_ready,
    input logic [ 1:0] tim_refab_ready,
    input logic [ 1:0] tim_prea_ready,
    input logic [ 1:0] tim_mr_ready,
    input logic [ 1:0] tim_mrr_ready,
    input logic [ 1:0] tim_zql_ready,
    input logic        dfi_acc_valid,
    input logic [ 3:0] dfi_acc_cmd,
    input logic        dfi_acc_rank,
    input logic [ 2:0] dfi_acc_bank,
    input logic        dfi_ref_accept,
    input logic        dfi_mrr_valid,
    input logic        ref_cmd_valid,
    input logic        ref_cmd_urgent,
    input logic [ 3:0] ref_cmd,
    input logic        ref_cmd_rank,
    input logic [ 2:0] ref_cmd_bank,
    input logic [ 3:0] ref_cmd_mrf,
    input logic [ 7:0] ref_cmd_mrv,
    input logic        ref_seq_accept,
    input logic        ref_quiet,
    input logic [15:0] ref_block,
    input logic [15:0] ref_debt,
    input logic        ref_margin_ok,
    input logic [ 1:0] ref_tick,
    input logic        head_valid,
    input logic        head_rank,
    input logic [ 1:0] rank_urgent,
    input logic [15:0] tim_bank_open,
    input logic [ 1:0] ref_urgent,
    input logic [ 1:0] rank_running,
    input logic [15:0] rank_debt,
    input logic [ 1:0] rank_hold_level,
    input logic        burst_step,
    input logic        burst_free,
    input logic [15:0] burst_pending,
    input logic [19:0] rank_credit,
    input logic        maint_mr4_due,
    input logic [ 1:0] maint_zq_due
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
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // History
  // ===========================================================================
  localparam int HISTORY = 3;

  // Ready bits of the last two cycles, and accepts of the last three
  logic [15:0] refpb_ready_q[      1:2];
  logic [ 1:0] refab_ready_q[      1:2];
  logic [ 1:0] prea_ready_q [      1:2];
  logic [ 1:0] mr_ready_q   [      1:2];
  logic [ 1:0] mrr_ready_q  [      1:2];
  logic [ 1:0] zql_ready_q  [      1:2];
  logic        hist_valid_q [1:HISTORY];
  logic        hist_rank_q  [1:HISTORY];
  logic        hist_bus_q   [1:HISTORY];
  logic        hist_wide_q  [1:HISTORY];
  logic [ 2:0] hist_bank_q  [1:HISTORY];
  logic        acc_bus;
  logic        acc_wide;

  assign acc_bus = (dfi_acc_cmd == PDM_CMD_RD) || (dfi_acc_cmd == PDM_CMD_WR) ||
      (dfi_acc_cmd == PDM_CMD_MRR);

  // Accepts that constrain every later command of their rank
  assign acc_wide = (dfi_acc_cmd != PDM_CMD_RD) && (dfi_acc_cmd != PDM_CMD_WR) &&
      (dfi_acc_cmd != PDM_CMD_PRE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 1; i <= 2; i++) begin
        refpb_ready_q[i] <= '0;
        refab_ready_q[i] <= '0;
        prea_ready_q[i]  <= '0;
        mr_ready_q[i]    <= '0;
        mrr_ready_q[i]   <= '0;
        zql_ready_q[i]   <= '0;
      end
      for (int i = 1; i <= HISTORY; i++) begin
        hist_valid_q[i] <= 1'b0;
        hist_rank_q[i]  <= 1'b0;
        hist_bus_q[i]   <= 1'b0;
        hist_wide_q[i]  <= 1'b0;
        hist_bank_q[i]  <= '0;
      end
    end else begin
      refpb_ready_q[1] <= tim_refpb_ready;
      refab_ready_q[1] <= tim_refab_ready;
      prea_ready_q[1]  <= tim_prea_ready;
      mr_ready_q[1]    <= tim_mr_ready;
      mrr_ready_q[1]   <= tim_mrr_ready;
      zql_ready_q[1]   <= tim_zql_ready;
      refpb_ready_q[2] <= refpb_ready_q[1];
      refab_ready_q[2] <= refab_ready_q[1];
      prea_ready_q[2]  <= prea_ready_q[1];
      mr_ready_q[2]    <= mr_ready_q[1];
      mrr_ready_q[2]   <= mrr_ready_q[1];
      zql_ready_q[2]   <= zql_ready_q[1];
      hist_valid_q[1]  <= dfi_acc_valid;
      hist_rank_q[1]   <= dfi_acc_rank;
      hist_bus_q[1]    <= dfi_acc_valid && acc_bus;
      hist_wide_q[1]   <= acc_wide;
      hist_bank_q[1]   <= dfi_acc_bank;
      for (int i = 2; i <= HISTORY; i++) begin
        hist_valid_q[i] <= hist_valid_q[i-1];
        hist_rank_q[i]  <= hist_rank_q[i-1];
        hist_bus_q[i]   <= hist_bus_q[i-1];
        hist_wide_q[i]  <= hist_wide_q[i-1];
        hist_bank_q[i]  <= hist_bank_q[i-1];
      end
    end
  end

  logic rank_conflict;
  logic bus_conflict;
  logic whole_rank;

  // REFAB and PREA are masked by every command of their rank
  assign whole_rank = (ref_cmd == PDM_CMD_REFAB) || (ref_cmd == PDM_CMD_PREA);

  always_comb begin
    rank_conflict = 1'b0;
    bus_conflict  = 1'b0;
    for (int i = 1; i <= HISTORY; i++) begin
      rank_conflict |= hist_valid_q[i] && (hist_rank_q[i] == ref_cmd_rank) &&
          (hist_wide_q[i] || whole_rank ||
           ((ref_cmd == PDM_CMD_REFPB) && (hist_bank_q[i] == ref_cmd_bank)));
      bus_conflict |= hist_bus_q[i];
    end
  end

  // ===========================================================================
  // Accepted refresh commands
  // ===========================================================================
  logic ref_acc_refpb;
  logic ref_acc_refab;
  logic ref_acc_mrw;
  logic ref_acc_prea;
  logic ref_acc_mrr;
  logic ref_acc_zqstart;
  logic ref_acc_zqlatch;

  assign ref_acc_refpb   = dfi_ref_accept && (ref_cmd == PDM_CMD_REFPB);
  assign ref_acc_refab   = dfi_ref_accept && (ref_cmd == PDM_CMD_REFAB);
  assign ref_acc_mrw     = dfi_ref_accept && (ref_cmd == PDM_CMD_MRW);
  assign ref_acc_prea    = dfi_ref_accept && (ref_cmd == PDM_CMD_PREA);
  assign ref_acc_mrr     = dfi_ref_accept && (ref_cmd == PDM_CMD_MRR);
  assign ref_acc_zqstart = dfi_ref_accept && (ref_cmd == PDM_CMD_ZQSTART);
  assign ref_acc_zqlatch = dfi_ref_accept && (ref_cmd == PDM_CMD_ZQLATCH);

  // Readiness two cycles before the accept
  a_refpb_ready :
  assert property (@(posedge clk) disable iff (!armed) ref_acc_refpb |-> refpb_ready_q[2][{
    ref_cmd_rank, ref_cmd_bank
  }]);

  // The REFAB ready of the timing engine leaves out each bank's tRPpb and
  // tRFCpb, so every bank's REFPB ready is required as well.
  a_refab_ready :
  assert property (@(posedge clk) disable iff (!armed)
      ref_acc_refab |-> refab_ready_q[2][ref_cmd_rank] &&
      (&refpb_ready_q[2][ref_cmd_rank*8+:8]));

  a_mrw_ready :
  assert property (@(posedge clk) disable iff (!armed) ref_acc_mrw |-> mr_ready_q[2][ref_cmd_rank]);

  a_prea_ready :
  assert property (@(posedge clk) disable iff (!armed)
      ref_acc_prea |-> prea_ready_q[2][ref_cmd_rank]);

  a_mrr_ready :
  assert property (@(posedge clk) disable iff (!armed)
      ref_acc_mrr |-> mrr_ready_q[2][ref_cmd_rank]);

  a_zqstart_ready :
  assert property (@(posedge clk) disable iff (!armed)
      ref_acc_zqstart |-> mr_ready_q[2][ref_cmd_rank]);

  a_zqlatch_ready :
  assert property (@(posedge clk) disable iff (!armed)
      ref_acc_zqlatch |-> zql_ready_q[2][ref_cmd_rank]);

  // No accept since those ready bits that they do not account for
  a_rank_masked :
  assert property (@(posedge clk) disable iff (!armed) dfi_ref_accept |-> !rank_conflict);

  a_bus_masked :
  assert property (@(posedge clk) disable iff (!armed) ref_acc_mrr |-> !bus_conflict);

  // ===========================================================================
  // Presented commands
  // ===========================================================================
  logic port_cmd;
  logic own_valid;

  assign port_cmd  = (ref_cmd == PDM_CMD_MRW) || (ref_cmd == PDM_CMD_PREA);
  assign own_valid = ref_cmd_valid && !port_cmd;

  // Refresh runs beside DQ training, which stops traffic, but never issues MRR.
  a_quiet_when_stopped :
  assert property (@(posedge clk) disable iff (!armed)
      !fsw_traffic_en && !fsw_dqt_busy |-> !own_valid);

  a_no_mrr_in_dq_training :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_dqt_busy |-> !(ref_cmd_valid && (ref_cmd == PDM_CMD_MRR)));

  // Only the latch of a calibration already started goes out during the hold-off
  a_hold :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_ref_hold && own_valid |-> (ref_cmd == PDM_CMD_ZQLATCH));

  a_rank_in_use :
  assert property (@(posedge clk) disable iff (!armed) own_valid && ref_cmd_rank |-> cfg_two_ranks);

  a_cmd_known :
  assert property (@(posedge clk) disable iff (!armed)
      ref_cmd_valid |-> (ref_cmd == PDM_CMD_REFPB) || (ref_cmd == PDM_CMD_REFAB) ||
      (ref_cmd == PDM_CMD_MRR) || (ref_cmd == PDM_CMD_ZQSTART) || (ref_cmd == PDM_CMD_ZQLATCH) ||
      port_cmd);

  a_refresh_enabled :
  assert property (@(posedge clk) disable iff (!armed)
      ref_cmd_valid && ((ref_cmd == PDM_CMD_REFPB) || (ref_cmd == PDM_CMD_REFAB)) |-> cfg_ref_en);

  a_mrr_enabled :
  assert property (@(posedge clk) disable iff (!armed)
      ref_cmd_valid && (ref_cmd == PDM_CMD_MRR) |-> cfg_mr4_en &&
      (ref_cmd_mrf == PDM_MRF_REF_RATE));

  a_zq_enabled :
  assert property (@(posedge clk) disable iff (!armed)
      ref_cmd_valid && ((ref_cmd == PDM_CMD_ZQSTART) || (ref_cmd == PDM_CMD_ZQLATCH)) |->
      cfg_zq_en);

  a_refpb_blocked :
  assert property (@(posedge clk) disable iff (!armed)
      ref_cmd_valid && (ref_cmd == PDM_CMD_REFPB) |-> ref_block[{
    ref_cmd_rank, ref_cmd_bank
  }]);

  a_refab_blocked :
  assert property (@(posedge clk) disable iff (!armed)
      ref_cmd_valid && (ref_cmd == PDM_CMD_REFAB) |-> &ref_block[ref_cmd_rank*8+:8]);

  // Up to two banks for REFPB, or every bank of the rank for REFAB
  a_block_per_rank :
  assert property (@(posedge clk) disable iff (!armed) (($countones(
      ref_block[7:0]
  ) <= 2) || (&ref_block[7:0])) && (($countones(
      ref_block[15:8]
  ) <= 2) || (&ref_block[15:8])));

  // ===========================================================================
  // Sequencer port command
  // ===========================================================================
  logic port_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_taken_q <= 1'b0;
    end else if (ref_seq_accept) begin
      port_taken_q <= 1'b1;
    end else if (!fsw_seq_valid) begin
      port_taken_q <= 1'b0;
    end
  end

  a_port_fields :
  assert property (@(posedge clk) disable iff (!armed)
      ref_cmd_valid && port_cmd |-> fsw_seq_valid && ref_cmd_urgent &&
      (ref_cmd == fsw_seq_cmd) && (ref_cmd_rank == fsw_seq_rank) &&
      ((ref_cmd != PDM_CMD_MRW) || ((ref_cmd_mrf == fsw_seq_mrf) && (ref_cmd_mrv == fsw_seq_mrv))));

  a_port_accept :
  assert property (@(posedge clk) disable iff (!armed)
      ref_seq_accept == (dfi_ref_accept && port_cmd));

  a_port_once :
  assert property (@(posedge clk) disable iff (!armed) ref_seq_accept |-> !port_taken_q);

  a_mrv_own :
  assert property (@(posedge clk) disable iff (!armed) own_valid |-> (ref_cmd_mrv == '0));

  // ===========================================================================
  // Debt and rounds
  // ===========================================================================
  // ref_debt shows the debt of the cycle before as a signed count, so the
  // checks below are made on the debt that the engine decided on.
  localparam int PULLIN_BANKS = 8;

  // A REFAB at the pull-in limit lands at twice the limit
  localparam int DEBT_FLOOR = -2 * PULLIN_BANKS;

  // An escalated pull-in holds every bank from three below the pull-in limit
  localparam int CLOSE_LEAD = 3;

  int debt[0:1];

  assign debt[0] = int'($signed(ref_debt[7:0]));
  assign debt[1] = int'($signed(ref_debt[15:8]));

  // URGENT of the cycle before, which the decisions shown in ref_block and
  // ref_urgent of this cycle were taken on
  logic [6:0] urgent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) urgent_q <= '0;
    else urgent_q <= cfg_urgent;
  end

  // A POSTPONE write below a rank's debt keeps the debt, and the rank is then
  // refreshed ahead of traffic. Until the debt is back within the new level
  // it stays within the POSTPONE in force before the write.
  logic [6:0] postpone_prev_q;
  logic [1:0] over_q;
  int         limit_q         [0:1];
  int         limit           [0:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) postpone_prev_q <= '0;
    else postpone_prev_q <= cfg_postpone;
  end

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      limit[r] = over_q[r] ? limit_q[r] : int'(cfg_postpone);
      if (!over_q[r] && (cfg_postpone < postpone_prev_q) && (debt[r] > int'(cfg_postpone))) begin
        limit[r] = int'(postpone_prev_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_q     <= '0;
      limit_q[0] <= 0;
      limit_q[1] <= 0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        over_q[r]  <= (debt[r] > int'(cfg_postpone)) && (limit[r] > int'(cfg_postpone));
        limit_q[r] <= limit[r];
      end
    end
  end

  a_debt_postpone_rank0 :
  assert property (@(posedge clk) disable iff (!armed) debt[0] <= limit[0]);

  a_debt_postpone_rank1 :
  assert property (@(posedge clk) disable iff (!armed) debt[1] <= limit[1]);

  // An initialization stops refresh and clears the debt. ref_debt lags the
  // engine by one cycle and the clear by one more.
  logic init_busy_q1;
  logic init_busy_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q1 <= 1'b0;
      init_busy_q2 <= 1'b0;
    end else begin
      init_busy_q1 <= fsw_init_busy;
      init_busy_q2 <= init_busy_q1;
    end
  end

  a_init_no_command :
  assert property (@(posedge clk) disable iff (!armed) fsw_init_busy |-> !dfi_ref_accept);

  a_init_debt_zero :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_init_busy && init_busy_q1 && init_busy_q2 |-> (ref_debt == '0));

  // Refresh stops while it neither runs nor is held off, which happens after a
  // failed initialization. The shown debt lags a tick by two cycles and the
  // stop takes one more, so from then on the debt no longer rises, except for
  // the return to zero at the start of the next initialization.
  logic        stopped;
  logic [ 2:0] stopped_q;
  logic [15:0] shown_q;

  assign stopped = !fsw_traffic_en && !fsw_dqt_busy && !fsw_ref_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= '0;
      shown_q   <= '0;
    end else begin
      stopped_q <= {stopped_q[1:0], stopped};
      shown_q   <= ref_debt;
    end
  end

  a_stopped_debt_still :
  assert property (@(posedge clk) disable iff (!armed)
      stopped_q[2] && !init_busy_q2 |-> (debt[0] <= int'($signed(shown_q[7:0]))) &&
      (debt[1] <= int'($signed(shown_q[15:8]))));

  a_debt_floor :
  assert property (@(posedge clk) disable iff (!armed) (debt[0] >= DEBT_FLOOR) &&
      (debt[1] >= DEBT_FLOOR));

  logic [7:0] round_q   [0:1];
  logic       acc_refpb;
  logic       acc_refab;

  assign acc_refpb = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_REFPB);
  assign acc_refab = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_REFAB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q[0] <= '0;
      round_q[1] <= '0;
    end else if (fsw_init_busy) begin
      round_q[0] <= '0;
      round_q[1] <= '0;
    end else if (acc_refab) begin
      round_q[dfi_acc_rank] <= '0;
    end else if (acc_refpb) begin
      if ((round_q[dfi_acc_rank] | (8'd1 << dfi_acc_bank)) == 8'hFF) begin
        round_q[dfi_acc_rank] <= '0;
      end else begin
        round_q[dfi_acc_rank] <= round_q[dfi_acc_rank] | (8'd1 << dfi_acc_bank);
      end
    end
  end

  // A second bank is blocked only from a debt above URGENT
  logic [1:0] two_now;
  logic [1:0] two_q;
  logic [1:0] above;

  assign two_now[0] = $countones(ref_block[7:0]) == 2;
  assign two_now[1] = $countones(ref_block[15:8]) == 2;
  assign above[0]   = debt[0] > int'(urgent_q);
  assign above[1]   = debt[1] > int'(urgent_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_q <= '0;
    end else begin
      two_q <= two_now;
    end
  end

  a_second_bank :
  assert property (@(posedge clk) disable iff (!armed) (two_now & ~two_q & ~above) == 2'b00);

  // Every bank is held only from a debt within four of POSTPONE, or in a
  // pull-in with the debt at zero or more, or at CLOSE_LEAD below the pull-in
  // limit or more once the pull-in has escalated. The escalation is internal,
  // so the last case is allowed in every pull-in. Like URGENT, POSTPONE is
  // taken from the cycle before, in which the hold was decided.
  localparam int REFAB_MARGIN = 4;

  logic [1:0] all_now;
  logic [1:0] all_q;
  logic [1:0] near;
  logic       pullin_q;

  assign all_now[0] = &ref_block[7:0];
  assign all_now[1] = &ref_block[15:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_q    <= '0;
      pullin_q <= 1'b0;
    end else begin
      all_q    <= all_now;
      pullin_q <= fsw_pullin_req;
    end
  end

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      near[r] = (debt[r] >= int'(postpone_prev_q) - REFAB_MARGIN) ||
          (pullin_q && (debt[r] >= -PULLIN_BANKS - CLOSE_LEAD)) ||
          (ref_all_bank && (debt[r] >= int'(urgent_q)));
    end
  end

  a_all_banks :
  assert property (@(posedge clk) disable iff (!armed) (all_now & ~all_q & ~near) == 2'b00);

  // Yield to the scheduler's head: only the head's rank yields, a yielding
  // rank holds no bank outside the all-bank states and takes no REFPB, and
  // all-bank mode issues no REFPB at all
  logic head_valid_q;
  logic head_rank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_rank_q  <= 1'b0;
    end else begin
      head_valid_q <= sched_head_valid;
      head_rank_q  <= sched_head_rank;
    end
  end

  a_yield_head_rank :
  assert property (@(posedge clk) disable iff (!armed)
      (!rank_yield[0] || (head_valid_q && !head_rank_q)) &&
      (!rank_yield[1] || (head_valid_q && head_rank_q)));

  a_yield_no_block :
  assert property (@(posedge clk) disable iff (!armed)
      (!rank_yield[0] || (ref_block[7:0] == 8'h00) || all_now[0]) &&
      (!rank_yield[1] || (ref_block[15:8] == 8'h00) || all_now[1]));

  a_yield_no_refpb :
  assert property (@(posedge clk) disable iff (!armed)
      ref_cmd_valid && (ref_cmd == PDM_CMD_REFPB) |-> !rank_yield[ref_cmd_rank] && !ref_all_bank);

  // A REFAB is issued from a debt of zero or more, or from the pull-in limit
  // during a pull-in, so it never lands below twice the limit.
  a_refab_debt :
  assert property (@(posedge clk) disable iff (!armed)
      ref_acc_refab |-> debt[ref_cmd_rank] >= (pullin_q ? -PULLIN_BANKS : 0));

  // Only the first bank of the next round may be blocked for REFPB while it
  // is already refreshed in this round.
  logic [1:0] round_overlap;

  assign round_overlap[0] = $countones(ref_block[7:0] & round_q[0]) > 1;
  assign round_overlap[1] = $countones(ref_block[15:8] & round_q[1]) > 1;

  a_block_in_round :
  assert property (@(posedge clk) disable iff (!armed) (round_overlap & ~all_now) == 2'b00);

  a_once_per_round :
  assert property (@(posedge clk) disable iff (!armed)
      acc_refpb |-> !round_q[dfi_acc_rank][dfi_acc_bank]);

  // ===========================================================================
  // MR4 and ZQ order
  // ===========================================================================
  logic mrr_open_q;
  logic zq_open_q;
  logic zq_rank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_open_q <= 1'b0;
      zq_open_q  <= 1'b0;
      zq_rank_q  <= 1'b0;
    end else if (fsw_init_busy) begin
      mrr_open_q <= 1'b0;
      zq_open_q  <= 1'b0;
    end else begin
      if (ref_acc_mrr) begin
        mrr_open_q <= 1'b1;
      end else if (dfi_mrr_valid) begin
        mrr_open_q <= 1'b0;
      end
      if (ref_acc_zqstart) begin
        zq_open_q <= 1'b1;
        zq_rank_q <= ref_cmd_rank;
      end else if (ref_acc_zqlatch) begin
        zq_open_q <= 1'b0;
      end
    end
  end

  a_mrr_one_at_a_time :
  assert property (@(posedge clk) disable iff (!armed) ref_acc_mrr |-> !mrr_open_q);

  a_zqstart_one_rank :
  assert property (@(posedge clk) disable iff (!armed) ref_acc_zqstart |-> !zq_open_q);

  a_zqlatch_after_start :
  assert property (@(posedge clk) disable iff (!armed)
      ref_acc_zqlatch |-> zq_open_q && (zq_rank_q == ref_cmd_rank));

  a_quiet :
  assert property (@(posedge clk) disable iff (!armed)
      ref_quiet |-> fsw_ref_hold && !own_valid && !mrr_open_q && !zq_open_q);

  // ===========================================================================
  // Write leveling
  // ===========================================================================
  // A rank in leveling takes MRW only, from any source, and no command of the
  // refresh engine. It enters with no calibration open.
  logic [1:0] lev_rank;
  logic [1:0] lev_rank_q;

  assign lev_rank = dqt_lev_hold & {2{fsw_dqt_busy}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_rank_q <= 2'b00;
    end else begin
      lev_rank_q <= lev_rank;
    end
  end

  a_lev_only_mrw :
  assert property (@(posedge clk) disable iff (!armed)
      dfi_acc_valid && lev_rank[dfi_acc_rank] |-> (dfi_acc_cmd == PDM_CMD_MRW));

  a_lev_no_refresh :
  assert property (@(posedge clk) disable iff (!armed) own_valid |-> !lev_rank[ref_cmd_rank]);

  a_lev_no_open_zq :
  assert property (@(posedge clk) disable iff (!armed)
      lev_rank[zq_rank_q] && !lev_rank_q[zq_rank_q] |-> !zq_open_q);

  // ===========================================================================
  // MR4 and ZQ rank turn
  // ===========================================================================
  // The MR4 reads of both ranks fall due in the same cycle, and so do their
  // ZQ calibrations, whose counts start and reload together. A due command
  // stays owed until it is sent, so once one rank has been served the other
  // rank's command is owed, and the turn rule leaves exactly one order: rank 0
  // first after reset, then the ranks alternate. The check holds only while
  // TWO_RANKS has been set in every cycle since reset, because it must not
  // change after initialization.
  logic two_ranks_held_q;
  logic mrr_turn_q;
  logic zq_turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_ranks_held_q <= 1'b1;
      mrr_turn_q       <= 1'b0;
      zq_turn_q        <= 1'b0;
    end else begin
      if (!cfg_two_ranks) begin
        two_ranks_held_q <= 1'b0;
      end
      if (ref_acc_mrr) begin
        mrr_turn_q <= !ref_cmd_rank;
      end
      if (ref_acc_zqstart) begin
        zq_turn_q <= !ref_cmd_rank;
      end
    end
  end

  logic two_ranks_run;

  assign two_ranks_run = two_ranks_held_q && cfg_two_ranks;

  a_mrr_turn :
  assert property (@(posedge clk) disable iff (!armed)
      ref_acc_mrr && two_ranks_run |-> (ref_cmd_rank == mrr_turn_q));

  a_zqstart_turn :
  assert property (@(posedge clk) disable iff (!armed)
      ref_acc_zqstart && two_ranks_run |-> (ref_cmd_rank == zq_turn_q));

  // ===========================================================================
  // Training margin
  // ===========================================================================
  // Debt values are signed here, so a margin above POSTPONE is met only by a
  // pulled-in rank. The flag is registered, so it is checked against the
  // settings of the cycle before, as ref_debt is.
  logic       margin_met;
  logic       margin_armed_q;
  logic       two_ranks_q;
  logic [6:0] postpone_q;
  logic [6:0] cat_margin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_armed_q <= 1'b0;
      two_ranks_q    <= 1'b0;
      postpone_q     <= '0;
      cat_margin_q   <= '0;
    end else begin
      margin_armed_q <= 1'b1;
      two_ranks_q    <= cfg_two_ranks;
      postpone_q     <= cfg_postpone;
      cat_margin_q   <= cfg_cat_margin;
    end
  end

  assign margin_met = (debt[0] <= int'(postpone_q) - int'(cat_margin_q)) &&
      (!two_ranks_q || (debt[1] <= int'(postpone_q) - int'(cat_margin_q)));

  a_margin_flag :
  assert property (@(posedge clk) disable iff (!armed) margin_armed_q |-> ref_margin_ok == margin_met);

  // ===========================================================================
  // Cover points
  // ===========================================================================
  // The rate outputs are read from the bound engine.
  logic cv_in_switch;

  assign cv_in_switch = fsw_pullin_req || fsw_ref_hold || !fsw_traffic_en;

  // A negative debt is refresh pulled in ahead, so only a positive one is owed.
  c_paydown_with_debt :
  cover property (@(posedge clk) disable iff (!armed) fsw_pullin_req && !$past(
      fsw_pullin_req
  ) && ((debt[0] > 0) || (debt[1] > 0)));

  // Rank 1 is served while rank 0 is owed again, as at an interval of zero
  c_mr4_turn_contested :
  cover property (@(posedge clk) disable iff (!armed)
      ref_acc_mrr && ref_cmd_rank && two_ranks_run && pdm_refresh.u_maint.mr4_waiting[0]);

  c_zq_turn_contested :
  cover property (@(posedge clk) disable iff (!armed)
      pdm_refresh.u_maint.zq_take && two_ranks_run && (pdm_refresh.u_maint.zq_waiting == 2'b11) &&
      pdm_refresh.u_maint.zq_start_rank);

  c_mr4_derate_in_switch :
  cover property (@(posedge clk) disable iff (!armed)
      pdm_refresh.ref_rate_change && cv_in_switch ##1 pdm_refresh.ref_derate);

  // ===========================================================================
  // Forced refresh count
  // ===========================================================================
  // Forced refresh commands of a rank in any window are at most its ticks in
  // the window plus POSTPONE - URGENT + 1. Every forced REFPB or REFAB spends
  // one credit and every tick returns one. Commands picked under a pull-in
  // are not counted, because the switch and training paydown lie outside the
  // starvation bound.
  //
  // A command is judged forced in stage 0 of the pick, two cycles before its
  // accept, on the URGENT of that cycle, so the bound takes that value. The
  // live URGENT would tighten the bound for a command picked before a write
  // that raises the level. POSTPONE stands for the debt limit, so the bound
  // takes the highest limit in force since the credits were last all
  // returned, which after a POSTPONE write below the debt is the value
  // before the write.
  logic [2:0] pullin_hist_q;
  logic [6:0] urgent_pick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pullin_hist_q <= '0;
      urgent_pick_q <= '0;
    end else begin
      pullin_hist_q <= {pullin_hist_q[1:0], fsw_pullin_req};
      urgent_pick_q <= urgent_q;
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_forced
    logic spend;
    int   spent;
    int   ceiling;
    int   ceiling_q;
    int   catch_up;

    assign ceiling  = ((spent == 0) || (limit[r] > ceiling_q)) ? limit[r] : ceiling_q;
    assign catch_up = ceiling - int'(urgent_pick_q) + 1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ceiling_q <= 0;
      else ceiling_q <= ceiling;
    end

    assign spend = dfi_ref_accept && ref_cmd_urgent && (ref_cmd_rank == 1'(r)) &&
        ((ref_cmd == PDM_CMD_REFPB) || (ref_cmd == PDM_CMD_REFAB)) && !fsw_pullin_req &&
        (pullin_hist_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) spent <= 0;
      else if (spend && !ref_tick[r]) spent <= spent + 1;
      else if (!spend && ref_tick[r] && (spent > 0)) spent <= spent - 1;
    end

    a_forced_refresh_count :
    assert property (@(posedge clk) disable iff (!armed) spend |-> spent < catch_up);
  end

  // ===========================================================================
  // Refresh burst
  // ===========================================================================
  // At most PDM_BURST_LIMIT per-bank refreshes of a rank, a REFAB counting
  // eight, in any window of PDM_BURST_STEPS steps. A step is TREFI + 1 cycles
  // of the set point whose clock runs, the requested one from its ready to
  // the timing load, and window time stands still from the acknowledge to the
  // ready. Time is kept in units of 2^-32 of a step, rounded down per cycle,
  // so the window seen here is never shorter than the specified one.
  localparam longint BURST_UNIT = 64'd1 << 32;
  localparam longint BURST_SPAN = BURST_UNIT * PDM_BURST_STEPS;

  logic   burst_window_q;
  logic   burst_clock_new_q;
  logic   burst_clock_new;
  longint burst_time_q;
  longint burst_cycles;

  assign burst_clock_new = burst_clock_new_q || (burst_window_q && !fsw_freq_window);
  assign burst_cycles = {48'd0, burst_clock_new ? cfg_tgt_trefi : ref_trefi} + 64'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_window_q    <= 1'b0;
      burst_clock_new_q <= 1'b0;
      burst_time_q      <= '0;
    end else begin
      burst_window_q <= fsw_freq_window;
      if (fsw_tim_load) burst_clock_new_q <= 1'b0;
      else if (burst_window_q && !fsw_freq_window) burst_clock_new_q <= 1'b1;
      if (!fsw_freq_window) burst_time_q <= burst_time_q + BURST_UNIT / burst_cycles;
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_burst
    longint stamp  [$];
    int     weight [$];
    int     total;
    logic   refresh;

    assign refresh = dfi_acc_valid && (dfi_acc_rank == 1'(r)) &&
        ((dfi_acc_cmd == PDM_CMD_REFPB) || (dfi_acc_cmd == PDM_CMD_REFAB));

    // A DRAM reset clears the device's count.
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n || fsw_init_busy) begin
        stamp.delete();
        weight.delete();
        total = 0;
      end else begin
        if (refresh) begin
          stamp.push_back(burst_time_q);
          weight.push_back((dfi_acc_cmd == PDM_CMD_REFAB) ? PDM_NUM_BANKS : 1);
          total = total + weight[$];
        end
        while ((stamp.size() != 0) && (stamp[0] <= burst_time_q - BURST_SPAN)) begin
          total = total - weight[0];
          void'(stamp.pop_front());
          void'(weight.pop_front());
        end
      end
    end

    a_refresh_burst :
    assert property (@(posedge clk) disable iff (!armed) total <= PDM_BURST_LIMIT);
  end

  // ===========================================================================
  // Yield to a waiting head
  // ===========================================================================
  // From the second cycle of a wait of the head on a rank, the rank holds no
  // bank unless its debt forced refresh in the cycle before. One wait sees at
  // most one REFPB or REFAB of the rank that is not forced, picked before the
  // yield registers, and none from its fourth cycle on.
  for (genvar r = 0; r < 2; r++) begin : g_yield
    logic       waits;
    logic       unforced;
    logic [1:0] unforced_count;
    logic [1:0] wait_run;
    logic       waits_q;
    logic       urgent_q;

    assign waits = head_valid && (head_rank == 1'(r));
    assign unforced = dfi_ref_accept && !ref_cmd_urgent && (ref_cmd_rank == 1'(r)) &&
        ((ref_cmd == PDM_CMD_REFPB) || (ref_cmd == PDM_CMD_REFAB));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) unforced_count <= '0;
      else if (!waits) unforced_count <= '0;
      else if (unforced && (unforced_count != 2'd3)) unforced_count <= unforced_count + 2'd1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_run <= '0;
      else if (!waits) wait_run <= '0;
      else if (wait_run != 2'd3) wait_run <= wait_run + 2'd1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waits_q  <= 1'b0;
        urgent_q <= 1'b0;
      end else begin
        waits_q  <= waits;
        urgent_q <= rank_urgent[r];
      end
    end

    a_yield_block :
    assert property (@(posedge clk) disable iff (!armed)
        waits && waits_q && !urgent_q |-> ref_block[8*r+:8] == '0);

    a_yield_once :
    assert property (@(posedge clk) disable iff (!armed)
        waits && unforced |-> unforced_count == '0);

    a_yield_late :
    assert property (@(posedge clk) disable iff (!armed) waits && unforced |-> wait_run != 2'd3);
  end


  // ===========================================================================
  // ACT hold level
  // ===========================================================================
  // The ACT hold compares the present debt with the URGENT value of the cycle
  // before. rank_debt is the engine's own debt register, biased by 16.
  localparam int DEBT_BIAS = 16;

  for (genvar r = 0; r < 2; r++) begin : g_hold_level
    int   debt_now;
    logic level_past;
    logic level_now;

    assign debt_now   = int'(rank_debt[8*r+:8]) - DEBT_BIAS;
    assign level_past = (debt_now > 0) && (debt_now >= int'(urgent_q));
    assign level_now  = (debt_now > 0) && (debt_now >= int'(cfg_urgent));

    a_act_hold_level :
    assert property (@(posedge clk) disable iff (!armed)
        ref_urgent[r] == (rank_running[r] && !fsw_ref_hold && level_past));

    // The registered compare equals the compare of the present debt
    a_act_hold_lemma :
    assert property (@(posedge clk) disable iff (!armed)
        (cfg_urgent == urgent_q) |-> (rank_hold_level[r] == level_now));
  end

  // ===========================================================================
  // Burst credit
  // ===========================================================================
  // The credit is modelled from the accepts and the engine's step pulse, and
  // compared with the engine's register. The floor of -256 only guards the
  // sign of the register.
  localparam int CREDIT_FLOOR = -256;

  for (genvar r = 0; r < 2; r++) begin : g_credit
    int credit;
    int credit_next;
    int weight;
    int engine_credit;

    assign weight = !(dfi_acc_valid && (dfi_acc_rank == 1'(r))) ? 0 :
        (dfi_acc_cmd == PDM_CMD_REFAB) ? PDM_NUM_BANKS : (dfi_acc_cmd == PDM_CMD_REFPB) ? 1 : 0;

    always_comb begin
      credit_next = (credit < CREDIT_FLOOR + PDM_NUM_BANKS) ? CREDIT_FLOOR : credit - weight;
      if (burst_step) begin
        credit_next = (credit_next >= PDM_BURST_CREDIT - PDM_BURST_GAIN) ? PDM_BURST_CREDIT :
            credit_next + PDM_BURST_GAIN;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) credit <= PDM_BURST_CREDIT;
      else if (fsw_init_busy) credit <= PDM_BURST_CREDIT;
      else credit <= credit_next;
    end

    assign engine_credit = int'($signed(rank_credit[10*r+:10]));

    a_burst_credit :
    assert property (@(posedge clk) disable iff (!armed) engine_credit == credit);
  end

  // ===========================================================================
  // ACT hold step
  // ===========================================================================
  // Under the ACT hold, the cycles in which the engine alone owes the rank its
  // refresh command are at most HOLD_ENGINE between the hold's rise, the
  // rank's last REFPB or REFAB, or the last accept that masks its refresh,
  // and the next such command. A cycle is owed when traffic has run without a
  // hold-off for three cycles, every held bank is closed with its REFPB
  // permit up (the REFAB permit too when every bank is held), and no masking
  // command of the rank was accepted in the cycle or the one before. A masking
  // accept drops a pick already made, so the count starts again there. A rank
  // in write leveling owes nothing, because it takes no refresh until its
  // exit MRW, which restarts the count.
  //
  // A cycle in which the burst credit, less the refreshes of the rank in the
  // pick, does not cover the weight of the held refresh is not owed either.
  // Refresh then waits for the next step at any debt, so a forced refresh
  // waits as well. This happens under the hold after a REF_CFG write lowers
  // URGENT well below the debt, or after a hold-off, at an all-bank set point.
  localparam logic [5:0] HOLD_ENGINE = 6'd3;

  logic [2:0] run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= '0;
    else run_q <= {run_q[1:0], (fsw_traffic_en || fsw_dqt_busy) && !fsw_ref_hold};
  end

  wire running = (fsw_traffic_en || fsw_dqt_busy) && !fsw_ref_hold && (&run_q[1:0]);

  for (genvar r = 0; r < 2; r++) begin : g_hold_step
    logic [7:0] touched;
    logic       masked_wide;
    logic       masked_any;
    logic       owed;
    logic       withheld;
    logic       refreshed;
    logic       restarted;
    logic [5:0] engine_count;
    wire  [7:0] held = ref_block[8*r+:8];
    wire  [7:0] ready = tim_refpb_ready[8*r+:8] & ~tim_bank_open[8*r+:8];

    always_comb begin
      touched = '0;
      if (dfi_acc_valid && (dfi_acc_rank == r)) touched[dfi_acc_bank] = 1'b1;
      if (hist_valid_q[1] && (hist_rank_q[1] == r)) touched[hist_bank_q[1]] = 1'b1;
    end

    assign masked_wide = (dfi_acc_valid && (dfi_acc_rank == r) && acc_wide) ||
        (hist_valid_q[1] && (hist_rank_q[1] == r) && hist_wide_q[1]);
    assign masked_any = (dfi_acc_valid && (dfi_acc_rank == r)) ||
        (hist_valid_q[1] && (hist_rank_q[1] == r));
    assign withheld = !burst_free && ((g_credit[r].credit - int'(burst_pending[8*r+:8])) <
                                      ((held == 8'hFF) ? PDM_NUM_BANKS : 1));
    assign owed = ref_urgent[r] && running && !lev_rank[r] && !withheld && (held != '0) &&
        ((held & ~(ready & ~touched)) == '0) &&
        ((held == 8'hFF) ? (tim_refab_ready[r] && !masked_any) : !masked_wide);
    assign restarted = dfi_acc_valid && (dfi_acc_rank == r) && (acc_wide || (held == 8'hFF));
    assign refreshed = dfi_acc_valid && (dfi_acc_rank == r) &&
        ((dfi_acc_cmd == PDM_CMD_REFPB) || (dfi_acc_cmd == PDM_CMD_REFAB));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) engine_count <= '0;
      else if (!ref_urgent[r] || refreshed || restarted) engine_count <= '0;
      else if (owed && (engine_count != '1)) engine_count <= engine_count + 6'd1;
    end

    a_hold_engine_step :
    assert property (@(posedge clk) disable iff (!armed) engine_count <= HOLD_ENGINE);
  end

  // ===========================================================================
  // Burst credit wait
  // ===========================================================================
  // The credit is taken only by accepted refreshes, and an accept of the rank
  // ends a wait on the credit, so during the wait every step adds
  // PDM_BURST_GAIN up to PDM_BURST_CREDIT. No refresh of the rank enters the
  // pick while it waits, so the pick holds none of its refreshes from the
  // third cycle of the wait on. A held refresh of weight W is then owed again
  // once the credit covers W, and from a credit C at its start the wait spans
  // at most (W - C) / PDM_BURST_GAIN steps, rounded up. The wait is measured
  // on the step time of the burst window check, not on the engine's step
  // pulse, and four cycles cover the pulse and the credit register.
  //
  // While the credit is consulted, a refresh enters the pick only if the
  // credit less the pick's weight covers it, so that difference stays at zero
  // or more once it has been there. A wait that starts so spans at most two
  // steps for a REFAB and one for a REFPB. The credit can start lower only
  // after a time in which it was not consulted.
  for (genvar r = 0; r < 2; r++) begin : g_credit_wait
    logic         waiting;
    logic         wait_q;
    logic   [1:0] cycles_q;
    logic         sound_q;
    int           pending;
    int           left;
    int           weight;
    int           start_credit;
    int           start_q;
    int           steps_q;
    int           steps;
    int           need;
    longint       start_time_q;
    longint       span;

    assign pending = int'(burst_pending[8*r+:8]);
    assign left = g_credit[r].credit - pending;
    assign weight = (ref_block[8*r+:8] == 8'hFF) ? PDM_NUM_BANKS : 1;
    assign waiting = ref_urgent[r] && g_hold_step[r].withheld && !g_hold_step[r].refreshed;
    assign start_credit = (g_credit[r].credit < CREDIT_FLOOR + PDM_NUM_BANKS) ? CREDIT_FLOOR :
        g_credit[r].credit;
    assign steps = wait_q ? steps_q : 0;

    // Steps the credit needs from the start of the wait
    always_comb begin
      need = 0;
      for (int n = 0; n < 64; n++) begin
        if (start_q + PDM_BURST_GAIN * n < weight) need = n + 1;
      end
    end

    assign span = longint'(need) * BURST_UNIT + 4 * (BURST_UNIT / burst_cycles);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q       <= 1'b0;
        cycles_q     <= '0;
        start_q      <= 0;
        start_time_q <= '0;
        steps_q      <= 0;
      end else if (!waiting) begin
        wait_q   <= 1'b0;
        cycles_q <= '0;
        steps_q  <= 0;
      end else begin
        wait_q  <= 1'b1;
        steps_q <= steps + int'(burst_step);
        if (!wait_q) begin
          start_q      <= start_credit;
          start_time_q <= burst_time_q;
        end
        if (cycles_q != 2'd3) cycles_q <= cycles_q + 2'd1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) sound_q <= 1'b1;
      else if (burst_free) sound_q <= 1'b0;
      else if (left >= 0) sound_q <= 1'b1;
    end

    a_burst_credit_drain :
    assert property (@(posedge clk) disable iff (!armed)
        waiting && (cycles_q >= 2'd2) |-> (pending == 0));

    a_burst_credit_wait :
    assert property (@(posedge clk) disable iff (!armed)
        wait_q && waiting |-> (burst_time_q - start_time_q) <= span);

    a_burst_credit_left :
    assert property (@(posedge clk) disable iff (!armed) sound_q && !burst_free |-> left >= 0);
  end

  // ===========================================================================
  // MRR and ZQ commands per interval
  // ===========================================================================
  // A rank's MRR needs an MR4 due since its last MRR, its ZQSTART a ZQ due
  // not yet spent, and its ZQLATCH a ZQSTART since its last ZQLATCH. Two ZQ
  // dues can wait at once, one taken and one pending.
  for (genvar r = 0; r < 2; r++) begin : g_maint_count
    wire       own = dfi_ref_accept && (ref_cmd_rank == r);
    wire       mrr = own && (ref_cmd == PDM_CMD_MRR);
    wire       zq_start = own && (ref_cmd == PDM_CMD_ZQSTART);
    wire       zq_latch = own && (ref_cmd == PDM_CMD_ZQLATCH);
    logic       mrr_owed;
    logic [1:0] start_owed;
    logic       latch_owed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mrr_owed   <= 1'b0;
        start_owed <= '0;
        latch_owed <= 1'b0;
      end else begin
        if (maint_mr4_due) mrr_owed <= 1'b1;
        else if (mrr) mrr_owed <= 1'b0;
        if (maint_zq_due[r] && !zq_start && (start_owed != 2'd3)) start_owed <= start_owed + 2'd1;
        else if (!maint_zq_due[r] && zq_start && (start_owed != 2'd0))
          start_owed <= start_owed - 2'd1;
        if (zq_start) latch_owed <= 1'b1;
        else if (zq_latch) latch_owed <= 1'b0;
      end
    end

    a_maint_mrr_due :
    assert property (@(posedge clk) disable iff (!armed) mrr |-> mrr_owed);

    a_maint_zqstart_due :
    assert property (@(posedge clk) disable iff (!armed) zq_start |-> start_owed != 2'd0);

    a_maint_zqlatch_start :
    assert property (@(posedge clk) disable iff (!armed) zq_latch |-> latch_owed);
  end

endmodule

bind pdm_refresh pdm_refresh_checker u_pdm_refresh_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .fsw_traffic_en (fsw_traffic_en),
    .fsw_dqt_busy   (fsw_dqt_busy),
    .fsw_init_busy  (fsw_init_busy),
    .dqt_lev_hold   (dqt_lev_hold),
    .fsw_pullin_req (fsw_pullin_req),
    .fsw_ref_hold   (fsw_ref_hold),
    .fsw_freq_window(fsw_freq_window),
    .fsw_tim_load   (fsw_tim_load),
    .ref_trefi      (ref_trefi_q),
    .cfg_tgt_trefi  (cfg_tgt_trefi),
    .fsw_seq_valid  (fsw_seq_valid),
    .fsw_seq_cmd    (fsw_seq_cmd),
    .fsw_seq_rank   (fsw_seq_rank),
    .fsw_seq_mrf    (fsw_seq_mrf),
    .fsw_seq_mrv    (fsw_seq_mrv),
    .cfg_two_ranks  (cfg_two_ranks),
    .cfg_ref_en     (cfg_ref_en),
    .cfg_mr4_en     (cfg_mr4_en),
    .cfg_zq_en      (cfg_zq_en),
    .cfg_postpone   (cfg_postpone),
    .cfg_urgent     (cfg_urgent),
    .ref_all_bank   (ref_all_bank_q),
    .sched_head_valid(sched_head_valid),
    .sched_head_rank(sched_head_rank),
    .rank_yield     (rank_yield),
    .tim_refpb_ready(tim_refpb_ready),
    .tim_refab_ready(tim_refab_ready),
    .tim_prea_ready (tim_prea_ready),
    .tim_mr_ready   (tim_mr_ready),
    .tim_mrr_ready  (tim_mrr_ready),
    .tim_zql_ready  (tim_zql_ready),
    .dfi_acc_valid  (dfi_acc_valid),
    .dfi_acc_cmd    (dfi_acc_cmd),
    .dfi_acc_rank   (dfi_acc_rank),
    .dfi_acc_bank   (dfi_acc_bank),
    .dfi_ref_accept (dfi_ref_accept),
    .dfi_mrr_valid  (dfi_mrr_valid),
    .ref_cmd_valid  (ref_cmd_valid),
    .ref_cmd_urgent (ref_cmd_urgent),
    .ref_cmd        (ref_cmd),
    .ref_cmd_rank   (ref_cmd_rank),
    .ref_cmd_bank   (ref_cmd_bank),
    .ref_cmd_mrf    (ref_cmd_mrf),
    .ref_cmd_mrv    (ref_cmd_mrv),
    .ref_seq_accept (ref_seq_accept),
    .ref_quiet      (ref_quiet),
    .ref_block      (ref_block),
    .ref_debt       (ref_debt),
    .cfg_cat_margin (cfg_cat_margin),
    .ref_margin_ok  (ref_margin_ok),
    .ref_tick       ({g_rank[1].u_rank.tick, g_rank[0].u_rank.tick}),
    .head_valid     (sched_head_valid),
    .head_rank      (sched_head_rank),
    .rank_urgent    ({g_rank[1].u_rank.rank_urgent_s0, g_rank[0].u_rank.rank_urgent_s0}),
    .tim_bank_open  (tim_bank_open),
    .ref_urgent     (ref_urgent),
    .rank_running   ({g_rank[1].u_rank.rank_running, g_rank[0].u_rank.rank_running}),
    .rank_debt      ({g_rank[1].u_rank.debt_q, g_rank[0].u_rank.debt_q}),
    .rank_hold_level({g_rank[1].u_rank.hold_level_q, g_rank[0].u_rank.hold_level_q}),
    .burst_step     (ref_step_q),
    .burst_free     (ref_burst_free),
    .burst_pending  (ref_burst_pending),
    .rank_credit    ({g_rank[1].u_rank.credit_q, g_rank[0].u_rank.credit_q}),
    .maint_mr4_due  (u_maint.mr4_due),
    .maint_zq_due   (u_maint.zq_due)
);
