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
    output wire [ 24:0] cfg_scrub_end
);

  // The shared includes declare every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Register tables
  // ===========================================================================
  localparam integer NUM_GLOBAL = 24;
  localparam integer GLOBAL_WORDS = 64;
  localparam integer SP_WORDS = PDM_NUM_SP * 16;
  localparam integer CAT_WORDS = PDM_NUM_SP * 4;
  localparam integer GLOBAL_CTRL = 0;
  localparam integer GLOBAL_IRQ_ENABLE = 1;
  localparam integer GLOBAL_SCHED_WM = 2;
  localparam integer GLOBAL_SCHED_STARVE = 3;
  localparam integer GLOBAL_SCHED_QOS = 4;
  localparam integer GLOBAL_ARB_AGE = 5;
  localparam integer GLOBAL_PORT_QOS = 6;
  localparam integer GLOBAL_REF_CFG = 7;
  localparam integer GLOBAL_INIT_RESET = 8;
  localparam integer GLOBAL_INIT_CKE = 9;
  localparam integer GLOBAL_INIT_CMD = 10;
  localparam integer GLOBAL_ECC_CTRL = 11;
  localparam integer GLOBAL_FSW_CTRL = 12;
  localparam integer GLOBAL_FSW_TIMEOUT0 = 13;
  localparam integer GLOBAL_FSW_TIMEOUT1 = 14;
  localparam integer GLOBAL_CAT_CTRL = 15;
  localparam integer GLOBAL_CAT_CFG0 = 16;
  localparam integer GLOBAL_CAT_CFG1 = 17;
  localparam integer GLOBAL_ECC_CE_LIMIT = 18;
  localparam integer GLOBAL_SCRUB_CTRL = 19;
  localparam integer GLOBAL_SCRUB_INTERVAL = 20;
  localparam integer GLOBAL_SCRUB_START = 21;
  localparam integer GLOBAL_SCRUB_END = 22;
  localparam integer GLOBAL_REF_ALARM = 23;

  // Read-write global registers, index to offset
  function automatic [11:0] global_addr(input integer index);
    case (index)
      GLOBAL_CTRL:           global_addr = PDM_REG_CTRL;
      GLOBAL_IRQ_ENABLE:     global_addr = PDM_REG_IRQ_ENABLE;
      GLOBAL_SCHED_WM:       global_addr = PDM_REG_SCHED_WM;
      GLOBAL_SCHED_STARVE:   global_addr = PDM_REG_SCHED_STARVE;
      GLOBAL_SCHED_QOS:      global_addr = PDM_REG_SCHED_QOS;
      GLOBAL_ARB_AGE:        global_addr = PDM_REG_ARB_AGE;
      GLOBAL_PORT_QOS:       global_addr = PDM_REG_PORT_QOS;
      GLOBAL_REF_CFG:        global_addr = PDM_REG_REF_CFG;
      GLOBAL_INIT_RESET:     global_addr = PDM_REG_INIT_RESET;
      GLOBAL_INIT_CKE:       global_addr = PDM_REG_INIT_CKE;
      GLOBAL_INIT_CMD:       global_addr = PDM_REG_INIT_CMD;
      GLOBAL_ECC_CTRL:       global_addr = PDM_REG_ECC_CTRL;
      GLOBAL_FSW_CTRL:       global_addr = PDM_REG_FSW_CTRL;
      GLOBAL_FSW_TIMEOUT0:   global_addr = PDM_REG_FSW_TIMEOUT0;
      GLOBAL_FSW_TIMEOUT1:   global_addr = PDM_REG_FSW_TIMEOUT1;
      GLOBAL_CAT_CTRL:       global_addr = PDM_REG_CAT_CTRL;
      GLOBAL_CAT_CFG0:       global_addr = PDM_REG_CAT_CFG0;
      GLOBAL_CAT_CFG1:       global_addr = PDM_REG_CAT_CFG1;
      GLOBAL_ECC_CE_LIMIT:   global_addr = PDM_REG_ECC_CE_LIMIT;
      GLOBAL_SCRUB_CTRL:     global_addr = PDM_REG_SCRUB_CTRL;
      GLOBAL_SCRUB_INTERVAL: global_addr = PDM_REG_SCRUB_INTERVAL;
      GLOBAL_SCRUB_START:    global_addr = PDM_REG_SCRUB_START;
      GLOBAL_SCRUB_END:      global_addr = PDM_REG_SCRUB_END;
      default:               global_addr = PDM_REG_REF_ALARM;
    endcase
  endfunction

  // CTRL.INIT_START, FSW_CTRL.REQ and CAT_CTRL.START are strobes and are
  // never stored.
  function automatic [31:0] global_mask(input integer index);
    case (index)
      GLOBAL_CTRL:           global_mask = PDM_REG_CTRL_RW;
      GLOBAL_IRQ_ENABLE:     global_mask = PDM_REG_IRQ_ENABLE_RW;
      GLOBAL_SCHED_WM:       global_mask = PDM_REG_SCHED_WM_RW;
      GLOBAL_SCHED_STARVE:   global_mask = PDM_REG_SCHED_STARVE_RW;
      GLOBAL_SCHED_QOS:      global_mask = PDM_REG_SCHED_QOS_RW;
      GLOBAL_ARB_AGE:        global_mask = PDM_REG_ARB_AGE_RW;
      GLOBAL_PORT_QOS:       global_mask = PDM_REG_PORT_QOS_RW;
      GLOBAL_REF_CFG:        global_mask = PDM_REG_REF_CFG_RW;
      GLOBAL_INIT_RESET:     global_mask = PDM_REG_INIT_RESET_RW;
      GLOBAL_INIT_CKE:       global_mask = PDM_REG_INIT_CKE_RW;
      GLOBAL_INIT_CMD:       global_mask = PDM_REG_INIT_CMD_RW;
      GLOBAL_ECC_CTRL:       global_mask = PDM_REG_ECC_CTRL_RW;
      GLOBAL_FSW_CTRL:       global_mask = PDM_REG_FSW_CTRL_RW;
      GLOBAL_FSW_TIMEOUT0:   global_mask = PDM_REG_FSW_TIMEOUT0_RW;
      GLOBAL_FSW_TIMEOUT1:   global_mask = PDM_REG_FSW_TIMEOUT1_RW;
      GLOBAL_CAT_CTRL:       global_mask = PDM_REG_CAT_CTRL_RW;
      GLOBAL_CAT_CFG0:       global_mask = PDM_REG_CAT_CFG0_RW;
      GLOBAL_CAT_CFG1:       global_mask = PDM_REG_CAT_CFG1_RW;
      GLOBAL_ECC_CE_LIMIT:   global_mask = PDM_REG_ECC_CE_LIMIT_RW;
      GLOBAL_SCRUB_CTRL:     global_mask = PDM_REG_SCRUB_CTRL_RW;
      GLOBAL_SCRUB_INTERVAL: global_mask = PDM_REG_SCRUB_INTERVAL_RW;
      GLOBAL_SCRUB_START:    global_mask = PDM_REG_SCRUB_START_RW;
      GLOBAL_SCRUB_END:      global_mask = PDM_REG_SCRUB_END_RW;
      default:               global_mask = PDM_REG_REF_ALARM_RW;
    endcase
  endfunction

  function automatic [31:0] global_reset(input integer index);
    case (index)
      GLOBAL_CTRL:           global_reset = PDM_REG_CTRL_RESET;
      GLOBAL_IRQ_ENABLE:     global_reset = PDM_REG_IRQ_ENABLE_RESET;
      GLOBAL_SCHED_WM:       global_reset = PDM_REG_SCHED_WM_RESET;
      GLOBAL_SCHED_STARVE:   global_reset = PDM_REG_SCHED_STARVE_RESET;
      GLOBAL_SCHED_QOS:      global_reset = PDM_REG_SCHED_QOS_RESET;
      GLOBAL_ARB_AGE:        global_reset = PDM_REG_ARB_AGE_RESET;
      GLOBAL_PORT_QOS:       global_reset = PDM_REG_PORT_QOS_RESET;
      GLOBAL_REF_CFG:        global_reset = PDM_REG_REF_CFG_RESET;
      GLOBAL_INIT_RESET:     global_reset = PDM_REG_INIT_RESET_RESET;
      GLOBAL_INIT_CKE:       global_reset = PDM_REG_INIT_CKE_RESET;
      GLOBAL_INIT_CMD:       global_reset = PDM_REG_INIT_CMD_RESET;
      GLOBAL_ECC_CTRL:       global_reset = PDM_REG_ECC_CTRL_RESET;
      GLOBAL_FSW_CTRL:       global_reset = PDM_REG_FSW_CTRL_RESET;
      GLOBAL_FSW_TIMEOUT0:   global_reset = PDM_REG_FSW_TIMEOUT0_RESET;
      GLOBAL_FSW_TIMEOUT1:   global_reset = PDM_REG_FSW_TIMEOUT1_RESET;
      GLOBAL_CAT_CTRL:       global_reset = PDM_REG_CAT_CTRL_RESET;
      GLOBAL_CAT_CFG0:       global_reset = PDM_REG_CAT_CFG0_RESET;
      GLOBAL_CAT_CFG1:       global_reset = PDM_REG_CAT_CFG1_RESET;
      GLOBAL_ECC_CE_LIMIT:   global_reset = PDM_REG_ECC_CE_LIMIT_RESET;
      GLOBAL_SCRUB_CTRL:     global_reset = PDM_REG_SCRUB_CTRL_RESET;
      GLOBAL_SCRUB_INTERVAL: global_reset = PDM_REG_SCRUB_INTERVAL_RESET;
      GLOBAL_SCRUB_START:    global_reset = PDM_REG_SCRUB_START_RESET;
      GLOBAL_SCRUB_END:      global_reset = PDM_REG_SCRUB_END_RESET;
      default:               global_reset = PDM_REG_REF_ALARM_RESET;
    endcase
  endfunction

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

  reg [GLOBAL_WORDS-1:0] regs_global_map;
  reg [NUM_GLOBAL-1:0] regs_rw_hit;

  integer map_index;
  always @(*) begin
    regs_global_map = {GLOBAL_WORDS{1'b0}};
    for (map_index = 0; map_index < NUM_GLOBAL; map_index = map_index + 1) begin
      regs_global_map[word_of(global_addr(map_index))] = 1'b1;
      regs_rw_hit[map_index] = (apb_word_addr == global_addr(map_index));
    end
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

  wire regs_mapped = (regs_global_hit && regs_global_map[regs_word]) || regs_sp_hit || regs_cat_hit;

  // Selects of the access phase
  reg [NUM_GLOBAL-1:0] regs_rw_sel_q;
  reg [SP_WORDS-1:0] regs_sp_sel_q;
  reg [CAT_WORDS-1:0] regs_cat_sel_q;
  reg regs_irq_sel_q;
  reg [PDM_NUM_CHANNELS-1:0] regs_ecc_sel_q;
  reg [PDM_NUM_CHANNELS-1:0] regs_scrub_sel_q;
  reg regs_debt_sel_q;
  reg regs_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rw_sel_q    <= {NUM_GLOBAL{1'b0}};
      regs_sp_sel_q    <= {SP_WORDS{1'b0}};
      regs_cat_sel_q   <= {CAT_WORDS{1'b0}};
      regs_irq_sel_q   <= 1'b0;
      regs_ecc_sel_q   <= {PDM_NUM_CHANNELS{1'b0}};
      regs_scrub_sel_q <= {PDM_NUM_CHANNELS{1'b0}};
      regs_debt_sel_q  <= 1'b0;
      regs_err_q       <= 1'b0;
    end else if (apb_setup) begin
      regs_rw_sel_q <= regs_rw_hit;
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
  // Global registers
  // ===========================================================================
  wire [32*NUM_GLOBAL-1:0] regs_global_flat;
  wire [PDM_NUM_SP-1:0] regs_usable_clear;

  genvar global_reg;
  generate
    for (global_reg = 0; global_reg < NUM_GLOBAL; global_reg = global_reg + 1) begin : g_global
      localparam [31:0] MASK = global_mask(global_reg);
      localparam [31:0] RESET = global_reset(global_reg);
      reg [31:0] global_q;
      wire [31:0] global_we = regs_byte_mask & MASK;
      wire [31:0] global_sw = (regs_write && regs_rw_sel_q[global_reg]) ?
          ((global_q & ~global_we) | (apb_pwdata & global_we)) : global_q;
      wire [31:0] global_clear = (global_reg == GLOBAL_FSW_CTRL) ?
          {16'd0, 4'd0, regs_usable_clear, 8'd0} : 32'd0;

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
  wire [31:0] regs_sched_wm = regs_global_flat[32*GLOBAL_SCHED_WM+:32];
  wire [31:0] regs_sched_starve = regs_global_flat[32*GLOBAL_SCHED_STARVE+:32];
  wire [31:0] regs_sched_qos = regs_global_flat[32*GLOBAL_SCHED_QOS+:32];
  wire [31:0] regs_arb_age = regs_global_flat[32*GLOBAL_ARB_AGE+:32];
  wire [31:0] regs_port_qos = regs_global_flat[32*GLOBAL_PORT_QOS+:32];
  wire [31:0] regs_ref_cfg = regs_global_flat[32*GLOBAL_REF_CFG+:32];
  wire [31:0] regs_init_reset = regs_global_flat[32*GLOBAL_INIT_RESET+:32];
  wire [31:0] regs_init_cke = regs_global_flat[32*GLOBAL_INIT_CKE+:32];
  wire [31:0] regs_init_cmd = regs_global_flat[32*GLOBAL_INIT_CMD+:32];
  wire [31:0] regs_ecc_ctrl = regs_global_flat[32*GLOBAL_ECC_CTRL+:32];
  wire [31:0] regs_fsw_ctrl = regs_global_flat[32*GLOBAL_FSW_CTRL+:32];
  wire [31:0] regs_fsw_timeout0 = regs_global_flat[32*GLOBAL_FSW_TIMEOUT0+:32];
  wire [31:0] regs_fsw_timeout1 = regs_global_flat[32*GLOBAL_FSW_TIMEOUT1+:32];
  wire [31:0] regs_cat_ctrl = regs_global_flat[32*GLOBAL_CAT_CTRL+:32];
  wire [31:0] regs_cat_cfg0 = regs_global_flat[32*GLOBAL_CAT_CFG0+:32];
  wire [31:0] regs_cat_cfg1 = regs_global_flat[32*GLOBAL_CAT_CFG1+:32];
  wire [31:0] regs_ecc_limit = regs_global_flat[32*GLOBAL_ECC_CE_LIMIT+:32];
  wire [31:0] regs_scrub_ctrl = regs_global_flat[32*GLOBAL_SCRUB_CTRL+:32];
  wire [31:0] regs_scrub_interval = regs_global_flat[32*GLOBAL_SCRUB_INTERVAL+:32];
  wire [31:0] regs_scrub_start = regs_global_flat[32*GLOBAL_SCRUB_START+:32];
  wire [31:0] regs_scrub_end = regs_global_flat[32*GLOBAL_SCRUB_END+:32];
  wire [31:0] regs_ref_alarm = regs_global_flat[32*GLOBAL_REF_ALARM+:32];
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

  assign cfg_scrub_en         = regs_scrub_ctrl[PDM_SCRUB_CTRL_EN];
  assign cfg_scrub_interval   = regs_scrub_interval[PDM_SCRUB_INTERVAL_W-1:0];
  assign cfg_scrub_start      = regs_scrub_start[PDM_LINE_ADDR_W-1:0];
  assign cfg_scrub_end        = regs_scrub_end[PDM_LINE_ADDR_W-1:0];

  // ===========================================================================
  // Start strobes
  // ===========================================================================
  // The strobes rise in the cycle after their write, when the fields written
  // with them already drive the cfg outputs. A second initialization needs
  // the whole controller idle, while the first may find AXI requests already
  // waiting in the ports.
  reg regs_fsw_req_q;

  wire regs_fsw_busy = fsw_busy || regs_fsw_req_q || regs_cat_start;
  wire regs_init_write = regs_write && regs_rw_sel_q[GLOBAL_CTRL] &&
      regs_wdata[PDM_CTRL_INIT_START];
  wire regs_init_idle = (&port_idle) && (&chan_idle);
  wire regs_init_open = !fsw_init_busy && !regs_init_start && !regs_fsw_busy &&
      (!fsw_init_done || regs_init_idle);
  wire regs_init_refused = regs_init_write && !regs_init_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_init_start <= 1'b0;
      regs_fsw_req_q  <= 1'b0;
      regs_cat_start  <= 1'b0;
    end else begin
      regs_init_start <= regs_init_write && regs_init_open;
      regs_fsw_req_q <= regs_write && regs_rw_sel_q[GLOBAL_FSW_CTRL] &&
          regs_wdata[PDM_FSW_CTRL_REQ];
      regs_cat_start <= regs_write && regs_rw_sel_q[GLOBAL_CAT_CTRL] &&
          regs_wdata[PDM_CAT_CTRL_START];
    end
  end

  assign regs_fsw_req = regs_fsw_req_q;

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
      .cfg_ecc_limit     (regs_ecc_limit[PDM_ECC_LIMIT+:16]),
      .cfg_ref_level     (regs_ref_alarm[PDM_REF_ALARM_LEVEL+:PDM_DEBT_W]),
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
      .regs_irq_enable  (regs_irq_enable[PDM_IRQ_W-1:0]),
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

    regs_fsw_status_word = fsw_status & PDM_REG_FSW_STATUS_RO;
    regs_fsw_status_word[PDM_FSW_ST_BUSY] = fsw_status[PDM_FSW_ST_BUSY] || regs_fsw_req_q ||
        regs_cat_start;

    regs_cat_status_word = 32'd0;
    regs_cat_status_word[PDM_CAT_STATUS_W-1:0] = fsw_cat_status;
    regs_cat_status_word[PDM_CAT_ST_BUSY] = fsw_cat_status[PDM_CAT_ST_BUSY] || regs_cat_start;
  end

  integer view_index;
  always @(*) begin
    regs_global_view = {(32 * GLOBAL_WORDS) {1'b0}};
    for (view_index = 0; view_index < NUM_GLOBAL; view_index = view_index + 1) begin
      regs_global_view[32*word_of(global_addr(view_index))+:32] =
          regs_global_flat[32*view_index+:32];
    end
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
