// =============================================================================
// pdm_regs_global.v : global registers, field views and start strobes
// =============================================================================

module pdm_regs_global (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          apb_setup,
    input  wire [  11:0] apb_word_addr,
    input  wire          regs_write,
    input  wire [  31:0] regs_byte_mask,
    input  wire [  31:0] regs_wdata,
    input  wire [  31:0] apb_pwdata,
    input  wire [   3:0] regs_usable_clear,
    input  wire          fsw_busy,
    input  wire          dqt_busy,
    input  wire          fsw_init_busy,
    input  wire          fsw_init_done,
    input  wire [   3:0] port_idle,
    input  wire [   1:0] chan_idle,
    input  wire [   1:0] fsw_run_sp,
    output reg  [  63:0] regs_rw_map,
    output reg  [2047:0] regs_rw_view,
    output reg           regs_init_start,
    output reg           regs_cat_start,
    output wire          regs_fsw_req,
    output wire          regs_fsw_busy,
    output wire          regs_init_refused,
    output wire [  15:0] cfg_irq_enable,
    output wire [  15:0] cfg_ecc_limit,
    output wire [   6:0] cfg_ref_level,
    output wire          cfg_two_ranks,
    output wire [   1:0] cfg_row_bits,
    output wire          cfg_bank_xor,
    output wire [   1:0] cfg_boot_sp,
    output wire          cfg_ref_en,
    output wire          cfg_mr4_en,
    output wire          cfg_zq_en,
    output wire [   5:0] cfg_wr_high,
    output wire [   5:0] cfg_wr_low,
    output wire [  15:0] cfg_starve,
    output wire [   3:0] cfg_high_qos,
    output wire [  15:0] cfg_arb_age,
    output wire [  15:0] cfg_port_qos,
    output wire [   6:0] cfg_postpone,
    output wire [   6:0] cfg_urgent,
    output wire [  23:0] cfg_init_reset,
    output wire [  23:0] cfg_init_cke,
    output wire [  23:0] cfg_init_cmd,
    output wire          cfg_ecc_en,
    output wire [   1:0] cfg_fsw_target,
    output wire [   3:0] cfg_fsw_usable,
    output wire [   1:0] cfg_fsw_recovery,
    output wire [  31:0] cfg_fsw_timeout0,
    output wire [  23:0] cfg_fsw_timeout1,
    output wire [   1:0] cfg_cat_target,
    output wire [   3:0] cfg_cat_needs,
    output wire [   6:0] cfg_cat_vref_min,
    output wire [   6:0] cfg_cat_vref_max,
    output wire [   3:0] cfg_cat_vref_step,
    output wire [   3:0] cfg_cat_tap_step,
    output wire [   5:0] cfg_cat_min_width,
    output wire [   7:0] cfg_cat_vref_settle,
    output wire [   7:0] cfg_cat_delay_settle,
    output wire [   3:0] cfg_cat_patterns,
    output wire [   6:0] cfg_cat_margin,
    output wire          cfg_scrub_en,
    output wire [  23:0] cfg_scrub_interval,
    output wire [  24:0] cfg_scrub_start,
    output wire [  24:0] cfg_scrub_end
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
  // Write selects
  // ===========================================================================
  // The selects are captured in the setup phase with the rest of the decode.
  reg [NUM_GLOBAL-1:0] regs_rw_hit;
  reg [NUM_GLOBAL-1:0] regs_rw_sel_q;

  integer map_index;
  always @(*) begin
    regs_rw_map = {GLOBAL_WORDS{1'b0}};
    for (map_index = 0; map_index < NUM_GLOBAL; map_index = map_index + 1) begin
      regs_rw_map[word_of(global_addr(map_index))] = 1'b1;
      regs_rw_hit[map_index] = (apb_word_addr == global_addr(map_index));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rw_sel_q <= {NUM_GLOBAL{1'b0}};
    end else if (apb_setup) begin
      regs_rw_sel_q <= regs_rw_hit;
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

  assign cfg_irq_enable       = regs_irq_enable[PDM_IRQ_W-1:0];
  assign cfg_ecc_limit        = regs_ecc_limit[PDM_ECC_LIMIT+:16];
  assign cfg_ref_level        = regs_ref_alarm[PDM_REF_ALARM_LEVEL+:PDM_DEBT_W];

  // ===========================================================================
  // Start strobes
  // ===========================================================================
  // The strobes rise in the cycle after their write, when the fields written
  // with them already drive the cfg outputs. A second initialization needs
  // the whole controller idle, while the first may find AXI requests already
  // waiting in the ports.
  reg regs_fsw_req_q;
  reg regs_init_seen_q;

  assign regs_fsw_busy = fsw_busy || regs_fsw_req_q || regs_cat_start;
  wire regs_init_write = regs_write && regs_rw_sel_q[GLOBAL_CTRL] &&
      regs_wdata[PDM_CTRL_INIT_START];
  wire regs_init_idle = (&port_idle) && (&chan_idle);

  // The sequence runs the boot set point's registers and never changes the
  // clock, so a start after the first needs the BOOT_SP of its own write to
  // name the set point being clocked. The PHY clocks the boot set point from
  // reset, so the first start is free.
  wire [PDM_SP_W-1:0] regs_boot_we = regs_byte_mask[PDM_CTRL_BOOT_SP+:PDM_SP_W];
  wire [PDM_SP_W-1:0] regs_init_boot_sp = (cfg_boot_sp & ~regs_boot_we) |
      (apb_pwdata[PDM_CTRL_BOOT_SP+:PDM_SP_W] & regs_boot_we);
  wire regs_init_clocked = !regs_init_seen_q || (regs_init_boot_sp == fsw_run_sp);

  wire regs_init_open = !fsw_init_busy && !regs_init_start && !regs_fsw_busy && !dqt_busy &&
      regs_init_clocked && (!fsw_init_done || regs_init_idle);
  assign regs_init_refused = regs_init_write && !regs_init_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_init_start  <= 1'b0;
      regs_init_seen_q <= 1'b0;
      regs_fsw_req_q   <= 1'b0;
      regs_cat_start   <= 1'b0;
    end else begin
      regs_init_seen_q <= regs_init_seen_q || regs_init_start;
      regs_init_start <= regs_init_write && regs_init_open;
      regs_fsw_req_q <= regs_write && regs_rw_sel_q[GLOBAL_FSW_CTRL] &&
          regs_wdata[PDM_FSW_CTRL_REQ];
      regs_cat_start <= regs_write && regs_rw_sel_q[GLOBAL_CAT_CTRL] &&
          regs_wdata[PDM_CAT_CTRL_START];
    end
  end

  assign regs_fsw_req = regs_fsw_req_q;

  // ===========================================================================
  // Read view
  // ===========================================================================
  integer view_index;
  always @(*) begin
    regs_rw_view = {(32 * GLOBAL_WORDS) {1'b0}};
    for (view_index = 0; view_index < NUM_GLOBAL; view_index = view_index + 1) begin
      regs_rw_view[32*word_of(global_addr(view_index))+:32] = regs_global_flat[32*view_index+:32];
    end
  end

endmodule
