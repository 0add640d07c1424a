// =============================================================================
// pdm_regs.v : APB register block, status and strobes
// =============================================================================

module pdm_regs (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         apb_psel,
    input  wire         apb_penable,
    input  wire         apb_pwrite,
    input  wire [ 11:0] apb_paddr,
    input  wire [ 31:0] apb_pwdata,
    input  wire [  3:0] apb_pstrb,
    input  wire [  2:0] apb_pprot,
    output reg  [ 31:0] apb_prdata,
    output wire         apb_pready,
    output wire         apb_pslverr,
    output wire         irq,
    output wire         regs_init_start,
    output wire         cfg_two_ranks,
    output wire [  1:0] cfg_row_bits,
    output wire         cfg_bank_xor,
    output wire [  1:0] cfg_boot_sp,
    output wire         cfg_ref_en,
    output wire         cfg_mr4_en,
    output wire         cfg_zq_en,
    output wire [  5:0] cfg_wr_high,
    output wire [  5:0] cfg_wr_low,
    output wire [ 15:0] cfg_starve,
    output wire [  3:0] cfg_high_qos,
    output wire [ 15:0] cfg_arb_age,
    output wire [ 15:0] cfg_port_qos,
    output wire [  6:0] cfg_postpone,
    output wire [  6:0] cfg_urgent,
    output wire [ 23:0] cfg_init_reset,
    output wire [ 23:0] cfg_init_cke,
    output wire [ 23:0] cfg_init_cmd,
    input  wire [  1:0] fsw_run_sp,
    input  wire [  1:0] fsw_tgt_sp,
    output wire [  7:0] cfg_trcd,
    output wire [  7:0] cfg_trppb,
    output wire [  7:0] cfg_trpab,
    output wire [  7:0] cfg_tras,
    output wire [  7:0] cfg_trc,
    output wire [  7:0] cfg_trrd,
    output wire [  7:0] cfg_tfaw,
    output wire [  7:0] cfg_trtp,
    output wire [  7:0] cfg_twrpre,
    output wire [  7:0] cfg_tccd,
    output wire [  7:0] cfg_trtrs,
    output wire [  7:0] cfg_trtw,
    output wire [  7:0] cfg_twtr,
    output wire [  7:0] cfg_twtrr,
    output wire [  7:0] cfg_tmrw,
    output wire [  7:0] cfg_tmrd,
    output wire [  7:0] cfg_trfcpb,
    output wire [  7:0] cfg_trfcab,
    output wire [  7:0] cfg_tpbr2pbr,
    output wire [  7:0] cfg_tmrr,
    output wire [  7:0] cfg_tzqlat,
    output wire [  7:0] cfg_derate,
    output wire [  7:0] cfg_wl,
    output wire [ 15:0] cfg_tzqcal,
    output wire [ 15:0] cfg_trefi,
    output wire         cfg_ref_all_bank,
    output wire [ 23:0] cfg_mr4_interval,
    output wire [ 23:0] cfg_zq_interval,
    output wire [ 15:0] cfg_period,
    output wire [ 15:0] cfg_tfc,
    output wire [ 31:0] cfg_tgt_mr_rank0,
    output wire [ 31:0] cfg_tgt_mr_rank1,
    output wire [ 31:0] cfg_tgt_vref_ca,
    output wire [ 15:0] cfg_tgt_vref_default,
    output wire [ 15:0] cfg_tgt_period,
    output wire [ 15:0] cfg_tgt_tfc,
    output wire [ 15:0] cfg_tgt_trefi,
    output wire [ 23:0] cfg_ca_delay,
    output wire         regs_fsw_req,
    output wire [  1:0] cfg_fsw_target,
    output wire [  3:0] cfg_fsw_usable,
    output wire [  1:0] cfg_fsw_recovery,
    output wire [ 31:0] cfg_fsw_timeout0,
    output wire [ 23:0] cfg_fsw_timeout1,
    input  wire [ 31:0] fsw_status,
    input  wire         fsw_busy,
    input  wire         fsw_irq_done,
    input  wire         fsw_irq_abort,
    input  wire         fsw_irq_fatal,
    input  wire         fsw_irq_refused,
    output wire         regs_cat_start,
    output wire [  1:0] cfg_cat_target,
    output wire [  3:0] cfg_cat_needs,
    output wire [  3:0] cfg_cat_trained,
    output wire [  6:0] cfg_cat_vref_min,
    output wire [  6:0] cfg_cat_vref_max,
    output wire [  3:0] cfg_cat_vref_step,
    output wire [  3:0] cfg_cat_tap_step,
    output wire [  5:0] cfg_cat_min_width,
    output wire [  7:0] cfg_cat_vref_settle,
    output wire [  7:0] cfg_cat_delay_settle,
    output wire [  3:0] cfg_cat_patterns,
    output wire [  6:0] cfg_cat_margin,
    input  wire [  7:0] fsw_cat_status,
    input  wire         fsw_cat_commit,
    input  wire [  1:0] fsw_cat_sp,
    input  wire         fsw_cat_rank,
    input  wire         fsw_irq_cat_done,
    input  wire         fsw_irq_cat_fail,
    input  wire [  1:0] chan_cat_rank_fail,
    input  wire [ 11:0] chan_cat_res_tap,
    input  wire [ 13:0] chan_cat_res_vref,
    input  wire [ 11:0] chan_cat_res_width,
    input  wire         fsw_init_done,
    input  wire         fsw_init_busy,
    input  wire [  1:0] chan_idle,
    input  wire [  5:0] ch0_rank_rate,
    input  wire [  5:0] ch1_rank_rate,
    input  wire [  1:0] rate_change,
    input  wire [  3:0] port_decerr_valid,
    input  wire [127:0] port_decerr_addr,
    input  wire [  3:0] port_decerr_write,
    output wire         cfg_ecc_en,
    input  wire         ecc_on,
    input  wire         ecc_busy,
    input  wire [  1:0] ecc_ce_valid,
    input  wire [  3:0] ecc_ce_count,
    input  wire [ 49:0] ecc_ce_addr,
    input  wire [ 15:0] ecc_ce_synd,
    input  wire [  5:0] ecc_ce_word,
    input  wire [  1:0] ecc_ce_rmw,
    input  wire [  1:0] ecc_ue_valid,
    input  wire [  3:0] ecc_ue_count,
    input  wire [ 49:0] ecc_ue_addr,
    input  wire [ 15:0] ecc_ue_synd,
    input  wire [  5:0] ecc_ue_word,
    input  wire [  1:0] ecc_ue_rmw,
    input  wire [  3:0] port_idle,
    input  wire [  1:0] ecc_ce_scrub,
    input  wire [  1:0] ecc_ue_scrub,
    input  wire [  1:0] ecc_poison_valid,
    input  wire [  3:0] ecc_poison_count,
    input  wire [  1:0] scrub_done_valid,
    input  wire [  1:0] scrub_done_fixed,
    input  wire [  1:0] scrub_done_uncorr,
    input  wire [  1:0] scrub_pass_done,
    input  wire [ 49:0] scrub_pos,
    input  wire [  1:0] scrub_on,
    input  wire [ 31:0] ref_debt,
    input  wire         fsw_cat_fail_valid,
    input  wire [  1:0] fsw_cat_fail_sp,
    input  wire [  1:0] fsw_cat_fail_chan,
    input  wire         fsw_cat_fail_rank,
    input  wire         fsw_cat_fail_retry,
    output wire         cfg_scrub_en,
    output wire [ 23:0] cfg_scrub_interval,
    output wire [ 24:0] cfg_scrub_start,
    output wire [ 24:0] cfg_scrub_end,
    input  wire         fsw_dqt_busy,
    input  wire         fsw_dq_retraining,
    input  wire         fsw_init_fail,
    input  wire         fsw_irq_dqt_fail,
    input  wire [  3:0] fsw_dqt_unusable,
    input  wire         fsw_dqt_hold,
    input  wire         fsw_dqt_commit,
    input  wire         fsw_dqt_stale,
    input  wire [  1:0] fsw_dqt_sp,
    input  wire [ 23:0] chan_dqt_res_wl,
    input  wire [ 23:0] chan_dqt_res_wr,
    input  wire [ 23:0] chan_dqt_res_rd,
    input  wire [ 27:0] chan_dqt_res_rd_vref,
    input  wire [ 13:0] chan_dqt_res_vref_dq,
    input  wire [ 31:0] chan_dqt_res_base,
    input  wire         fsw_dqt_fail_valid,
    input  wire [  1:0] fsw_dqt_fail_sp,
    input  wire         fsw_dqt_fail_chan,
    input  wire         fsw_dqt_fail_rank,
    input  wire [  1:0] fsw_dqt_fail_step,
    input  wire         fsw_dqt_fail_lane,
    input  wire         fsw_dqt_fail_retry,
    input  wire [  1:0] chan_drift_count_valid,
    input  wire [  1:0] chan_drift_count_rank,
    input  wire [ 31:0] chan_drift_count,
    input  wire [ 31:0] chan_drift_corr,
    input  wire [  1:0] chan_drift_limit,
    output wire         regs_dqt_retrain,
    output wire         cfg_dqt_en,
    output wire         cfg_drift_en,
    output wire [  3:0] cfg_lev_samples,
    output wire [  3:0] cfg_lev_run,
    output wire [  7:0] cfg_lev_settle,
    output wire [  7:0] cfg_delay_settle,
    output wire [  7:0] cfg_vref_settle,
    output wire [  6:0] cfg_rd_vref_min,
    output wire [  6:0] cfg_rd_vref_max,
    output wire [  3:0] cfg_rd_vref_step,
    output wire [  3:0] cfg_tap_step,
    output wire [  5:0] cfg_min_width,
    output wire [  6:0] cfg_wr_vref_min,
    output wire [  6:0] cfg_wr_vref_max,
    output wire [  3:0] cfg_wr_vref_step,
    output wire [  3:0] cfg_patterns,
    output wire [  7:0] cfg_rd_pat_a,
    output wire [  7:0] cfg_rd_pat_b,
    output wire [  3:0] cfg_dqt_valid,
    output wire [  3:0] cfg_dqt_stale,
    output wire [ 23:0] cfg_drift_interval,
    output wire [ 15:0] cfg_drift_run,
    output wire [  7:0] cfg_drift_tpc,
    output wire [  6:0] cfg_drift_limit,
    output wire [ 47:0] cfg_run_wl,
    output wire [ 47:0] cfg_run_wr,
    output wire [ 47:0] cfg_run_rd,
    output wire [ 55:0] cfg_run_rd_vref,
    output wire [ 63:0] cfg_run_base,
    output wire [ 27:0] cfg_tgt_vref_dq,
    output wire         cfg_tgt_dq_valid
);

  // The shared includes declare every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam integer GLOBAL_WORDS = 64;
  localparam integer SP_WORDS = PDM_NUM_SP * 16;
  localparam integer CAT_WORDS = PDM_NUM_SP * 4;

  // Word index of a global offset
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic integer word_of(input [11:0] addr);
    word_of = {26'd0, addr[7:2]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // APB decode
  // ===========================================================================
  // The address is decoded and the read word captured in the setup phase, so
  // the access phase sees registered data and no decode sits on the write path.
  wire [11:0] apb_word_addr = {apb_paddr[11:2], 2'b00};
  wire apb_setup = apb_psel && !apb_penable;
  wire apb_access = apb_psel && apb_penable;

  wire [5:0] regs_word = apb_paddr[7:2];
  wire regs_global_hit = (apb_paddr[11:8] == 4'h0);
  wire regs_sp_hit = (apb_paddr[11:8] == 4'h1);
  wire regs_cat_hit = (apb_paddr[11:6] == 6'b001000) && (apb_paddr[3:2] != 2'b11);

  wire [GLOBAL_WORDS-1:0] regs_rw_map;
  reg [GLOBAL_WORDS-1:0] regs_global_map;

  always @(*) begin
    regs_global_map                                   = regs_rw_map;
    regs_global_map[word_of(PDM_REG_ID)]              = 1'b1;
    regs_global_map[word_of(PDM_REG_STATUS)]          = 1'b1;
    regs_global_map[word_of(PDM_REG_IRQ_STATUS)]      = 1'b1;
    regs_global_map[word_of(PDM_REG_DECERR_ADDR)]     = 1'b1;
    regs_global_map[word_of(PDM_REG_DECERR_INFO)]     = 1'b1;
    regs_global_map[word_of(PDM_REG_MR4_STATUS)]      = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_COUNT0)]      = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_COUNT1)]      = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_CE_ADDR0)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_CE_INFO0)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_UE_ADDR0)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_UE_INFO0)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_CE_ADDR1)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_CE_INFO1)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_UE_ADDR1)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_UE_INFO1)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_POISON)]      = 1'b1;
    regs_global_map[word_of(PDM_REG_FSW_STATUS)]      = 1'b1;
    regs_global_map[word_of(PDM_REG_CAT_STATUS)]      = 1'b1;
    regs_global_map[word_of(PDM_REG_SCRUB_POS0)]      = 1'b1;
    regs_global_map[word_of(PDM_REG_SCRUB_POS1)]      = 1'b1;
    regs_global_map[word_of(PDM_REG_SCRUB_PASSES)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_SCRUB_COUNT0)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_SCRUB_COUNT1)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_FIRST_ADDR0)] = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_FIRST_INFO0)] = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_FIRST_ADDR1)] = 1'b1;
    regs_global_map[word_of(PDM_REG_ECC_FIRST_INFO1)] = 1'b1;
    regs_global_map[word_of(PDM_REG_CAT_FAIL_LOG)]    = 1'b1;
    regs_global_map[word_of(PDM_REG_FSW_ABORT_LOG)]   = 1'b1;
    regs_global_map[word_of(PDM_REG_FSW_FATAL_LOG)]   = 1'b1;
    regs_global_map[word_of(PDM_REG_REF_DEBT)]        = 1'b1;
    regs_global_map[word_of(PDM_REG_REF_DEBT_MAX)]    = 1'b1;
  end

  wire regs_dq_hit;
  wire regs_mapped = (regs_global_hit && regs_global_map[regs_word]) || regs_sp_hit ||
      regs_cat_hit || regs_dq_hit;

  // Selects of the access phase
  reg [SP_WORDS-1:0] regs_sp_sel_q;
  reg [CAT_WORDS-1:0] regs_cat_sel_q;
  reg regs_irq_sel_q;
  reg [PDM_NUM_CHANNELS-1:0] regs_ecc_sel_q;
  reg [PDM_NUM_CHANNELS-1:0] regs_scrub_sel_q;
  reg regs_debt_sel_q;
  reg regs_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sp_sel_q    <= {SP_WORDS{1'b0}};
      regs_cat_sel_q   <= {CAT_WORDS{1'b0}};
      regs_irq_sel_q   <= 1'b0;
      regs_ecc_sel_q   <= {PDM_NUM_CHANNELS{1'b0}};
      regs_scrub_sel_q <= {PDM_NUM_CHANNELS{1'b0}};
      regs_debt_sel_q  <= 1'b0;
      regs_err_q       <= 1'b0;
    end else if (apb_setup) begin
      regs_sp_sel_q <= {SP_WORDS{1'b0}};
      if (regs_sp_hit) begin
        regs_sp_sel_q[regs_word] <= 1'b1;
      end
      regs_cat_sel_q <= {CAT_WORDS{1'b0}};
      if (regs_cat_hit) begin
        regs_cat_sel_q[regs_word[3:0]] <= 1'b1;
      end
      regs_irq_sel_q <= (apb_word_addr == PDM_REG_IRQ_STATUS);
      regs_ecc_sel_q <= {apb_word_addr == PDM_REG_ECC_COUNT1, apb_word_addr == PDM_REG_ECC_COUNT0};
      regs_scrub_sel_q <= {
        apb_word_addr == PDM_REG_SCRUB_COUNT1, apb_word_addr == PDM_REG_SCRUB_COUNT0
      };
      regs_debt_sel_q <= (apb_word_addr == PDM_REG_REF_DEBT_MAX);
      regs_err_q <= !regs_mapped;
    end
  end

  wire regs_write = apb_access && apb_pwrite && !regs_err_q;
  wire [31:0] regs_byte_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [31:0] regs_wdata = apb_pwdata & regs_byte_mask;

  assign apb_pready  = 1'b1;
  assign apb_pslverr = apb_access && regs_err_q;

  // Clears of the WC registers ignore data and strobes
  wire [PDM_NUM_CHANNELS-1:0] regs_ecc_clear = regs_write ? regs_ecc_sel_q : 2'b00;
  wire [PDM_NUM_CHANNELS-1:0] regs_scrub_clear = regs_write ? regs_scrub_sel_q : 2'b00;
  wire regs_debt_clear = regs_write && regs_debt_sel_q;
  wire [PDM_IRQ_W-1:0] regs_irq_clear = (regs_write && regs_irq_sel_q) ?
      regs_wdata[PDM_IRQ_W-1:0] : {PDM_IRQ_W{1'b0}};

  // ===========================================================================
  // Global registers and strobes
  // ===========================================================================
  wire [32*GLOBAL_WORDS-1:0] regs_rw_view;
  wire [PDM_NUM_SP-1:0] regs_usable_clear;
  wire [PDM_IRQ_W-1:0] regs_irq_enable;
  wire [15:0] regs_ecc_limit;
  wire [PDM_DEBT_W-1:0] regs_ref_level;
  wire regs_fsw_busy;

  // A retraining first stops traffic as a switch does, outside the training
  // itself, so DQT_BUSY covers it from the RETRAIN write to its end.
  wire regs_dqt_busy = fsw_dqt_busy || fsw_dq_retraining || regs_dqt_retrain;
  wire regs_init_refused;

  pdm_regs_global u_global (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_setup           (apb_setup),
      .apb_word_addr       (apb_word_addr),
      .regs_write          (regs_write),
      .regs_byte_mask      (regs_byte_mask),
      .regs_wdata          (regs_wdata),
      .apb_pwdata          (apb_pwdata),
      .regs_usable_clear   (regs_usable_clear | fsw_dqt_unusable),
      .fsw_busy            (fsw_busy),
      .dqt_busy            (regs_dqt_busy),
      .fsw_init_busy       (fsw_init_busy),
      .fsw_init_done       (fsw_init_done),
      .port_idle           (port_idle),
      .chan_idle           (chan_idle),
      .fsw_run_sp          (fsw_run_sp),
      .regs_rw_map         (regs_rw_map),
      .regs_rw_view        (regs_rw_view),
      .regs_init_start     (regs_init_start),
      .regs_cat_start      (regs_cat_start),
      .regs_fsw_req        (regs_fsw_req),
      .regs_fsw_busy       (regs_fsw_busy),
      .regs_init_refused   (regs_init_refused),
      .cfg_irq_enable      (regs_irq_enable),
      .cfg_ecc_limit       (regs_ecc_limit),
      .cfg_ref_level       (regs_ref_level),
      .cfg_two_ranks       (cfg_two_ranks),
      .cfg_row_bits        (cfg_row_bits),
      .cfg_bank_xor        (cfg_bank_xor),
      .cfg_boot_sp         (cfg_boot_sp),
      .cfg_ref_en          (cfg_ref_en),
      .cfg_mr4_en          (cfg_mr4_en),
      .cfg_zq_en           (cfg_zq_en),
      .cfg_wr_high         (cfg_wr_high),
      .cfg_wr_low          (cfg_wr_low),
      .cfg_starve          (cfg_starve),
      .cfg_high_qos        (cfg_high_qos),
      .cfg_arb_age         (cfg_arb_age),
      .cfg_port_qos        (cfg_port_qos),
      .cfg_postpone        (cfg_postpone),
      .cfg_urgent          (cfg_urgent),
      .cfg_init_reset      (cfg_init_reset),
      .cfg_init_cke        (cfg_init_cke),
      .cfg_init_cmd        (cfg_init_cmd),
      .cfg_ecc_en          (cfg_ecc_en),
      .cfg_fsw_target      (cfg_fsw_target),
      .cfg_fsw_usable      (cfg_fsw_usable),
      .cfg_fsw_recovery    (cfg_fsw_recovery),
      .cfg_fsw_timeout0    (cfg_fsw_timeout0),
      .cfg_fsw_timeout1    (cfg_fsw_timeout1),
      .cfg_cat_target      (cfg_cat_target),
      .cfg_cat_needs       (cfg_cat_needs),
      .cfg_cat_vref_min    (cfg_cat_vref_min),
      .cfg_cat_vref_max    (cfg_cat_vref_max),
      .cfg_cat_vref_step   (cfg_cat_vref_step),
      .cfg_cat_tap_step    (cfg_cat_tap_step),
      .cfg_cat_min_width   (cfg_cat_min_width),
      .cfg_cat_vref_settle (cfg_cat_vref_settle),
      .cfg_cat_delay_settle(cfg_cat_delay_settle),
      .cfg_cat_patterns    (cfg_cat_patterns),
      .cfg_cat_margin      (cfg_cat_margin),
      .cfg_scrub_en        (cfg_scrub_en),
      .cfg_scrub_interval  (cfg_scrub_interval),
      .cfg_scrub_start     (cfg_scrub_start),
      .cfg_scrub_end       (cfg_scrub_end)
  );

  // ===========================================================================
  // Set-point blocks and training results
  // ===========================================================================
  wire [ 32*SP_WORDS-1:0] regs_sp_words;
  wire [32*CAT_WORDS-1:0] regs_cat_words;

  pdm_regs_sp u_sp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_write          (regs_write),
      .regs_byte_mask      (regs_byte_mask),
      .apb_pwdata          (apb_pwdata),
      .regs_sp_sel         (regs_sp_sel_q),
      .regs_cat_sel        (regs_cat_sel_q),
      .fsw_run_sp          (fsw_run_sp),
      .fsw_tgt_sp          (fsw_tgt_sp),
      .cfg_two_ranks       (cfg_two_ranks),
      .fsw_cat_commit      (fsw_cat_commit),
      .fsw_cat_sp          (fsw_cat_sp),
      .fsw_cat_rank        (fsw_cat_rank),
      .chan_cat_rank_fail  (chan_cat_rank_fail),
      .chan_cat_res_tap    (chan_cat_res_tap),
      .chan_cat_res_vref   (chan_cat_res_vref),
      .chan_cat_res_width  (chan_cat_res_width),
      .regs_sp_words       (regs_sp_words),
      .regs_cat_words      (regs_cat_words),
      .regs_usable_clear   (regs_usable_clear),
      .cfg_cat_trained     (cfg_cat_trained),
      .cfg_trcd            (cfg_trcd),
      .cfg_trppb           (cfg_trppb),
      .cfg_trpab           (cfg_trpab),
      .cfg_tras            (cfg_tras),
      .cfg_trc             (cfg_trc),
      .cfg_trrd            (cfg_trrd),
      .cfg_tfaw            (cfg_tfaw),
      .cfg_trtp            (cfg_trtp),
      .cfg_twrpre          (cfg_twrpre),
      .cfg_tccd            (cfg_tccd),
      .cfg_trtrs           (cfg_trtrs),
      .cfg_trtw            (cfg_trtw),
      .cfg_twtr            (cfg_twtr),
      .cfg_twtrr           (cfg_twtrr),
      .cfg_tmrw            (cfg_tmrw),
      .cfg_tmrd            (cfg_tmrd),
      .cfg_trfcpb          (cfg_trfcpb),
      .cfg_trfcab          (cfg_trfcab),
      .cfg_tpbr2pbr        (cfg_tpbr2pbr),
      .cfg_tmrr            (cfg_tmrr),
      .cfg_tzqlat          (cfg_tzqlat),
      .cfg_derate          (cfg_derate),
      .cfg_wl              (cfg_wl),
      .cfg_tzqcal          (cfg_tzqcal),
      .cfg_trefi           (cfg_trefi),
      .cfg_ref_all_bank    (cfg_ref_all_bank),
      .cfg_mr4_interval    (cfg_mr4_interval),
      .cfg_zq_interval     (cfg_zq_interval),
      .cfg_period          (cfg_period),
      .cfg_tfc             (cfg_tfc),
      .cfg_tgt_mr_rank0    (cfg_tgt_mr_rank0),
      .cfg_tgt_mr_rank1    (cfg_tgt_mr_rank1),
      .cfg_tgt_vref_ca     (cfg_tgt_vref_ca),
      .cfg_tgt_vref_default(cfg_tgt_vref_default),
      .cfg_tgt_period      (cfg_tgt_period),
      .cfg_tgt_tfc         (cfg_tgt_tfc),
      .cfg_tgt_trefi       (cfg_tgt_trefi),
      .cfg_ca_delay        (cfg_ca_delay)
  );

  // ===========================================================================
  // DQ training and drift registers
  // ===========================================================================
  wire [31:0] regs_dq_word;

  pdm_regs_dq u_dq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_setup             (apb_setup),
      .apb_paddr             (apb_word_addr),
      .regs_write            (regs_write),
      .regs_byte_mask        (regs_byte_mask),
      .apb_pwdata            (apb_pwdata),
      .fsw_run_sp            (fsw_run_sp),
      .fsw_tgt_sp            (fsw_tgt_sp),
      .cfg_two_ranks         (cfg_two_ranks),
      .fsw_dqt_hold          (fsw_dqt_hold),
      .fsw_dqt_commit        (fsw_dqt_commit),
      .fsw_dqt_stale         (fsw_dqt_stale),
      .fsw_dqt_sp            (fsw_dqt_sp),
      .chan_dqt_res_wl       (chan_dqt_res_wl),
      .chan_dqt_res_wr       (chan_dqt_res_wr),
      .chan_dqt_res_rd       (chan_dqt_res_rd),
      .chan_dqt_res_rd_vref  (chan_dqt_res_rd_vref),
      .chan_dqt_res_vref_dq  (chan_dqt_res_vref_dq),
      .chan_dqt_res_base     (chan_dqt_res_base),
      .fsw_dqt_fail_valid    (fsw_dqt_fail_valid),
      .fsw_dqt_fail_sp       (fsw_dqt_fail_sp),
      .fsw_dqt_fail_chan     (fsw_dqt_fail_chan),
      .fsw_dqt_fail_rank     (fsw_dqt_fail_rank),
      .fsw_dqt_fail_step     (fsw_dqt_fail_step),
      .fsw_dqt_fail_lane     (fsw_dqt_fail_lane),
      .fsw_dqt_fail_retry    (fsw_dqt_fail_retry),
      .chan_drift_count_valid(chan_drift_count_valid),
      .chan_drift_count_rank (chan_drift_count_rank),
      .chan_drift_count      (chan_drift_count),
      .chan_drift_corr       (chan_drift_corr),
      .chan_drift_limit      (chan_drift_limit),
      .regs_dq_hit           (regs_dq_hit),
      .regs_dq_word          (regs_dq_word),
      .regs_dqt_retrain      (regs_dqt_retrain),
      .cfg_dqt_en            (cfg_dqt_en),
      .cfg_drift_en          (cfg_drift_en),
      .cfg_lev_samples       (cfg_lev_samples),
      .cfg_lev_run           (cfg_lev_run),
      .cfg_lev_settle        (cfg_lev_settle),
      .cfg_delay_settle      (cfg_delay_settle),
      .cfg_vref_settle       (cfg_vref_settle),
      .cfg_rd_vref_min       (cfg_rd_vref_min),
      .cfg_rd_vref_max       (cfg_rd_vref_max),
      .cfg_rd_vref_step      (cfg_rd_vref_step),
      .cfg_tap_step          (cfg_tap_step),
      .cfg_min_width         (cfg_min_width),
      .cfg_wr_vref_min       (cfg_wr_vref_min),
      .cfg_wr_vref_max       (cfg_wr_vref_max),
      .cfg_wr_vref_step      (cfg_wr_vref_step),
      .cfg_patterns          (cfg_patterns),
      .cfg_rd_pat_a          (cfg_rd_pat_a),
      .cfg_rd_pat_b          (cfg_rd_pat_b),
      .cfg_dqt_valid         (cfg_dqt_valid),
      .cfg_dqt_stale         (cfg_dqt_stale),
      .cfg_drift_interval    (cfg_drift_interval),
      .cfg_drift_run         (cfg_drift_run),
      .cfg_drift_tpc         (cfg_drift_tpc),
      .cfg_drift_limit       (cfg_drift_limit),
      .cfg_run_wl            (cfg_run_wl),
      .cfg_run_wr            (cfg_run_wr),
      .cfg_run_rd            (cfg_run_rd),
      .cfg_run_rd_vref       (cfg_run_rd_vref),
      .cfg_run_base          (cfg_run_base),
      .cfg_tgt_vref_dq       (cfg_tgt_vref_dq),
      .cfg_tgt_dq_valid      (cfg_tgt_dq_valid)
  );

  // ===========================================================================
  // Logs
  // ===========================================================================
  wire [31:0] log_decerr_addr;
  wire [31:0] log_decerr_info;
  wire [63:0] log_ecc_count;
  wire [63:0] log_ce_addr;
  wire [63:0] log_ce_info;
  wire [63:0] log_ue_addr;
  wire [63:0] log_ue_info;
  wire [63:0] log_first_addr;
  wire [63:0] log_first_info;
  wire [31:0] log_ecc_poison;
  wire [31:0] log_scrub_passes;
  wire [63:0] log_scrub_count;
  wire [31:0] log_cat_fail;
  wire [31:0] log_fsw_abort;
  wire [31:0] log_fsw_fatal;
  wire [31:0] log_debt_max;
  wire log_ecc_limit;
  wire log_ref_near;

  pdm_regs_log u_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_ecc_clear    (regs_ecc_clear),
      .regs_scrub_clear  (regs_scrub_clear),
      .regs_debt_clear   (regs_debt_clear),
      .cfg_ecc_limit     (regs_ecc_limit),
      .cfg_ref_level     (regs_ref_level),
      .port_decerr_valid (port_decerr_valid),
      .port_decerr_addr  (port_decerr_addr),
      .port_decerr_write (port_decerr_write),
      .ecc_ce_valid      (ecc_ce_valid),
      .ecc_ce_count      (ecc_ce_count),
      .ecc_ce_addr       (ecc_ce_addr),
      .ecc_ce_synd       (ecc_ce_synd),
      .ecc_ce_word       (ecc_ce_word),
      .ecc_ce_rmw        (ecc_ce_rmw),
      .ecc_ce_scrub      (ecc_ce_scrub),
      .ecc_ue_valid      (ecc_ue_valid),
      .ecc_ue_count      (ecc_ue_count),
      .ecc_ue_addr       (ecc_ue_addr),
      .ecc_ue_synd       (ecc_ue_synd),
      .ecc_ue_word       (ecc_ue_word),
      .ecc_ue_rmw        (ecc_ue_rmw),
      .ecc_ue_scrub      (ecc_ue_scrub),
      .ecc_poison_valid  (ecc_poison_valid),
      .ecc_poison_count  (ecc_poison_count),
      .scrub_done_valid  (scrub_done_valid),
      .scrub_done_fixed  (scrub_done_fixed),
      .scrub_done_uncorr (scrub_done_uncorr),
      .scrub_pass_done   (scrub_pass_done),
      .fsw_cat_fail_valid(fsw_cat_fail_valid),
      .fsw_cat_fail_sp   (fsw_cat_fail_sp),
      .fsw_cat_fail_chan (fsw_cat_fail_chan),
      .fsw_cat_fail_rank (fsw_cat_fail_rank),
      .fsw_cat_fail_retry(fsw_cat_fail_retry),
      .fsw_irq_abort     (fsw_irq_abort),
      .fsw_irq_fatal     (fsw_irq_fatal),
      .fsw_abort_step    (fsw_status[PDM_FSW_ST_STEP+:PDM_FSW_STEP_W]),
      .fsw_abort_cause   (fsw_status[PDM_FSW_ST_CAUSE+:2]),
      .fsw_last_target   (fsw_status[PDM_FSW_ST_TARGET+:PDM_SP_W]),
      .fsw_fatal_step    (fsw_status[PDM_FSW_ST_FATAL_STEP+:2]),
      .fsw_run_sp        (fsw_run_sp),
      .ref_debt          (ref_debt),
      .log_decerr_addr   (log_decerr_addr),
      .log_decerr_info   (log_decerr_info),
      .log_ecc_count     (log_ecc_count),
      .log_ce_addr       (log_ce_addr),
      .log_ce_info       (log_ce_info),
      .log_ue_addr       (log_ue_addr),
      .log_ue_info       (log_ue_info),
      .log_first_addr    (log_first_addr),
      .log_first_info    (log_first_info),
      .log_ecc_poison    (log_ecc_poison),
      .log_scrub_passes  (log_scrub_passes),
      .log_scrub_count   (log_scrub_count),
      .log_cat_fail      (log_cat_fail),
      .log_fsw_abort     (log_fsw_abort),
      .log_fsw_fatal     (log_fsw_fatal),
      .log_debt_max      (log_debt_max),
      .log_ecc_limit     (log_ecc_limit),
      .log_ref_near      (log_ref_near)
  );

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  wire [PDM_IRQ_W-1:0] regs_irq_status;

  pdm_regs_irq u_irq (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_irq_clear   (regs_irq_clear),
      .regs_irq_enable  (regs_irq_enable),
      .fsw_init_done    (fsw_init_done),
      .port_decerr_valid(port_decerr_valid),
      .rate_change      (rate_change),
      .ecc_ce_valid     (ecc_ce_valid),
      .ecc_ue_valid     (ecc_ue_valid),
      .fsw_irq_done     (fsw_irq_done),
      .fsw_irq_abort    (fsw_irq_abort),
      .fsw_irq_fatal    (fsw_irq_fatal),
      .fsw_irq_refused  (fsw_irq_refused),
      .fsw_irq_cat_done (fsw_irq_cat_done),
      .fsw_irq_cat_fail (fsw_irq_cat_fail),
      .log_ecc_limit    (log_ecc_limit),
      .log_ref_near     (log_ref_near),
      .regs_init_refused(regs_init_refused),
      .chan_drift_limit (chan_drift_limit),
      .fsw_irq_dqt_fail (fsw_irq_dqt_fail),
      .regs_irq_status  (regs_irq_status),
      .irq              (irq)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================
  // Every global word sits at its own index, so the read is one 64-way word
  // select per region and a region select, captured in the setup phase.
  reg [31:0] regs_status_word;
  reg [31:0] regs_fsw_status_word;
  reg [31:0] regs_cat_status_word;
  reg [32*GLOBAL_WORDS-1:0] regs_global_view;
  reg [31:0] regs_rd_word;

  always @(*) begin
    regs_status_word = 32'd0;
    regs_status_word[PDM_STATUS_INIT_DONE] = fsw_init_done;
    regs_status_word[PDM_STATUS_INIT_BUSY] = fsw_init_busy || regs_init_start;
    regs_status_word[PDM_STATUS_CUR_SP+:PDM_SP_W] = fsw_run_sp;
    regs_status_word[PDM_STATUS_CH0_IDLE] = chan_idle[0];
    regs_status_word[PDM_STATUS_CH1_IDLE] = chan_idle[1];
    regs_status_word[PDM_STATUS_ECC_ON] = ecc_on;
    regs_status_word[PDM_STATUS_ECC_BUSY] = ecc_busy;
    regs_status_word[PDM_STATUS_FSW_BUSY] = regs_fsw_busy;
    regs_status_word[PDM_STATUS_SCRUB_ON] = |scrub_on;
    regs_status_word[PDM_STATUS_DQT_BUSY] = regs_dqt_busy;
    regs_status_word[PDM_STATUS_INIT_FAIL] = fsw_init_fail;

    regs_fsw_status_word = fsw_status & PDM_REG_FSW_STATUS_RO;
    regs_fsw_status_word[PDM_FSW_ST_BUSY] = fsw_status[PDM_FSW_ST_BUSY] || regs_fsw_req ||
        regs_cat_start;

    regs_cat_status_word = 32'd0;
    regs_cat_status_word[PDM_CAT_STATUS_W-1:0] = fsw_cat_status;
    regs_cat_status_word[PDM_CAT_ST_BUSY] = fsw_cat_status[PDM_CAT_ST_BUSY] || regs_cat_start;
  end

  always @(*) begin
    regs_global_view = regs_rw_view;
    regs_global_view[32*word_of(PDM_REG_ID)+:32] = PDM_ID_VALUE;
    regs_global_view[32*word_of(PDM_REG_STATUS)+:32] = regs_status_word;
    regs_global_view[32*word_of(PDM_REG_IRQ_STATUS)+:32] = {{(32 - PDM_IRQ_W) {1'b0}},
                                                            regs_irq_status};
    regs_global_view[32*word_of(PDM_REG_DECERR_ADDR)+:32] = log_decerr_addr;
    regs_global_view[32*word_of(PDM_REG_DECERR_INFO)+:32] = log_decerr_info;
    regs_global_view[32*word_of(
      PDM_REG_MR4_STATUS
    )+:32] = {
      16'd0,
      1'b0,
      ch1_rank_rate[5:3],
      1'b0,
      ch1_rank_rate[2:0],
      1'b0,
      ch0_rank_rate[5:3],
      1'b0,
      ch0_rank_rate[2:0]
    };
    regs_global_view[32*word_of(PDM_REG_ECC_COUNT0)+:32] = log_ecc_count[0+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_COUNT1)+:32] = log_ecc_count[32+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_CE_ADDR0)+:32] = log_ce_addr[0+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_CE_INFO0)+:32] = log_ce_info[0+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_UE_ADDR0)+:32] = log_ue_addr[0+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_UE_INFO0)+:32] = log_ue_info[0+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_CE_ADDR1)+:32] = log_ce_addr[32+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_CE_INFO1)+:32] = log_ce_info[32+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_UE_ADDR1)+:32] = log_ue_addr[32+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_UE_INFO1)+:32] = log_ue_info[32+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_POISON)+:32] = log_ecc_poison;
    regs_global_view[32*word_of(PDM_REG_FSW_STATUS)+:32] = regs_fsw_status_word;
    regs_global_view[32*word_of(PDM_REG_CAT_STATUS)+:32] = regs_cat_status_word;
    regs_global_view[32*word_of(PDM_REG_SCRUB_POS0)+:32] = {7'd0, scrub_pos[0+:25]};
    regs_global_view[32*word_of(PDM_REG_SCRUB_POS1)+:32] = {7'd0, scrub_pos[25+:25]};
    regs_global_view[32*word_of(PDM_REG_SCRUB_PASSES)+:32] = log_scrub_passes;
    regs_global_view[32*word_of(PDM_REG_SCRUB_COUNT0)+:32] = log_scrub_count[0+:32];
    regs_global_view[32*word_of(PDM_REG_SCRUB_COUNT1)+:32] = log_scrub_count[32+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_FIRST_ADDR0)+:32] = log_first_addr[0+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_FIRST_INFO0)+:32] = log_first_info[0+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_FIRST_ADDR1)+:32] = log_first_addr[32+:32];
    regs_global_view[32*word_of(PDM_REG_ECC_FIRST_INFO1)+:32] = log_first_info[32+:32];
    regs_global_view[32*word_of(PDM_REG_CAT_FAIL_LOG)+:32] = log_cat_fail;
    regs_global_view[32*word_of(PDM_REG_FSW_ABORT_LOG)+:32] = log_fsw_abort;
    regs_global_view[32*word_of(PDM_REG_FSW_FATAL_LOG)+:32] = log_fsw_fatal;
    regs_global_view[32*word_of(PDM_REG_REF_DEBT)+:32] = ref_debt;
    regs_global_view[32*word_of(PDM_REG_REF_DEBT_MAX)+:32] = log_debt_max;
  end

  always @(*) begin
    regs_rd_word = 32'd0;
    if (regs_global_hit) begin
      regs_rd_word = regs_global_view[32*regs_word+:32];
    end
    if (regs_sp_hit) begin
      regs_rd_word = regs_sp_words[32*regs_word+:32];
    end
    if (regs_cat_hit) begin
      regs_rd_word = regs_cat_words[32*regs_word[3:0]+:32];
    end
    if (regs_dq_hit) begin
      regs_rd_word = regs_dq_word;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= 32'd0;
    end else if (apb_setup) begin
      apb_prdata <= apb_pwrite ? 32'd0 : regs_rd_word;
    end
  end

  // Protection is not checked and the byte offset of a word is ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire regs_unused_apb = |{apb_pprot, apb_paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
