// =============================================================================
// pdm_fsw_status.v : switch status word, slot record and interrupts
// =============================================================================

module pdm_fsw_status (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_ev_init_start,
    input  wire        fsw_ev_init_end,
    input  wire [ 1:0] fsw_ev_init_sp,
    input  wire        fsw_ev_accept,
    input  wire        fsw_ev_same,
    input  wire        fsw_ev_refuse,
    input  wire [ 1:0] fsw_ev_target,
    input  wire        fsw_ev_release,
    input  wire        fsw_ev_refuse_end,
    input  wire        fsw_ev_slot_begin,
    input  wire        fsw_ev_slot_done,
    input  wire        fsw_ev_slot,
    input  wire [ 1:0] fsw_ev_slot_sp,
    input  wire        fsw_ev_op_new,
    input  wire        fsw_ev_op_old,
    input  wire        fsw_ev_abort,
    input  wire [ 2:0] fsw_ev_abort_step,
    input  wire [ 1:0] fsw_ev_abort_cause,
    input  wire        fsw_ev_end,
    input  wire        fsw_ev_fatal,
    input  wire [ 1:0] fsw_ev_fatal_step,
    output wire [31:0] fsw_status,
    output wire        fsw_busy,
    output wire        fsw_op_slot,
    output reg         fsw_irq_done,
    output reg         fsw_irq_abort,
    output reg         fsw_irq_fatal,
    output reg         fsw_irq_refused
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CAUSE_W = 2;
  localparam integer FATAL_W = 2;

  reg                      st_busy_q;
  reg                      st_done_q;
  reg                      st_aborted_q;
  reg                      st_fatal_q;
  reg                      st_refused_q;
  reg [      PDM_SP_W-1:0] st_target_q;
  reg [PDM_FSW_STEP_W-1:0] st_step_q;
  reg [       CAUSE_W-1:0] st_cause_q;
  reg [      PDM_SP_W-1:0] st_slot0_sp_q;
  reg                      st_slot0_valid_q;
  reg [      PDM_SP_W-1:0] st_slot1_sp_q;
  reg                      st_slot1_valid_q;
  reg                      st_op_slot_q;
  reg [       FATAL_W-1:0] st_fatal_step_q;

  // ===========================================================================
  // Outcomes
  // ===========================================================================
  // An outcome after a recorded abort step is an abort, since the sequencer
  // then ended back at the old set point.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_busy_q       <= 1'b0;
      st_done_q       <= 1'b0;
      st_aborted_q    <= 1'b0;
      st_fatal_q      <= 1'b0;
      st_refused_q    <= 1'b0;
      st_target_q     <= {PDM_SP_W{1'b0}};
      st_step_q       <= PDM_FSW_STEP_NONE;
      st_cause_q      <= PDM_FSW_CAUSE_NONE;
      st_fatal_step_q <= PDM_FSW_FATAL_NONE;
      fsw_irq_done    <= 1'b0;
      fsw_irq_abort   <= 1'b0;
      fsw_irq_fatal   <= 1'b0;
      fsw_irq_refused <= 1'b0;
    end else begin
      fsw_irq_done    <= 1'b0;
      fsw_irq_abort   <= 1'b0;
      fsw_irq_fatal   <= 1'b0;
      fsw_irq_refused <= 1'b0;

      if (fsw_ev_refuse) begin
        st_refused_q    <= 1'b1;
        fsw_irq_refused <= 1'b1;
      end

      if (fsw_ev_accept || fsw_ev_same) begin
        st_busy_q    <= fsw_ev_accept;
        st_done_q    <= fsw_ev_same;
        st_aborted_q <= 1'b0;
        st_refused_q <= 1'b0;
        st_target_q  <= fsw_ev_target;
        st_step_q    <= PDM_FSW_STEP_NONE;
        st_cause_q   <= PDM_FSW_CAUSE_NONE;
        fsw_irq_done <= fsw_ev_same;
      end

      // A training started by CAT_CTRL ends without a switch outcome, and a
      // switch whose training failed ends refused.
      if (fsw_ev_release) begin
        st_busy_q <= 1'b0;
      end

      if (fsw_ev_refuse_end) begin
        st_busy_q       <= 1'b0;
        st_refused_q    <= 1'b1;
        fsw_irq_refused <= 1'b1;
      end

      if (fsw_ev_abort) begin
        st_step_q  <= fsw_ev_abort_step;
        st_cause_q <= fsw_ev_abort_cause;
      end

      if (fsw_ev_end) begin
        st_busy_q <= 1'b0;
        if (st_step_q != PDM_FSW_STEP_NONE) begin
          st_aborted_q  <= 1'b1;
          fsw_irq_abort <= 1'b1;
        end else begin
          st_done_q    <= 1'b1;
          fsw_irq_done <= 1'b1;
        end
      end

      if (fsw_ev_fatal) begin
        st_busy_q       <= 1'b0;
        st_fatal_q      <= 1'b1;
        st_fatal_step_q <= fsw_ev_fatal_step;
        fsw_irq_fatal   <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // FSP slots
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_slot0_sp_q    <= {PDM_SP_W{1'b0}};
      st_slot0_valid_q <= 1'b0;
      st_slot1_sp_q    <= {PDM_SP_W{1'b0}};
      st_slot1_valid_q <= 1'b0;
      st_op_slot_q     <= 1'b0;
    end else begin
      if (fsw_ev_init_start) begin
        st_slot0_sp_q    <= {PDM_SP_W{1'b0}};
        st_slot0_valid_q <= 1'b0;
        st_slot1_sp_q    <= {PDM_SP_W{1'b0}};
        st_slot1_valid_q <= 1'b0;
        st_op_slot_q     <= 1'b0;
      end

      if (fsw_ev_init_end) begin
        st_slot0_sp_q    <= fsw_ev_init_sp;
        st_slot0_valid_q <= 1'b1;
        st_op_slot_q     <= 1'b0;
      end

      if (fsw_ev_slot_begin) begin
        if (fsw_ev_slot) begin
          st_slot1_valid_q <= 1'b0;
        end else begin
          st_slot0_valid_q <= 1'b0;
        end
      end

      if (fsw_ev_slot_done) begin
        if (fsw_ev_slot) begin
          st_slot1_sp_q    <= fsw_ev_slot_sp;
          st_slot1_valid_q <= 1'b1;
        end else begin
          st_slot0_sp_q    <= fsw_ev_slot_sp;
          st_slot0_valid_q <= 1'b1;
        end
      end

      if (fsw_ev_op_new) begin
        st_op_slot_q <= fsw_ev_slot;
      end else if (fsw_ev_op_old) begin
        st_op_slot_q <= !fsw_ev_slot;
      end
    end
  end

  // ===========================================================================
  // Status word
  // ===========================================================================
  reg [31:0] st_word;

  always @(*) begin
    st_word                                  = 32'd0;
    st_word[PDM_FSW_ST_BUSY]                 = st_busy_q;
    st_word[PDM_FSW_ST_DONE]                 = st_done_q;
    st_word[PDM_FSW_ST_ABORTED]              = st_aborted_q;
    st_word[PDM_FSW_ST_FATAL]                = st_fatal_q;
    st_word[PDM_FSW_ST_REFUSED]              = st_refused_q;
    st_word[PDM_FSW_ST_TARGET+:PDM_SP_W]     = st_target_q;
    st_word[PDM_FSW_ST_STEP+:PDM_FSW_STEP_W] = st_step_q;
    st_word[PDM_FSW_ST_CAUSE+:CAUSE_W]       = st_cause_q;
    st_word[PDM_FSW_ST_SLOT0_SP+:PDM_SP_W]   = st_slot0_sp_q;
    st_word[PDM_FSW_ST_SLOT0_VALID]          = st_slot0_valid_q;
    st_word[PDM_FSW_ST_SLOT1_SP+:PDM_SP_W]   = st_slot1_sp_q;
    st_word[PDM_FSW_ST_SLOT1_VALID]          = st_slot1_valid_q;
    st_word[PDM_FSW_ST_OP_SLOT]              = st_op_slot_q;
    st_word[PDM_FSW_ST_FATAL_STEP+:FATAL_W]  = st_fatal_step_q;
  end

  assign fsw_status  = st_word;
  assign fsw_busy    = st_busy_q;
  assign fsw_op_slot = st_op_slot_q;

endmodule
