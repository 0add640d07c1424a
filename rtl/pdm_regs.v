// =============================================================================
// pdm_regs.v : APB register block, status and interrupt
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
    output reg          regs_init_start,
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
    output reg          regs_cat_start,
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
    input  wire [  1:0] ecc_ue_rmw
);

  // The shared includes declare every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Register tables
  // ===========================================================================
  localparam integer NUM_GLOBAL = 18;
  localparam integer SP_SLOTS = 16;
  localparam integer SP_SLOT_W = 4;
  localparam integer SP_BLOCK_W = 32 * SP_SLOTS;
  localparam integer COUNT_W = 16;
  localparam integer CAT_WORDS = 4;
  localparam integer GLOBAL_CTRL = 0;
  localparam integer GLOBAL_IRQ_ENABLE = 1;
  localparam integer GLOBAL_ECC_CTRL = 11;
  localparam integer GLOBAL_FSW_CTRL = 12;
  localparam integer GLOBAL_FSW_TIMEOUT0 = 13;
  localparam integer GLOBAL_FSW_TIMEOUT1 = 14;
  localparam integer GLOBAL_CAT_CTRL = 15;
  localparam integer GLOBAL_CAT_CFG0 = 16;
  localparam integer GLOBAL_CAT_CFG1 = 17;

  // Word slots inside a set-point block
  localparam integer SLOT_TIM0 = {28'd0, PDM_SP_TIM0[5:2]};
  localparam integer SLOT_TIM1 = {28'd0, PDM_SP_TIM1[5:2]};
  localparam integer SLOT_TIM2 = {28'd0, PDM_SP_TIM2[5:2]};
  localparam integer SLOT_TIM3 = {28'd0, PDM_SP_TIM3[5:2]};
  localparam integer SLOT_TIM4 = {28'd0, PDM_SP_TIM4[5:2]};
  localparam integer SLOT_TIM5 = {28'd0, PDM_SP_TIM5[5:2]};
  localparam integer SLOT_TZQCAL = {28'd0, PDM_SP_TZQCAL[5:2]};
  localparam integer SLOT_TREFI = {28'd0, PDM_SP_TREFI[5:2]};
  localparam integer SLOT_MR4_INTERVAL = {28'd0, PDM_SP_MR4_INTERVAL[5:2]};
  localparam integer SLOT_ZQ_INTERVAL = {28'd0, PDM_SP_ZQ_INTERVAL[5:2]};
  localparam integer SLOT_PERIOD = {28'd0, PDM_SP_PERIOD[5:2]};
  localparam integer SLOT_TFC = {28'd0, PDM_SP_TFC[5:2]};
  localparam integer SLOT_MR_RANK0 = {28'd0, PDM_SP_MR_RANK0[5:2]};
  localparam integer SLOT_MR_RANK1 = {28'd0, PDM_SP_MR_RANK1[5:2]};
  localparam integer SLOT_VREF_CA = {28'd0, PDM_SP_VREF_CA[5:2]};
  localparam integer SLOT_CA_DELAY = {28'd0, PDM_SP_CA_DELAY[5:2]};

  // Read-write global registers, index to offset
  function automatic [11:0] global_addr(input integer index);
    case (index)
      0:       global_addr = PDM_REG_CTRL;
      1:       global_addr = PDM_REG_IRQ_ENABLE;
      2:       global_addr = PDM_REG_SCHED_WM;
      3:       global_addr = PDM_REG_SCHED_STARVE;
      4:       global_addr = PDM_REG_SCHED_QOS;
      5:       global_addr = PDM_REG_ARB_AGE;
      6:       global_addr = PDM_REG_PORT_QOS;
      7:       global_addr = PDM_REG_REF_CFG;
      8:       global_addr = PDM_REG_INIT_RESET;
      9:       global_addr = PDM_REG_INIT_CKE;
      10:      global_addr = PDM_REG_INIT_CMD;
      11:      global_addr = PDM_REG_ECC_CTRL;
      12:      global_addr = PDM_REG_FSW_CTRL;
      13:      global_addr = PDM_REG_FSW_TIMEOUT0;
      14:      global_addr = PDM_REG_FSW_TIMEOUT1;
      15:      global_addr = PDM_REG_CAT_CTRL;
      16:      global_addr = PDM_REG_CAT_CFG0;
      default: global_addr = PDM_REG_CAT_CFG1;
    endcase
  endfunction

  // CTRL.INIT_START, FSW_CTRL.REQ and CAT_CTRL.START are strobes and are
  // never stored.
  function automatic [31:0] global_mask(input integer index);
    case (index)
      0:        global_mask = 32'h0000_07DE;
      1:        global_mask = 32'h0000_07FF;
      2:        global_mask = 32'h0000_3F3F;
      3:        global_mask = 32'h0000_FFFF;
      4:        global_mask = 32'h0000_000F;
      5:        global_mask = 32'h0000_FFFF;
      6:        global_mask = 32'h0000_FFFF;
      7:        global_mask = 32'h0000_7F7F;
      8, 9, 10: global_mask = 32'h00FF_FFFF;
      11:       global_mask = 32'h0000_0001;
      12:       global_mask = 32'h0000_CF30;
      13:       global_mask = 32'hFFFF_FFFF;
      14:       global_mask = 32'h00FF_FFFF;
      15:       global_mask = 32'h0000_0F30;
      16:       global_mask = 32'h3FFF_7F7F;
      default:  global_mask = 32'h7F0F_FFFF;
    endcase
  endfunction

  function automatic [31:0] global_reset(input integer index);
    case (index)
      0:       global_reset = 32'h0000_0706;
      1:       global_reset = 32'h0000_0000;
      2:       global_reset = 32'h0000_0410;
      3:       global_reset = 32'h0000_0400;
      4:       global_reset = 32'h0000_000C;
      5:       global_reset = 32'h0000_0040;
      6:       global_reset = 32'h0000_0000;
      7:       global_reset = 32'h0000_3038;
      8:       global_reset = 32'h0000_2710;
      9:       global_reset = 32'h0000_2710;
      10:      global_reset = 32'h0000_0064;
      11:      global_reset = 32'h0000_0000;
      12:      global_reset = PDM_FSW_CTRL_RESET;
      13:      global_reset = 32'hFFFF_FFFF;
      14:      global_reset = 32'h00FF_FFFF;
      15:      global_reset = 32'h0000_0000;
      16:      global_reset = PDM_CAT_CFG0_RESET;
      default: global_reset = PDM_CAT_CFG1_RESET;
    endcase
  endfunction

  // Set-point registers by word slot
  function automatic [31:0] sp_mask(input integer word);
    case (word)
      0, 1, 2, 3, 4: sp_mask = 32'hFFFF_FFFF;
      5:             sp_mask = 32'h00FF_FFFF;
      6, 7:          sp_mask = 32'h0000_FFFF;
      8, 9:          sp_mask = 32'h00FF_FFFF;
      10, 11:        sp_mask = 32'h0000_FFFF;
      12, 13:        sp_mask = 32'h7FFF_FFFF;
      14:            sp_mask = 32'h0000_7F7F;
      15:            sp_mask = 32'h3F3F_3F3F;
      default:       sp_mask = 32'h0000_0000;
    endcase
  endfunction

  // Timing fields reset to all ones, mode-register values and delays to zero.
  function automatic [31:0] sp_reset(input integer word);
    sp_reset = (word < 12) ? sp_mask(word) : 32'h0000_0000;
  endfunction

  // ===========================================================================
  // APB decode
  // ===========================================================================
  // The address is decoded and the read word captured in the setup phase, so
  // the access phase sees registered data and no decode sits on the write path.
  wire [11:0] apb_word_addr = {apb_paddr[11:2], 2'b00};
  wire apb_setup = apb_psel && !apb_penable;
  wire apb_access = apb_psel && apb_penable;

  wire regs_sp_hit = (apb_paddr[11:8] == 4'h1);
  wire [PDM_SP_W-1:0] regs_sp_index = apb_paddr[7:6];
  wire [SP_SLOT_W-1:0] regs_sp_slot = apb_paddr[5:2];

  // Training results, three words of every 16-byte block
  wire regs_cat_hit = (apb_paddr[11:6] == 6'b001000) && (apb_paddr[3:2] != 2'b11);
  wire [PDM_SP_W-1:0] regs_cat_index = apb_paddr[5:4];
  wire [1:0] regs_cat_word = apb_paddr[3:2];

  reg [NUM_GLOBAL-1:0] regs_global_hit;
  reg regs_ro_hit;
  wire regs_ecc_hit = (apb_word_addr >= PDM_REG_ECC_COUNT0) &&
      (apb_word_addr <= PDM_REG_ECC_UE_INFO1);
  reg [NUM_GLOBAL-1:0] regs_global_sel_q;
  reg [PDM_NUM_SP*SP_SLOTS-1:0] regs_sp_sel_q;
  reg [PDM_NUM_SP*CAT_WORDS-1:0] regs_cat_sel_q;
  reg regs_irq_sel_q;
  reg regs_err_q;

  integer global_index;
  always @(*) begin
    for (global_index = 0; global_index < NUM_GLOBAL; global_index = global_index + 1) begin
      regs_global_hit[global_index] = (apb_word_addr == global_addr(global_index));
    end
    regs_ro_hit = (apb_word_addr == PDM_REG_ID) || (apb_word_addr == PDM_REG_STATUS) ||
        (apb_word_addr == PDM_REG_IRQ_STATUS) || (apb_word_addr == PDM_REG_DECERR_ADDR) ||
        (apb_word_addr == PDM_REG_DECERR_INFO) || (apb_word_addr == PDM_REG_MR4_STATUS) ||
        (apb_word_addr == PDM_REG_FSW_STATUS) || (apb_word_addr == PDM_REG_CAT_STATUS) ||
        regs_ecc_hit;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_global_sel_q <= {NUM_GLOBAL{1'b0}};
      regs_sp_sel_q     <= {(PDM_NUM_SP * SP_SLOTS) {1'b0}};
      regs_cat_sel_q    <= {(PDM_NUM_SP * CAT_WORDS) {1'b0}};
      regs_irq_sel_q    <= 1'b0;
      regs_err_q        <= 1'b0;
    end else if (apb_setup) begin
      regs_global_sel_q <= regs_global_hit;
      regs_sp_sel_q     <= {(PDM_NUM_SP * SP_SLOTS) {1'b0}};
      if (regs_sp_hit) begin
        regs_sp_sel_q[{regs_sp_index, regs_sp_slot}] <= 1'b1;
      end
      regs_cat_sel_q <= {(PDM_NUM_SP * CAT_WORDS) {1'b0}};
      if (regs_cat_hit) begin
        regs_cat_sel_q[{regs_cat_index, regs_cat_word}] <= 1'b1;
      end
      regs_irq_sel_q <= (apb_word_addr == PDM_REG_IRQ_STATUS);
      regs_err_q     <= !(|regs_global_hit || regs_ro_hit || regs_sp_hit || regs_cat_hit);
    end
  end

  wire regs_write = apb_access && apb_pwrite && !regs_err_q;
  wire [31:0] regs_byte_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [31:0] regs_wdata = apb_pwdata & regs_byte_mask;

  assign apb_pready  = 1'b1;
  assign apb_pslverr = apb_access && regs_err_q;

  // ===========================================================================
  // Training commit
  // ===========================================================================
  // Each channel stores the results of fsw_cat_rank, or marks the rank failed
  // and clears USABLE of the set point. The commit wins over a software write
  // of the same fields in the same cycle.
  reg [31:0] regs_commit_vref;
  reg [31:0] regs_commit_width;
  reg [31:0] regs_commit_flags;
  reg [31:0] regs_commit_delay;
  reg [31:0] regs_commit_vref_mask;
  reg [31:0] regs_commit_width_mask;
  reg [31:0] regs_commit_flags_mask;
  reg [31:0] regs_commit_delay_mask;
  reg [31:0] regs_usable_clear;

  integer commit_chan;
  always @(*) begin
    regs_commit_vref       = 32'd0;
    regs_commit_width      = 32'd0;
    regs_commit_flags      = 32'd0;
    regs_commit_delay      = 32'd0;
    regs_commit_vref_mask  = 32'd0;
    regs_commit_width_mask = 32'd0;
    regs_commit_flags_mask = 32'd0;
    regs_commit_delay_mask = 32'd0;
    regs_usable_clear      = 32'd0;
    for (commit_chan = 0; commit_chan < PDM_NUM_CHANNELS; commit_chan = commit_chan + 1) begin
      if (fsw_cat_commit) begin
        regs_commit_flags_mask[PDM_CAT_TRAINED+2*commit_chan+fsw_cat_rank] = 1'b1;
        regs_commit_flags_mask[PDM_CAT_FAILED+2*commit_chan+fsw_cat_rank]  = 1'b1;
        if (chan_cat_rank_fail[commit_chan]) begin
          regs_commit_flags[PDM_CAT_FAILED+2*commit_chan+fsw_cat_rank] = 1'b1;
          regs_usable_clear[PDM_FSW_CTRL_USABLE+{30'd0, fsw_cat_sp}]   = 1'b1;
        end else begin
          regs_commit_flags[PDM_CAT_TRAINED+2*commit_chan+fsw_cat_rank] = 1'b1;
          regs_commit_vref[16*commit_chan+8*fsw_cat_rank+:PDM_VREF_W] =
              chan_cat_res_vref[PDM_VREF_W*commit_chan+:PDM_VREF_W];
          regs_commit_vref_mask[16*commit_chan+8*fsw_cat_rank+:PDM_VREF_W] = {PDM_VREF_W{1'b1}};
          regs_commit_width[16*commit_chan+8*fsw_cat_rank+:PDM_TAP_W] =
              chan_cat_res_width[PDM_TAP_W*commit_chan+:PDM_TAP_W];
          regs_commit_width_mask[16*commit_chan+8*fsw_cat_rank+:PDM_TAP_W] = {PDM_TAP_W{1'b1}};
          regs_commit_delay[PDM_CA_DELAY_CH1*commit_chan+PDM_CA_DELAY_RANK1*fsw_cat_rank+:PDM_TAP_W] =
              chan_cat_res_tap[PDM_TAP_W*commit_chan+:PDM_TAP_W];
          regs_commit_delay_mask[PDM_CA_DELAY_CH1*commit_chan+PDM_CA_DELAY_RANK1*fsw_cat_rank+:PDM_TAP_W] =
              {PDM_TAP_W{1'b1}};
        end
      end
    end
  end

  // ===========================================================================
  // Global registers
  // ===========================================================================
  wire [32*NUM_GLOBAL-1:0] regs_global_flat;

  genvar global_reg;
  generate
    for (global_reg = 0; global_reg < NUM_GLOBAL; global_reg = global_reg + 1) begin : g_global
      localparam [31:0] MASK = global_mask(global_reg);
      localparam [31:0] RESET = global_reset(global_reg);
      reg [31:0] global_q;
      wire [31:0] global_we = regs_byte_mask & MASK;
      wire [31:0] global_sw = (regs_write && regs_global_sel_q[global_reg]) ?
          ((global_q & ~global_we) | (apb_pwdata & global_we)) : global_q;
      wire [31:0] global_clear = (global_reg == GLOBAL_FSW_CTRL) ? regs_usable_clear : 32'd0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          global_q <= RESET;
        end else begin
          global_q <= global_sw & ~global_clear;
        end
      end

      assign regs_global_flat[32*global_reg+:32] = global_q;
    end
  endgenerate

  // Reserved bits of the stored words are constant zero and have no load.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] regs_ctrl = regs_global_flat[32*GLOBAL_CTRL+:32];
  wire [31:0] regs_irq_enable = regs_global_flat[32*GLOBAL_IRQ_ENABLE+:32];
  wire [31:0] regs_sched_wm = regs_global_flat[32*2+:32];
  wire [31:0] regs_sched_starve = regs_global_flat[32*3+:32];
  wire [31:0] regs_sched_qos = regs_global_flat[32*4+:32];
  wire [31:0] regs_arb_age = regs_global_flat[32*5+:32];
  wire [31:0] regs_port_qos = regs_global_flat[32*6+:32];
  wire [31:0] regs_ref_cfg = regs_global_flat[32*7+:32];
  wire [31:0] regs_init_reset = regs_global_flat[32*8+:32];
  wire [31:0] regs_init_cke = regs_global_flat[32*9+:32];
  wire [31:0] regs_init_cmd = regs_global_flat[32*10+:32];
  wire [31:0] regs_ecc_ctrl = regs_global_flat[32*GLOBAL_ECC_CTRL+:32];
  wire [31:0] regs_fsw_ctrl = regs_global_flat[32*GLOBAL_FSW_CTRL+:32];
  wire [31:0] regs_fsw_timeout0 = regs_global_flat[32*GLOBAL_FSW_TIMEOUT0+:32];
  wire [31:0] regs_fsw_timeout1 = regs_global_flat[32*GLOBAL_FSW_TIMEOUT1+:32];
  wire [31:0] regs_cat_ctrl = regs_global_flat[32*GLOBAL_CAT_CTRL+:32];
  wire [31:0] regs_cat_cfg0 = regs_global_flat[32*GLOBAL_CAT_CFG0+:32];
  wire [31:0] regs_cat_cfg1 = regs_global_flat[32*GLOBAL_CAT_CFG1+:32];
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_two_ranks        = regs_ctrl[PDM_CTRL_TWO_RANKS];
  assign cfg_row_bits         = regs_ctrl[PDM_CTRL_ROW_BITS+:2];
  assign cfg_bank_xor         = regs_ctrl[PDM_CTRL_BANK_XOR];
  assign cfg_boot_sp          = regs_ctrl[PDM_CTRL_BOOT_SP+:PDM_SP_W];
  assign cfg_ref_en           = regs_ctrl[PDM_CTRL_REF_EN];
  assign cfg_mr4_en           = regs_ctrl[PDM_CTRL_MR4_EN];
  assign cfg_zq_en            = regs_ctrl[PDM_CTRL_ZQ_EN];
  assign cfg_wr_high          = regs_sched_wm[PDM_WM_HIGH+:PDM_WM_W];
  assign cfg_wr_low           = regs_sched_wm[PDM_WM_LOW+:PDM_WM_W];
  assign cfg_starve           = regs_sched_starve[PDM_STARVE_W-1:0];
  assign cfg_high_qos         = regs_sched_qos[PDM_QOS_W-1:0];
  assign cfg_arb_age          = regs_arb_age[PDM_AGE_W-1:0];
  assign cfg_port_qos         = regs_port_qos[15:0];
  assign cfg_postpone         = regs_ref_cfg[PDM_REF_POSTPONE+:PDM_DEBT_W];
  assign cfg_urgent           = regs_ref_cfg[PDM_REF_URGENT+:PDM_DEBT_W];
  assign cfg_init_reset       = regs_init_reset[PDM_INIT_W-1:0];
  assign cfg_init_cke         = regs_init_cke[PDM_INIT_W-1:0];
  assign cfg_init_cmd         = regs_init_cmd[PDM_INIT_W-1:0];
  assign cfg_ecc_en           = regs_ecc_ctrl[PDM_ECC_CTRL_EN];
  assign cfg_fsw_target       = regs_fsw_ctrl[PDM_FSW_CTRL_TARGET+:PDM_SP_W];
  assign cfg_fsw_usable       = regs_fsw_ctrl[PDM_FSW_CTRL_USABLE+:PDM_NUM_SP];
  assign cfg_fsw_recovery     = regs_fsw_ctrl[PDM_FSW_CTRL_RECOVERY+:PDM_SP_W];
  assign cfg_fsw_timeout0     = regs_fsw_timeout0;
  assign cfg_fsw_timeout1     = regs_fsw_timeout1[3*PDM_FSW_TO_W-1:0];

  assign cfg_cat_target       = regs_cat_ctrl[PDM_CAT_CTRL_TARGET+:PDM_SP_W];
  assign cfg_cat_needs        = regs_cat_ctrl[PDM_CAT_CTRL_NEEDS+:PDM_NUM_SP];
  assign cfg_cat_vref_min     = regs_cat_cfg0[PDM_CAT_VREF_MIN+:PDM_VREF_W];
  assign cfg_cat_vref_max     = regs_cat_cfg0[PDM_CAT_VREF_MAX+:PDM_VREF_W];
  assign cfg_cat_vref_step    = regs_cat_cfg0[PDM_CAT_VREF_STEP+:4];
  assign cfg_cat_tap_step     = regs_cat_cfg0[PDM_CAT_TAP_STEP+:4];
  assign cfg_cat_min_width    = regs_cat_cfg0[PDM_CAT_MIN_WIDTH+:PDM_TAP_W];
  assign cfg_cat_vref_settle  = regs_cat_cfg1[PDM_CAT_VREF_SETTLE+:8];
  assign cfg_cat_delay_settle = regs_cat_cfg1[PDM_CAT_DELAY_SETTLE+:8];
  assign cfg_cat_patterns     = regs_cat_cfg1[PDM_CAT_PATTERNS+:4];
  assign cfg_cat_margin       = regs_cat_cfg1[PDM_CAT_MARGIN+:PDM_DEBT_W];

  // The strobes rise in the cycle after their write, when the fields written
  // with them already drive the cfg outputs.
  reg regs_fsw_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_init_start <= 1'b0;
      regs_fsw_req_q  <= 1'b0;
      regs_cat_start  <= 1'b0;
    end else begin
      regs_cat_start <= regs_write && regs_global_sel_q[GLOBAL_CAT_CTRL] &&
          regs_wdata[PDM_CAT_CTRL_START];
      regs_init_start <= regs_write && regs_global_sel_q[GLOBAL_CTRL] && regs_wdata[PDM_CTRL_INIT_START];
      regs_fsw_req_q <= regs_write && regs_global_sel_q[GLOBAL_FSW_CTRL] &&
          regs_wdata[PDM_FSW_CTRL_REQ];
    end
  end

  assign regs_fsw_req = regs_fsw_req_q;

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  reg  [PDM_IRQ_W-1:0] regs_irq_status_q;
  reg                  regs_init_done_q;
  wire [PDM_IRQ_W-1:0] regs_irq_event;
  wire [PDM_IRQ_W-1:0] regs_irq_clear;

  assign regs_irq_event[PDM_IRQ_INIT_DONE] = fsw_init_done && !regs_init_done_q;
  assign regs_irq_event[PDM_IRQ_DECERR] = |port_decerr_valid;
  assign regs_irq_event[PDM_IRQ_MR4] = |rate_change;
  assign regs_irq_event[PDM_IRQ_ECC_CE] = |ecc_ce_valid;
  assign regs_irq_event[PDM_IRQ_ECC_UE] = |ecc_ue_valid;
  assign regs_irq_event[PDM_IRQ_FSW_DONE] = fsw_irq_done;
  assign regs_irq_event[PDM_IRQ_FSW_ABORT] = fsw_irq_abort;
  assign regs_irq_event[PDM_IRQ_FSW_FATAL] = fsw_irq_fatal;
  assign regs_irq_event[PDM_IRQ_FSW_REFUSED] = fsw_irq_refused;
  assign regs_irq_event[PDM_IRQ_CAT_DONE] = fsw_irq_cat_done;
  assign regs_irq_event[PDM_IRQ_CAT_FAIL] = fsw_irq_cat_fail;
  assign regs_irq_clear = (regs_write && regs_irq_sel_q) ? regs_wdata[PDM_IRQ_W-1:0] :
      {PDM_IRQ_W{1'b0}};

  // A new event wins over a clear in the same cycle, so it is never lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status_q <= {PDM_IRQ_W{1'b0}};
      regs_init_done_q  <= 1'b0;
    end else begin
      regs_irq_status_q <= (regs_irq_status_q & ~regs_irq_clear) | regs_irq_event;
      regs_init_done_q  <= fsw_init_done;
    end
  end

  assign irq = |(regs_irq_status_q & regs_irq_enable[PDM_IRQ_W-1:0]);

  // ===========================================================================
  // DECERR log
  // ===========================================================================
  reg [PDM_ADDR_W-1:0] regs_decerr_addr_q;
  reg [PDM_PORT_W-1:0] regs_decerr_port_q;
  reg regs_decerr_write_q;
  reg [COUNT_W-1:0] regs_decerr_count_q;
  reg [PDM_PORT_W-1:0] regs_decerr_first;
  reg [2:0] regs_decerr_events;
  wire    [     COUNT_W:0] regs_decerr_sum = {1'b0, regs_decerr_count_q} + {{(COUNT_W - 2) {1'b0}}, regs_decerr_events};

  integer decerr_port;
  always @(*) begin
    regs_decerr_first  = {PDM_PORT_W{1'b0}};
    regs_decerr_events = 3'd0;
    for (decerr_port = PDM_NUM_PORTS - 1; decerr_port >= 0; decerr_port = decerr_port - 1) begin
      if (port_decerr_valid[decerr_port]) begin
        regs_decerr_first  = decerr_port[PDM_PORT_W-1:0];
        regs_decerr_events = regs_decerr_events + 3'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_decerr_addr_q  <= {PDM_ADDR_W{1'b0}};
      regs_decerr_port_q  <= {PDM_PORT_W{1'b0}};
      regs_decerr_write_q <= 1'b0;
      regs_decerr_count_q <= {COUNT_W{1'b0}};
    end else if (|port_decerr_valid) begin
      regs_decerr_addr_q <= port_decerr_addr[PDM_ADDR_W*regs_decerr_first+:PDM_ADDR_W];
      regs_decerr_port_q <= regs_decerr_first;
      regs_decerr_write_q <= port_decerr_write[regs_decerr_first];
      regs_decerr_count_q <= regs_decerr_sum[COUNT_W] ? {COUNT_W{1'b1}} :
          regs_decerr_sum[COUNT_W-1:0];
    end
  end

  // ===========================================================================
  // ECC logs
  // ===========================================================================
  // Report r is channel r % 2, corrected for r < 2 and uncorrectable above
  localparam integer ECC_REPORTS = 2 * PDM_NUM_CHANNELS;
  localparam integer ECC_NUM_W = 2;
  localparam integer ECC_INFO_W = PDM_ECC_INFO_RMW + 1;

  wire [                ECC_REPORTS-1:0] regs_ecc_valid = {ecc_ue_valid, ecc_ce_valid};
  wire [      ECC_REPORTS*ECC_NUM_W-1:0] regs_ecc_num = {ecc_ue_count, ecc_ce_count};
  wire [ ECC_REPORTS*PDM_ECC_ADDR_W-1:0] regs_ecc_line = {ecc_ue_addr, ecc_ce_addr};
  wire [ ECC_REPORTS*PDM_ECC_SYND_W-1:0] regs_ecc_synd = {ecc_ue_synd, ecc_ce_synd};
  wire [ ECC_REPORTS*PDM_ECC_WORD_W-1:0] regs_ecc_word = {ecc_ue_word, ecc_ce_word};
  wire [                ECC_REPORTS-1:0] regs_ecc_rmw = {ecc_ue_rmw, ecc_ce_rmw};
  wire [ECC_REPORTS*PDM_ECC_COUNT_W-1:0] regs_ecc_count_flat;
  wire [ ECC_REPORTS*PDM_ECC_ADDR_W-1:0] regs_ecc_addr_flat;
  wire [     ECC_REPORTS*ECC_INFO_W-1:0] regs_ecc_info_flat;

  genvar report;
  generate
    for (report = 0; report < ECC_REPORTS; report = report + 1) begin : g_ecc
      reg  [PDM_ECC_COUNT_W-1:0] ecc_count_q;
      reg  [ PDM_ECC_ADDR_W-1:0] ecc_addr_q;
      reg  [     ECC_INFO_W-1:0] ecc_info_q;
      wire [  PDM_ECC_COUNT_W:0] ecc_sum;

      assign ecc_sum = {1'b0, ecc_count_q}
                     + {{(PDM_ECC_COUNT_W - 1) {1'b0}}, regs_ecc_num[report*ECC_NUM_W+:ECC_NUM_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ecc_count_q <= {PDM_ECC_COUNT_W{1'b0}};
          ecc_addr_q  <= {PDM_ECC_ADDR_W{1'b0}};
          ecc_info_q  <= {ECC_INFO_W{1'b0}};
        end else if (regs_ecc_valid[report]) begin
          ecc_count_q <= ecc_sum[PDM_ECC_COUNT_W] ? {PDM_ECC_COUNT_W{1'b1}}
                                                  : ecc_sum[PDM_ECC_COUNT_W-1:0];
          ecc_addr_q <= regs_ecc_line[report*PDM_ECC_ADDR_W+:PDM_ECC_ADDR_W];
          ecc_info_q <= {
            regs_ecc_rmw[report],
            1'b0,
            regs_ecc_word[report*PDM_ECC_WORD_W+:PDM_ECC_WORD_W],
            regs_ecc_synd[report*PDM_ECC_SYND_W+:PDM_ECC_SYND_W]
          };
        end
      end

      assign regs_ecc_count_flat[report*PDM_ECC_COUNT_W+:PDM_ECC_COUNT_W] = ecc_count_q;
      assign regs_ecc_addr_flat[report*PDM_ECC_ADDR_W+:PDM_ECC_ADDR_W]    = ecc_addr_q;
      assign regs_ecc_info_flat[report*ECC_INFO_W+:ECC_INFO_W]            = ecc_info_q;
    end
  endgenerate

  // Read views, channel c at report c (corrected) and c + 2 (uncorrectable)
  function automatic [31:0] ecc_count_word(input integer chan);
    ecc_count_word = {
      regs_ecc_count_flat[(chan+PDM_NUM_CHANNELS)*PDM_ECC_COUNT_W+:PDM_ECC_COUNT_W],
      regs_ecc_count_flat[chan*PDM_ECC_COUNT_W+:PDM_ECC_COUNT_W]
    };
  endfunction

  function automatic [31:0] ecc_addr_word(input integer report_index);
    ecc_addr_word = {
      {(32 - PDM_ECC_ADDR_W) {1'b0}},
      regs_ecc_addr_flat[report_index*PDM_ECC_ADDR_W+:PDM_ECC_ADDR_W]
    };
  endfunction

  function automatic [31:0] ecc_info_word(input integer report_index);
    ecc_info_word = {
      {(32 - ECC_INFO_W) {1'b0}}, regs_ecc_info_flat[report_index*ECC_INFO_W+:ECC_INFO_W]
    };
  endfunction

  // ===========================================================================
  // Set-point blocks
  // ===========================================================================
  wire [SP_BLOCK_W*PDM_NUM_SP-1:0] regs_sp_flat;

  genvar sp;
  genvar slot;
  generate
    for (sp = 0; sp < PDM_NUM_SP; sp = sp + 1) begin : g_sp
      for (slot = 0; slot < SP_SLOTS; slot = slot + 1) begin : g_slot
        localparam [31:0] MASK = sp_mask(slot);
        localparam [31:0] RESET = sp_reset(slot);
        reg [31:0] sp_q;
        wire [31:0] sp_we = regs_byte_mask & MASK;
        wire [31:0] sp_sw = (regs_write && regs_sp_sel_q[SP_SLOTS*sp+slot]) ?
            ((sp_q & ~sp_we) | (apb_pwdata & sp_we)) : sp_q;
        wire sp_commit = (slot == SLOT_CA_DELAY) && (fsw_cat_sp == sp);
        wire [31:0] sp_hw_mask = sp_commit ? regs_commit_delay_mask : 32'd0;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            sp_q <= RESET;
          end else begin
            sp_q <= (sp_sw & ~sp_hw_mask) | (regs_commit_delay & sp_hw_mask);
          end
        end

        assign regs_sp_flat[SP_BLOCK_W*sp+32*slot+:32] = sp_q;
      end
    end
  endgenerate

  // ===========================================================================
  // Training results
  // ===========================================================================
  localparam integer CAT_BLOCK_W = 32 * 3;

  wire [CAT_BLOCK_W*PDM_NUM_SP-1:0] regs_cat_flat;
  wire [PDM_NUM_SP-1:0] regs_cat_trained;

  genvar cat_sp;
  genvar cat_word;
  generate
    for (cat_sp = 0; cat_sp < PDM_NUM_SP; cat_sp = cat_sp + 1) begin : g_cat
      wire cat_commit = (fsw_cat_sp == cat_sp);
      wire [31:0] cat_flags;

      for (cat_word = 0; cat_word < 3; cat_word = cat_word + 1) begin : g_word
        localparam [31:0] MASK = (cat_word == 0) ? 32'h7F7F_7F7F :
            (cat_word == 1) ? 32'h3F3F_3F3F : 32'h0000_00FF;
        reg [31:0] cat_q;
        wire [31:0] cat_we = regs_byte_mask & MASK;
        wire [31:0] cat_sw = (regs_write && regs_cat_sel_q[CAT_WORDS*cat_sp+cat_word]) ?
            ((cat_q & ~cat_we) | (apb_pwdata & cat_we)) : cat_q;
        wire [31:0] cat_hw = (cat_word == 0) ? regs_commit_vref :
            (cat_word == 1) ? regs_commit_width : regs_commit_flags;
        wire [31:0] cat_hw_mask = !cat_commit ? 32'd0 : (cat_word == 0) ? regs_commit_vref_mask :
            (cat_word == 1) ? regs_commit_width_mask : regs_commit_flags_mask;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cat_q <= 32'd0;
          end else begin
            cat_q <= (cat_sw & ~cat_hw_mask) | (cat_hw & cat_hw_mask);
          end
        end

        assign regs_cat_flat[CAT_BLOCK_W*cat_sp+32*cat_word+:32] = cat_q;
      end

      // Every rank in use of both channels, index 2c + r
      assign cat_flags = regs_cat_flat[CAT_BLOCK_W*cat_sp+64+:32];
      assign regs_cat_trained[cat_sp] = cat_flags[PDM_CAT_TRAINED+0] &&
          cat_flags[PDM_CAT_TRAINED+2] && (!cfg_two_ranks ||
          (cat_flags[PDM_CAT_TRAINED+1] && cat_flags[PDM_CAT_TRAINED+3]));
    end
  endgenerate

  assign cfg_cat_trained = regs_cat_trained;

  // ---------------------------------------------------------------------------
  // Running and target views
  // ---------------------------------------------------------------------------
  localparam integer RUN_SLOTS = 12;
  localparam integer TGT_SLOT = 10;
  localparam integer TGT_SLOTS = 5;
  localparam integer RUN_W = 32 * RUN_SLOTS;
  localparam integer TGT_W = 32 * TGT_SLOTS;
  localparam [RUN_W-1:0] RUN_RESET = {
    sp_reset(11),
    sp_reset(10),
    sp_reset(9),
    sp_reset(8),
    sp_reset(7),
    sp_reset(6),
    sp_reset(5),
    sp_reset(4),
    sp_reset(3),
    sp_reset(2),
    sp_reset(1),
    sp_reset(0)
  };
  localparam [TGT_W-1:0] TGT_RESET = {
    sp_reset(14), sp_reset(13), sp_reset(12), sp_reset(11), sp_reset(10)
  };

  localparam integer CA_DELAY_W = 2 * PDM_NUM_CHANNELS * PDM_TAP_W;
  localparam [PDM_TREFI_W-1:0] TREFI_RESET = {PDM_TREFI_W{1'b1}};

  // Only the view slots of a block are registered, and their reserved bits
  // are constant zero with no load.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SP_BLOCK_W-1:0] regs_run_block = regs_sp_flat[SP_BLOCK_W*fsw_run_sp+:SP_BLOCK_W];
  wire [ SP_BLOCK_W-1:0] regs_tgt_block = regs_sp_flat[SP_BLOCK_W*fsw_tgt_sp+:SP_BLOCK_W];
  reg  [      RUN_W-1:0] regs_run_q;
  reg  [ CA_DELAY_W-1:0] regs_run_ca_delay_q;
  reg  [      TGT_W-1:0] regs_tgt_q;
  reg  [PDM_TREFI_W-1:0] regs_tgt_trefi_q;
  reg  [           31:0] regs_tgt_vref_q;
  reg  [           31:0] regs_tgt_vref;
  wire [           31:0] regs_tgt_cat_vref;
  wire [           31:0] regs_tgt_cat_flags;
  wire [           31:0] regs_tgt_vref_word;
  wire [           31:0] regs_run_ca_word;
  wire [ CA_DELAY_W-1:0] regs_run_ca_delay;

  // CA delay taps, channel 1 rank 1 down to channel 0 rank 0
  assign regs_run_ca_word = regs_run_block[32*SLOT_CA_DELAY+:32];
  assign regs_run_ca_delay = {
    regs_run_ca_word[PDM_CA_DELAY_CH1+PDM_CA_DELAY_RANK1+:PDM_TAP_W],
    regs_run_ca_word[PDM_CA_DELAY_CH1+:PDM_TAP_W],
    regs_run_ca_word[PDM_CA_DELAY_RANK1+:PDM_TAP_W],
    regs_run_ca_word[0+:PDM_TAP_W]
  };

  // Trained codes replace the VREF_CA default rank by rank, channel c in the
  // half at 16 * c.
  assign regs_tgt_cat_vref = regs_cat_flat[CAT_BLOCK_W*fsw_tgt_sp+:32];
  assign regs_tgt_cat_flags = regs_cat_flat[CAT_BLOCK_W*fsw_tgt_sp+64+:32];
  assign regs_tgt_vref_word = regs_tgt_block[32*SLOT_VREF_CA+:32];

  integer vref_index;
  always @(*) begin
    regs_tgt_vref = 32'd0;
    for (vref_index = 0; vref_index < 2 * PDM_NUM_CHANNELS; vref_index = vref_index + 1) begin
      regs_tgt_vref[8*vref_index+:PDM_VREF_W] =
          regs_tgt_cat_flags[PDM_CAT_TRAINED+vref_index] ?
          regs_tgt_cat_vref[8*vref_index+:PDM_VREF_W] :
          regs_tgt_vref_word[8*(vref_index%2)+:PDM_VREF_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_run_q          <= RUN_RESET;
      regs_run_ca_delay_q <= {CA_DELAY_W{1'b0}};
      regs_tgt_q          <= TGT_RESET;
      regs_tgt_trefi_q    <= TREFI_RESET;
      regs_tgt_vref_q     <= 32'd0;
    end else begin
      regs_tgt_vref_q     <= regs_tgt_vref;
      regs_run_q          <= regs_run_block[RUN_W-1:0];
      regs_run_ca_delay_q <= regs_run_ca_delay;
      regs_tgt_q          <= regs_tgt_block[32*TGT_SLOT+:TGT_W];
      regs_tgt_trefi_q    <= regs_tgt_block[32*SLOT_TREFI+:PDM_TREFI_W];
    end
  end

  wire [31:0] regs_run_tim0 = regs_run_q[32*SLOT_TIM0+:32];
  wire [31:0] regs_run_tim1 = regs_run_q[32*SLOT_TIM1+:32];
  wire [31:0] regs_run_tim2 = regs_run_q[32*SLOT_TIM2+:32];
  wire [31:0] regs_run_tim3 = regs_run_q[32*SLOT_TIM3+:32];
  wire [31:0] regs_run_tim4 = regs_run_q[32*SLOT_TIM4+:32];
  wire [31:0] regs_run_tim5 = regs_run_q[32*SLOT_TIM5+:32];
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_trcd             = regs_run_tim0[7:0];
  assign cfg_trppb            = regs_run_tim0[15:8];
  assign cfg_trpab            = regs_run_tim0[23:16];
  assign cfg_tras             = regs_run_tim0[31:24];
  assign cfg_trc              = regs_run_tim1[7:0];
  assign cfg_trrd             = regs_run_tim1[15:8];
  assign cfg_tfaw             = regs_run_tim1[23:16];
  assign cfg_trtp             = regs_run_tim1[31:24];
  assign cfg_twrpre           = regs_run_tim2[7:0];
  assign cfg_tccd             = regs_run_tim2[15:8];
  assign cfg_trtrs            = regs_run_tim2[23:16];
  assign cfg_trtw             = regs_run_tim2[31:24];
  assign cfg_twtr             = regs_run_tim3[7:0];
  assign cfg_twtrr            = regs_run_tim3[15:8];
  assign cfg_tmrw             = regs_run_tim3[23:16];
  assign cfg_tmrd             = regs_run_tim3[31:24];
  assign cfg_trfcpb           = regs_run_tim4[7:0];
  assign cfg_trfcab           = regs_run_tim4[15:8];
  assign cfg_tpbr2pbr         = regs_run_tim4[23:16];
  assign cfg_tmrr             = regs_run_tim4[31:24];
  assign cfg_tzqlat           = regs_run_tim5[7:0];
  assign cfg_wl               = regs_run_tim5[15:8];
  assign cfg_derate           = regs_run_tim5[23:16];
  assign cfg_tzqcal           = regs_run_q[32*SLOT_TZQCAL+:PDM_TZQCAL_W];
  assign cfg_trefi            = regs_run_q[32*SLOT_TREFI+:PDM_TREFI_W];
  assign cfg_mr4_interval     = regs_run_q[32*SLOT_MR4_INTERVAL+:PDM_INTERVAL_W];
  assign cfg_zq_interval      = regs_run_q[32*SLOT_ZQ_INTERVAL+:PDM_INTERVAL_W];
  assign cfg_period           = regs_run_q[32*SLOT_PERIOD+:PDM_NS_W];
  assign cfg_tfc              = regs_run_q[32*SLOT_TFC+:PDM_NS_W];
  assign cfg_ca_delay         = regs_run_ca_delay_q;

  assign cfg_tgt_mr_rank0     = regs_tgt_q[32*(SLOT_MR_RANK0-TGT_SLOT)+:32];
  assign cfg_tgt_mr_rank1     = regs_tgt_q[32*(SLOT_MR_RANK1-TGT_SLOT)+:32];
  assign cfg_tgt_vref_ca      = regs_tgt_vref_q;
  assign cfg_tgt_vref_default = regs_tgt_q[32*(SLOT_VREF_CA-TGT_SLOT)+:16];
  assign cfg_tgt_period       = regs_tgt_q[32*(SLOT_PERIOD-TGT_SLOT)+:PDM_NS_W];
  assign cfg_tgt_tfc          = regs_tgt_q[32*(SLOT_TFC-TGT_SLOT)+:PDM_NS_W];
  assign cfg_tgt_trefi        = regs_tgt_trefi_q;

  // ===========================================================================
  // Read data
  // ===========================================================================
  reg [31:0] regs_rd_word;
  integer read_index;

  always @(*) begin
    regs_rd_word = 32'd0;
    for (read_index = 0; read_index < NUM_GLOBAL; read_index = read_index + 1) begin
      if (regs_global_hit[read_index]) begin
        regs_rd_word = regs_rd_word | regs_global_flat[32*read_index+:32];
      end
    end
    case (apb_word_addr)
      PDM_REG_ID: regs_rd_word = PDM_ID_VALUE;
      PDM_REG_STATUS: begin
        regs_rd_word[PDM_STATUS_INIT_DONE] = fsw_init_done;
        regs_rd_word[PDM_STATUS_INIT_BUSY] = fsw_init_busy;
        regs_rd_word[PDM_STATUS_CUR_SP+:PDM_SP_W] = fsw_run_sp;
        regs_rd_word[PDM_STATUS_CH0_IDLE] = chan_idle[0];
        regs_rd_word[PDM_STATUS_CH1_IDLE] = chan_idle[1];
        regs_rd_word[PDM_STATUS_ECC_ON] = ecc_on;
        regs_rd_word[PDM_STATUS_ECC_BUSY] = ecc_busy;
        regs_rd_word[PDM_STATUS_FSW_BUSY] = fsw_busy || regs_fsw_req_q || regs_cat_start;
      end
      PDM_REG_IRQ_STATUS: regs_rd_word[PDM_IRQ_W-1:0] = regs_irq_status_q;
      PDM_REG_DECERR_ADDR: regs_rd_word = regs_decerr_addr_q;
      PDM_REG_DECERR_INFO: begin
        regs_rd_word[PDM_DECERR_PORT+:PDM_PORT_W] = regs_decerr_port_q;
        regs_rd_word[PDM_DECERR_WRITE] = regs_decerr_write_q;
        regs_rd_word[PDM_DECERR_COUNT+:COUNT_W] = regs_decerr_count_q;
      end
      PDM_REG_MR4_STATUS: begin
        regs_rd_word[2:0]   = ch0_rank_rate[2:0];
        regs_rd_word[6:4]   = ch0_rank_rate[5:3];
        regs_rd_word[10:8]  = ch1_rank_rate[2:0];
        regs_rd_word[14:12] = ch1_rank_rate[5:3];
      end
      PDM_REG_ECC_COUNT0: regs_rd_word = ecc_count_word(0);
      PDM_REG_ECC_COUNT1: regs_rd_word = ecc_count_word(1);
      PDM_REG_ECC_CE_ADDR0: regs_rd_word = ecc_addr_word(0);
      PDM_REG_ECC_CE_INFO0: regs_rd_word = ecc_info_word(0);
      PDM_REG_ECC_UE_ADDR0: regs_rd_word = ecc_addr_word(2);
      PDM_REG_ECC_UE_INFO0: regs_rd_word = ecc_info_word(2);
      PDM_REG_ECC_CE_ADDR1: regs_rd_word = ecc_addr_word(1);
      PDM_REG_ECC_CE_INFO1: regs_rd_word = ecc_info_word(1);
      PDM_REG_ECC_UE_ADDR1: regs_rd_word = ecc_addr_word(3);
      PDM_REG_ECC_UE_INFO1: regs_rd_word = ecc_info_word(3);
      PDM_REG_FSW_STATUS: begin
        regs_rd_word = fsw_status;
        regs_rd_word[PDM_FSW_ST_BUSY] = fsw_status[PDM_FSW_ST_BUSY] || regs_fsw_req_q ||
            regs_cat_start;
      end
      PDM_REG_CAT_STATUS: begin
        regs_rd_word[PDM_CAT_STATUS_W-1:0] = fsw_cat_status;
        regs_rd_word[PDM_CAT_ST_BUSY] = fsw_cat_status[PDM_CAT_ST_BUSY] || regs_cat_start;
      end
      default: ;
    endcase
    if (regs_sp_hit) begin
      regs_rd_word = regs_sp_flat[SP_BLOCK_W*regs_sp_index+32*regs_sp_slot+:32];
    end
    if (regs_cat_hit) begin
      regs_rd_word = regs_cat_flat[CAT_BLOCK_W*regs_cat_index+32*regs_cat_word+:32];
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
