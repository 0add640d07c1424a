// =============================================================================
// pdm_formal_refresh_maint.sv : MRR and ZQ command count proof
// =============================================================================

module pdm_formal_refresh_maint #(
    parameter integer TREFI_MAX = 7,
    parameter integer POSTPONE_MAX = 15,
    parameter integer INTERVAL_MAX = 7,
    parameter integer LEV = 0,
    parameter integer COVERS = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        fsw_traffic_en,
    input wire        fsw_ref_hold,
    input wire        fsw_dqt_busy_in,
    input wire [15:0] cfg_trefi,
    input wire [ 6:0] cfg_postpone_in,
    input wire [ 6:0] cfg_urgent_in,
    input wire        cfg_ref_all_bank_in,
    input wire        cfg_ref_en,
    input wire [23:0] cfg_mr4_interval,
    input wire [23:0] cfg_zq_interval,
    input wire        dfi_mrr_valid,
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
    input wire        sched_accept,
    input wire        dqt_valid_in,
    input wire        dqt_mpc,
    input wire        dqt_rank,
    input wire        dqt_enter
);

  `include "pdm_defs.vh"

  localparam integer DEBT_W = PDM_DEBT_W + 1;
  localparam [DEBT_W-1:0] DEBT_ZERO = 16;

  // ===========================================================================
  // Reset, one set-point load, then traffic
  // ===========================================================================
  // MR4 polling and ZQ calibration run at intervals of at most INTERVAL_MAX
  // cycles, and refresh runs or not. Pull-in, the sequencer port and
  // frequency windows are off. The refresh hold-off, traffic stops and MRR
  // responses are free, and with LEV so are DQ training and its leveling.
  // REF_CFG, the intervals and the refresh mode are static.
  wire        first_q;
  wire        load;
  wire [ 6:0] cfg_postpone;
  wire [ 6:0] cfg_urgent;
  wire        cfg_ref_all_bank;
  reg         ref_en_q;
  reg  [23:0] mr4_interval_q;
  reg  [23:0] zq_interval_q;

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

  always @(posedge clk) begin
    ref_en_q       <= cfg_ref_en;
    mr4_interval_q <= cfg_mr4_interval;
    zq_interval_q  <= cfg_zq_interval;
  end

  always @(*) begin
    assume ((cfg_mr4_interval <= INTERVAL_MAX) && (cfg_zq_interval <= INTERVAL_MAX));
    if (!first_q) begin
      assume ((cfg_ref_en == ref_en_q) && (cfg_mr4_interval == mr4_interval_q) &&
              (cfg_zq_interval == zq_interval_q));
    end
  end

  // ===========================================================================
  // Command slot
  // ===========================================================================
  wire       ref_cmd_valid;
  wire       ref_cmd_urgent;
  wire [3:0] ref_cmd;
  wire       ref_cmd_rank;
  wire [2:0] ref_cmd_bank;
  wire       fsw_dqt_busy = (LEV != 0) && fsw_dqt_busy_in;
  wire       dqt_valid = (LEV != 0) && dqt_valid_in;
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
      .dqt_valid     (dqt_valid),
      .dqt_mpc       (dqt_mpc),
      .dqt_rank      (dqt_rank),
      .ref_accept    (ref_accept),
      .acc_valid     (acc_valid),
      .acc_cmd       (acc_cmd),
      .acc_rank      (acc_rank),
      .acc_bank      (acc_bank)
  );

  // ===========================================================================
  // Trainer
  // ===========================================================================
  wire       ref_pending;
  wire [1:0] lev_q;
  wire       dqt_busy_q;
  wire       lev_entry;
  wire       lev_exit;
  wire [1:0] lev_hold;
  wire [1:0] lev_rank;
  reg        ref_hold_q;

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
      .pending_q   (),
      .dqt_busy_q  (dqt_busy_q),
      .lev_entry   (lev_entry),
      .lev_exit    (lev_exit),
      .lev_hold    (lev_hold),
      .lev_rank    (lev_rank)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_hold_q <= 1'b0;
    end else begin
      ref_hold_q <= fsw_ref_hold;
    end
  end

  always @(*) begin
    // "DQ training, which stops traffic"
    if (fsw_dqt_busy) begin
      assume (!fsw_traffic_en && !sched_valid);
    end

    // "Refresh is held off until the FSP_WR writes that start the training
    // have been issued, as after a switch." The hold-off is also up in the
    // cycle before, so the pick is empty when training starts.
    if (fsw_dqt_busy && !dqt_busy_q) begin
      assume (fsw_ref_hold && ref_hold_q);
    end

    // "The hold counts only while fsw_dqt_busy is high, because an
    // initialization that cuts a training ends leveling by the DRAM reset."
    // No initialization runs here, and the margin is left free.
    if (!first_q && (lev_q != 2'b00)) begin
      assume (fsw_dqt_busy);
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  pdm_formal_refresh_unit u_unit (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_traffic_en  (fsw_traffic_en),
      .fsw_dqt_busy    (fsw_dqt_busy),
      .dqt_lev_hold    (lev_hold),
      .fsw_tim_load    (load),
      .fsw_ref_hold    (fsw_ref_hold),
      .cfg_two_ranks   (1'b1),
      .cfg_ref_en      (cfg_ref_en),
      .cfg_mr4_en      (1'b1),
      .cfg_zq_en       (1'b1),
      .cfg_trefi       (cfg_trefi),
      .cfg_ref_all_bank(cfg_ref_all_bank),
      .cfg_mr4_interval(cfg_mr4_interval),
      .cfg_zq_interval (cfg_zq_interval),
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
      .dfi_mrr_valid   (dfi_mrr_valid),
      .ref_margin_ok   (),
      .ref_cmd_valid   (ref_cmd_valid),
      .ref_cmd_urgent  (ref_cmd_urgent),
      .ref_cmd         (ref_cmd),
      .ref_cmd_rank    (ref_cmd_rank),
      .ref_cmd_bank    (ref_cmd_bank),
      .ref_block       (),
      .ref_urgent      (),
      .ref_pending     (ref_pending)
  );

  // ===========================================================================
  // Leveling rules
  // ===========================================================================
  // A rank in leveling is presented no refresh, MRR or ZQ command and takes
  // MRW only, and it enters with no calibration open. No MRR is presented
  // during DQ training.
  if (LEV != 0) begin : g_lev
    reg  [1:0] lev_rank_q;
    reg        zq_open_q;
    reg        zq_rank_q;
    wire       zq_start = ref_accept && (ref_cmd == PDM_CMD_ZQSTART);
    wire       zq_latch = ref_accept && (ref_cmd == PDM_CMD_ZQLATCH);

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lev_rank_q <= 2'b00;
        zq_open_q  <= 1'b0;
        zq_rank_q  <= 1'b0;
      end else begin
        lev_rank_q <= lev_rank;
        if (zq_start) begin
          zq_open_q <= 1'b1;
          zq_rank_q <= ref_cmd_rank;
        end else if (zq_latch) begin
          zq_open_q <= 1'b0;
        end
      end
    end

    always @(*) begin
      if (!first_q) begin
        a_lev_no_refresh : assert (!ref_cmd_valid || !lev_rank[ref_cmd_rank]);
        a_lev_only_mrw : assert (!acc_valid || !lev_rank[acc_rank] || (acc_cmd == PDM_CMD_MRW));
        a_lev_no_open_zq : assert (!(lev_rank[zq_rank_q] && !lev_rank_q[zq_rank_q] && zq_open_q));
        a_no_mrr_in_dq_training :
        assert (!fsw_dqt_busy || !ref_cmd_valid || (ref_cmd != PDM_CMD_MRR));
      end
    end

    // An entry of each rank, a calibration of the other rank during a
    // session, and an exit that waited for it
    if (COVERS) begin : g_covers
      always @(*) begin
        if (!first_q) begin
          c_lev_entry_rank0 : cover (lev_entry && !dqt_rank);
          c_lev_entry_rank1 : cover (lev_entry && dqt_rank);
          c_lev_zq_other : cover (lev_rank[0] && zq_start && ref_cmd_rank);
          c_lev_latch_other : cover (lev_rank[1] && zq_latch && !ref_cmd_rank);
          c_lev_exit_open : cover (lev_exit && zq_open_q && (zq_rank_q != dqt_rank));
        end
      end
    end
  end

  // ===========================================================================
  // MRR and ZQ commands per interval
  // ===========================================================================
  // A rank's MRR needs an MR4 due since its last MRR, its ZQSTART a ZQ due
  // since its last ZQSTART, and its ZQLATCH a ZQSTART since its last ZQLATCH.
  // So a rank has at most one MRR in MR4_INTERVAL cycles and one ZQ pair in
  // ZQ_INTERVAL cycles, plus the one already due.
  wire       mr4_due = u_unit.u_refresh.u_maint.mr4_due;
  wire [1:0] zq_due = u_unit.u_refresh.u_maint.zq_due;

  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_rank
      wire       own = ref_accept && (ref_cmd_rank == r);
      wire       mrr = own && (ref_cmd == PDM_CMD_MRR);
      wire       zq_start = own && (ref_cmd == PDM_CMD_ZQSTART);
      wire       zq_latch = own && (ref_cmd == PDM_CMD_ZQLATCH);
      reg        mrr_owed_q;
      reg  [1:0] start_owed_q;
      reg        latch_owed_q;

      // A ZQ due can come while the last one waits for its ZQSTART, so ZQ
      // dues are counted. Two are the most that can wait, one taken and one
      // pending.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mrr_owed_q   <= 1'b0;
          start_owed_q <= 2'd0;
          latch_owed_q <= 1'b0;
        end else begin
          if (mr4_due) begin
            mrr_owed_q <= 1'b1;
          end else if (mrr) begin
            mrr_owed_q <= 1'b0;
          end
          if (zq_due[r] && !zq_start && (start_owed_q != 2'd3)) begin
            start_owed_q <= start_owed_q + 2'd1;
          end else if (!zq_due[r] && zq_start && (start_owed_q != 2'd0)) begin
            start_owed_q <= start_owed_q - 2'd1;
          end
          if (zq_start) begin
            latch_owed_q <= 1'b1;
          end else if (zq_latch) begin
            latch_owed_q <= 1'b0;
          end
        end
      end

      always @(*) begin
        if (!first_q) begin
          a_maint_mrr_due : assert (!mrr || mrr_owed_q);
          a_maint_zqstart_due : assert (!zq_start || (start_owed_q != 2'd0));
          a_maint_zqlatch_start : assert (!zq_latch || latch_owed_q);
        end
      end

      // An MRR, a ZQSTART and a ZQLATCH of each rank
      if (COVERS) begin : g_covers
        always @(*) begin
          if (!first_q) begin
            c_maint_mrr : cover (mrr);
            c_maint_zqstart : cover (zq_start);
            c_maint_zqlatch : cover (zq_latch);
          end
        end
      end
    end
  endgenerate

endmodule
