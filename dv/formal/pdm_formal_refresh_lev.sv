// =============================================================================
// pdm_formal_refresh_lev.sv : refresh beside write leveling proof
// =============================================================================

module pdm_formal_refresh_lev #(
    parameter integer TREFI_MIN = 24,
    parameter integer TREFI_MAX = 24,
    parameter integer POSTPONE_MAX = 15,
    parameter integer T_PERMIT = 2,
    parameter integer DEBT = 1,
    parameter integer EXEMPT = 1,
    parameter integer COVERS = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        fsw_dqt_busy,
    input wire [15:0] cfg_trefi,
    input wire [ 6:0] cfg_postpone_in,
    input wire [ 6:0] cfg_urgent_in,
    input wire [ 6:0] cfg_margin_in,
    input wire        cfg_ref_all_bank_in,
    input wire [15:0] tim_refpb_ready,
    input wire [ 1:0] tim_refab_ready,
    input wire        dqt_valid,
    input wire        dqt_mpc,
    input wire        dqt_rank,
    input wire        dqt_enter
);

  `include "pdm_defs.vh"

  localparam integer DEBT_W = PDM_DEBT_W + 1;
  localparam [DEBT_W-1:0] DEBT_ZERO = 16;
  localparam integer HOLD_ENGINE = 3;

  // Cycles from the exit MRW to the latest cycle in which the rank's first
  // refresh can reach the command port, max(4, tMRD) + 1 in the
  // specification. The permits below rise by T_PERMIT + 1 cycles after the
  // exit, as a tMRD of T_PERMIT + 3 would raise them.
  localparam integer PERMIT_PORT = T_PERMIT + 3;
  localparam integer PORT_CYCLES = (PERMIT_PORT > 4) ? PERMIT_PORT : 4;
  localparam integer EXIT_CYCLES = PORT_CYCLES + 1;

  // ===========================================================================
  // Reset, one set-point load, then DQ training
  // ===========================================================================
  // Both ranks are in use and traffic stays off, because DQ training stops
  // it. MR4 polling, ZQ calibration, pull-in, the hold-off and frequency
  // windows are off, and every bank stays closed.
  reg first_q = 1'b1;
  reg started_q;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  wire load = !first_q && !started_q;

  always @(*) begin
    assume (rst_n == !first_q);
    if (load) begin
      assume ((cfg_trefi >= TREFI_MIN) && (cfg_trefi <= TREFI_MAX));
      assume (!fsw_dqt_busy);
    end
  end

  // REF_CFG, the training margin and the refresh mode are taken in the first
  // cycle and then held by registers
  reg  [6:0] postpone_q;
  reg  [6:0] urgent_q;
  reg  [6:0] margin_q;
  reg        all_bank_q;
  wire [6:0] cfg_postpone = first_q ? cfg_postpone_in : postpone_q;
  wire [6:0] cfg_urgent = first_q ? cfg_urgent_in : urgent_q;
  wire [6:0] cfg_margin = first_q ? cfg_margin_in : margin_q;
  wire       cfg_ref_all_bank = first_q ? cfg_ref_all_bank_in : all_bank_q;

  always @(posedge clk) begin
    postpone_q <= cfg_postpone;
    urgent_q   <= cfg_urgent;
    margin_q   <= cfg_margin;
    all_bank_q <= cfg_ref_all_bank;
  end

  always @(*) begin
    assume (cfg_postpone <= POSTPONE_MAX);
    assume ({1'b0, cfg_urgent} + 8'd8 <= {1'b0, cfg_postpone});
  end

  // ===========================================================================
  // Command slot
  // ===========================================================================
  // The trainer's commands take the sequencer path, which goes ahead of
  // refresh, and a refresh command is accepted in any other cycle.
  wire       ref_cmd_valid;
  wire       ref_cmd_urgent;
  wire [3:0] ref_cmd;
  wire       ref_cmd_rank;
  wire [2:0] ref_cmd_bank;
  wire       ref_pending;
  wire       ref_margin_ok;
  wire       dqt_taken = dqt_valid;
  wire       ref_accept = ref_cmd_valid && !dqt_taken;
  wire       acc_valid = ref_accept || dqt_taken;
  wire [3:0] acc_cmd = ref_accept ? ref_cmd : dqt_mpc ? PDM_CMD_MPC : PDM_CMD_MRW;
  wire       acc_rank = ref_accept ? ref_cmd_rank : dqt_rank;
  wire [2:0] acc_bank = ref_accept ? ref_cmd_bank : 3'd0;

  // ===========================================================================
  // Trainer
  // ===========================================================================
  // A rank is in leveling from the cycle of its entry MRW to the cycle of its
  // exit MRW, as dqt_lev_hold marks it.
  reg  [1:0] lev_q;
  reg  [2:0] acc_hist_q;
  reg        pending_q;
  reg        margin_ok_q;
  reg        dqt_busy_q;
  wire       dqt_mrw = dqt_taken && !dqt_mpc;
  wire       lev_entry = dqt_mrw && dqt_enter;
  wire       lev_exit = dqt_mrw && !dqt_enter && lev_q[dqt_rank];
  wire [1:0] lev_hold = lev_q | ({1'b0, lev_entry} << dqt_rank);
  wire [1:0] lev_rank = lev_hold & {2{fsw_dqt_busy}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_q       <= 2'b00;
      acc_hist_q  <= 3'd0;
      pending_q   <= 1'b0;
      margin_ok_q <= 1'b0;
      dqt_busy_q  <= 1'b0;
    end else begin
      if (lev_entry) begin
        lev_q[dqt_rank] <= 1'b1;
      end else if (lev_exit) begin
        lev_q[dqt_rank] <= 1'b0;
      end
      acc_hist_q  <= {acc_hist_q[1:0], acc_valid};
      pending_q   <= ref_pending;
      margin_ok_q <= ref_margin_ok;
      dqt_busy_q  <= fsw_dqt_busy;
    end
  end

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
    // leaves leveling in a cycle in which ref_margin_ok is low."
    if (dqt_valid && !lev_exit) begin
      assume (!pending_q);
    end
    if (lev_exit) begin
      assume (!pending_q || !margin_ok_q);
    end

    // "A tap, which begins with its LEV_SETTLE wait, is started only while
    // ref_margin_ok is high." The entry starts the first tap of a session.
    if (lev_entry) begin
      assume (margin_ok_q);
    end

    // "While a rank is in leveling, the device accepts no command to it except
    // the MRW that leaves leveling." One rank is trained at a time.
    if (dqt_valid && (lev_q != 2'b00)) begin
      assume (dqt_mrw && !dqt_enter && lev_q[dqt_rank]);
    end

    // "When a training ends, refresh is paid down and quiesced as in step 2
    // of a switch before the timing load that ends the training." The
    // paydown and the hold-off are left out, so the training, once started,
    // does not end. No initialization cuts it.
    if (dqt_busy_q) begin
      assume (fsw_dqt_busy);
    end
  end

  // ===========================================================================
  // Refresh permits
  // ===========================================================================
  // Every bank is closed. The REFPB permits and the REFAB permit of a rank
  // are up once T_PERMIT cycles have passed since its last command. Counted
  // per rank rather than per bank, a permit may rise later than the device
  // allows, never earlier.
  reg [2:0] quiet_q[0:1];

  genvar q;
  generate
    for (q = 0; q < 2; q = q + 1) begin : g_permit
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          quiet_q[q] <= 3'd0;
        end else if (acc_valid && (acc_rank == q)) begin
          quiet_q[q] <= 3'd0;
        end else if (quiet_q[q] != 3'd7) begin
          quiet_q[q] <= quiet_q[q] + 3'd1;
        end
      end

      always @(*) begin
        if (quiet_q[q] >= T_PERMIT) begin
          assume ((tim_refpb_ready[8*q+:8] == 8'hFF) && tim_refab_ready[q]);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire        ref_pullin_done;
  wire        ref_seq_accept;
  wire        ref_quiet;
  wire [ 3:0] ref_cmd_mrf;
  wire [ 7:0] ref_cmd_mrv;
  wire [15:0] ref_block;
  wire [ 1:0] ref_urgent;
  wire        ref_derate;
  wire [ 5:0] ref_rank_rate;
  wire        ref_rate_change;
  wire [15:0] ref_debt;

  pdm_refresh u_refresh (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_traffic_en  (1'b0),
      .fsw_dqt_busy    (fsw_dqt_busy),
      .fsw_init_busy   (1'b0),
      .dqt_lev_hold    (lev_hold),
      .fsw_tim_load    (load),
      .fsw_pullin_req  (1'b0),
      .ref_pullin_done (ref_pullin_done),
      .fsw_ref_hold    (1'b0),
      .fsw_freq_window (1'b0),
      .fsw_seq_valid   (1'b0),
      .fsw_seq_cmd     (PDM_CMD_NOP),
      .fsw_seq_rank    (1'b0),
      .fsw_seq_mrf     (4'd0),
      .fsw_seq_mrv     (8'd0),
      .ref_seq_accept  (ref_seq_accept),
      .ref_quiet       (ref_quiet),
      .cfg_two_ranks   (1'b1),
      .cfg_ref_en      (1'b1),
      .cfg_mr4_en      (1'b0),
      .cfg_zq_en       (1'b0),
      .cfg_trefi       (cfg_trefi),
      .cfg_ref_all_bank(cfg_ref_all_bank),
      .cfg_tgt_trefi   (cfg_trefi),
      .cfg_mr4_interval(24'd0),
      .cfg_zq_interval (24'd0),
      .cfg_postpone    (cfg_postpone),
      .cfg_urgent      (cfg_urgent),
      .cfg_cat_margin  (cfg_margin),
      .ref_margin_ok   (ref_margin_ok),
      .tim_refpb_ready (tim_refpb_ready),
      .tim_refab_ready (tim_refab_ready),
      .tim_prea_ready  (2'b00),
      .tim_mr_ready    (2'b00),
      .tim_mrr_ready   (2'b00),
      .tim_zql_ready   (2'b00),
      .tim_bank_open   (16'd0),
      .sched_bank_busy (16'd0),
      .sched_head_valid(1'b0),
      .sched_head_rank (1'b0),
      .dfi_acc_valid   (acc_valid),
      .dfi_acc_cmd     (acc_cmd),
      .dfi_acc_rank    (acc_rank),
      .dfi_acc_bank    (acc_bank),
      .dfi_ref_accept  (ref_accept),
      .dfi_mrr_valid   (1'b0),
      .dfi_mrr_value   (8'd0),
      .ref_cmd_valid   (ref_cmd_valid),
      .ref_cmd_urgent  (ref_cmd_urgent),
      .ref_cmd         (ref_cmd),
      .ref_cmd_rank    (ref_cmd_rank),
      .ref_cmd_bank    (ref_cmd_bank),
      .ref_cmd_mrf     (ref_cmd_mrf),
      .ref_cmd_mrv     (ref_cmd_mrv),
      .ref_block       (ref_block),
      .ref_urgent      (ref_urgent),
      .ref_derate      (ref_derate),
      .ref_rank_rate   (ref_rank_rate),
      .ref_rate_change (ref_rate_change),
      .ref_debt        (ref_debt),
      .ref_pending     (ref_pending)
  );

  // ===========================================================================
  // Leveling rules
  // ===========================================================================
  // A rank in leveling is presented no command of the refresh engine, and
  // takes nothing but MRW.
  always @(*) begin
    if (!first_q) begin
      a_lev_no_refresh : assert (!ref_cmd_valid || !lev_rank[ref_cmd_rank]);
      a_lev_only_mrw : assert (!acc_valid || !lev_rank[acc_rank] || (acc_cmd == PDM_CMD_MRW));
    end
  end

  // ===========================================================================
  // Debt limit and engine share
  // ===========================================================================
  wire [DEBT_W-1:0] postpone_level = {1'b0, cfg_postpone} + DEBT_ZERO;
  wire [DEBT_W-1:0] debt[0:1];

  assign debt[0] = u_refresh.g_rank[0].u_rank.debt_q;
  assign debt[1] = u_refresh.g_rank[1].u_rank.debt_q;

  wire [1:0] tick = {u_refresh.g_rank[1].u_rank.tick, u_refresh.g_rank[0].u_rank.tick};

  // The engine share counts as the refresh checker does. Refresh has run
  // for two cycles, and a rank in leveling owes nothing.
  reg [1:0] run_q;
  reg acc_valid_q;
  reg acc_rank_q;
  reg [2:0] acc_bank_q;
  reg acc_wide_q;
  wire running = fsw_dqt_busy && (&run_q);
  wire acc_wide = (acc_cmd != PDM_CMD_RD) && (acc_cmd != PDM_CMD_WR) && (acc_cmd != PDM_CMD_PRE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 2'b00;
      acc_valid_q <= 1'b0;
      acc_rank_q  <= 1'b0;
      acc_bank_q  <= 3'd0;
      acc_wide_q  <= 1'b0;
    end else begin
      run_q       <= {run_q[0], fsw_dqt_busy};
      acc_valid_q <= acc_valid;
      acc_rank_q  <= acc_rank;
      acc_bank_q  <= acc_bank;
      acc_wide_q  <= acc_wide;
    end
  end

  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_rank
      wire [7:0] held = ref_block[8*r+:8];
      wire [7:0] ready = tim_refpb_ready[8*r+:8];
      wire acc_now = acc_valid && (acc_rank == r);
      wire acc_last = acc_valid_q && (acc_rank_q == r);
      wire [7:0] touched = ({7'd0, acc_now} << acc_bank) | ({7'd0, acc_last} << acc_bank_q);
      wire masked_wide = (acc_now && acc_wide) || (acc_last && acc_wide_q);
      wire masked_any = acc_now || acc_last;
      wire exempt = (EXEMPT != 0) && lev_rank[r];
      wire owed = ref_urgent[r] && running && !exempt && (held != 8'd0) &&
          ((held & ~(ready & ~touched)) == 8'd0) &&
          ((held == 8'hFF) ? (tim_refab_ready[r] && !masked_any) : !masked_wide);
      wire restarted = acc_now && (acc_wide || (held == 8'hFF));
      wire refreshed = acc_now && ((acc_cmd == PDM_CMD_REFPB) || (acc_cmd == PDM_CMD_REFAB));
      reg [2:0] engine_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          engine_q <= 3'd0;
        end else if (!ref_urgent[r] || refreshed || restarted) begin
          engine_q <= 3'd0;
        end else if (owed && (engine_q != 3'd7)) begin
          engine_q <= engine_q + 3'd1;
        end
      end

      // "From its start, a tap, its exit MRW and the cycles until the rank's
      // first refresh can reach the command port must end within POSTPONE."
      // The rank stays within POSTPONE while in leveling, and the debt at the
      // exit plus the ticks of the EXIT_CYCLES cycles from it stays there too,
      // whatever refresh the rank takes meanwhile.
      reg [3:0] window_q;
      reg [DEBT_W-1:0] count_q;
      wire exit_own = lev_exit && (dqt_rank == r);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q <= 4'd0;
          count_q  <= DEBT_ZERO;
        end else if (exit_own) begin
          window_q <= EXIT_CYCLES[3:0];
          count_q  <= debt[r] + {{(DEBT_W - 1) {1'b0}}, tick[r]};
        end else if (window_q != 4'd0) begin
          window_q <= window_q - 4'd1;
          count_q  <= count_q + {{(DEBT_W - 1) {1'b0}}, tick[r]};
        end
      end

      always @(*) begin
        if (!first_q && lev_q[r]) begin
          assume (debt[r] <= postpone_level);
        end
        if (!first_q && (window_q != 4'd0)) begin
          assume (count_q <= postpone_level);
        end
      end

      // DEBT 1 asserts the debt limit and 0 takes it and asserts the engine
      // share. EXEMPT 0 counts a rank in leveling as well, which fails.
      always @(*) begin
        if (!first_q) begin
          if (DEBT != 0) begin
            a_refresh_debt_limit : assert (debt[r] <= postpone_level);
          end else begin
            assume (debt[r] <= postpone_level);
            a_refresh_hold_engine : assert (engine_q <= HOLD_ENGINE);
          end
        end
      end

      // An entry and an exit of each rank, an exit with the margin out, the
      // other rank refreshed during a session, a hold up during a session, an
      // exit whose count ends at POSTPONE, and a refresh at the engine share's
      // limit
      if (COVERS) begin : g_covers
        always @(*) begin
          if (!first_q) begin
            c_lev_entry : cover (lev_entry && (dqt_rank == r));
            c_lev_exit : cover (lev_exit && (dqt_rank == r));
            c_lev_exit_margin_out : cover (lev_exit && (dqt_rank == r) && !margin_ok_q);
            c_lev_other_refreshed : cover (lev_rank[r] && ref_accept && (ref_cmd_rank != r));
            c_lev_hold : cover (lev_rank[r] && ref_urgent[r] && (held != 8'd0));
            c_lev_exit_limit : cover ((window_q == 4'd1) && (count_q == postpone_level));
            c_lev_engine : cover (refreshed && (engine_q == HOLD_ENGINE - 1));
          end
        end
      end
    end
  endgenerate

endmodule
