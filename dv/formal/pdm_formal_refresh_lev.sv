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
  // windows are off, and every bank stays closed. REF_CFG, the training
  // margin and the refresh mode are taken in the first cycle and then held
  // by registers.
  wire       first_q;
  wire       load;
  wire [6:0] cfg_postpone;
  wire [6:0] cfg_urgent;
  wire       cfg_ref_all_bank;
  reg  [6:0] margin_q;
  wire [6:0] cfg_margin = first_q ? cfg_margin_in : margin_q;

  pdm_formal_refresh_setup #(
      .TREFI_MIN   (TREFI_MIN),
      .TREFI_MAX   (TREFI_MAX),
      .POSTPONE_MAX(POSTPONE_MAX),
      .MODE        (0),
      .HELD        (1)
  ) u_setup (
      .clk                (clk),
      .rst_n              (rst_n),
      .run_en             (fsw_dqt_busy),
      .cfg_trefi          (cfg_trefi),
      .cfg_postpone_in    (cfg_postpone_in),
      .cfg_urgent_in      (cfg_urgent_in),
      .cfg_ref_all_bank_in(cfg_ref_all_bank_in),
      .first_q            (first_q),
      .started_q          (),
      .load               (load),
      .cfg_postpone       (cfg_postpone),
      .cfg_urgent         (cfg_urgent),
      .cfg_ref_all_bank   (cfg_ref_all_bank)
  );

  always @(posedge clk) begin
    margin_q <= cfg_margin;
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
  wire [1:0] lev_q;
  wire       pending_q;
  wire       dqt_busy_q;
  wire       lev_entry;
  wire       lev_exit;
  wire [1:0] lev_hold;
  wire [1:0] lev_rank;
  reg        margin_ok_q;

  pdm_formal_refresh_trainer u_trainer (
      .clk         (clk),
      .rst_n       (rst_n),
      .fsw_dqt_busy(fsw_dqt_busy),
      .dqt_valid   (dqt_valid),
      .dqt_mpc     (dqt_mpc),
      .dqt_rank    (dqt_rank),
      .dqt_enter   (dqt_enter),
      .acc_valid   (acc_valid),
      .ref_pending (ref_pending),
      .lev_q       (lev_q),
      .pending_q   (pending_q),
      .dqt_busy_q  (dqt_busy_q),
      .lev_entry   (lev_entry),
      .lev_exit    (lev_exit),
      .lev_hold    (lev_hold),
      .lev_rank    (lev_rank)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_ok_q <= 1'b0;
    end else begin
      margin_ok_q <= ref_margin_ok;
    end
  end

  always @(*) begin
    // The exit MRW may leave with refresh pending only while the margin is
    // out
    if (lev_exit) begin
      assume (!pending_q || !margin_ok_q);
    end

    // "A tap, which begins with its LEV_SETTLE wait, is started only while
    // ref_margin_ok is high." The entry starts the first tap of a session.
    if (lev_entry) begin
      assume (margin_ok_q);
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
  genvar q;
  generate
    for (q = 0; q < 2; q = q + 1) begin : g_permit
      wire [2:0] quiet_q;

      pdm_formal_refresh_quiet u_quiet (
          .clk    (clk),
          .rst_n  (rst_n),
          .touched(acc_valid && (acc_rank == q)),
          .quiet_q(quiet_q)
      );

      always @(*) begin
        if (quiet_q >= T_PERMIT) begin
          assume ((tim_refpb_ready[8*q+:8] == 8'hFF) && tim_refab_ready[q]);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire [15:0] ref_block;
  wire [ 1:0] ref_urgent;

  pdm_formal_refresh_unit u_unit (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_traffic_en  (1'b0),
      .fsw_dqt_busy    (fsw_dqt_busy),
      .dqt_lev_hold    (lev_hold),
      .fsw_tim_load    (load),
      .fsw_ref_hold    (1'b0),
      .cfg_two_ranks   (1'b1),
      .cfg_ref_en      (1'b1),
      .cfg_mr4_en      (1'b0),
      .cfg_zq_en       (1'b0),
      .cfg_trefi       (cfg_trefi),
      .cfg_ref_all_bank(cfg_ref_all_bank),
      .cfg_mr4_interval(24'd0),
      .cfg_zq_interval (24'd0),
      .cfg_postpone    (cfg_postpone),
      .cfg_urgent      (cfg_urgent),
      .cfg_cat_margin  (cfg_margin),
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
      .ref_margin_ok   (ref_margin_ok),
      .ref_cmd_valid   (ref_cmd_valid),
      .ref_cmd_urgent  (ref_cmd_urgent),
      .ref_cmd         (ref_cmd),
      .ref_cmd_rank    (ref_cmd_rank),
      .ref_cmd_bank    (ref_cmd_bank),
      .ref_block       (ref_block),
      .ref_urgent      (ref_urgent),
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

  assign debt[0] = u_unit.u_refresh.g_rank[0].u_rank.debt_q;
  assign debt[1] = u_unit.u_refresh.g_rank[1].u_rank.debt_q;

  wire [1:0] tick = {
    u_unit.u_refresh.g_rank[1].u_rank.tick, u_unit.u_refresh.g_rank[0].u_rank.tick
  };

  // Refresh has run for two cycles, and a rank in leveling owes nothing
  reg [1:0] run_q;
  wire running = fsw_dqt_busy && (&run_q);
  wire acc_wide;
  wire acc_valid_q;
  wire acc_rank_q;
  wire [2:0] acc_bank_q;
  wire acc_wide_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 2'b00;
    end else begin
      run_q <= {run_q[0], fsw_dqt_busy};
    end
  end

  pdm_formal_refresh_last u_last (
      .clk        (clk),
      .rst_n      (rst_n),
      .acc_valid  (acc_valid),
      .acc_cmd    (acc_cmd),
      .acc_rank   (acc_rank),
      .acc_bank   (acc_bank),
      .acc_wide   (acc_wide),
      .acc_valid_q(acc_valid_q),
      .acc_rank_q (acc_rank_q),
      .acc_bank_q (acc_bank_q),
      .acc_wide_q (acc_wide_q)
  );

  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_rank
      wire [7:0] held = ref_block[8*r+:8];
      wire acc_now = acc_valid && (acc_rank == r);
      wire acc_last = acc_valid_q && (acc_rank_q == r);
      wire exempt = (EXEMPT != 0) && lev_rank[r];
      wire refreshed = acc_now && ((acc_cmd == PDM_CMD_REFPB) || (acc_cmd == PDM_CMD_REFAB));
      wire [2:0] engine_q;

      pdm_formal_refresh_engine u_engine (
          .clk         (clk),
          .rst_n       (rst_n),
          .engine_run  (ref_urgent[r] && running && !exempt),
          .engine_clear(!ref_urgent[r] || refreshed),
          .acc_now     (acc_now),
          .acc_last    (acc_last),
          .acc_bank    (acc_bank),
          .acc_bank_q  (acc_bank_q),
          .acc_wide    (acc_wide),
          .acc_wide_q  (acc_wide_q),
          .held        (held),
          .ready       (tim_refpb_ready[8*r+:8]),
          .refab_ready (tim_refab_ready[r]),
          .engine_q    (engine_q)
      );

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
