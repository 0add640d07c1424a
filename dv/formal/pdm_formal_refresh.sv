// =============================================================================
// pdm_formal_refresh.sv : forced refresh count proof
// =============================================================================

module pdm_formal_refresh #(
    parameter integer TREFI_MAX = 7,
    parameter integer POSTPONE_MAX = 15,
    parameter integer COVERS = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        fsw_traffic_en,
    input wire        fsw_ref_hold,
    input wire [15:0] cfg_trefi,
    input wire [ 6:0] cfg_postpone_in,
    input wire [ 6:0] cfg_urgent_in,
    input wire        cfg_ref_all_bank_in,
    input wire [15:0] tim_refpb_ready,
    input wire [ 1:0] tim_refab_ready,
    input wire [ 1:0] tim_prea_ready,
    input wire [ 1:0] tim_mr_ready,
    input wire [ 1:0] tim_mrr_ready,
    input wire [ 1:0] tim_zql_ready,
    input wire [15:0] tim_bank_open,
    input wire [15:0] sched_bank_busy,
    input wire        sched_head_valid,
    input wire        sched_head_rank,
    input wire        sched_valid,
    input wire [ 3:0] sched_cmd,
    input wire        sched_rank,
    input wire [ 2:0] sched_bank,
    input wire        sched_accept
);

  `include "pdm_defs.vh"

  localparam integer DEBT_W = PDM_DEBT_W + 1;
  localparam [DEBT_W-1:0] DEBT_ZERO = 16;

  // ===========================================================================
  // Reset, one set-point load, then traffic
  // ===========================================================================
  // MR4 polling, ZQ calibration, pull-in, the sequencer port and frequency
  // windows are off. They belong to switches and training, which the bound
  // leaves out. The refresh hold-off and traffic stops are free. REF_CFG and
  // the refresh mode are static.
  wire       first_q;
  wire       load;
  wire [6:0] cfg_postpone;
  wire [6:0] cfg_urgent;
  wire       cfg_ref_all_bank;

  pdm_formal_refresh_setup #(
      .TREFI_MIN   (2),
      .TREFI_MAX   (TREFI_MAX),
      .POSTPONE_MAX(POSTPONE_MAX),
      .MODE        (0),
      .HELD        (0)
  ) u_setup (
      .clk                (clk),
      .rst_n              (rst_n),
      .run_en             (fsw_traffic_en),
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

  // ===========================================================================
  // Command slot
  // ===========================================================================
  wire       ref_cmd_valid;
  wire       ref_cmd_urgent;
  wire [3:0] ref_cmd;
  wire       ref_cmd_rank;
  wire [2:0] ref_cmd_bank;
  wire       ref_accept;
  wire       acc_valid;
  wire [3:0] acc_cmd;
  wire       acc_rank;
  wire [2:0] acc_bank;

  pdm_formal_refresh_slot u_slot (
      .ref_cmd_valid (ref_cmd_valid),
      .ref_cmd_urgent(ref_cmd_urgent),
      .ref_cmd       (ref_cmd),
      .ref_cmd_rank  (ref_cmd_rank),
      .ref_cmd_bank  (ref_cmd_bank),
      .sched_valid   (sched_valid),
      .sched_cmd     (sched_cmd),
      .sched_rank    (sched_rank),
      .sched_bank    (sched_bank),
      .sched_accept  (sched_accept),
      .dqt_valid     (1'b0),
      .dqt_mpc       (1'b0),
      .dqt_rank      (1'b0),
      .ref_accept    (ref_accept),
      .acc_valid     (acc_valid),
      .acc_cmd       (acc_cmd),
      .acc_rank      (acc_rank),
      .acc_bank      (acc_bank)
  );

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire [15:0] ref_block;

  // The DQ training flag is left undriven, which makes it free in every
  // cycle with no rank in leveling. Driven from a harness input instead, it
  // moves in the input order of the netlist, and the PDR proof takes twice
  // as long.
  pdm_formal_refresh_unit u_unit (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_traffic_en  (fsw_traffic_en),
      .fsw_dqt_busy    (),
      .dqt_lev_hold    (2'b00),
      .fsw_tim_load    (load),
      .fsw_ref_hold    (fsw_ref_hold),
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
      .cfg_cat_margin  (7'd0),
      .tim_refpb_ready (tim_refpb_ready),
      .tim_refab_ready (tim_refab_ready),
      .tim_prea_ready  (tim_prea_ready),
      .tim_mr_ready    (tim_mr_ready),
      .tim_mrr_ready   (tim_mrr_ready),
      .tim_zql_ready   (tim_zql_ready),
      .tim_bank_open   (tim_bank_open),
      .sched_bank_busy (sched_bank_busy),
      .sched_head_valid(sched_head_valid),
      .sched_head_rank (sched_head_rank),
      .dfi_acc_valid   (acc_valid),
      .dfi_acc_cmd     (acc_cmd),
      .dfi_acc_rank    (acc_rank),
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
      .ref_urgent      (),
      .ref_pending     ()
  );

  // ===========================================================================
  // Forced refresh count
  // ===========================================================================
  // Forced refresh commands of a rank in any window are at most its ticks in
  // the window plus POSTPONE - URGENT + 1, the catch-up of a debt left at
  // POSTPONE. As a bucket: every forced REFPB or REFAB spends one credit,
  // every tick returns one, and the spent credit never exceeds the catch-up.
  // The figure holds while the debt has stayed within POSTPONE, which the
  // urgent refresh delay bound of the interface keeps and the refresh
  // checker asserts.
  wire [7:0] catch_up = {1'b0, cfg_postpone} - {1'b0, cfg_urgent} + 8'd1;
  wire [DEBT_W-1:0] urgent_level = {1'b0, cfg_urgent} + DEBT_ZERO;
  wire [DEBT_W-1:0] postpone_level = {1'b0, cfg_postpone} + DEBT_ZERO;

  wire       forced = ref_accept && ref_cmd_urgent &&
      ((ref_cmd == PDM_CMD_REFPB) || (ref_cmd == PDM_CMD_REFAB));
  wire [1:0] tick = {
    u_unit.u_refresh.g_rank[1].u_rank.tick, u_unit.u_refresh.g_rank[0].u_rank.tick
  };
  wire [DEBT_W-1:0] debt[0:1];

  assign debt[0] = u_unit.u_refresh.g_rank[0].u_rank.debt_q;
  assign debt[1] = u_unit.u_refresh.g_rank[1].u_rank.debt_q;

  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_rank
      wire       spend = forced && (ref_cmd_rank == r);
      reg  [7:0] spent_q;
      reg        over_q;
      wire       over = over_q || (debt[r] > postpone_level);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          spent_q <= 8'd0;
          over_q  <= 1'b0;
        end else begin
          over_q <= over;
          if (spend && !tick[r]) begin
            spent_q <= spent_q + 8'd1;
          end else if (!spend && tick[r] && (spent_q != 8'd0)) begin
            spent_q <= spent_q - 8'd1;
          end
        end
      end

      wire [7:0] excess = (debt[r] >= urgent_level) ? debt[r] - urgent_level + 8'd1 : 8'd0;

      always @(*) begin
        if (!first_q && !over) begin
          a_refresh_forced_count : assert (!spend || (spent_q < catch_up));
          a_refresh_forced_credit : assert (spent_q + excess <= catch_up);
        end
      end

      // Yield: while the scheduler's head waits on the rank, the rank holds
      // no bank from the second cycle of the wait unless the debt forced
      // refresh in the cycle before. At most one REFPB or REFAB of the rank
      // that is not forced is accepted in one wait, picked before the yield
      // could register, and none from the fourth cycle of the wait on.
      wire waits = sched_head_valid && (sched_head_rank == r);
      wire calm = !u_unit.u_refresh.g_rank[r].u_rank.rank_urgent_s0;
      wire      unforced = ref_accept && !ref_cmd_urgent && (ref_cmd_rank == r) &&
          ((ref_cmd == PDM_CMD_REFPB) || (ref_cmd == PDM_CMD_REFAB));
      reg waits_q;
      reg calm_q;
      reg [1:0] unforced_q;
      reg [1:0] wait_run_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waits_q    <= 1'b0;
          calm_q     <= 1'b0;
          unforced_q <= 2'd0;
          wait_run_q <= 2'd0;
        end else begin
          wait_run_q <= !waits ? 2'd0 : (wait_run_q != 2'd3) ? wait_run_q + 2'd1 : wait_run_q;
          waits_q <= waits;
          calm_q <= calm;
          unforced_q <= !waits ? 2'd0 : (unforced && (unforced_q != 2'd3)) ? unforced_q + 2'd1 :
              unforced_q;
        end
      end

      always @(*) begin
        if (!first_q && waits_q && waits && calm_q) begin
          a_refresh_yield_block : assert (ref_block[8*r+:8] == 8'd0);
        end
        if (!first_q && waits && unforced) begin
          a_refresh_yield_once : assert (unforced_q == 2'd0);
          a_refresh_yield_late : assert (wait_run_q != 2'd3);
        end
      end

      // Two forced commands between ticks, a forced REFAB, a yield with
      // refresh owed, the one unforced command of a wait, and a forced
      // command while the head waits
      if (COVERS) begin : g_covers
        always @(*) begin
          if (!first_q && !over) begin
            c_refresh_burst : cover (spend && (spent_q == 8'd1));
            c_refresh_refab : cover (spend && (ref_cmd == PDM_CMD_REFAB));
            c_refresh_yield :
            cover (waits_q && waits && calm_q && u_unit.u_refresh.g_rank[r].u_rank.need);
            c_refresh_unforced_in_wait : cover (waits && waits_q && unforced);
            c_refresh_forced_under_head : cover (waits && spend);
          end
        end
      end
    end
  endgenerate

endmodule
