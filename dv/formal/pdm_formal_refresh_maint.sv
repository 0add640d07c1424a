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
    input wire [ 6:0] cfg_postpone,
    input wire [ 6:0] cfg_urgent,
    input wire        cfg_ref_all_bank,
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
      assume ((cfg_trefi >= 16'd2) && (cfg_trefi <= TREFI_MAX));
      assume (!fsw_traffic_en);
    end
  end

  // REF_CFG and the refresh mode are static, and URGENT at least eight
  // below POSTPONE
  reg [ 6:0] postpone_q;
  reg [ 6:0] urgent_q;
  reg        all_bank_q;
  reg        ref_en_q;
  reg [23:0] mr4_interval_q;
  reg [23:0] zq_interval_q;

  always @(posedge clk) begin
    postpone_q     <= cfg_postpone;
    urgent_q       <= cfg_urgent;
    all_bank_q     <= cfg_ref_all_bank;
    ref_en_q       <= cfg_ref_en;
    mr4_interval_q <= cfg_mr4_interval;
    zq_interval_q  <= cfg_zq_interval;
  end

  always @(*) begin
    assume (cfg_postpone <= POSTPONE_MAX);
    assume ((cfg_mr4_interval <= INTERVAL_MAX) && (cfg_zq_interval <= INTERVAL_MAX));
    assume ({1'b0, cfg_urgent} + 8'd8 <= {1'b0, cfg_postpone});
    if (!first_q) begin
      assume ((cfg_postpone == postpone_q) && (cfg_urgent == urgent_q) &&
              (cfg_ref_all_bank == all_bank_q) && (cfg_ref_en == ref_en_q) &&
              (cfg_mr4_interval == mr4_interval_q) && (cfg_zq_interval == zq_interval_q));
    end
  end

  // ===========================================================================
  // Command slot
  // ===========================================================================
  // The scheduler's commands are ACT, RD, WR and PRE. The arbiter of the PHY
  // port takes an urgent refresh command ahead of the scheduler and any other
  // one only into a free slot.
  wire       ref_cmd_valid;
  wire       ref_cmd_urgent;
  wire [3:0] ref_cmd;
  wire       ref_cmd_rank;
  wire [2:0] ref_cmd_bank;
  wire       fsw_dqt_busy = (LEV != 0) && fsw_dqt_busy_in;
  wire       dqt_valid = (LEV != 0) && dqt_valid_in;
  wire [3:0] dqt_cmd = dqt_mpc ? PDM_CMD_MPC : PDM_CMD_MRW;
  wire       ref_accept = ref_cmd_valid && !dqt_valid && (ref_cmd_urgent || !sched_valid);
  wire       acc_valid = ref_accept || dqt_valid || (sched_valid && sched_accept);
  wire [3:0] acc_cmd = ref_accept ? ref_cmd : dqt_valid ? dqt_cmd : sched_cmd;
  wire       acc_rank = ref_accept ? ref_cmd_rank : dqt_valid ? dqt_rank : sched_rank;
  wire [2:0] acc_bank = ref_accept ? ref_cmd_bank : dqt_valid ? 3'd0 : sched_bank;

  always @(*) begin
    assume ((sched_cmd == PDM_CMD_ACT) || (sched_cmd == PDM_CMD_RD) || (sched_cmd == PDM_CMD_WR) ||
            (sched_cmd == PDM_CMD_PRE));
    if (ref_accept || dqt_valid) begin
      assume (!sched_accept);
    end
  end

  // ===========================================================================
  // Trainer
  // ===========================================================================
  // A rank is in leveling from the cycle of its entry MRW to the cycle of its
  // exit MRW, as dqt_lev_hold marks it.
  wire       ref_pending;
  reg  [1:0] lev_q;
  reg  [2:0] acc_hist_q;
  reg        pending_q;
  reg        dqt_busy_q;
  reg        ref_hold_q;
  wire       dqt_mrw = dqt_valid && !dqt_mpc;
  wire       lev_entry = dqt_mrw && dqt_enter;
  wire       lev_exit = dqt_mrw && !dqt_enter && lev_q[dqt_rank];
  wire [1:0] lev_hold = lev_q | ({1'b0, lev_entry} << dqt_rank);
  wire [1:0] lev_rank = lev_hold & {2{fsw_dqt_busy}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_q      <= 2'b00;
      acc_hist_q <= 3'd0;
      pending_q  <= 1'b0;
      dqt_busy_q <= 1'b0;
      ref_hold_q <= 1'b0;
    end else begin
      if (lev_entry) begin
        lev_q[dqt_rank] <= 1'b1;
      end else if (lev_exit) begin
        lev_q[dqt_rank] <= 1'b0;
      end
      acc_hist_q <= {acc_hist_q[1:0], acc_valid};
      pending_q  <= ref_pending;
      dqt_busy_q <= fsw_dqt_busy;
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
    // leaves leveling in a cycle in which ref_margin_ok is low." The margin
    // is left free.
    if (dqt_valid && !lev_exit) begin
      assume (!pending_q);
    end

    // "While a rank is in leveling, the device accepts no command to it except
    // the MRW that leaves leveling." One rank is trained at a time.
    if (dqt_valid && (lev_q != 2'b00)) begin
      assume (dqt_mrw && !dqt_enter && lev_q[dqt_rank]);
    end

    // "The hold counts only while fsw_dqt_busy is high, because an
    // initialization that cuts a training ends leveling by the DRAM reset."
    // No initialization runs here.
    if (!first_q && (lev_q != 2'b00)) begin
      assume (fsw_dqt_busy);
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire        ref_pullin_done;
  wire        ref_seq_accept;
  wire        ref_quiet;
  wire        ref_margin_ok;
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
      .fsw_traffic_en  (fsw_traffic_en),
      .fsw_dqt_busy    (fsw_dqt_busy),
      .fsw_init_busy   (1'b0),
      .dqt_lev_hold    (lev_hold),
      .fsw_tim_load    (load),
      .fsw_pullin_req  (1'b0),
      .ref_pullin_done (ref_pullin_done),
      .fsw_ref_hold    (fsw_ref_hold),
      .fsw_freq_window (1'b0),
      .fsw_seq_valid   (1'b0),
      .fsw_seq_cmd     (PDM_CMD_NOP),
      .fsw_seq_rank    (1'b0),
      .fsw_seq_mrf     (4'd0),
      .fsw_seq_mrv     (8'd0),
      .ref_seq_accept  (ref_seq_accept),
      .ref_quiet       (ref_quiet),
      .cfg_two_ranks   (1'b1),
      .cfg_ref_en      (cfg_ref_en),
      .cfg_mr4_en      (1'b1),
      .cfg_zq_en       (1'b1),
      .cfg_trefi       (cfg_trefi),
      .cfg_ref_all_bank(cfg_ref_all_bank),
      .cfg_tgt_trefi   (cfg_trefi),
      .cfg_mr4_interval(cfg_mr4_interval),
      .cfg_zq_interval (cfg_zq_interval),
      .cfg_postpone    (cfg_postpone),
      .cfg_urgent      (cfg_urgent),
      .cfg_cat_margin  (7'd0),
      .ref_margin_ok   (ref_margin_ok),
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
  wire       mr4_due = u_refresh.u_maint.mr4_due;
  wire [1:0] zq_due = u_refresh.u_maint.zq_due;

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
