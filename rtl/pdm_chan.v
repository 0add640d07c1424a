// =============================================================================
// pdm_chan.v : one DRAM channel
// =============================================================================

module pdm_chan (
    input wire clk,
    input wire rst_n,

    // scheduler configuration
    input wire [ 5:0] cfg_wr_high,
    input wire [ 5:0] cfg_wr_low,
    input wire [15:0] cfg_starve,
    input wire [ 3:0] cfg_high_qos,

    // running set point timing
    input wire [ 7:0] cfg_trcd,
    input wire [ 7:0] cfg_trppb,
    input wire [ 7:0] cfg_trpab,
    input wire [ 7:0] cfg_tras,
    input wire [ 7:0] cfg_trc,
    input wire [ 7:0] cfg_trrd,
    input wire [ 7:0] cfg_tfaw,
    input wire [ 7:0] cfg_trtp,
    input wire [ 7:0] cfg_twrpre,
    input wire [ 7:0] cfg_tccd,
    input wire [ 7:0] cfg_trtrs,
    input wire [ 7:0] cfg_trtw,
    input wire [ 7:0] cfg_twtr,
    input wire [ 7:0] cfg_twtrr,
    input wire [ 7:0] cfg_tmrw,
    input wire [ 7:0] cfg_tmrd,
    input wire [ 7:0] cfg_trfcpb,
    input wire [ 7:0] cfg_trfcab,
    input wire [ 7:0] cfg_tpbr2pbr,
    input wire [ 7:0] cfg_tmrr,
    input wire [ 7:0] cfg_tzqlat,
    input wire [ 7:0] cfg_derate,
    input wire [ 7:0] cfg_wl,
    input wire [15:0] cfg_tzqcal,
    input wire [11:0] cfg_ca_delay,

    // refresh and maintenance configuration
    input wire        cfg_two_ranks,
    input wire [ 1:0] cfg_row_bits,
    input wire        cfg_ref_en,
    input wire        cfg_mr4_en,
    input wire        cfg_zq_en,
    input wire [15:0] cfg_trefi,
    input wire        cfg_ref_all_bank,
    input wire [15:0] cfg_tgt_trefi,
    input wire [23:0] cfg_mr4_interval,
    input wire [23:0] cfg_zq_interval,
    input wire [ 6:0] cfg_postpone,
    input wire [ 6:0] cfg_urgent,

    // ECC mode
    input  wire ecc_on,
    input  wire ecc_flush_req,
    input  wire ecc_inval,
    output wire chan_flush_done,

    // sequencer
    input  wire       fsw_traffic_en,
    input  wire       fsw_dqt_busy,
    input  wire       fsw_init_busy,
    input  wire       fsw_tim_load,
    input  wire       fsw_pullin_req,
    input  wire       fsw_ref_hold,
    input  wire       fsw_freq_window,
    input  wire       seq_cmd_valid,
    input  wire [3:0] seq_cmd,
    input  wire       seq_cmd_rank,
    input  wire [3:0] seq_cmd_mrf,
    input  wire [7:0] seq_cmd_mrv,
    input  wire       fsw_seq_valid,
    input  wire [3:0] fsw_seq_cmd,
    input  wire       fsw_seq_rank,
    input  wire [3:0] fsw_seq_mrf,
    input  wire [7:0] fsw_seq_mrv,
    output wire       chan_seq_accept,
    output wire       chan_ref_quiet,
    output wire       chan_tim_idle,
    output wire       chan_drained,
    output wire [1:0] chan_prea_ready,
    output wire [1:0] chan_mr_ready,
    output wire [1:0] chan_rank_closed,

    // CA training
    input  wire       fsw_cat_start,
    input  wire       fsw_cat_rank,
    input  wire       fsw_cat_run,
    input  wire [6:0] cfg_cat_vref_min,
    input  wire [6:0] cfg_cat_vref_max,
    input  wire [3:0] cfg_cat_vref_step,
    input  wire [3:0] cfg_cat_tap_step,
    input  wire [5:0] cfg_cat_min_width,
    input  wire [7:0] cfg_cat_vref_settle,
    input  wire [7:0] cfg_cat_delay_settle,
    input  wire [3:0] cfg_cat_patterns,
    input  wire [6:0] cfg_cat_margin,
    output wire       chan_cat_session_end,
    output wire       chan_cat_rank_done,
    output wire       chan_cat_rank_fail,
    output wire       chan_cat_attempt_fail,
    output wire       chan_ref_margin_ok,
    output wire [5:0] chan_cat_res_tap,
    output wire [6:0] chan_cat_res_vref,
    output wire [5:0] chan_cat_res_width,

    // DQ training and drift tracking
    input  wire        fsw_dqt_start,
    input  wire        fsw_dqt_rank,
    input  wire        fsw_dqt_run,
    input  wire [ 3:0] cfg_lev_samples,
    input  wire [ 3:0] cfg_lev_run,
    input  wire [ 7:0] cfg_lev_settle,
    input  wire [ 7:0] cfg_delay_settle,
    input  wire [ 7:0] cfg_vref_settle,
    input  wire [ 6:0] cfg_rd_vref_min,
    input  wire [ 6:0] cfg_rd_vref_max,
    input  wire [ 3:0] cfg_rd_vref_step,
    input  wire [ 3:0] cfg_tap_step,
    input  wire [ 5:0] cfg_min_width,
    input  wire [ 6:0] cfg_wr_vref_min,
    input  wire [ 6:0] cfg_wr_vref_max,
    input  wire [ 3:0] cfg_wr_vref_step,
    input  wire [ 3:0] cfg_patterns,
    input  wire [ 7:0] cfg_rd_pat_a,
    input  wire [ 7:0] cfg_rd_pat_b,
    input  wire        cfg_drift_en,
    input  wire [23:0] cfg_drift_interval,
    input  wire [15:0] cfg_drift_run,
    input  wire [ 7:0] cfg_drift_tpc,
    input  wire [ 6:0] cfg_drift_limit,
    input  wire [23:0] cfg_lane_wl,
    input  wire [23:0] cfg_lane_wr,
    input  wire [23:0] cfg_lane_rd,
    input  wire [27:0] cfg_lane_rd_vref,
    input  wire [31:0] cfg_lane_base,
    input  wire        cfg_dq_stale,
    input  wire        chan_peer_limit,
    output wire        chan_dqt_rank_done,
    output wire        chan_dqt_rank_fail,
    output wire        chan_dqt_attempt_fail,
    output wire [ 1:0] chan_dqt_fail_step,
    output wire        chan_dqt_fail_lane,
    output wire [11:0] chan_dqt_res_wl,
    output wire [11:0] chan_dqt_res_wr,
    output wire [11:0] chan_dqt_res_rd,
    output wire [13:0] chan_dqt_res_rd_vref,
    output wire [ 6:0] chan_dqt_res_vref_dq,
    output wire [15:0] chan_dqt_res_base,
    output wire [ 1:0] chan_drift_measured,
    output wire        chan_drift_limit,
    output wire        chan_drift_count_valid,
    output wire        chan_drift_count_rank,
    output wire [15:0] chan_drift_count,
    output wire [15:0] chan_drift_corr,

    // line requests from the arbiter
    input  wire         arb_req_valid,
    input  wire [  2:0] arb_req_kind,
    input  wire [  1:0] arb_req_port,
    input  wire [  3:0] arb_req_slot,
    input  wire [  3:0] arb_req_qos,
    input  wire         arb_req_rank,
    input  wire [  2:0] arb_req_bank,
    input  wire [ 15:0] arb_req_row,
    input  wire [  4:0] arb_req_col,
    input  wire         arb_beat_valid,
    input  wire [  1:0] arb_beat_index,
    input  wire [127:0] arb_beat_data,
    input  wire [ 15:0] arb_beat_strb,
    output wire         sched_ready_rd,
    output wire         sched_ready_wr,
    output wire         sched_ready_rmw,
    output wire         sched_ready_scrub,
    input  wire         arb_scrub_aged,

    // read return to the ports
    output wire         chan_ret_valid,
    output wire [  1:0] chan_ret_port,
    output wire [  3:0] chan_ret_slot,
    output wire [  1:0] chan_ret_beat,
    output wire [127:0] chan_ret_data,
    output wire         chan_ret_err,

    // PHY
    output wire         phy_cmd_valid,
    output wire [  3:0] phy_cmd,
    output wire         phy_cmd_rank,
    output wire [  2:0] phy_cmd_bank,
    output wire [ 15:0] phy_cmd_row,
    output wire [  4:0] phy_cmd_col,
    output wire [  3:0] phy_cmd_mrf,
    output wire [  7:0] phy_cmd_mrv,
    output wire         phy_wr_valid,
    output wire [127:0] phy_wr_data,
    input  wire         phy_rd_valid,
    input  wire [127:0] phy_rd_data,
    input  wire         phy_mrr_valid,
    input  wire [  7:0] phy_mrr_value,
    output wire [  5:0] phy_ca_delay0,
    output wire [  5:0] phy_ca_delay1,
    output wire         phy_ca_valid,
    output wire         phy_ca_rank,
    output wire [  5:0] phy_ca_pattern,
    output wire [  6:0] phy_ca_vref,
    input  wire         phy_ca_sample_valid,
    input  wire [  5:0] phy_ca_sample,
    output wire [ 23:0] phy_lane_wl_delay,
    output wire [ 23:0] phy_lane_wr_delay,
    output wire [ 23:0] phy_lane_rd_delay,
    output wire [ 27:0] phy_lane_rd_vref,
    output wire         phy_wl_pulse,
    input  wire         phy_wl_valid,
    input  wire [  1:0] phy_wl_level,

    // status
    output wire       chan_idle,
    output wire       chan_pullin_done,
    output wire [5:0] chan_rank_rate,
    output wire       chan_rate_change,

    // scrub and poison reports
    output wire       chan_scrub_done_valid,
    output wire       chan_scrub_done_fixed,
    output wire       chan_scrub_done_uncorr,
    output wire       chan_ce_scrub,
    output wire       chan_ue_scrub,
    output wire       chan_poison_valid,
    output wire [1:0] chan_poison_count,

    // ECC error reports
    output wire        chan_ce_valid,
    output wire [ 1:0] chan_ce_count,
    output wire [24:0] chan_ce_addr,
    output wire [ 7:0] chan_ce_synd,
    output wire [ 2:0] chan_ce_word,
    output wire        chan_ce_rmw,
    output wire        chan_ue_valid,
    output wire [ 1:0] chan_ue_count,
    output wire [24:0] chan_ue_addr,
    output wire [ 7:0] chan_ue_synd,
    output wire [ 2:0] chan_ue_word,
    output wire        chan_ue_rmw,

    // refresh debt per rank for the registers
    output wire [15:0] chan_ref_debt
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Internal nets
  // ===========================================================================

  // admission
  wire                      sched_adm_valid;
  wire [               4:0] sched_adm_entry;
  wire                      sched_adm_ecc;
  wire                      sched_scrub_done;
  wire                      sched_scrub_fixed;
  wire [               4:0] sched_adm_fill_entry;
  wire [               4:0] sched_adm_wb_entry;
  wire [               2:0] sched_adm_wb_merge;
  wire                      sched_ready_ecc;

  // ECC lookup
  wire                      ecc_adm_use;
  wire [PDM_ECC_LINE_W-1:0] ecc_adm_line;
  wire                      ecc_adm_fill;
  wire                      ecc_adm_fill_rank;
  wire [               2:0] ecc_adm_fill_bank;
  wire [              15:0] ecc_adm_fill_row;
  wire [               4:0] ecc_adm_fill_col;
  wire                      ecc_adm_wait;
  wire [               4:0] ecc_adm_wait_entry;
  wire                      ecc_adm_wb;
  wire                      ecc_adm_wb_full;
  wire                      ecc_adm_wb_rank;
  wire [               2:0] ecc_adm_wb_bank;
  wire [              15:0] ecc_adm_wb_row;
  wire [               4:0] ecc_adm_wb_col;
  wire                      ecc_room;
  wire                      ecc_fill_done_valid;
  wire [               4:0] ecc_fill_done_entry;
  wire                      ecc_copy_done_valid;
  wire [               4:0] ecc_copy_done_entry;
  wire                      ecc_col_hold;
  wire                      ecc_wr_hold;
  wire [ PDM_ECC_LINES-1:0] ecc_copy_lines;
  wire                      ecc_idle;

  // ECC cache ports
  wire                      dfi_ecc_rd_valid;
  wire [PDM_ECC_LINE_W-1:0] dfi_ecc_rd_line;
  wire [               2:0] dfi_ecc_rd_sector;
  wire                      dfi_ecc_rd_unpin;
  wire                      dfi_ecc_unpin_valid;
  wire [PDM_ECC_LINE_W-1:0] dfi_ecc_unpin_line;
  wire [              63:0] ecc_rd_bytes;
  wire                      dfi_ecc_wr_valid;
  wire [PDM_ECC_LINE_W-1:0] dfi_ecc_wr_line;
  wire [               2:0] dfi_ecc_wr_sector;
  wire [              63:0] dfi_ecc_wr_bytes;
  wire                      dfi_fill_valid;
  wire [PDM_ECC_LINE_W-1:0] dfi_fill_line;
  wire [               1:0] dfi_fill_beat;
  wire [               4:0] dfi_fill_entry;
  wire [             127:0] dfi_fill_data;
  wire                      ecc_copy_valid;
  wire [               2:0] ecc_copy_merge;
  wire [               1:0] ecc_copy_beat;
  wire [             127:0] ecc_copy_data;
  wire [               1:0] ecc_copy_sector_valid;

  // scheduler command
  wire                      sched_cmd_valid;
  wire [               3:0] sched_cmd;
  wire                      sched_cmd_rank;
  wire [               2:0] sched_cmd_bank;
  wire [              15:0] sched_cmd_row;
  wire [               4:0] sched_cmd_col;
  wire [               4:0] sched_cmd_entry;
  wire [               2:0] sched_cmd_kind;
  wire [               1:0] sched_cmd_port;
  wire [               3:0] sched_cmd_slot;
  wire [               2:0] sched_cmd_merge;
  wire                      sched_cmd_ecc;
  wire [PDM_ECC_LINE_W-1:0] sched_cmd_eline;
  wire [              15:0] sched_bank_busy;
  wire                      sched_head_valid;
  wire                      sched_head_rank;
  wire                      sched_idle;
  wire [               5:0] sched_count;

  // refresh command
  wire                      ref_cmd_valid;
  wire                      ref_cmd_urgent;
  wire [               3:0] ref_cmd;
  wire                      ref_cmd_rank;
  wire [               2:0] ref_cmd_bank;
  wire [               3:0] ref_cmd_mrf;
  wire [               7:0] ref_cmd_mrv;
  wire [              15:0] ref_block;
  wire [               1:0] ref_urgent;
  wire                      ref_derate;
  wire                      ref_quiet;
  wire                      ref_margin_ok;

  // CA training
  wire                      cat_delay_valid;
  wire [               5:0] cat_delay;

  // accepted command
  wire                      dfi_sched_accept;
  wire                      dfi_ref_accept;
  wire                      dfi_acc_valid;
  wire [               3:0] dfi_acc_cmd;
  wire                      dfi_acc_rank;
  wire [               2:0] dfi_acc_bank;
  wire [              15:0] dfi_acc_row;
  wire [               3:0] dfi_acc_mrf;

  // completions
  wire                      dfi_wr_done_valid;
  wire [               4:0] dfi_wr_done_entry;
  wire                      dfi_merge_valid;
  wire [               2:0] dfi_merge_line;
  wire                      dfi_merge_fixed;
  wire                      dfi_mrr_valid;
  wire [               7:0] dfi_mrr_value;
  wire                      dfi_idle;
  wire                      dfi_data_busy;

  // timing ready vectors
  wire [              15:0] tim_act_ready;
  wire [              15:0] tim_pre_ready;
  wire [              15:0] tim_rd_ready;
  wire [              15:0] tim_wr_ready;
  wire [              15:0] tim_refpb_ready;
  wire [               1:0] tim_refab_ready;
  wire [               1:0] tim_prea_ready;
  wire [               1:0] tim_mr_ready;
  wire [               1:0] tim_osc_ready;
  wire [               1:0] tim_mrr_ready;
  wire [               1:0] tim_zql_ready;
  wire                      tim_ref_busy;
  wire                      tim_spacing_busy;
  wire [              15:0] tim_bank_open;
  wire [             255:0] tim_bank_row;

  // DQ training and drift tracking
  wire                      ref_pending;
  wire                      tim_mpc_rd_ready;
  wire                      tim_mpc_wr_ready;
  wire                      dfi_drift_accept;
  wire                      dfi_upd_done;
  wire [               1:0] dfi_wr_hold;
  wire                      dfi_mrr_src;
  wire                      dfi_train_rd_valid;
  wire [             127:0] dfi_train_rd_data;
  wire                      drift_cmd_valid;
  wire [               3:0] drift_cmd;
  wire                      drift_cmd_rank;
  wire [               3:0] drift_cmd_mrf;
  wire                      drift_upd_req;
  wire                      drift_upd_rank;
  wire [              11:0] drift_upd_delay;
  wire [               1:0] drift_measured;
  wire                      drift_count_valid;
  wire                      drift_count_rank;
  wire [              15:0] drift_count;
  wire [              15:0] drift_corr;
  wire                      drift_limit;
  wire                      drift_base_fail;
  wire                      dqt_cmd_valid;
  wire [               3:0] dqt_cmd;
  wire                      dqt_cmd_rank;
  wire [               3:0] dqt_cmd_mrf;
  wire [               7:0] dqt_cmd_mrv;
  wire                      dqt_pullin_req;
  wire [               1:0] dqt_lev_hold;
  wire                      dqt_lane_valid;
  wire [              11:0] dqt_lane_wl_delay;
  wire [              11:0] dqt_lane_wr_delay;
  wire [              11:0] dqt_lane_rd_delay;
  wire [              13:0] dqt_lane_rd_vref;
  wire                      dqt_osc_req;

  assign chan_idle = sched_idle & dfi_idle & ecc_idle;

  // The queue depth has no reader in this release
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_chan = &{1'b0, sched_count};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  pdm_sched #(
      .ENTRIES     (PDM_ENTRIES),
      .CHAN_ENTRIES(PDM_CHAN_ENTRIES),
      .INDEX_W     (PDM_ENTRY_W)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_wr_high         (cfg_wr_high),
      .cfg_wr_low          (cfg_wr_low),
      .cfg_starve          (cfg_starve),
      .cfg_high_qos        (cfg_high_qos),
      .fsw_traffic_en      (fsw_traffic_en),
      .arb_req_valid       (arb_req_valid),
      .arb_req_kind        (arb_req_kind),
      .arb_req_port        (arb_req_port),
      .arb_req_slot        (arb_req_slot),
      .arb_req_qos         (arb_req_qos),
      .arb_req_rank        (arb_req_rank),
      .arb_req_bank        (arb_req_bank),
      .arb_req_row         (arb_req_row),
      .arb_req_col         (arb_req_col),
      .arb_beat_valid      (arb_beat_valid),
      .arb_beat_index      (arb_beat_index),
      .ecc_on              (ecc_on),
      .ecc_adm_use         (ecc_adm_use),
      .ecc_adm_line        (ecc_adm_line),
      .ecc_adm_fill        (ecc_adm_fill),
      .ecc_adm_fill_rank   (ecc_adm_fill_rank),
      .ecc_adm_fill_bank   (ecc_adm_fill_bank),
      .ecc_adm_fill_row    (ecc_adm_fill_row),
      .ecc_adm_fill_col    (ecc_adm_fill_col),
      .ecc_adm_wait        (ecc_adm_wait),
      .ecc_adm_wait_entry  (ecc_adm_wait_entry),
      .ecc_adm_wb          (ecc_adm_wb),
      .ecc_adm_wb_full     (ecc_adm_wb_full),
      .ecc_adm_wb_rank     (ecc_adm_wb_rank),
      .ecc_adm_wb_bank     (ecc_adm_wb_bank),
      .ecc_adm_wb_row      (ecc_adm_wb_row),
      .ecc_adm_wb_col      (ecc_adm_wb_col),
      .ecc_room            (ecc_room),
      .ecc_fill_done_valid (ecc_fill_done_valid),
      .ecc_fill_done_entry (ecc_fill_done_entry),
      .ecc_copy_done_valid (ecc_copy_done_valid),
      .ecc_copy_done_entry (ecc_copy_done_entry),
      .ecc_col_hold        (ecc_col_hold),
      .ecc_copy_lines      (ecc_copy_lines),
      .sched_adm_fill_entry(sched_adm_fill_entry),
      .sched_adm_wb_entry  (sched_adm_wb_entry),
      .sched_adm_wb_merge  (sched_adm_wb_merge),
      .sched_ready_ecc     (sched_ready_ecc),
      .sched_adm_ecc       (sched_adm_ecc),
      .sched_ready_rd      (sched_ready_rd),
      .sched_ready_wr      (sched_ready_wr),
      .sched_ready_rmw     (sched_ready_rmw),
      .sched_ready_scrub   (sched_ready_scrub),
      .arb_scrub_aged      (arb_scrub_aged),
      .sched_adm_valid     (sched_adm_valid),
      .sched_adm_entry     (sched_adm_entry),
      .tim_act_ready       (tim_act_ready),
      .tim_pre_ready       (tim_pre_ready),
      .tim_rd_ready        (tim_rd_ready),
      .tim_wr_ready        (tim_wr_ready),
      .tim_bank_open       (tim_bank_open),
      .tim_bank_row        (tim_bank_row),
      .ref_block           (ref_block),
      .ref_urgent          (ref_urgent),
      .sched_bank_busy     (sched_bank_busy),
      .sched_head_valid    (sched_head_valid),
      .sched_head_rank     (sched_head_rank),
      .sched_cmd_valid     (sched_cmd_valid),
      .sched_cmd           (sched_cmd),
      .sched_cmd_rank      (sched_cmd_rank),
      .sched_cmd_bank      (sched_cmd_bank),
      .sched_cmd_row       (sched_cmd_row),
      .sched_cmd_col       (sched_cmd_col),
      .sched_cmd_entry     (sched_cmd_entry),
      .sched_cmd_kind      (sched_cmd_kind),
      .sched_cmd_port      (sched_cmd_port),
      .sched_cmd_slot      (sched_cmd_slot),
      .sched_cmd_merge     (sched_cmd_merge),
      .sched_cmd_ecc       (sched_cmd_ecc),
      .sched_cmd_eline     (sched_cmd_eline),
      .dfi_sched_accept    (dfi_sched_accept),
      .dfi_acc_valid       (dfi_acc_valid),
      .dfi_acc_cmd         (dfi_acc_cmd),
      .dfi_acc_rank        (dfi_acc_rank),
      .dfi_acc_bank        (dfi_acc_bank),
      .dfi_wr_hold         (dfi_wr_hold),
      .dfi_wr_done_valid   (dfi_wr_done_valid),
      .dfi_wr_done_entry   (dfi_wr_done_entry),
      .dfi_merge_valid     (dfi_merge_valid),
      .dfi_merge_line      (dfi_merge_line),
      .dfi_merge_fixed     (dfi_merge_fixed),
      .sched_scrub_done    (sched_scrub_done),
      .sched_scrub_fixed   (sched_scrub_fixed),
      .sched_idle          (sched_idle),
      .sched_count         (sched_count)
  );

  // ===========================================================================
  // ECC line cache
  // ===========================================================================

  pdm_ecc u_ecc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ecc_on               (ecc_on),
      .ecc_flush_req        (ecc_flush_req),
      .ecc_inval            (ecc_inval),
      .ecc_flush_done       (chan_flush_done),
      .cfg_row_bits         (cfg_row_bits),
      .arb_req_valid        (arb_req_valid),
      .arb_req_kind         (arb_req_kind),
      .arb_req_rank         (arb_req_rank),
      .arb_req_bank         (arb_req_bank),
      .arb_req_row          (arb_req_row),
      .arb_req_col          (arb_req_col),
      .ecc_adm_use          (ecc_adm_use),
      .ecc_adm_line         (ecc_adm_line),
      .ecc_adm_fill         (ecc_adm_fill),
      .ecc_adm_fill_rank    (ecc_adm_fill_rank),
      .ecc_adm_fill_bank    (ecc_adm_fill_bank),
      .ecc_adm_fill_row     (ecc_adm_fill_row),
      .ecc_adm_fill_col     (ecc_adm_fill_col),
      .ecc_adm_wait         (ecc_adm_wait),
      .ecc_adm_wait_entry   (ecc_adm_wait_entry),
      .ecc_adm_wb           (ecc_adm_wb),
      .ecc_adm_wb_full      (ecc_adm_wb_full),
      .ecc_adm_wb_rank      (ecc_adm_wb_rank),
      .ecc_adm_wb_bank      (ecc_adm_wb_bank),
      .ecc_adm_wb_row       (ecc_adm_wb_row),
      .ecc_adm_wb_col       (ecc_adm_wb_col),
      .sched_adm_fill_entry (sched_adm_fill_entry),
      .sched_adm_wb_entry   (sched_adm_wb_entry),
      .sched_adm_wb_merge   (sched_adm_wb_merge),
      .sched_ready_ecc      (sched_ready_ecc),
      .ecc_room             (ecc_room),
      .ecc_fill_done_valid  (ecc_fill_done_valid),
      .ecc_fill_done_entry  (ecc_fill_done_entry),
      .ecc_copy_done_valid  (ecc_copy_done_valid),
      .ecc_copy_done_entry  (ecc_copy_done_entry),
      .ecc_col_hold         (ecc_col_hold),
      .ecc_wr_hold          (ecc_wr_hold),
      .ecc_copy_lines       (ecc_copy_lines),
      .ecc_idle             (ecc_idle),
      .dfi_ecc_rd_valid     (dfi_ecc_rd_valid),
      .dfi_ecc_rd_line      (dfi_ecc_rd_line),
      .dfi_ecc_rd_sector    (dfi_ecc_rd_sector),
      .dfi_ecc_rd_unpin     (dfi_ecc_rd_unpin),
      .dfi_ecc_unpin_valid  (dfi_ecc_unpin_valid),
      .dfi_ecc_unpin_line   (dfi_ecc_unpin_line),
      .ecc_rd_bytes         (ecc_rd_bytes),
      .dfi_ecc_wr_valid     (dfi_ecc_wr_valid),
      .dfi_ecc_wr_line      (dfi_ecc_wr_line),
      .dfi_ecc_wr_sector    (dfi_ecc_wr_sector),
      .dfi_ecc_wr_bytes     (dfi_ecc_wr_bytes),
      .dfi_fill_valid       (dfi_fill_valid),
      .dfi_fill_line        (dfi_fill_line),
      .dfi_fill_beat        (dfi_fill_beat),
      .dfi_fill_entry       (dfi_fill_entry),
      .dfi_fill_data        (dfi_fill_data),
      .ecc_copy_valid       (ecc_copy_valid),
      .ecc_copy_merge       (ecc_copy_merge),
      .ecc_copy_beat        (ecc_copy_beat),
      .ecc_copy_data        (ecc_copy_data),
      .ecc_copy_sector_valid(ecc_copy_sector_valid)
  );

  // ===========================================================================
  // Timing load
  // ===========================================================================
  // Each channel takes its own copy of the load one cycle late, so that the
  // sequencer flop no longer drives every counter of both channels.
  reg chan_tim_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_tim_load_q <= 1'b0;
    end else begin
      chan_tim_load_q <= fsw_tim_load;
    end
  end

  // ===========================================================================
  // Timing engine
  // ===========================================================================

  pdm_timing u_timing (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_tim_load    (chan_tim_load_q),
      .fsw_init_busy   (fsw_init_busy),
      .cfg_trcd        (cfg_trcd),
      .cfg_trppb       (cfg_trppb),
      .cfg_trpab       (cfg_trpab),
      .cfg_tras        (cfg_tras),
      .cfg_trc         (cfg_trc),
      .cfg_trrd        (cfg_trrd),
      .cfg_tfaw        (cfg_tfaw),
      .cfg_trtp        (cfg_trtp),
      .cfg_twrpre      (cfg_twrpre),
      .cfg_tccd        (cfg_tccd),
      .cfg_trtrs       (cfg_trtrs),
      .cfg_trtw        (cfg_trtw),
      .cfg_twtr        (cfg_twtr),
      .cfg_twtrr       (cfg_twtrr),
      .cfg_tmrw        (cfg_tmrw),
      .cfg_tmrd        (cfg_tmrd),
      .cfg_trfcpb      (cfg_trfcpb),
      .cfg_trfcab      (cfg_trfcab),
      .cfg_tpbr2pbr    (cfg_tpbr2pbr),
      .cfg_tmrr        (cfg_tmrr),
      .cfg_tzqlat      (cfg_tzqlat),
      .cfg_derate      (cfg_derate),
      .cfg_tzqcal      (cfg_tzqcal),
      .ref_derate      (ref_derate),
      .dfi_acc_valid   (dfi_acc_valid),
      .dfi_acc_cmd     (dfi_acc_cmd),
      .dfi_acc_rank    (dfi_acc_rank),
      .dfi_acc_bank    (dfi_acc_bank),
      .dfi_acc_row     (dfi_acc_row),
      .dfi_acc_mrf     (dfi_acc_mrf),
      .fsw_dqt_rank    (fsw_dqt_rank),
      .tim_act_ready   (tim_act_ready),
      .tim_pre_ready   (tim_pre_ready),
      .tim_rd_ready    (tim_rd_ready),
      .tim_wr_ready    (tim_wr_ready),
      .tim_refpb_ready (tim_refpb_ready),
      .tim_refab_ready (tim_refab_ready),
      .tim_prea_ready  (tim_prea_ready),
      .tim_mr_ready    (tim_mr_ready),
      .tim_osc_ready   (tim_osc_ready),
      .tim_mrr_ready   (tim_mrr_ready),
      .tim_zql_ready   (tim_zql_ready),
      .tim_mpc_rd_ready(tim_mpc_rd_ready),
      .tim_mpc_wr_ready(tim_mpc_wr_ready),
      .tim_ref_busy    (tim_ref_busy),
      .tim_spacing_busy(tim_spacing_busy),
      .tim_bank_open   (tim_bank_open),
      .tim_bank_row    (tim_bank_row)
  );

  // ===========================================================================
  // Refresh and maintenance
  // ===========================================================================

  pdm_refresh u_refresh (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_traffic_en  (fsw_traffic_en),
      .fsw_dqt_busy    (fsw_dqt_busy),
      .fsw_init_busy   (fsw_init_busy),
      .dqt_lev_hold    (dqt_lev_hold),
      .fsw_tim_load    (chan_tim_load_q),
      .fsw_pullin_req  (fsw_pullin_req || dqt_pullin_req),
      .ref_pullin_done (chan_pullin_done),
      .fsw_ref_hold    (fsw_ref_hold),
      .fsw_freq_window (fsw_freq_window),
      .fsw_seq_valid   (fsw_seq_valid),
      .fsw_seq_cmd     (fsw_seq_cmd),
      .fsw_seq_rank    (fsw_seq_rank),
      .fsw_seq_mrf     (fsw_seq_mrf),
      .fsw_seq_mrv     (fsw_seq_mrv),
      .ref_seq_accept  (chan_seq_accept),
      .ref_quiet       (ref_quiet),
      .cfg_two_ranks   (cfg_two_ranks),
      .cfg_ref_en      (cfg_ref_en),
      .cfg_mr4_en      (cfg_mr4_en),
      .cfg_zq_en       (cfg_zq_en),
      .cfg_trefi       (cfg_trefi),
      .cfg_ref_all_bank(cfg_ref_all_bank),
      .cfg_tgt_trefi   (cfg_tgt_trefi),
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
      .dfi_mrr_valid   (dfi_mrr_valid && (dfi_mrr_src == PDM_MRR_SRC_REF)),
      .dfi_mrr_value   (dfi_mrr_value),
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
      .ref_rank_rate   (chan_rank_rate),
      .ref_rate_change (chan_rate_change),
      .ref_debt        (chan_ref_debt),
      .ref_pending     (ref_pending)
  );

  // ===========================================================================
  // DQ trainer and drift tracker
  // ===========================================================================
  // The trainer owns the sequencer path while it runs, and the sequencer
  // issues nothing of its own then.
  wire       chan_seq_cmd_valid = fsw_dqt_run ? dqt_cmd_valid : seq_cmd_valid;
  wire [3:0] chan_seq_cmd = fsw_dqt_run ? dqt_cmd : seq_cmd;
  wire       chan_seq_cmd_rank = fsw_dqt_run ? dqt_cmd_rank : seq_cmd_rank;
  wire [3:0] chan_seq_cmd_mrf = fsw_dqt_run ? dqt_cmd_mrf : seq_cmd_mrf;
  wire [7:0] chan_seq_cmd_mrv = fsw_dqt_run ? dqt_cmd_mrv : seq_cmd_mrv;

  pdm_dqtrain u_dqtrain (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsw_dqt_start     (fsw_dqt_start),
      .fsw_dqt_rank      (fsw_dqt_rank),
      .fsw_dqt_run       (fsw_dqt_run),
      .ref_margin_ok     (ref_margin_ok),
      .ref_pullin_done   (chan_pullin_done),
      .ref_pending       (ref_pending),
      .tim_mr_ready      (tim_mr_ready),
      .tim_mpc_rd_ready  (tim_mpc_rd_ready),
      .tim_mpc_wr_ready  (tim_mpc_wr_ready),
      .dfi_acc_valid     (dfi_acc_valid),
      .dfi_train_rd_valid(dfi_train_rd_valid),
      .dfi_train_rd_data (dfi_train_rd_data),
      .phy_wl_valid      (phy_wl_valid),
      .phy_wl_level      (phy_wl_level),
      .drift_count_valid (drift_count_valid),
      .drift_count       (drift_count),
      .drift_base_fail   (drift_base_fail),
      .cfg_lev_samples   (cfg_lev_samples),
      .cfg_lev_run       (cfg_lev_run),
      .cfg_lev_settle    (cfg_lev_settle),
      .cfg_delay_settle  (cfg_delay_settle),
      .cfg_vref_settle   (cfg_vref_settle),
      .cfg_rd_vref_min   (cfg_rd_vref_min),
      .cfg_rd_vref_max   (cfg_rd_vref_max),
      .cfg_rd_vref_step  (cfg_rd_vref_step),
      .cfg_tap_step      (cfg_tap_step),
      .cfg_min_width     (cfg_min_width),
      .cfg_wr_vref_min   (cfg_wr_vref_min),
      .cfg_wr_vref_max   (cfg_wr_vref_max),
      .cfg_wr_vref_step  (cfg_wr_vref_step),
      .cfg_patterns      (cfg_patterns),
      .cfg_rd_pat_a      (cfg_rd_pat_a),
      .cfg_rd_pat_b      (cfg_rd_pat_b),
      .dqt_cmd_valid     (dqt_cmd_valid),
      .dqt_cmd           (dqt_cmd),
      .dqt_cmd_rank      (dqt_cmd_rank),
      .dqt_cmd_mrf       (dqt_cmd_mrf),
      .dqt_cmd_mrv       (dqt_cmd_mrv),
      .dqt_pullin_req    (dqt_pullin_req),
      .dqt_lev_hold      (dqt_lev_hold),
      .dqt_lane_valid    (dqt_lane_valid),
      .dqt_lane_wl_delay (dqt_lane_wl_delay),
      .dqt_lane_wr_delay (dqt_lane_wr_delay),
      .dqt_lane_rd_delay (dqt_lane_rd_delay),
      .dqt_lane_rd_vref  (dqt_lane_rd_vref),
      .phy_wl_pulse      (phy_wl_pulse),
      .dqt_osc_req       (dqt_osc_req),
      .dqt_rank_done     (chan_dqt_rank_done),
      .dqt_rank_fail     (chan_dqt_rank_fail),
      .dqt_attempt_fail  (chan_dqt_attempt_fail),
      .dqt_fail_step     (chan_dqt_fail_step),
      .dqt_fail_lane     (chan_dqt_fail_lane),
      .dqt_res_wl        (chan_dqt_res_wl),
      .dqt_res_wr        (chan_dqt_res_wr),
      .dqt_res_rd        (chan_dqt_res_rd),
      .dqt_res_rd_vref   (chan_dqt_res_rd_vref),
      .dqt_res_vref_dq   (chan_dqt_res_vref_dq),
      .dqt_res_base      (chan_dqt_res_base)
  );

  pdm_dqdrift u_dqdrift (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsw_traffic_en   (fsw_traffic_en),
      .fsw_tim_load     (chan_tim_load_q),
      .cfg_drift_en     (cfg_drift_en),
      .cfg_two_ranks    (cfg_two_ranks),
      .cfg_interval     (cfg_drift_interval),
      .cfg_run          (cfg_drift_run),
      .cfg_tmrw         (cfg_tmrw),
      .cfg_tpc          (cfg_drift_tpc),
      .cfg_limit        (cfg_drift_limit),
      .cfg_trained_wr   (cfg_lane_wr),
      .cfg_baseline     (cfg_lane_base),
      .dqt_osc_req      (dqt_osc_req),
      .fsw_dqt_rank     (fsw_dqt_rank),
      .tim_osc_ready    (tim_osc_ready),
      .tim_mrr_ready    (tim_mrr_ready),
      .dfi_acc_valid    (dfi_acc_valid),
      .dfi_acc_cmd      (dfi_acc_cmd),
      .dfi_acc_rank     (dfi_acc_rank),
      .dfi_drift_accept (dfi_drift_accept),
      .dfi_mrr_valid    (dfi_mrr_valid),
      .dfi_mrr_src      (dfi_mrr_src),
      .dfi_mrr_value    (dfi_mrr_value),
      .dfi_upd_done     (dfi_upd_done),
      .drift_cmd_valid  (drift_cmd_valid),
      .drift_cmd        (drift_cmd),
      .drift_cmd_rank   (drift_cmd_rank),
      .drift_cmd_mrf    (drift_cmd_mrf),
      .drift_upd_req    (drift_upd_req),
      .drift_upd_rank   (drift_upd_rank),
      .drift_upd_delay  (drift_upd_delay),
      .drift_measured   (drift_measured),
      .drift_count_valid(drift_count_valid),
      .drift_count_rank (drift_count_rank),
      .drift_count      (drift_count),
      .drift_corr       (drift_corr),
      .drift_limit      (drift_limit),
      .drift_base_fail  (drift_base_fail)
  );

  assign chan_drift_measured    = drift_measured;
  assign chan_drift_limit       = drift_limit;
  assign chan_drift_count_valid = drift_count_valid;
  assign chan_drift_count_rank  = drift_count_rank;
  assign chan_drift_count       = drift_count;
  assign chan_drift_corr        = drift_corr;

  // ===========================================================================
  // Command issue and data path
  // ===========================================================================

  pdm_dfi u_dfi (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fsw_tim_load         (chan_tim_load_q),
      .cfg_wl               (cfg_wl),
      .cfg_ca_delay         (cfg_ca_delay),
      .fsw_cat_rank         (fsw_cat_rank),
      .cat_delay_valid      (cat_delay_valid),
      .cat_delay            (cat_delay),
      .cfg_drift_en         (cfg_drift_en),
      .cfg_lane_wl          (cfg_lane_wl),
      .cfg_lane_wr          (cfg_lane_wr),
      .cfg_lane_rd          (cfg_lane_rd),
      .cfg_lane_rd_vref     (cfg_lane_rd_vref),
      .fsw_dqt_rank         (fsw_dqt_rank),
      .dqt_lane_valid       (dqt_lane_valid),
      .dqt_lane_wl_delay    (dqt_lane_wl_delay),
      .dqt_lane_wr_delay    (dqt_lane_wr_delay),
      .dqt_lane_rd_delay    (dqt_lane_rd_delay),
      .dqt_lane_rd_vref     (dqt_lane_rd_vref),
      .seq_cmd_valid        (chan_seq_cmd_valid),
      .seq_cmd              (chan_seq_cmd),
      .seq_cmd_rank         (chan_seq_cmd_rank),
      .seq_cmd_mrf          (chan_seq_cmd_mrf),
      .seq_cmd_mrv          (chan_seq_cmd_mrv),
      .ref_cmd_valid        (ref_cmd_valid),
      .ref_cmd_urgent       (ref_cmd_urgent),
      .ref_cmd              (ref_cmd),
      .ref_cmd_rank         (ref_cmd_rank),
      .ref_cmd_bank         (ref_cmd_bank),
      .ref_cmd_mrf          (ref_cmd_mrf),
      .ref_cmd_mrv          (ref_cmd_mrv),
      .dfi_ref_accept       (dfi_ref_accept),
      .sched_cmd_valid      (sched_cmd_valid),
      .sched_cmd            (sched_cmd),
      .sched_cmd_rank       (sched_cmd_rank),
      .sched_cmd_bank       (sched_cmd_bank),
      .sched_cmd_row        (sched_cmd_row),
      .sched_cmd_col        (sched_cmd_col),
      .sched_cmd_entry      (sched_cmd_entry),
      .sched_cmd_kind       (sched_cmd_kind),
      .sched_cmd_port       (sched_cmd_port),
      .sched_cmd_slot       (sched_cmd_slot),
      .sched_cmd_merge      (sched_cmd_merge),
      .sched_cmd_ecc        (sched_cmd_ecc),
      .sched_cmd_eline      (sched_cmd_eline),
      .dfi_sched_accept     (dfi_sched_accept),
      .drift_cmd_valid      (drift_cmd_valid),
      .drift_cmd            (drift_cmd),
      .drift_cmd_rank       (drift_cmd_rank),
      .drift_cmd_mrf        (drift_cmd_mrf),
      .dfi_drift_accept     (dfi_drift_accept),
      .drift_upd_req        (drift_upd_req),
      .drift_upd_rank       (drift_upd_rank),
      .drift_upd_delay      (drift_upd_delay),
      .drift_measured       (drift_measured),
      .drift_limit          (drift_limit),
      .chan_peer_limit      (chan_peer_limit),
      .cfg_dq_stale         (cfg_dq_stale),
      .dfi_upd_done         (dfi_upd_done),
      .dfi_wr_hold          (dfi_wr_hold),
      .dfi_acc_valid        (dfi_acc_valid),
      .dfi_acc_cmd          (dfi_acc_cmd),
      .dfi_acc_rank         (dfi_acc_rank),
      .dfi_acc_bank         (dfi_acc_bank),
      .dfi_acc_row          (dfi_acc_row),
      .dfi_acc_mrf          (dfi_acc_mrf),
      .sched_adm_valid      (sched_adm_valid),
      .sched_adm_entry      (sched_adm_entry),
      .sched_adm_ecc        (sched_adm_ecc),
      .sched_scrub_done     (sched_scrub_done),
      .sched_scrub_fixed    (sched_scrub_fixed),
      .arb_beat_valid       (arb_beat_valid),
      .arb_beat_index       (arb_beat_index),
      .arb_beat_data        (arb_beat_data),
      .arb_beat_strb        (arb_beat_strb),
      .dfi_wr_done_valid    (dfi_wr_done_valid),
      .dfi_wr_done_entry    (dfi_wr_done_entry),
      .dfi_merge_valid      (dfi_merge_valid),
      .dfi_merge_line       (dfi_merge_line),
      .dfi_merge_fixed      (dfi_merge_fixed),
      .chan_ret_valid       (chan_ret_valid),
      .chan_ret_port        (chan_ret_port),
      .chan_ret_slot        (chan_ret_slot),
      .chan_ret_beat        (chan_ret_beat),
      .chan_ret_data        (chan_ret_data),
      .chan_ret_err         (chan_ret_err),
      .dfi_ecc_rd_valid     (dfi_ecc_rd_valid),
      .dfi_ecc_rd_line      (dfi_ecc_rd_line),
      .dfi_ecc_rd_sector    (dfi_ecc_rd_sector),
      .dfi_ecc_rd_unpin     (dfi_ecc_rd_unpin),
      .dfi_ecc_unpin_valid  (dfi_ecc_unpin_valid),
      .dfi_ecc_unpin_line   (dfi_ecc_unpin_line),
      .ecc_rd_bytes         (ecc_rd_bytes),
      .ecc_wr_hold          (ecc_wr_hold),
      .dfi_ecc_wr_valid     (dfi_ecc_wr_valid),
      .dfi_ecc_wr_line      (dfi_ecc_wr_line),
      .dfi_ecc_wr_sector    (dfi_ecc_wr_sector),
      .dfi_ecc_wr_bytes     (dfi_ecc_wr_bytes),
      .dfi_fill_valid       (dfi_fill_valid),
      .dfi_fill_line        (dfi_fill_line),
      .dfi_fill_beat        (dfi_fill_beat),
      .dfi_fill_entry       (dfi_fill_entry),
      .dfi_fill_data        (dfi_fill_data),
      .ecc_copy_valid       (ecc_copy_valid),
      .ecc_copy_merge       (ecc_copy_merge),
      .ecc_copy_beat        (ecc_copy_beat),
      .ecc_copy_data        (ecc_copy_data),
      .ecc_copy_sector_valid(ecc_copy_sector_valid),
      .dfi_ce_valid         (chan_ce_valid),
      .dfi_ce_count         (chan_ce_count),
      .dfi_ce_addr          (chan_ce_addr),
      .dfi_ce_synd          (chan_ce_synd),
      .dfi_ce_word          (chan_ce_word),
      .dfi_ce_rmw           (chan_ce_rmw),
      .dfi_ce_scrub         (chan_ce_scrub),
      .dfi_ue_valid         (chan_ue_valid),
      .dfi_ue_count         (chan_ue_count),
      .dfi_ue_addr          (chan_ue_addr),
      .dfi_ue_synd          (chan_ue_synd),
      .dfi_ue_word          (chan_ue_word),
      .dfi_ue_rmw           (chan_ue_rmw),
      .dfi_ue_scrub         (chan_ue_scrub),
      .dfi_poison_valid     (chan_poison_valid),
      .dfi_poison_count     (chan_poison_count),
      .dfi_scrub_done_valid (chan_scrub_done_valid),
      .dfi_scrub_done_fixed (chan_scrub_done_fixed),
      .dfi_scrub_done_uncorr(chan_scrub_done_uncorr),
      .dfi_mrr_valid        (dfi_mrr_valid),
      .dfi_mrr_value        (dfi_mrr_value),
      .dfi_mrr_src          (dfi_mrr_src),
      .dfi_train_rd_valid   (dfi_train_rd_valid),
      .dfi_train_rd_data    (dfi_train_rd_data),
      .dfi_idle             (dfi_idle),
      .dfi_data_busy        (dfi_data_busy),
      .phy_cmd_valid        (phy_cmd_valid),
      .phy_cmd              (phy_cmd),
      .phy_cmd_rank         (phy_cmd_rank),
      .phy_cmd_bank         (phy_cmd_bank),
      .phy_cmd_row          (phy_cmd_row),
      .phy_cmd_col          (phy_cmd_col),
      .phy_cmd_mrf          (phy_cmd_mrf),
      .phy_cmd_mrv          (phy_cmd_mrv),
      .phy_wr_valid         (phy_wr_valid),
      .phy_wr_data          (phy_wr_data),
      .phy_rd_valid         (phy_rd_valid),
      .phy_rd_data          (phy_rd_data),
      .phy_mrr_valid        (phy_mrr_valid),
      .phy_mrr_value        (phy_mrr_value),
      .phy_ca_delay0        (phy_ca_delay0),
      .phy_ca_delay1        (phy_ca_delay1),
      .phy_lane_wl_delay    (phy_lane_wl_delay),
      .phy_lane_wr_delay    (phy_lane_wr_delay),
      .phy_lane_rd_delay    (phy_lane_rd_delay),
      .phy_lane_rd_vref     (phy_lane_rd_vref)
  );

  // ===========================================================================
  // CA training
  // ===========================================================================

  pdm_catrain u_catrain (
      .clk                (clk),
      .rst_n              (rst_n),
      .fsw_cat_start      (fsw_cat_start),
      .fsw_cat_rank       (fsw_cat_rank),
      .fsw_cat_run        (fsw_cat_run),
      .ref_margin_ok      (ref_margin_ok),
      .cfg_vref_min       (cfg_cat_vref_min),
      .cfg_vref_max       (cfg_cat_vref_max),
      .cfg_vref_step      (cfg_cat_vref_step),
      .cfg_tap_step       (cfg_cat_tap_step),
      .cfg_min_width      (cfg_cat_min_width),
      .cfg_vref_settle    (cfg_cat_vref_settle),
      .cfg_delay_settle   (cfg_cat_delay_settle),
      .cfg_patterns       (cfg_cat_patterns),
      .cat_session_end    (chan_cat_session_end),
      .cat_rank_done      (chan_cat_rank_done),
      .cat_rank_fail      (chan_cat_rank_fail),
      .cat_attempt_fail   (chan_cat_attempt_fail),
      .cat_res_tap        (chan_cat_res_tap),
      .cat_res_vref       (chan_cat_res_vref),
      .cat_res_width      (chan_cat_res_width),
      .cat_delay_valid    (cat_delay_valid),
      .cat_delay          (cat_delay),
      .phy_ca_valid       (phy_ca_valid),
      .phy_ca_rank        (phy_ca_rank),
      .phy_ca_pattern     (phy_ca_pattern),
      .phy_ca_vref        (phy_ca_vref),
      .phy_ca_sample_valid(phy_ca_sample_valid),
      .phy_ca_sample      (phy_ca_sample)
  );

  // ===========================================================================
  // Switch status
  // ===========================================================================
  localparam integer DRAIN_CYCLES = 4;

  reg  [DRAIN_CYCLES-2:0] chan_drain_hist_q;
  reg                     chan_ref_quiet_q;
  reg                     chan_tim_idle_q;
  reg                     chan_drained_q;
  wire                    chan_drain_acc;

  // An MRR counts with the queue commands, so its response is awaited too.
  assign chan_drain_acc = dfi_sched_accept || (dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_MRR));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_drain_hist_q <= {(DRAIN_CYCLES - 1) {1'b0}};
      chan_ref_quiet_q  <= 1'b0;
      chan_tim_idle_q   <= 1'b0;
      chan_drained_q    <= 1'b0;
    end else begin
      chan_drain_hist_q <= {chan_drain_hist_q[DRAIN_CYCLES-3:0], chan_drain_acc};
      chan_ref_quiet_q  <= ref_quiet && !tim_ref_busy;
      chan_tim_idle_q   <= !tim_spacing_busy;
      chan_drained_q    <= !chan_drain_acc && !(|chan_drain_hist_q) && !dfi_data_busy;
    end
  end

  assign chan_ref_quiet     = chan_ref_quiet_q;
  assign chan_tim_idle      = chan_tim_idle_q;
  assign chan_drained       = chan_drained_q;
  assign chan_prea_ready    = tim_prea_ready;
  assign chan_mr_ready      = tim_mr_ready;
  assign chan_rank_closed   = tim_refab_ready;

  // Margin of the training engine, for a channel whose rank is done
  assign chan_ref_margin_ok = ref_margin_ok;

endmodule
