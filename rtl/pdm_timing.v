// =============================================================================
// pdm_timing.v : bank state and timing ready vectors
// =============================================================================

module pdm_timing (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         fsw_tim_load,
    input  wire         fsw_init_busy,
    input  wire [  7:0] cfg_trcd,
    input  wire [  7:0] cfg_trppb,
    input  wire [  7:0] cfg_trpab,
    input  wire [  7:0] cfg_tras,
    input  wire [  7:0] cfg_trc,
    input  wire [  7:0] cfg_trrd,
    input  wire [  7:0] cfg_tfaw,
    input  wire [  7:0] cfg_trtp,
    input  wire [  7:0] cfg_twrpre,
    input  wire [  7:0] cfg_tccd,
    input  wire [  7:0] cfg_trtrs,
    input  wire [  7:0] cfg_trtw,
    input  wire [  7:0] cfg_twtr,
    input  wire [  7:0] cfg_twtrr,
    input  wire [  7:0] cfg_tmrw,
    input  wire [  7:0] cfg_tmrd,
    input  wire [  7:0] cfg_trfcpb,
    input  wire [  7:0] cfg_trfcab,
    input  wire [  7:0] cfg_tpbr2pbr,
    input  wire [  7:0] cfg_tmrr,
    input  wire [  7:0] cfg_tzqlat,
    input  wire [  7:0] cfg_derate,
    input  wire [ 15:0] cfg_tzqcal,
    input  wire         ref_derate,
    input  wire         dfi_acc_valid,
    input  wire [  3:0] dfi_acc_cmd,
    input  wire         dfi_acc_rank,
    input  wire [  2:0] dfi_acc_bank,
    input  wire [ 15:0] dfi_acc_row,
    input  wire [  3:0] dfi_acc_mrf,
    input  wire         fsw_dqt_rank,
    output reg  [ 15:0] tim_act_ready,
    output reg  [ 15:0] tim_pre_ready,
    output reg  [ 15:0] tim_rd_ready,
    output reg  [ 15:0] tim_wr_ready,
    output reg  [ 15:0] tim_refpb_ready,
    output reg  [  1:0] tim_refab_ready,
    output reg  [  1:0] tim_prea_ready,
    output reg  [  1:0] tim_mr_ready,
    output reg  [  1:0] tim_osc_ready,
    output reg  [  1:0] tim_mrr_ready,
    output reg  [  1:0] tim_zql_ready,
    output reg          tim_mpc_rd_ready,
    output reg          tim_mpc_wr_ready,
    output reg          tim_ref_busy,
    output reg          tim_spacing_busy,
    output wire [ 15:0] tim_bank_open,
    output wire [255:0] tim_bank_row
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TIM_CNT_W = PDM_TIM_W + 1;
  localparam integer TIM_FAW_SLOTS = 4;

  // Accept, ready flop, candidate flop, pick flop, next accept
  localparam [TIM_CNT_W-1:0] TIM_LOOP = 4;
  localparam [PDM_TZQCAL_W-1:0] TIM_LOOP_ZQ = 4;

  // ===========================================================================
  // Register copy
  // ===========================================================================
  // A load also clears every spacing counter, so that a count in cycles of the
  // old clock does not carry into the new one. The sequencer therefore loads
  // only once tim_spacing_busy has fallen, tFC (at least 250 ns, longer than
  // every rule still running) after the last command of a switch or training
  // session, or with the DRAM reset of an initialization.

  reg [PDM_TIM_W-1:0] tim_trcd_q;
  reg [PDM_TIM_W-1:0] tim_trppb_q;
  reg [PDM_TIM_W-1:0] tim_trpab_q;
  reg [PDM_TIM_W-1:0] tim_tras_q;
  reg [PDM_TIM_W-1:0] tim_trc_q;
  reg [PDM_TIM_W-1:0] tim_trrd_q;
  reg [PDM_TIM_W-1:0] tim_tfaw_q;
  reg [PDM_TIM_W-1:0] tim_trtp_q;
  reg [PDM_TIM_W-1:0] tim_twrpre_q;
  reg [PDM_TIM_W-1:0] tim_tccd_q;
  reg [PDM_TIM_W-1:0] tim_trtrs_q;
  reg [PDM_TIM_W-1:0] tim_trtw_q;
  reg [PDM_TIM_W-1:0] tim_twtr_q;
  reg [PDM_TIM_W-1:0] tim_twtrr_q;
  reg [PDM_TIM_W-1:0] tim_tmrw_q;
  reg [PDM_TIM_W-1:0] tim_tmrd_q;
  reg [PDM_TIM_W-1:0] tim_trfcpb_q;
  reg [PDM_TIM_W-1:0] tim_trfcab_q;
  reg [PDM_TIM_W-1:0] tim_tpbr2pbr_q;
  reg [PDM_TIM_W-1:0] tim_tmrr_q;
  reg [PDM_TIM_W-1:0] tim_tzqlat_q;
  reg [PDM_TIM_W-1:0] tim_derate_q;
  reg [PDM_TZQCAL_W-1:0] tim_tzqcal_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_trcd_q     <= {PDM_TIM_W{1'b1}};
      tim_trppb_q    <= {PDM_TIM_W{1'b1}};
      tim_trpab_q    <= {PDM_TIM_W{1'b1}};
      tim_tras_q     <= {PDM_TIM_W{1'b1}};
      tim_trc_q      <= {PDM_TIM_W{1'b1}};
      tim_trrd_q     <= {PDM_TIM_W{1'b1}};
      tim_tfaw_q     <= {PDM_TIM_W{1'b1}};
      tim_trtp_q     <= {PDM_TIM_W{1'b1}};
      tim_twrpre_q   <= {PDM_TIM_W{1'b1}};
      tim_tccd_q     <= {PDM_TIM_W{1'b1}};
      tim_trtrs_q    <= {PDM_TIM_W{1'b1}};
      tim_trtw_q     <= {PDM_TIM_W{1'b1}};
      tim_twtr_q     <= {PDM_TIM_W{1'b1}};
      tim_twtrr_q    <= {PDM_TIM_W{1'b1}};
      tim_tmrw_q     <= {PDM_TIM_W{1'b1}};
      tim_tmrd_q     <= {PDM_TIM_W{1'b1}};
      tim_trfcpb_q   <= {PDM_TIM_W{1'b1}};
      tim_trfcab_q   <= {PDM_TIM_W{1'b1}};
      tim_tpbr2pbr_q <= {PDM_TIM_W{1'b1}};
      tim_tmrr_q     <= {PDM_TIM_W{1'b1}};
      tim_tzqlat_q   <= {PDM_TIM_W{1'b1}};
      tim_derate_q   <= {PDM_TIM_W{1'b1}};
      tim_tzqcal_q   <= {PDM_TZQCAL_W{1'b1}};
    end else if (fsw_tim_load) begin
      tim_trcd_q     <= cfg_trcd;
      tim_trppb_q    <= cfg_trppb;
      tim_trpab_q    <= cfg_trpab;
      tim_tras_q     <= cfg_tras;
      tim_trc_q      <= cfg_trc;
      tim_trrd_q     <= cfg_trrd;
      tim_tfaw_q     <= cfg_tfaw;
      tim_trtp_q     <= cfg_trtp;
      tim_twrpre_q   <= cfg_twrpre;
      tim_tccd_q     <= cfg_tccd;
      tim_trtrs_q    <= cfg_trtrs;
      tim_trtw_q     <= cfg_trtw;
      tim_twtr_q     <= cfg_twtr;
      tim_twtrr_q    <= cfg_twtrr;
      tim_tmrw_q     <= cfg_tmrw;
      tim_tmrd_q     <= cfg_tmrd;
      tim_trfcpb_q   <= cfg_trfcpb;
      tim_trfcab_q   <= cfg_trfcab;
      tim_tpbr2pbr_q <= cfg_tpbr2pbr;
      tim_tmrr_q     <= cfg_tmrr;
      tim_tzqlat_q   <= cfg_tzqlat;
      tim_derate_q   <= cfg_derate;
      tim_tzqcal_q   <= cfg_tzqcal;
    end
  end

  // ===========================================================================
  // Counter load values
  // ===========================================================================

  function automatic [TIM_CNT_W-1:0] f_loop_less;
    input [TIM_CNT_W-1:0] value;
    begin
      f_loop_less = (value > TIM_LOOP) ? value - TIM_LOOP : {TIM_CNT_W{1'b0}};
    end
  endfunction

  function automatic [TIM_CNT_W-1:0] f_widen;
    input [PDM_TIM_W-1:0] value;
    begin
      f_widen = {1'b0, value};
    end
  endfunction

  // Derated and plain values are both held in flops, so that ref_derate only
  // steers a mux at accept and the copy never passes through an adder there.
  reg [TIM_CNT_W-1:0] tim_ld_rcd_q;
  reg [TIM_CNT_W-1:0] tim_ld_rcd_der_q;
  reg [TIM_CNT_W-1:0] tim_ld_rppb_q;
  reg [TIM_CNT_W-1:0] tim_ld_rppb_der_q;
  reg [TIM_CNT_W-1:0] tim_ld_rpab_q;
  reg [TIM_CNT_W-1:0] tim_ld_rpab_der_q;
  reg [TIM_CNT_W-1:0] tim_ld_ras_q;
  reg [TIM_CNT_W-1:0] tim_ld_ras_der_q;
  reg [TIM_CNT_W-1:0] tim_ld_rc_q;
  reg [TIM_CNT_W-1:0] tim_ld_rc_der_q;
  reg [TIM_CNT_W-1:0] tim_ld_rrd_q;
  reg [TIM_CNT_W-1:0] tim_ld_rrd_der_q;
  reg [TIM_CNT_W-1:0] tim_ld_faw_q;
  reg [TIM_CNT_W-1:0] tim_ld_rtp_q;
  reg [TIM_CNT_W-1:0] tim_ld_wrpre_q;
  reg [TIM_CNT_W-1:0] tim_ld_ccd_q;
  reg [TIM_CNT_W-1:0] tim_ld_rtrs_q;
  reg [TIM_CNT_W-1:0] tim_ld_rtw_q;
  reg [TIM_CNT_W-1:0] tim_ld_wtr_q;
  reg [TIM_CNT_W-1:0] tim_ld_wtrr_q;
  reg [TIM_CNT_W-1:0] tim_ld_mrw_q;
  reg [TIM_CNT_W-1:0] tim_ld_mrd_q;
  reg [TIM_CNT_W-1:0] tim_ld_rfcpb_q;
  reg [TIM_CNT_W-1:0] tim_ld_rfcab_q;
  reg [TIM_CNT_W-1:0] tim_ld_pbr_q;
  reg [TIM_CNT_W-1:0] tim_ld_mrr_q;
  reg [TIM_CNT_W-1:0] tim_ld_zqlat_q;
  reg [PDM_TZQCAL_W-1:0] tim_ld_zqcal_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ld_rcd_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_rcd_der_q  <= {TIM_CNT_W{1'b1}};
      tim_ld_rppb_q     <= {TIM_CNT_W{1'b1}};
      tim_ld_rppb_der_q <= {TIM_CNT_W{1'b1}};
      tim_ld_rpab_q     <= {TIM_CNT_W{1'b1}};
      tim_ld_rpab_der_q <= {TIM_CNT_W{1'b1}};
      tim_ld_ras_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_ras_der_q  <= {TIM_CNT_W{1'b1}};
      tim_ld_rc_q       <= {TIM_CNT_W{1'b1}};
      tim_ld_rc_der_q   <= {TIM_CNT_W{1'b1}};
      tim_ld_rrd_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_rrd_der_q  <= {TIM_CNT_W{1'b1}};
      tim_ld_faw_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_rtp_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_wrpre_q    <= {TIM_CNT_W{1'b1}};
      tim_ld_ccd_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_rtrs_q     <= {TIM_CNT_W{1'b1}};
      tim_ld_rtw_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_wtr_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_wtrr_q     <= {TIM_CNT_W{1'b1}};
      tim_ld_mrw_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_mrd_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_rfcpb_q    <= {TIM_CNT_W{1'b1}};
      tim_ld_rfcab_q    <= {TIM_CNT_W{1'b1}};
      tim_ld_pbr_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_mrr_q      <= {TIM_CNT_W{1'b1}};
      tim_ld_zqlat_q    <= {TIM_CNT_W{1'b1}};
      tim_ld_zqcal_q    <= {PDM_TZQCAL_W{1'b1}};
    end else begin
      tim_ld_rcd_q <= f_loop_less(f_widen(tim_trcd_q));
      tim_ld_rcd_der_q <= f_loop_less(f_widen(tim_trcd_q) + f_widen(tim_derate_q));
      tim_ld_rppb_q <= f_loop_less(f_widen(tim_trppb_q));
      tim_ld_rppb_der_q <= f_loop_less(f_widen(tim_trppb_q) + f_widen(tim_derate_q));
      tim_ld_rpab_q <= f_loop_less(f_widen(tim_trpab_q));
      tim_ld_rpab_der_q <= f_loop_less(f_widen(tim_trpab_q) + f_widen(tim_derate_q));
      tim_ld_ras_q <= f_loop_less(f_widen(tim_tras_q));
      tim_ld_ras_der_q <= f_loop_less(f_widen(tim_tras_q) + f_widen(tim_derate_q));
      tim_ld_rc_q <= f_loop_less(f_widen(tim_trc_q));
      tim_ld_rc_der_q <= f_loop_less(f_widen(tim_trc_q) + f_widen(tim_derate_q));
      tim_ld_rrd_q <= f_loop_less(f_widen(tim_trrd_q));
      tim_ld_rrd_der_q <= f_loop_less(f_widen(tim_trrd_q) + f_widen(tim_derate_q));
      tim_ld_faw_q <= f_loop_less(f_widen(tim_tfaw_q));
      tim_ld_rtp_q <= f_loop_less(f_widen(tim_trtp_q));
      tim_ld_wrpre_q <= f_loop_less(f_widen(tim_twrpre_q));
      tim_ld_ccd_q <= f_loop_less(f_widen(tim_tccd_q));
      tim_ld_rtrs_q <= f_loop_less(f_widen(tim_trtrs_q));
      tim_ld_rtw_q <= f_loop_less(f_widen(tim_trtw_q));
      tim_ld_wtr_q <= f_loop_less(f_widen(tim_twtr_q));
      tim_ld_wtrr_q <= f_loop_less(f_widen(tim_twtrr_q));
      tim_ld_mrw_q <= f_loop_less(f_widen(tim_tmrw_q));
      tim_ld_mrd_q <= f_loop_less(f_widen(tim_tmrd_q));
      tim_ld_rfcpb_q <= f_loop_less(f_widen(tim_trfcpb_q));
      tim_ld_rfcab_q <= f_loop_less(f_widen(tim_trfcab_q));
      tim_ld_pbr_q <= f_loop_less(f_widen(tim_tpbr2pbr_q));
      tim_ld_mrr_q <= f_loop_less(f_widen(tim_tmrr_q));
      tim_ld_zqlat_q <= f_loop_less(f_widen(tim_tzqlat_q));
      tim_ld_zqcal_q    <= (tim_tzqcal_q > TIM_LOOP_ZQ) ? tim_tzqcal_q - TIM_LOOP_ZQ : {PDM_TZQCAL_W{1'b0}};
    end
  end

  wire [TIM_CNT_W-1:0] tim_ld_rcd;
  wire [TIM_CNT_W-1:0] tim_ld_rppb;
  wire [TIM_CNT_W-1:0] tim_ld_rpab;
  wire [TIM_CNT_W-1:0] tim_ld_ras;
  wire [TIM_CNT_W-1:0] tim_ld_rc;
  wire [TIM_CNT_W-1:0] tim_ld_rrd;

  assign tim_ld_rcd  = ref_derate ? tim_ld_rcd_der_q : tim_ld_rcd_q;
  assign tim_ld_rppb = ref_derate ? tim_ld_rppb_der_q : tim_ld_rppb_q;
  assign tim_ld_rpab = ref_derate ? tim_ld_rpab_der_q : tim_ld_rpab_q;
  assign tim_ld_ras  = ref_derate ? tim_ld_ras_der_q : tim_ld_ras_q;
  assign tim_ld_rc   = ref_derate ? tim_ld_rc_der_q : tim_ld_rc_q;
  assign tim_ld_rrd  = ref_derate ? tim_ld_rrd_der_q : tim_ld_rrd_q;

  // ===========================================================================
  // Accepted command decode
  // ===========================================================================

  wire                       tim_acc_act;
  wire                       tim_acc_rd;
  wire                       tim_acc_wr;
  wire                       tim_acc_pre;
  wire                       tim_acc_prea;
  wire                       tim_acc_refpb;
  wire                       tim_acc_refab;
  wire                       tim_acc_mrw;
  wire                       tim_acc_mrr;
  wire                       tim_acc_zqstart;
  wire                       tim_acc_zqlatch;
  wire                       tim_acc_mpc;
  wire                       tim_acc_mpc_rd;
  wire                       tim_acc_mpc_wr;
  wire                       tim_acc_mpc_osc;
  wire                       tim_acc_mrw_like;
  wire [PDM_RANK_BANK_W-1:0] tim_acc_id;

  assign tim_acc_act     = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_ACT);
  assign tim_acc_rd      = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_RD);
  assign tim_acc_wr      = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_WR);
  assign tim_acc_pre     = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_PRE);
  assign tim_acc_prea    = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_PREA);
  assign tim_acc_refpb   = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_REFPB);
  assign tim_acc_refab   = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_REFAB);
  assign tim_acc_mrw     = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_MRW);
  assign tim_acc_mrr     = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_MRR);
  assign tim_acc_zqstart = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_ZQSTART);
  assign tim_acc_zqlatch = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_ZQLATCH);
  assign tim_acc_id      = {dfi_acc_rank, dfi_acc_bank};

  // MPC operations
  // MPC reads and writes are timed on the data bus as RD and WR, and the
  // oscillator operations as MRW of the rank.
  wire tim_mrf_rd;
  wire tim_mrf_osc;

  assign tim_mrf_rd = (dfi_acc_mrf == PDM_MPC_RDDQ_CAL) || (dfi_acc_mrf == PDM_MPC_RD_FIFO);
  assign tim_mrf_osc = (dfi_acc_mrf == PDM_MPC_OSC_START) || (dfi_acc_mrf == PDM_MPC_OSC_STOP);
  assign tim_acc_mpc = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_MPC);
  assign tim_acc_mpc_rd = tim_acc_mpc && tim_mrf_rd;
  assign tim_acc_mpc_wr = tim_acc_mpc && (dfi_acc_mrf == PDM_MPC_WR_FIFO);
  assign tim_acc_mpc_osc = tim_acc_mpc && tim_mrf_osc;
  assign tim_acc_mrw_like = tim_acc_mrw || tim_acc_mpc_osc;

  // ===========================================================================
  // Per-bank state and counters
  // ===========================================================================

  wire [PDM_RANK_BANKS-1:0] tim_bank_act_ok;
  wire [PDM_RANK_BANKS-1:0] tim_bank_pre_ok;
  wire [PDM_RANK_BANKS-1:0] tim_bank_prea_ok;
  wire [PDM_RANK_BANKS-1:0] tim_bank_col_ok;
  wire [PDM_RANK_BANKS-1:0] tim_bank_refpb_ok;
  wire [PDM_RANK_BANKS-1:0] tim_bank_refresh_busy;
  wire [PDM_RANK_BANKS-1:0] tim_bank_busy_q;

  genvar b;
  generate
    for (b = 0; b < PDM_RANK_BANKS; b = b + 1) begin : g_bank
      wire bank_hit;
      wire bank_rank_hit;

      assign bank_hit      = (tim_acc_id == b);
      assign bank_rank_hit = (dfi_acc_rank == b[PDM_BANK_W]);

      pdm_timing_bank #(
          .CNT_W(TIM_CNT_W),
          .ROW_W(PDM_ROW_W)
      ) u_bank (
          .clk              (clk),
          .rst_n            (rst_n),
          .bank_clear       (fsw_tim_load),
          .bank_reset       (fsw_init_busy),
          .bank_act         (tim_acc_act && bank_hit),
          .bank_pre         (tim_acc_pre && bank_hit),
          .bank_close       ((tim_acc_pre && bank_hit) || (tim_acc_prea && bank_rank_hit)),
          .bank_rd          (tim_acc_rd && bank_hit),
          .bank_wr          (tim_acc_wr && bank_hit),
          .bank_refpb       (tim_acc_refpb && bank_hit),
          .bank_rrd_load    ((tim_acc_act || tim_acc_refpb) && bank_rank_hit && !bank_hit),
          .bank_pbr_load    (tim_acc_refpb && bank_rank_hit && !bank_hit),
          .bank_row_in      (dfi_acc_row),
          .bank_ld_rcd      (tim_ld_rcd),
          .bank_ld_rppb     (tim_ld_rppb),
          .bank_ld_ras      (tim_ld_ras),
          .bank_ld_rc       (tim_ld_rc),
          .bank_ld_rtp      (tim_ld_rtp_q),
          .bank_ld_wrpre    (tim_ld_wrpre_q),
          .bank_ld_rfcpb    (tim_ld_rfcpb_q),
          .bank_ld_rrd      (tim_ld_rrd),
          .bank_ld_pbr      (tim_ld_pbr_q),
          .bank_open_q      (tim_bank_open[b]),
          .bank_row_q       (tim_bank_row[PDM_ROW_W*b+:PDM_ROW_W]),
          .bank_act_ok      (tim_bank_act_ok[b]),
          .bank_pre_ok      (tim_bank_pre_ok[b]),
          .bank_prea_ok     (tim_bank_prea_ok[b]),
          .bank_col_ok      (tim_bank_col_ok[b]),
          .bank_refpb_ok    (tim_bank_refpb_ok[b]),
          .bank_refresh_busy(tim_bank_refresh_busy[b]),
          .bank_busy_q      (tim_bank_busy_q[b])
      );
    end
  endgenerate

  // ===========================================================================
  // Per-rank counters
  // ===========================================================================

  wire [PDM_NUM_RANKS-1:0] tim_rpab_zero;
  wire [PDM_NUM_RANKS-1:0] tim_rfcab_zero;
  wire [PDM_NUM_RANKS-1:0] tim_mrw_zero;
  wire [PDM_NUM_RANKS-1:0] tim_mrd_zero;
  wire [PDM_NUM_RANKS-1:0] tim_mrr_zero;
  wire [PDM_NUM_RANKS-1:0] tim_zqlat_zero;
  wire [PDM_NUM_RANKS-1:0] tim_zqcal_zero;
  wire [PDM_NUM_RANKS-1:0] tim_ccd_rd_zero;
  wire [PDM_NUM_RANKS-1:0] tim_ccd_wr_zero;
  wire [PDM_NUM_RANKS-1:0] tim_rtrs_rd_zero;
  wire [PDM_NUM_RANKS-1:0] tim_rtrs_wr_zero;
  wire [PDM_NUM_RANKS-1:0] tim_wtr_zero;
  wire [PDM_NUM_RANKS-1:0] tim_wtrr_zero;
  wire [PDM_NUM_RANKS-1:0] tim_faw_zero;
  wire                     tim_rtw_zero;
  wire [PDM_NUM_RANKS-1:0] tim_rank_busy_q;
  wire                     tim_acc_rdbus;
  wire                     tim_acc_wrbus;

  assign tim_acc_rdbus = tim_acc_rd || tim_acc_mrr || tim_acc_mpc_rd;
  assign tim_acc_wrbus = tim_acc_wr || tim_acc_mpc_wr;

  genvar r;
  genvar k;
  generate
    for (r = 0; r < PDM_NUM_RANKS; r = r + 1) begin : g_rank
      wire                     rank_hit;
      wire                     rank_other;
      reg  [              1:0] rank_faw_ptr_q;
      wire [TIM_FAW_SLOTS-1:0] rank_faw_slot_zero;
      reg                      rank_busy_q;

      assign rank_hit   = (dfi_acc_rank == r);
      assign rank_other = !rank_hit;

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_rpab (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_prea && rank_hit),
          .cnt_value(tim_ld_rpab),
          .cnt_zero (tim_rpab_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_rfcab (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_refab && rank_hit),
          .cnt_value(tim_ld_rfcab_q),
          .cnt_zero (tim_rfcab_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_mrw (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_mrw_like && rank_hit),
          .cnt_value(tim_ld_mrw_q),
          .cnt_zero (tim_mrw_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_mrd (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_mrw_like && rank_hit),
          .cnt_value(tim_ld_mrd_q),
          .cnt_zero (tim_mrd_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_mrr (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_mrr && rank_hit),
          .cnt_value(tim_ld_mrr_q),
          .cnt_zero (tim_mrr_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_zqlat (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_zqlatch && rank_hit),
          .cnt_value(tim_ld_zqlat_q),
          .cnt_zero (tim_zqlat_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(PDM_TZQCAL_W)
      ) u_zqcal (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_zqstart && rank_hit),
          .cnt_value(tim_ld_zqcal_q),
          .cnt_zero (tim_zqcal_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_ccd_rd (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_rdbus && rank_hit),
          .cnt_value(tim_ld_ccd_q),
          .cnt_zero (tim_ccd_rd_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_ccd_wr (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_wrbus && rank_hit),
          .cnt_value(tim_ld_ccd_q),
          .cnt_zero (tim_ccd_wr_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_rtrs_rd (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_rdbus && rank_other),
          .cnt_value(tim_ld_rtrs_q),
          .cnt_zero (tim_rtrs_rd_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_rtrs_wr (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_wrbus && rank_other),
          .cnt_value(tim_ld_rtrs_q),
          .cnt_zero (tim_rtrs_wr_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_wtr (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_wrbus && rank_hit),
          .cnt_value(tim_ld_wtr_q),
          .cnt_zero (tim_wtr_zero[r])
      );

      pdm_timing_cnt #(
          .WIDTH(TIM_CNT_W)
      ) u_wtrr (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(fsw_tim_load),
          .cnt_load (tim_acc_wrbus && rank_other),
          .cnt_value(tim_ld_wtrr_q),
          .cnt_zero (tim_wtrr_zero[r])
      );

      // Four-activate window, one slot per recent ACT
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rank_faw_ptr_q <= 2'd0;
        end else if (tim_acc_act && rank_hit) begin
          rank_faw_ptr_q <= rank_faw_ptr_q + 2'd1;
        end
      end

      for (k = 0; k < TIM_FAW_SLOTS; k = k + 1) begin : g_faw
        pdm_timing_cnt #(
            .WIDTH(TIM_CNT_W)
        ) u_faw (
            .clk      (clk),
            .rst_n    (rst_n),
            .cnt_clear(fsw_tim_load),
            .cnt_load (tim_acc_act && rank_hit && (rank_faw_ptr_q == k)),
            .cnt_value(tim_ld_faw_q),
            .cnt_zero (rank_faw_slot_zero[k])
        );
      end

      assign tim_faw_zero[r] = rank_faw_slot_zero[rank_faw_ptr_q];

      // Running spacing of the rank
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rank_busy_q <= 1'b0;
        end else begin
          rank_busy_q <= !(tim_rpab_zero[r] && tim_rfcab_zero[r] && tim_mrw_zero[r] &&
                           tim_mrd_zero[r] && tim_mrr_zero[r] && tim_zqlat_zero[r] &&
                           tim_zqcal_zero[r] && tim_ccd_rd_zero[r] && tim_ccd_wr_zero[r] &&
                           tim_rtrs_rd_zero[r] && tim_rtrs_wr_zero[r] && tim_wtr_zero[r] &&
                           tim_wtrr_zero[r] && (&rank_faw_slot_zero));
        end
      end

      assign tim_rank_busy_q[r] = rank_busy_q;
    end
  endgenerate

  // ===========================================================================
  // Channel counters
  // ===========================================================================

  pdm_timing_cnt #(
      .WIDTH(TIM_CNT_W)
  ) u_rtw (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(fsw_tim_load),
      .cnt_load (tim_acc_rdbus),
      .cnt_value(tim_ld_rtw_q),
      .cnt_zero (tim_rtw_zero)
  );

  // ===========================================================================
  // Ready vectors
  // ===========================================================================

  wire [ PDM_NUM_RANKS-1:0] tim_rank_any_ok;
  wire [ PDM_NUM_RANKS-1:0] tim_rank_mr_ok;
  wire [ PDM_NUM_RANKS-1:0] tim_rank_osc_ok;
  wire [ PDM_NUM_RANKS-1:0] tim_rank_rdbus_ok;
  wire [ PDM_NUM_RANKS-1:0] tim_rank_wrbus_ok;
  wire [ PDM_NUM_RANKS-1:0] tim_rank_closed;
  wire [ PDM_NUM_RANKS-1:0] tim_rank_prea_ok;
  wire [ PDM_NUM_RANKS-1:0] tim_rank_mpc_rd_ok;
  wire [ PDM_NUM_RANKS-1:0] tim_rank_mpc_wr_ok;

  wire [PDM_RANK_BANKS-1:0] tim_act_ready_d;
  wire [PDM_RANK_BANKS-1:0] tim_pre_ready_d;
  wire [PDM_RANK_BANKS-1:0] tim_rd_ready_d;
  wire [PDM_RANK_BANKS-1:0] tim_wr_ready_d;
  wire [PDM_RANK_BANKS-1:0] tim_refpb_ready_d;

  generate
    for (r = 0; r < PDM_NUM_RANKS; r = r + 1) begin : g_rank_ready
      assign tim_rank_any_ok[r]   = tim_rfcab_zero[r] && tim_mrd_zero[r] && tim_mrr_zero[r] &&
          tim_zqlat_zero[r];
      assign tim_rank_mr_ok[r]    = tim_rfcab_zero[r] && tim_mrw_zero[r] && tim_mrd_zero[r] &&
          tim_mrr_zero[r] && tim_zqlat_zero[r];
      // OSC_START and OSC_STOP follow an MRW or each other by tMRW alone
      assign tim_rank_osc_ok[r]   = tim_rfcab_zero[r] && tim_mrw_zero[r] && tim_mrr_zero[r] &&
          tim_zqlat_zero[r];
      assign tim_rank_rdbus_ok[r] = tim_ccd_rd_zero[r] && tim_rtrs_rd_zero[r] &&
          tim_wtr_zero[r] && tim_wtrr_zero[r];
      assign tim_rank_wrbus_ok[r] = tim_ccd_wr_zero[r] && tim_rtrs_wr_zero[r] && tim_rtw_zero;
      assign tim_rank_closed[r] = ~|tim_bank_open[PDM_NUM_BANKS*r+:PDM_NUM_BANKS];
      assign tim_rank_prea_ok[r] = &tim_bank_prea_ok[PDM_NUM_BANKS*r+:PDM_NUM_BANKS];
      assign tim_rank_mpc_rd_ok[r] = tim_rank_closed[r] && tim_rank_rdbus_ok[r] &&
          tim_rank_any_ok[r];
      assign tim_rank_mpc_wr_ok[r] = tim_rank_closed[r] && tim_rank_wrbus_ok[r] &&
          tim_rank_any_ok[r];
    end
  endgenerate

  generate
    for (b = 0; b < PDM_RANK_BANKS; b = b + 1) begin : g_bank_ready
      localparam integer BANK_RANK = b >> PDM_BANK_W;

      assign tim_act_ready_d[b] = tim_bank_act_ok[b] && tim_rpab_zero[BANK_RANK] &&
          tim_faw_zero[BANK_RANK] && tim_rank_any_ok[BANK_RANK];
      assign tim_pre_ready_d[b] = tim_bank_pre_ok[b] && tim_rank_any_ok[BANK_RANK];
      assign tim_rd_ready_d[b] = tim_bank_col_ok[b] && tim_rank_rdbus_ok[BANK_RANK] &&
          tim_rank_any_ok[BANK_RANK];
      assign tim_wr_ready_d[b] = tim_bank_col_ok[b] && tim_rank_wrbus_ok[BANK_RANK] &&
          tim_rank_any_ok[BANK_RANK];
      assign tim_refpb_ready_d[b] = tim_bank_refpb_ok[b] && tim_rpab_zero[BANK_RANK] &&
          tim_rank_any_ok[BANK_RANK];
    end
  endgenerate

  // In the load cycle the counters still hold their old counts, so the ready
  // vectors take the bank state alone, as the cleared counters will give it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_act_ready   <= {PDM_RANK_BANKS{1'b0}};
      tim_pre_ready   <= {PDM_RANK_BANKS{1'b0}};
      tim_rd_ready    <= {PDM_RANK_BANKS{1'b0}};
      tim_wr_ready    <= {PDM_RANK_BANKS{1'b0}};
      tim_refpb_ready <= {PDM_RANK_BANKS{1'b0}};
      tim_refab_ready <= {PDM_NUM_RANKS{1'b0}};
      tim_prea_ready  <= {PDM_NUM_RANKS{1'b0}};
      tim_mr_ready    <= {PDM_NUM_RANKS{1'b0}};
      tim_osc_ready   <= {PDM_NUM_RANKS{1'b0}};
      tim_mrr_ready   <= {PDM_NUM_RANKS{1'b0}};
      tim_zql_ready   <= {PDM_NUM_RANKS{1'b0}};
      tim_mpc_rd_ready <= 1'b0;
      tim_mpc_wr_ready <= 1'b0;
    end else if (fsw_tim_load) begin
      tim_act_ready   <= ~tim_bank_open;
      tim_pre_ready   <= tim_bank_open;
      tim_rd_ready    <= tim_bank_open;
      tim_wr_ready    <= tim_bank_open;
      tim_refpb_ready <= ~tim_bank_open;
      tim_refab_ready <= tim_rank_closed;
      tim_prea_ready  <= {PDM_NUM_RANKS{1'b1}};
      tim_mr_ready    <= {PDM_NUM_RANKS{1'b1}};
      tim_osc_ready   <= {PDM_NUM_RANKS{1'b1}};
      tim_mrr_ready   <= {PDM_NUM_RANKS{1'b1}};
      tim_zql_ready   <= {PDM_NUM_RANKS{1'b1}};
      tim_mpc_rd_ready <= tim_rank_closed[fsw_dqt_rank];
      tim_mpc_wr_ready <= tim_rank_closed[fsw_dqt_rank];
    end else begin
      tim_act_ready   <= tim_act_ready_d;
      tim_pre_ready   <= tim_pre_ready_d;
      tim_rd_ready    <= tim_rd_ready_d;
      tim_wr_ready    <= tim_wr_ready_d;
      tim_refpb_ready <= tim_refpb_ready_d;
      tim_refab_ready <= tim_rank_closed & tim_rpab_zero & tim_rank_any_ok;
      tim_prea_ready  <= tim_rank_prea_ok & tim_rank_any_ok;
      tim_mr_ready    <= tim_rank_mr_ok;
      tim_osc_ready   <= tim_rank_osc_ok;
      tim_mrr_ready   <= tim_rank_any_ok & tim_rank_rdbus_ok;
      tim_zql_ready   <= tim_rank_mr_ok & tim_zqcal_zero;
      tim_mpc_rd_ready <= tim_rank_mpc_rd_ok[fsw_dqt_rank];
      tim_mpc_wr_ready <= tim_rank_mpc_wr_ok[fsw_dqt_rank];
    end
  end

  // ===========================================================================
  // Refresh busy
  // ===========================================================================
  // The accept term covers the cycle before the loaded count shows.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ref_busy <= 1'b0;
    end else begin
      tim_ref_busy <= !fsw_tim_load && ((|tim_bank_refresh_busy) || !(&tim_rfcab_zero) ||
                                        tim_acc_refpb || tim_acc_refab);
    end
  end

  // ===========================================================================
  // Spacing busy
  // ===========================================================================
  // A timing load must wait for this to fall, because it clears every counter
  // OR'ed here. The accepts of the last two cycles stand in for the counts
  // that the two flop stages do not show yet.
  reg tim_rtw_busy_q;
  reg tim_acc_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_rtw_busy_q   <= 1'b0;
      tim_acc_valid_q  <= 1'b0;
      tim_spacing_busy <= 1'b0;
    end else begin
      tim_rtw_busy_q <= !tim_rtw_zero;
      tim_acc_valid_q <= dfi_acc_valid;
      tim_spacing_busy <= (|tim_bank_busy_q) || (|tim_rank_busy_q) || tim_rtw_busy_q ||
          tim_acc_valid_q || dfi_acc_valid;
    end
  end

endmodule
