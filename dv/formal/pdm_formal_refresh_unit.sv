// =============================================================================
// pdm_formal_refresh_unit.sv : refresh unit with the harnesses' fixed inputs
// =============================================================================

module pdm_formal_refresh_unit (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_traffic_en,
    input  wire        fsw_dqt_busy,
    input  wire [ 1:0] dqt_lev_hold,
    input  wire        fsw_tim_load,
    input  wire        fsw_ref_hold,
    input  wire        cfg_two_ranks,
    input  wire        cfg_ref_en,
    input  wire        cfg_mr4_en,
    input  wire        cfg_zq_en,
    input  wire [15:0] cfg_trefi,
    input  wire        cfg_ref_all_bank,
    input  wire [23:0] cfg_mr4_interval,
    input  wire [23:0] cfg_zq_interval,
    input  wire [ 6:0] cfg_postpone,
    input  wire [ 6:0] cfg_urgent,
    input  wire [ 6:0] cfg_cat_margin,
    input  wire [15:0] tim_refpb_ready,
    input  wire [ 1:0] tim_refab_ready,
    input  wire [ 1:0] tim_prea_ready,
    input  wire [ 1:0] tim_mr_ready,
    input  wire [ 1:0] tim_mrr_ready,
    input  wire [ 1:0] tim_zql_ready,
    input  wire [15:0] tim_bank_open,
    input  wire [15:0] sched_bank_busy,
    input  wire        sched_head_valid,
    input  wire        sched_head_rank,
    input  wire        dfi_acc_valid,
    input  wire [ 3:0] dfi_acc_cmd,
    input  wire        dfi_acc_rank,
    input  wire [ 2:0] dfi_acc_bank,
    input  wire        dfi_ref_accept,
    input  wire        dfi_mrr_valid,
    output wire        ref_margin_ok,
    output wire        ref_cmd_valid,
    output wire        ref_cmd_urgent,
    output wire [ 3:0] ref_cmd,
    output wire        ref_cmd_rank,
    output wire [ 2:0] ref_cmd_bank,
    output wire [15:0] ref_block,
    output wire [ 1:0] ref_urgent,
    output wire        ref_pending
);

  `include "pdm_defs.vh"

  // Initialization, pull-in, the sequencer port and frequency windows are
  // off in every refresh harness, and the target interval is the present one
  wire        ref_pullin_done;
  wire        ref_seq_accept;
  wire        ref_quiet;
  wire [ 3:0] ref_cmd_mrf;
  wire [ 7:0] ref_cmd_mrv;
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
      .dqt_lev_hold    (dqt_lev_hold),
      .fsw_tim_load    (fsw_tim_load),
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
      .cfg_two_ranks   (cfg_two_ranks),
      .cfg_ref_en      (cfg_ref_en),
      .cfg_mr4_en      (cfg_mr4_en),
      .cfg_zq_en       (cfg_zq_en),
      .cfg_trefi       (cfg_trefi),
      .cfg_ref_all_bank(cfg_ref_all_bank),
      .cfg_tgt_trefi   (cfg_trefi),
      .cfg_mr4_interval(cfg_mr4_interval),
      .cfg_zq_interval (cfg_zq_interval),
      .cfg_postpone    (cfg_postpone),
      .cfg_urgent      (cfg_urgent),
      .cfg_cat_margin  (cfg_cat_margin),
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
      .dfi_acc_valid   (dfi_acc_valid),
      .dfi_acc_cmd     (dfi_acc_cmd),
      .dfi_acc_rank    (dfi_acc_rank),
      .dfi_acc_bank    (dfi_acc_bank),
      .dfi_ref_accept  (dfi_ref_accept),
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

endmodule
