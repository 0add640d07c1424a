// =============================================================================
// pdm_formal_refresh_hold.sv : refresh debt limit and ACT hold proof
// =============================================================================

module pdm_formal_refresh_hold #(
    parameter integer TREFI_MIN = 12,
    parameter integer TREFI_MAX = 15,
    parameter integer POSTPONE_MAX = 15,
    parameter integer T_CLOSE = 2,
    parameter integer T_PERMIT = 2,
    parameter integer QUIESCE = 0,
    parameter integer STEP = 0,
    parameter integer MODE = 0,
    parameter integer COVERS = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        fsw_traffic_en,
    input wire [15:0] cfg_trefi,
    input wire [ 6:0] cfg_postpone_in,
    input wire [ 6:0] cfg_urgent_in,
    input wire        cfg_ref_all_bank_in,
    input wire [15:0] tim_refpb_ready,
    input wire [ 1:0] tim_refab_ready,
    input wire [15:0] sched_bank_busy,
    input wire        sched_head_valid,
    input wire        sched_valid,
    input wire [ 3:0] sched_cmd,
    input wire [ 2:0] sched_bank,
    input wire        sched_accept
);

  `include "pdm_defs.vh"

  localparam integer DEBT_W = PDM_DEBT_W + 1;
  localparam [DEBT_W-1:0] DEBT_ZERO = 16;
  localparam integer STEP_W = 6;

  // Two held banks can be open, closed one after the other, then the permit
  // and the two pick stages to the presented command
  localparam integer STEP_LIMIT = 2 * T_CLOSE + T_PERMIT + 5;

  // ===========================================================================
  // Reset, one set-point load, then traffic
  // ===========================================================================
  // REF_CFG and the refresh mode are taken in the first cycle and then held
  // by registers
  wire       first_q;
  wire       started_q;
  wire       load;
  wire [6:0] cfg_postpone;
  wire [6:0] cfg_urgent;
  wire       cfg_ref_all_bank;

  pdm_formal_refresh_setup #(
      .TREFI_MIN   (TREFI_MIN),
      .TREFI_MAX   (TREFI_MAX),
      .POSTPONE_MAX(POSTPONE_MAX),
      .MODE        (MODE),
      .HELD        (1)
  ) u_setup (
      .clk                (clk),
      .rst_n              (rst_n),
      .run_en             (fsw_traffic_en),
      .cfg_trefi          (cfg_trefi),
      .cfg_postpone_in    (cfg_postpone_in),
      .cfg_urgent_in      (cfg_urgent_in),
      .cfg_ref_all_bank_in(cfg_ref_all_bank_in),
      .first_q            (first_q),
      .started_q          (started_q),
      .load               (load),
      .cfg_postpone       (cfg_postpone),
      .cfg_urgent         (cfg_urgent),
      .cfg_ref_all_bank   (cfg_ref_all_bank)
  );

  // ===========================================================================
  // Command slot
  // ===========================================================================
  // One rank. The scheduler opens rows in banks 0 and 1 only, so at most two
  // held banks wait for their PRE.
  wire ref_cmd_valid;
  wire ref_cmd_urgent;
  wire [3:0] ref_cmd;
  wire ref_cmd_rank;
  wire [2:0] ref_cmd_bank;
  wire ref_accept = ref_cmd_valid && (ref_cmd_urgent || !sched_valid);
  wire sched_taken = sched_valid && sched_accept && !ref_accept;
  wire acc_valid = ref_accept || sched_taken;
  wire [3:0] acc_cmd = ref_accept ? ref_cmd : sched_cmd;
  wire [2:0] acc_bank = ref_accept ? ref_cmd_bank : sched_bank;

  wire [15:0] ref_block;
  wire [1:0] ref_urgent;
  wire [7:0] held = ref_block[7:0];
  wire hold;
  reg [7:0] open_q;

  wire rank_refresh = ref_accept && ((ref_cmd == PDM_CMD_REFPB) || (ref_cmd == PDM_CMD_REFAB));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 8'd0;
    end else if (sched_taken && (sched_cmd == PDM_CMD_ACT)) begin
      open_q[sched_bank] <= 1'b1;
    end else if (sched_taken && (sched_cmd == PDM_CMD_PRE)) begin
      open_q[sched_bank] <= 1'b0;
    end
  end

  // Scheduler contract: ACT only to a closed bank of banks 0 and 1 that is
  // not held while the rank has no ACT hold, RD, WR and PRE only to an open
  // bank, and no hit on a held bank under the hold. Nothing is taken while
  // traffic is stopped.
  always @(*) begin
    assume ((sched_cmd == PDM_CMD_ACT) || (sched_cmd == PDM_CMD_RD) || (sched_cmd == PDM_CMD_WR) ||
            (sched_cmd == PDM_CMD_PRE));
    if (sched_valid && (sched_cmd == PDM_CMD_ACT)) begin
      assume ((sched_bank < 3'd2) && !open_q[sched_bank] && !held[sched_bank] && !hold);
    end
    if (sched_valid && (sched_cmd != PDM_CMD_ACT)) begin
      assume (open_q[sched_bank]);
    end
    if (sched_valid && ((sched_cmd == PDM_CMD_RD) || (sched_cmd == PDM_CMD_WR))) begin
      assume (!(held[sched_bank] && hold));
    end
    if (!fsw_traffic_en) begin
      assume (!sched_valid);
    end
  end

  // ===========================================================================
  // Counted cycles
  // ===========================================================================
  reg [1:0] traffic_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic_q <= 2'b00;
    end else begin
      traffic_q <= {traffic_q[0], fsw_traffic_en};
    end
  end

  wire counted = fsw_traffic_en && (&traffic_q);

  // Without a quiesce, traffic runs from the cycle after the load on. With
  // one, the sequencer hands the channel back before the debt passes
  // POSTPONE. A quiesce holds refresh off, as the blackout of a switch does,
  // because refresh that neither runs nor is held off stops counting.
  wire quiesce_hold = (QUIESCE != 0) && started_q && !fsw_traffic_en;

  wire [DEBT_W-1:0] postpone_level = {1'b0, cfg_postpone} + DEBT_ZERO;
  wire [DEBT_W-1:0] debt = u_unit.u_refresh.g_rank[0].u_rank.debt_q;

  // The ACT hold is taken as the compare of the present debt, which
  // refresh_level proves equal to ref_urgent[0] while URGENT is unchanged.
  // The engine's hold flop then drops out of this netlist, which PDR proves
  // far faster.
  wire [DEBT_W-1:0] hold_level = {1'b0, cfg_urgent} + DEBT_ZERO;
  assign hold = u_unit.u_refresh.g_rank[0].u_rank.rank_running && !quiesce_hold && (debt > DEBT_ZERO) &&
      (debt >= hold_level);

  always @(*) begin
    if (!first_q && !load) begin
      if (QUIESCE == 0) begin
        assume (fsw_traffic_en);
      end else if (debt >= postpone_level) begin
        assume (fsw_traffic_en);
      end
    end
  end

  // ===========================================================================
  // Held bank closed within T_CLOSE
  // ===========================================================================
  // Under the ACT hold, a held open bank gets its PRE within T_CLOSE counted
  // cycles of the last such PRE or of the bank being held. This is the
  // scheduler's half of the link.
  wire       held_open = hold && |(held & open_q);
  wire       closing = sched_taken && (sched_cmd == PDM_CMD_PRE) && held[sched_bank];
  reg  [3:0] close_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= 4'd0;
    end else if (!held_open || closing) begin
      close_q <= 4'd0;
    end else if (counted && !ref_accept) begin
      close_q <= close_q + 4'd1;
    end
  end

  always @(*) begin
    if (held_open && (close_q >= T_CLOSE) && counted && !ref_accept) begin
      assume (closing);
    end
  end

  // ===========================================================================
  // Refresh permits
  // ===========================================================================
  // A permit is never up on an open bank, and is up on a closed bank once
  // T_PERMIT cycles have passed since the last command to the bank and the
  // last refresh command of the rank.
  genvar b;
  generate
    for (b = 0; b < 8; b = b + 1) begin : g_bank
      wire [2:0] quiet_q;

      pdm_formal_refresh_quiet u_quiet (
          .clk    (clk),
          .rst_n  (rst_n),
          .touched((acc_valid && (acc_bank == b)) || rank_refresh),
          .quiet_q(quiet_q)
      );

      always @(*) begin
        if (open_q[b]) begin
          assume (!tim_refpb_ready[b]);
        end else if (quiet_q >= T_PERMIT) begin
          assume (tim_refpb_ready[b]);
        end
      end
    end
  endgenerate

  wire rank_quiet = (g_bank[0].quiet_q >= T_PERMIT) && (g_bank[1].quiet_q >= T_PERMIT);

  always @(*) begin
    assume (tim_refpb_ready[15:8] == 8'd0);
    assume (tim_refab_ready[1] == 1'b0);
    if (|open_q) begin
      assume (!tim_refab_ready[0]);
    end else if (rank_quiet) begin
      assume (tim_refab_ready[0]);
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  pdm_formal_refresh_unit u_unit (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_traffic_en  (fsw_traffic_en),
      .fsw_dqt_busy    (1'b0),
      .dqt_lev_hold    (2'b00),
      .fsw_tim_load    (load),
      .fsw_ref_hold    (quiesce_hold),
      .cfg_two_ranks   (1'b0),
      .cfg_ref_en      (1'b1),
      .cfg_mr4_en      (1'b0),
      .cfg_zq_en       (1'b0),
      .cfg_trefi       (cfg_trefi),
      .cfg_ref_all_bank(cfg_ref_all_bank),
      .cfg_mr4_interval(24'd0),
      .cfg_zq_interval (24'd0),
      .cfg_postpone    (cfg_postpone),
      .cfg_urgent      (cfg_urgent),
      .cfg_cat_margin  (7'd0),
      .tim_refpb_ready (tim_refpb_ready),
      .tim_refab_ready (tim_refab_ready),
      .tim_prea_ready  (2'b00),
      .tim_mr_ready    (2'b00),
      .tim_mrr_ready   (2'b00),
      .tim_zql_ready   (2'b00),
      .tim_bank_open   ({8'd0, open_q}),
      .sched_bank_busy (sched_bank_busy),
      .sched_head_valid(sched_head_valid),
      .sched_head_rank (1'b0),
      .dfi_acc_valid   (acc_valid),
      .dfi_acc_cmd     (acc_cmd),
      .dfi_acc_rank    (1'b0),
      .dfi_acc_bank    (acc_bank),
      .dfi_ref_accept  (ref_accept),
      .dfi_mrr_valid   (1'b0),
      .ref_margin_ok   (),
      .ref_cmd_valid   (ref_cmd_valid),
      .ref_cmd_urgent  (ref_cmd_urgent),
      .ref_cmd         (ref_cmd),
      .ref_cmd_rank    (ref_cmd_rank),
      .ref_cmd_bank    (ref_cmd_bank),
      .ref_block       (ref_block),
      .ref_urgent      (ref_urgent),
      .ref_pending     ()
  );

  // ===========================================================================
  // Debt limit and hold step
  // ===========================================================================
  // The hold step counts the counted cycles of an ACT hold since it rose or
  // since the rank's last REFPB or REFAB. It restarts at every such command,
  // so the hold of a catch-up is at most STEP_LIMIT per command.
  reg [STEP_W-1:0] step_q;
  reg [       1:0] refreshes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q      <= {STEP_W{1'b0}};
      refreshes_q <= 2'd0;
    end else begin
      if (!hold || rank_refresh) begin
        step_q <= {STEP_W{1'b0}};
      end else if (counted && (step_q != {STEP_W{1'b1}})) begin
        step_q <= step_q + 1'b1;
      end
      if (!hold) begin
        refreshes_q <= 2'd0;
      end else if (rank_refresh && (refreshes_q != 2'd3)) begin
        refreshes_q <= refreshes_q + 2'd1;
      end
    end
  end

  // Engine share of a step, as the refresh checker counts it
  localparam integer HOLD_ENGINE = 3;

  wire       acc_wide;
  wire       acc_valid_q;
  wire [2:0] acc_bank_q;
  wire       acc_wide_q;
  wire [2:0] engine_q;

  pdm_formal_refresh_last u_last (
      .clk        (clk),
      .rst_n      (rst_n),
      .acc_valid  (acc_valid),
      .acc_cmd    (acc_cmd),
      .acc_rank   (1'b0),
      .acc_bank   (acc_bank),
      .acc_wide   (acc_wide),
      .acc_valid_q(acc_valid_q),
      .acc_rank_q (),
      .acc_bank_q (acc_bank_q),
      .acc_wide_q (acc_wide_q)
  );

  pdm_formal_refresh_engine u_engine (
      .clk         (clk),
      .rst_n       (rst_n),
      .engine_run  (hold && counted),
      .engine_clear(!hold || rank_refresh),
      .acc_now     (acc_valid),
      .acc_last    (acc_valid_q),
      .acc_bank    (acc_bank),
      .acc_bank_q  (acc_bank_q),
      .acc_wide    (acc_wide),
      .acc_wide_q  (acc_wide_q),
      .held        (held),
      .ready       (tim_refpb_ready[7:0] & ~open_q),
      .refab_ready (tim_refab_ready[0]),
      .engine_q    (engine_q)
  );

  // The step runs take the debt limit that the debt run proves. STEP 1 asserts
  // the step and the engine share, 2 the engine share alone and 3 the step
  // alone.
  always @(*) begin
    if (!first_q) begin
      if (STEP == 0) begin
        a_refresh_debt_limit : assert (debt <= postpone_level);
      end else begin
        assume (debt <= postpone_level);
        if (STEP != 2) begin
          a_refresh_hold_step : assert (step_q <= STEP_LIMIT);
        end
        if (STEP != 3) begin
          a_refresh_hold_engine : assert (engine_q <= HOLD_ENGINE);
        end
      end
    end
  end

  // A longest step, a forced REFAB and REFPB, a held bank closed at its
  // limit, and with quiesces a catch-up of two forced commands in one hold.
  // One rank reaches an engine share of two. The limit of three leaves room
  // for the pick that the other rank takes in the checker's two-rank count.
  if (COVERS) begin : g_covers
    always @(*) begin
      if (!first_q) begin
        c_refresh_hold_longest : cover (hold && rank_refresh && (step_q == STEP_LIMIT));
        c_refresh_hold_refab : cover (hold && rank_refresh && (ref_cmd == PDM_CMD_REFAB));
        c_refresh_hold_refpb : cover (hold && rank_refresh && (ref_cmd == PDM_CMD_REFPB));
        c_refresh_hold_close : cover (held_open && (close_q == T_CLOSE));
        c_refresh_hold_engine : cover (hold && rank_refresh && (engine_q == HOLD_ENGINE - 1));
        if (QUIESCE != 0) begin
          c_refresh_hold_catch_up : cover (hold && rank_refresh && (refreshes_q != 2'd0));
        end
      end
    end
  end

endmodule
