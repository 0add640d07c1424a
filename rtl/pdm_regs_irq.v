// =============================================================================
// pdm_regs_irq.v : interrupt status, enable and request line
// =============================================================================

module pdm_regs_irq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [15:0] regs_irq_clear,
    input  wire [15:0] regs_irq_enable,
    input  wire        fsw_init_done,
    input  wire [ 3:0] port_decerr_valid,
    input  wire [ 1:0] rate_change,
    input  wire [ 1:0] ecc_ce_valid,
    input  wire [ 1:0] ecc_ue_valid,
    input  wire        fsw_irq_done,
    input  wire        fsw_irq_abort,
    input  wire        fsw_irq_fatal,
    input  wire        fsw_irq_refused,
    input  wire        fsw_irq_cat_done,
    input  wire        fsw_irq_cat_fail,
    input  wire        log_ecc_limit,
    input  wire        log_ref_near,
    input  wire        regs_init_refused,
    input  wire [ 1:0] chan_drift_limit,
    input  wire        fsw_irq_dqt_fail,
    output reg  [15:0] regs_irq_status,
    output wire        irq
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg                  irq_init_done_q;
  wire [PDM_IRQ_W-1:0] irq_event;

  // Events
  assign irq_event[PDM_IRQ_INIT_DONE]    = fsw_init_done && !irq_init_done_q;
  assign irq_event[PDM_IRQ_DECERR]       = |port_decerr_valid;
  assign irq_event[PDM_IRQ_MR4]          = |rate_change;
  assign irq_event[PDM_IRQ_ECC_CE]       = |ecc_ce_valid;
  assign irq_event[PDM_IRQ_ECC_UE]       = |ecc_ue_valid;
  assign irq_event[PDM_IRQ_FSW_DONE]     = fsw_irq_done;
  assign irq_event[PDM_IRQ_FSW_ABORT]    = fsw_irq_abort;
  assign irq_event[PDM_IRQ_FSW_FATAL]    = fsw_irq_fatal;
  assign irq_event[PDM_IRQ_FSW_REFUSED]  = fsw_irq_refused;
  assign irq_event[PDM_IRQ_CAT_DONE]     = fsw_irq_cat_done;
  assign irq_event[PDM_IRQ_CAT_FAIL]     = fsw_irq_cat_fail;
  assign irq_event[PDM_IRQ_ECC_LIMIT]    = log_ecc_limit;
  assign irq_event[PDM_IRQ_REF_NEAR]     = log_ref_near;
  assign irq_event[PDM_IRQ_INIT_REFUSED] = regs_init_refused;
  assign irq_event[PDM_IRQ_DRIFT]        = |chan_drift_limit;
  assign irq_event[PDM_IRQ_DQT_FAIL]     = fsw_irq_dqt_fail;

  // A new event wins over a clear in the same cycle, so it is never lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status <= {PDM_IRQ_W{1'b0}};
      irq_init_done_q <= 1'b0;
    end else begin
      regs_irq_status <= (regs_irq_status & ~regs_irq_clear) | irq_event;
      irq_init_done_q <= fsw_init_done;
    end
  end

  assign irq = |(regs_irq_status & regs_irq_enable);

endmodule
