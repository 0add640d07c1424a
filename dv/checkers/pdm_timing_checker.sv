// =============================================================================
// pdm_timing_checker.sv : command spacing and bank state assertions
// =============================================================================

module pdm_timing_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         fsw_tim_load,
    input logic         fsw_init_busy,
    input logic [  7:0] cfg_trcd,
    input logic [  7:0] cfg_trppb,
    input logic [  7:0] cfg_trpab,
    input logic [  7:0] cfg_tras,
    input logic [  7:0] cfg_trc,
    input logic [  7:0] cfg_trrd,
    input logic [  7:0] cfg_tfaw,
    input logic [  7:0] cfg_trtp,
    input logic [  7:0] cfg_twrpre,
    input logic [  7:0] cfg_tccd,
    input logic [  7:0] cfg_trtrs,
    input logic [  7:0] cfg_trtw,
    input logic [  7:0] cfg_twtr,
    input logic [  7:0] cfg_twtrr,
    input logic [  7:0] cfg_tmrw,
    input logic [  7:0] cfg_tmrd,
    input logic [  7:0] cfg_trfcpb,
    input logic [  7:0] cfg_trfcab,
    input logic [  7:0] cfg_tpbr2pbr,
    input logic [  7:0] cfg_tmrr,
    input logic [  7:0] cfg_tzqlat,
    input logic [  7:0] cfg_derate,
    input logic [ 15:0] cfg_tzqcal,
    input logic         ref_derate,
    input logic         dfi_acc_valid,
    input logic [  3:0] dfi_acc_cmd,
    input logic         dfi_acc_rank,
    input logic [  2:0] dfi_acc_bank,
    input logic [ 15:0] dfi_acc_row,
    input logic [  3:0] dfi_acc_mrf,
    input logic         fsw_dqt_rank,
    input logic [ 15:0] tim_act_ready,
    input logic [ 15:0] tim_pre_ready,
    input logic [ 15:0] tim_rd_ready,
    input logic [ 15:0] tim_wr_ready,
    input logic [ 15:0] tim_refpb_ready,
    input logic [  1:0] tim_refab_ready,
    input logic [  1:0] tim_prea_ready,
    input logic [  1:0] tim_mr_ready,
    input logic [  1:0] tim_osc_ready,
    input logic [  1:0] tim_mrr_ready,
    input logic [  1:0] tim_zql_ready,
    input logic         tim_mpc_rd_ready,
    input logic         tim_mpc_wr_ready,
    input logic         tim_ref_busy,
    input logic         tim_spacing_busy,
    input logic [ 15:0] tim_bank_open,
    input logic [255:0] tim_bank_row
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  localparam logic [3:0] ACT = 4'd1;
  localparam logic [3:0] RD = 4'd2;
  localparam logic [3:0] WR = 4'd3;
  localparam logic [3:0] PRE = 4'd4;
  localparam logic [3:0] PREA = 4'd5;
  localparam logic [3:0] REFPB = 4'd6;
  localparam logic [3:0] REFAB = 4'd7;
  localparam logic [3:0] MRW = 4'd8;
  localparam logic [3:0] MRR = 4'd9;
  localparam logic [3:0] ZQSTART = 4'd10;
  localparam logic [3:0] ZQLATCH = 4'd11;
  localparam logic [3:0] MPC = 4'd14;

  // MPC operations on the field name
  localparam logic [3:0] MPC_RDDQ_CAL = 4'd0;
  localparam logic [3:0] MPC_WR_FIFO = 4'd1;
  localparam logic [3:0] MPC_RD_FIFO = 4'd2;
  localparam logic [3:0] MPC_OSC_START = 4'd3;
  localparam logic [3:0] MPC_OSC_STOP = 4'd4;

  function automatic bit mpc_rd(logic [3:0] cmd, logic [3:0] mrf);
    return (cmd == MPC) && ((mrf == MPC_RDDQ_CAL) || (mrf == MPC_RD_FIFO));
  endfunction

  function automatic bit mpc_wr(logic [3:0] cmd, logic [3:0] mrf);
    return (cmd == MPC) && (mrf == MPC_WR_FIFO);
  endfunction

  function automatic bit mpc_osc(logic [3:0] cmd, logic [3:0] mrf);
    return (cmd == MPC) && ((mrf == MPC_OSC_START) || (mrf == MPC_OSC_STOP));
  endfunction

  localparam longint NEVER = -64'sd1000000;

  // Rule index of each violation bit
  typedef enum int {
    R_RCD,
    R_RPPB,
    R_RPAB,
    R_RAS,
    R_RC,
    R_RRD,
    R_FAW,
    R_RTP,
    R_WRPRE,
    R_CCD,
    R_RTRS,
    R_RTW,
    R_WTR,
    R_WTRR,
    R_RFCPB,
    R_PBR2PBR,
    R_RFCAB,
    R_MRW,
    R_MRD,
    R_MRR,
    R_ZQLAT,
    R_ZQCAL,
    R_STATE,
    R_COUNT
  } rule_e;

  // ===========================================================================
  // Register copy
  // ===========================================================================

  longint t_rcd, t_rppb, t_rpab, t_ras, t_rc, t_rrd, t_faw, t_rtp, t_wrpre, t_ccd;
  longint t_rtrs, t_rtw, t_wtr, t_wtrr, t_mrw, t_mrd, t_rfcpb, t_rfcab, t_pbr, t_mrr;
  longint t_zqlat, t_derate, t_zqcal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_rcd <= 255;
      t_rppb <= 255;
      t_rpab <= 255;
      t_ras <= 255;
      t_rc <= 255;
      t_rrd <= 255;
      t_faw <= 255;
      t_rtp <= 255;
      t_wrpre <= 255;
      t_ccd <= 255;
      t_rtrs <= 255;
      t_rtw <= 255;
      t_wtr <= 255;
      t_wtrr <= 255;
      t_mrw <= 255;
      t_mrd <= 255;
      t_rfcpb <= 255;
      t_rfcab <= 255;
      t_pbr <= 255;
      t_mrr <= 255;
      t_zqlat <= 255;
      t_derate <= 255;
      t_zqcal <= 65535;
    end else if (fsw_tim_load) begin
      t_rcd <= longint'(cfg_trcd);
      t_rppb <= longint'(cfg_trppb);
      t_rpab <= longint'(cfg_trpab);
      t_ras <= longint'(cfg_tras);
      t_rc <= longint'(cfg_trc);
      t_rrd <= longint'(cfg_trrd);
      t_faw <= longint'(cfg_tfaw);
      t_rtp <= longint'(cfg_trtp);
      t_wrpre <= longint'(cfg_twrpre);
      t_ccd <= longint'(cfg_tccd);
      t_rtrs <= longint'(cfg_trtrs);
      t_rtw <= longint'(cfg_trtw);
      t_wtr <= longint'(cfg_twtr);
      t_wtrr <= longint'(cfg_twtrr);
      t_mrw <= longint'(cfg_tmrw);
      t_mrd <= longint'(cfg_tmrd);
      t_rfcpb <= longint'(cfg_trfcpb);
      t_rfcab <= longint'(cfg_trfcab);
      t_pbr <= longint'(cfg_tpbr2pbr);
      t_mrr <= longint'(cfg_tmrr);
      t_zqlat <= longint'(cfg_tzqlat);
      t_derate <= longint'(cfg_derate);
      t_zqcal <= longint'(cfg_tzqcal);
    end
  end

  // ===========================================================================
  // Command history
  // ===========================================================================

  // Each stamp is the accept cycle of the latest command of that class, and
  // each derating flag is ref_derate in that cycle. The _d copies lag by one
  // cycle and hold the history up to two cycles back, which is what a ready
  // bit of this cycle accounts for.
  longint cyc;
  longint last_act[16], last_pre[16], last_rd[16], last_wr[16], last_refpb[16];
  longint last_actref[16];
  bit der_act[16], der_pre[16], der_actref[16];
  longint last_prea[2], last_refab[2], last_mrw[2], last_mrr[2], last_zql[2], last_zqs[2];
  longint last_rdbus[2], last_wrbus[2];
  bit            der_prea  [ 2];
  longint        act_hist  [ 2] [4];
  bit            model_open[16];
  logic   [15:0] model_row [16];

  longint last_act_d[16], last_pre_d[16], last_rd_d[16], last_wr_d[16], last_refpb_d[16];
  longint last_actref_d[16];
  bit der_act_d[16], der_pre_d[16], der_actref_d[16];
  longint last_prea_d[2], last_refab_d[2], last_mrw_d[2], last_mrr_d[2], last_zql_d[2];
  longint last_zqs_d[2], last_rdbus_d[2], last_wrbus_d[2];
  bit                   der_prea_d  [ 2];
  longint               act_hist_d  [ 2] [4];
  bit                   model_open_d[16];

  logic   [R_COUNT-1:0] viol;

  function automatic longint der(bit flag, longint value);
    return flag ? value + t_derate : value;
  endfunction

  // Violations of one command issued at cycle now, against the current (d = 0)
  // or the lagging (d = 1) history
  function automatic logic [R_COUNT-1:0] rules(logic [3:0] cmd, int r, int bank, longint now, bit d,
                                               logic [3:0] mrf = 4'd0);
    logic [R_COUNT-1:0] v;
    int id;
    int o;
    longint h_act[16], h_pre[16], h_rd[16], h_wr[16], h_refpb[16], h_actref[16];
    bit f_act[16], f_pre[16], f_actref[16], open_b[16];
    longint h_prea[2], h_refab[2], h_mrw[2], h_mrr[2], h_zql[2], h_zqs[2], h_rdbus[2];
    longint h_wrbus[2], h_faw;
    bit f_prea[2];
    v  = '0;
    id = 8 * r + bank;
    o  = 1 - r;
    for (int b = 0; b < 16; b++) begin
      h_act[b] = d ? last_act_d[b] : last_act[b];
      h_pre[b] = d ? last_pre_d[b] : last_pre[b];
      h_rd[b] = d ? last_rd_d[b] : last_rd[b];
      h_wr[b] = d ? last_wr_d[b] : last_wr[b];
      h_refpb[b] = d ? last_refpb_d[b] : last_refpb[b];
      h_actref[b] = d ? last_actref_d[b] : last_actref[b];
      f_act[b] = d ? der_act_d[b] : der_act[b];
      f_pre[b] = d ? der_pre_d[b] : der_pre[b];
      f_actref[b] = d ? der_actref_d[b] : der_actref[b];
      open_b[b] = d ? model_open_d[b] : model_open[b];
    end
    for (int k = 0; k < 2; k++) begin
      h_prea[k]  = d ? last_prea_d[k] : last_prea[k];
      h_refab[k] = d ? last_refab_d[k] : last_refab[k];
      h_mrw[k]   = d ? last_mrw_d[k] : last_mrw[k];
      h_mrr[k]   = d ? last_mrr_d[k] : last_mrr[k];
      h_zql[k]   = d ? last_zql_d[k] : last_zql[k];
      h_zqs[k]   = d ? last_zqs_d[k] : last_zqs[k];
      h_rdbus[k] = d ? last_rdbus_d[k] : last_rdbus[k];
      h_wrbus[k] = d ? last_wrbus_d[k] : last_wrbus[k];
      f_prea[k]  = d ? der_prea_d[k] : der_prea[k];
    end
    h_faw = d ? act_hist_d[r][3] : act_hist[r][3];

    v[R_RFCAB] = (now - h_refab[r]) < t_rfcab;
    v[R_MRR] = (now - h_mrr[r]) < t_mrr;
    v[R_ZQLAT] = (now - h_zql[r]) < t_zqlat;
    v[R_MRD] = (cmd != MRW) && !mpc_osc(cmd, mrf) && ((now - h_mrw[r]) < t_mrd);
    case (cmd)
      ACT, REFPB: begin
        v[R_RPPB]  = (now - h_pre[id]) < der(f_pre[id], t_rppb);
        v[R_RPAB]  = (now - h_prea[r]) < der(f_prea[r], t_rpab);
        v[R_RFCPB] = (now - h_refpb[id]) < t_rfcpb;
        for (int b = 8 * r; b < 8 * r + 8; b++) begin
          if (b != id && (now - h_actref[b]) < der(f_actref[b], t_rrd)) v[R_RRD] = 1'b1;
          if (cmd == REFPB && b != id && (now - h_refpb[b]) < t_pbr) v[R_PBR2PBR] = 1'b1;
        end
        if (cmd == ACT) begin
          v[R_RC]  = (now - h_act[id]) < der(f_act[id], t_rc);
          v[R_FAW] = (now - h_faw) < t_faw;
        end
        v[R_STATE] = open_b[id];
      end
      REFAB: begin
        v[R_RPAB] = (now - h_prea[r]) < der(f_prea[r], t_rpab);
        for (int b = 8 * r; b < 8 * r + 8; b++) begin
          if (open_b[b]) v[R_STATE] = 1'b1;
        end
      end
      RD, MRR: begin
        v[R_CCD]  = (now - h_rdbus[r]) < t_ccd;
        v[R_RTRS] = (now - h_rdbus[o]) < t_rtrs;
        v[R_WTR]  = (now - h_wrbus[r]) < t_wtr;
        v[R_WTRR] = (now - h_wrbus[o]) < t_wtrr;
        if (cmd == RD) begin
          v[R_RCD]   = (now - h_act[id]) < der(f_act[id], t_rcd);
          v[R_STATE] = !open_b[id];
        end
      end
      WR: begin
        v[R_RCD]   = (now - h_act[id]) < der(f_act[id], t_rcd);
        v[R_CCD]   = (now - h_wrbus[r]) < t_ccd;
        v[R_RTRS]  = (now - h_wrbus[o]) < t_rtrs;
        v[R_RTW]   = ((now - h_rdbus[0]) < t_rtw) || ((now - h_rdbus[1]) < t_rtw);
        v[R_STATE] = !open_b[id];
      end
      PRE: begin
        v[R_RAS]   = (now - h_act[id]) < der(f_act[id], t_ras);
        v[R_RTP]   = (now - h_rd[id]) < t_rtp;
        v[R_WRPRE] = (now - h_wr[id]) < t_wrpre;
        v[R_STATE] = !open_b[id];
      end
      PREA: begin
        for (int b = 8 * r; b < 8 * r + 8; b++) begin
          if ((now - h_act[b]) < der(f_act[b], t_ras)) v[R_RAS] = 1'b1;
          if ((now - h_rd[b]) < t_rtp) v[R_RTP] = 1'b1;
          if ((now - h_wr[b]) < t_wrpre) v[R_WRPRE] = 1'b1;
        end
      end
      // RDDQ_CAL and RD_FIFO as RD, WR_FIFO as WR, with the rank closed, and
      // OSC_START and OSC_STOP as MRW
      MPC: begin
        if (mpc_rd(cmd, mrf)) begin
          v[R_CCD]  = (now - h_rdbus[r]) < t_ccd;
          v[R_RTRS] = (now - h_rdbus[o]) < t_rtrs;
          v[R_WTR]  = (now - h_wrbus[r]) < t_wtr;
          v[R_WTRR] = (now - h_wrbus[o]) < t_wtrr;
        end
        if (mpc_wr(cmd, mrf)) begin
          v[R_CCD]  = (now - h_wrbus[r]) < t_ccd;
          v[R_RTRS] = (now - h_wrbus[o]) < t_rtrs;
          v[R_RTW]  = ((now - h_rdbus[0]) < t_rtw) || ((now - h_rdbus[1]) < t_rtw);
        end
        if (mpc_rd(cmd, mrf) || mpc_wr(cmd, mrf)) begin
          for (int b = 8 * r; b < 8 * r + 8; b++) begin
            if (open_b[b]) v[R_STATE] = 1'b1;
          end
        end
        if (mpc_osc(cmd, mrf)) v[R_MRW] = (now - h_mrw[r]) < t_mrw;
      end
      MRW: v[R_MRW] = (now - h_mrw[r]) < t_mrw;
      ZQLATCH: v[R_ZQCAL] = (now - h_zqs[r]) < t_zqcal;
      default: begin
      end
    endcase
    return v;
  endfunction

  always_comb begin
    viol = '0;
    if (dfi_acc_valid) begin
      viol = rules(dfi_acc_cmd, int'(dfi_acc_rank), int'(dfi_acc_bank), cyc, 1'b0, dfi_acc_mrf);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc <= 0;
      for (int b = 0; b < 16; b++) begin
        last_act[b] <= NEVER;
        last_pre[b] <= NEVER;
        last_rd[b] <= NEVER;
        last_wr[b] <= NEVER;
        last_refpb[b] <= NEVER;
        last_actref[b] <= NEVER;
        der_act[b] <= 1'b0;
        der_pre[b] <= 1'b0;
        der_actref[b] <= 1'b0;
        model_open[b] <= 1'b0;
        model_row[b] <= '0;
      end
      for (int r = 0; r < 2; r++) begin
        last_prea[r]  <= NEVER;
        last_refab[r] <= NEVER;
        last_mrw[r]   <= NEVER;
        last_mrr[r]   <= NEVER;
        last_zql[r]   <= NEVER;
        last_zqs[r]   <= NEVER;
        last_rdbus[r] <= NEVER;
        last_wrbus[r] <= NEVER;
        der_prea[r]   <= 1'b0;
        for (int k = 0; k < 4; k++) act_hist[r][k] <= NEVER;
      end
    end else begin
      cyc <= cyc + 1;
      if (fsw_tim_load) begin
        for (int b = 0; b < 16; b++) begin
          last_act[b] <= NEVER;
          last_pre[b] <= NEVER;
          last_rd[b] <= NEVER;
          last_wr[b] <= NEVER;
          last_refpb[b] <= NEVER;
          last_actref[b] <= NEVER;
        end
        for (int r = 0; r < 2; r++) begin
          last_prea[r]  <= NEVER;
          last_refab[r] <= NEVER;
          last_mrw[r]   <= NEVER;
          last_mrr[r]   <= NEVER;
          last_zql[r]   <= NEVER;
          last_zqs[r]   <= NEVER;
          last_rdbus[r] <= NEVER;
          last_wrbus[r] <= NEVER;
          for (int k = 0; k < 4; k++) act_hist[r][k] <= NEVER;
        end
      end else if (dfi_acc_valid) begin
        automatic int id = int'({dfi_acc_rank, dfi_acc_bank});
        automatic int r = int'(dfi_acc_rank);
        case (dfi_acc_cmd)
          ACT: begin
            last_act[id] <= cyc;
            der_act[id] <= ref_derate;
            last_actref[id] <= cyc;
            der_actref[id] <= ref_derate;
            act_hist[r][0] <= cyc;
            for (int k = 1; k < 4; k++) act_hist[r][k] <= act_hist[r][k-1];
            model_open[id] <= 1'b1;
            model_row[id]  <= dfi_acc_row;
          end
          REFPB: begin
            last_refpb[id]  <= cyc;
            last_actref[id] <= cyc;
            der_actref[id]  <= ref_derate;
          end
          RD: begin
            last_rd[id]   <= cyc;
            last_rdbus[r] <= cyc;
          end
          MRR: begin
            last_mrr[r]   <= cyc;
            last_rdbus[r] <= cyc;
          end
          MPC: begin
            if (mpc_rd(dfi_acc_cmd, dfi_acc_mrf)) last_rdbus[r] <= cyc;
            if (mpc_wr(dfi_acc_cmd, dfi_acc_mrf)) last_wrbus[r] <= cyc;
            if (mpc_osc(dfi_acc_cmd, dfi_acc_mrf)) last_mrw[r] <= cyc;
          end
          WR: begin
            last_wr[id]   <= cyc;
            last_wrbus[r] <= cyc;
          end
          PRE: begin
            last_pre[id] <= cyc;
            der_pre[id] <= ref_derate;
            model_open[id] <= 1'b0;
          end
          PREA: begin
            last_prea[r] <= cyc;
            der_prea[r]  <= ref_derate;
            for (int b = 8 * r; b < 8 * r + 8; b++) model_open[b] <= 1'b0;
          end
          REFAB: last_refab[r] <= cyc;
          MRW: last_mrw[r] <= cyc;
          ZQSTART: last_zqs[r] <= cyc;
          ZQLATCH: last_zql[r] <= cyc;
          default: begin
          end
        endcase
      end
      if (fsw_init_busy) begin
        for (int b = 0; b < 16; b++) model_open[b] <= 1'b0;
      end
    end
  end

  // A load forgets the lagging history at once, as the engine's ready
  // vectors of the next cycle do.
  always_ff @(posedge clk) begin
    der_act_d <= der_act;
    der_pre_d <= der_pre;
    der_actref_d <= der_actref;
    der_prea_d <= der_prea;
    model_open_d <= model_open;
    if (fsw_tim_load) begin
      for (int b = 0; b < 16; b++) begin
        last_act_d[b] <= NEVER;
        last_pre_d[b] <= NEVER;
        last_rd_d[b] <= NEVER;
        last_wr_d[b] <= NEVER;
        last_refpb_d[b] <= NEVER;
        last_actref_d[b] <= NEVER;
      end
      for (int r = 0; r < 2; r++) begin
        last_prea_d[r]  <= NEVER;
        last_refab_d[r] <= NEVER;
        last_mrw_d[r]   <= NEVER;
        last_mrr_d[r]   <= NEVER;
        last_zql_d[r]   <= NEVER;
        last_zqs_d[r]   <= NEVER;
        last_rdbus_d[r] <= NEVER;
        last_wrbus_d[r] <= NEVER;
        for (int k = 0; k < 4; k++) act_hist_d[r][k] <= NEVER;
      end
    end else begin
      last_act_d <= last_act;
      last_pre_d <= last_pre;
      last_rd_d <= last_rd;
      last_wr_d <= last_wr;
      last_refpb_d <= last_refpb;
      last_actref_d <= last_actref;
      last_prea_d <= last_prea;
      last_refab_d <= last_refab;
      last_mrw_d <= last_mrw;
      last_mrr_d <= last_mrr;
      last_zql_d <= last_zql;
      last_zqs_d <= last_zqs;
      last_rdbus_d <= last_rdbus;
      last_wrbus_d <= last_wrbus;
      act_hist_d <= act_hist;
    end
  end

  // ===========================================================================
  // Expected ready vectors
  // ===========================================================================

  logic [15:0] exp_act, exp_pre, exp_rd, exp_wr, exp_refpb;
  logic [1:0] exp_refab, exp_prea, exp_mr, exp_osc, exp_mrr, exp_zql;
  logic exp_mpc_rd, exp_mpc_wr;
  logic dqt_rank_q;

  // The MPC permits follow the rank under training of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dqt_rank_q <= 1'b0;
    else dqt_rank_q <= fsw_dqt_rank;
  end

  always_comb begin
    for (int b = 0; b < 16; b++) begin
      exp_act[b]   = rules(ACT, b / 8, b % 8, cyc + 2, 1'b1) == '0;
      exp_pre[b]   = rules(PRE, b / 8, b % 8, cyc + 2, 1'b1) == '0;
      exp_rd[b]    = rules(RD, b / 8, b % 8, cyc + 2, 1'b1) == '0;
      exp_wr[b]    = rules(WR, b / 8, b % 8, cyc + 2, 1'b1) == '0;
      exp_refpb[b] = rules(REFPB, b / 8, b % 8, cyc + 2, 1'b1) == '0;
    end
    for (int r = 0; r < 2; r++) begin
      exp_refab[r] = rules(REFAB, r, 0, cyc + 2, 1'b1) == '0;
      exp_prea[r] = rules(PREA, r, 0, cyc + 2, 1'b1) == '0;
      exp_mr[r] = (rules(MRW, r, 0, cyc + 2, 1'b1) == '0) &&
          (rules(ZQSTART, r, 0, cyc + 2, 1'b1) == '0);
      exp_osc[r] = rules(MPC, r, 0, cyc + 2, 1'b1, MPC_OSC_START) == '0;
      exp_mrr[r] = rules(MRR, r, 0, cyc + 2, 1'b1) == '0;
      exp_zql[r] = exp_mr[r] && (rules(ZQLATCH, r, 0, cyc + 2, 1'b1) == '0);
    end
    exp_mpc_rd = rules(MPC, int'(dqt_rank_q), 0, cyc + 2, 1'b1, MPC_RDDQ_CAL) == '0;
    exp_mpc_wr = rules(MPC, int'(dqt_rank_q), 0, cyc + 2, 1'b1, MPC_WR_FIFO) == '0;
  end

  // Refresh busy: a REFPB or REFAB accepted in the last cycle, or one whose
  // tRFCpb or tRFCab would still stop a command accepted two cycles from now
  logic acc_refresh_q;
  logic exp_ref_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_refresh_q <= 1'b0;
    end else begin
      acc_refresh_q <= dfi_acc_valid && (dfi_acc_cmd == REFPB || dfi_acc_cmd == REFAB);
    end
  end

  always_comb begin
    exp_ref_busy = acc_refresh_q;
    for (int b = 0; b < 16; b++) begin
      if ((cyc + 2 - last_refpb_d[b]) < t_rfcpb) exp_ref_busy = 1'b1;
    end
    for (int r = 0; r < 2; r++) begin
      if ((cyc + 2 - last_refab_d[r]) < t_rfcab) exp_ref_busy = 1'b1;
    end
  end

  // Conditions of a load, against the registers it replaces. The DRAM reset
  // of an initialization ends every calibration and refresh of the old DRAM,
  // so its first cycle forgets them. The sequence's own calibrations come
  // later and are tracked again.
  logic   [1:0] zq_open;
  logic         refresh_running;
  logic         init_busy_q;
  logic         init_begin;
  longint       init_begin_cyc;

  assign init_begin = fsw_init_busy && !init_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q    <= 1'b0;
      init_begin_cyc <= NEVER;
    end else begin
      init_busy_q <= fsw_init_busy;
      if (init_begin) init_begin_cyc <= cyc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_open <= '0;
    end else if (init_begin) begin
      zq_open <= '0;
    end else if (dfi_acc_valid && dfi_acc_cmd == ZQSTART) begin
      zq_open[dfi_acc_rank] <= 1'b1;
    end else if (dfi_acc_valid && dfi_acc_cmd == ZQLATCH) begin
      zq_open[dfi_acc_rank] <= 1'b0;
    end
  end

  always_comb begin
    refresh_running = 1'b0;
    for (int b = 0; b < 16; b++) begin
      if ((last_refpb[b] >= init_begin_cyc) && ((cyc - last_refpb[b]) < t_rfcpb)) begin
        refresh_running = 1'b1;
      end
    end
    for (int r = 0; r < 2; r++) begin
      if ((last_refab[r] >= init_begin_cyc) && ((cyc - last_refab[r]) < t_rfcab)) begin
        refresh_running = 1'b1;
      end
    end
  end

  // Rules still running: some command of some class accepted at now would
  // break a rule of the current history. Bank state is not a spacing rule.
  function automatic bit spacing_running(longint now);
    logic [R_COUNT-1:0] v;
    v = '0;
    for (int b = 0; b < 16; b++) begin
      v = v | rules(ACT, b / 8, b % 8, now, 1'b0) | rules(PRE, b / 8, b % 8, now, 1'b0) |
          rules(RD, b / 8, b % 8, now, 1'b0) | rules(WR, b / 8, b % 8, now, 1'b0) |
          rules(REFPB, b / 8, b % 8, now, 1'b0);
    end
    for (int r = 0; r < 2; r++) begin
      v = v | rules(REFAB, r, 0, now, 1'b0) | rules(PREA, r, 0, now, 1'b0) |
          rules(MRW, r, 0, now, 1'b0) | rules(MRR, r, 0, now, 1'b0) |
          rules(ZQLATCH, r, 0, now, 1'b0) | rules(MPC, r, 0, now, 1'b0, MPC_RDDQ_CAL) |
          rules(MPC, r, 0, now, 1'b0, MPC_WR_FIFO) | rules(MPC, r, 0, now, 1'b0, MPC_OSC_START);
    end
    v[R_STATE] = 1'b0;
    return v != '0;
  endfunction

  // Evaluated only where an assertion below reads it
  logic running_at_load;
  logic running_after_idle;

  always_comb begin
    running_at_load = 1'b0;
    running_after_idle = 1'b0;
    if (fsw_tim_load && !fsw_init_busy) running_at_load = spacing_running(cyc);
    if (!tim_spacing_busy) running_after_idle = spacing_running(cyc + 1);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_trcd :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RCD]);
  a_trppb :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RPPB]);
  a_trpab :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RPAB]);
  a_tras :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RAS]);
  a_trc :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RC]);
  a_trrd :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RRD]);
  a_tfaw :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_FAW]);
  a_trtp :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RTP]);
  a_twrpre :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_WRPRE]);
  a_tccd :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_CCD]);
  a_trtrs :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RTRS]);
  a_trtw :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RTW]);
  a_twtr :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_WTR]);
  a_twtrr :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_WTRR]);
  a_trfcpb :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RFCPB]);
  a_tpbr2pbr :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_PBR2PBR]);
  a_trfcab :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_RFCAB]);
  a_tmrw :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_MRW]);
  a_tmrd :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_MRD]);
  a_tmrr :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_MRR]);
  a_tzqlat :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_ZQLAT]);
  a_tzqcal :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_ZQCAL]);
  a_bank_state :
  assert property (@(posedge clk) disable iff (!armed) !viol[R_STATE]);

  // Environment: the load values follow the register copy by one cycle
  a_quiet_after_load :
  assert property (@(posedge clk) disable iff (!armed) fsw_tim_load |=> !dfi_acc_valid);

  // Environment: a load clears every spacing counter, so it may come only with
  // no command in its own cycle, every ZQ calibration latched and every
  // refresh past its tRFCpb or tRFCab.
  a_quiet_at_load :
  assert property (@(posedge clk) disable iff (!armed) fsw_tim_load |-> !dfi_acc_valid);

  a_load_no_zq_open :
  assert property (@(posedge clk) disable iff (!armed) fsw_tim_load |-> zq_open == '0);

  a_load_after_refresh :
  assert property (@(posedge clk) disable iff (!armed) fsw_tim_load |-> !refresh_running);

  // Environment: outside the DRAM reset steps of an initialization, whose
  // reset ends every rule of the old DRAM, a load comes only once every rule
  // has run out, whatever set point and whichever step it ends.
  a_load_no_rule_running :
  assert property (@(posedge clk) disable iff (!armed) !running_at_load);

  // Only the sequence's own MRW, ZQSTART and ZQLATCH are accepted during an
  // initialization, and every bank is closed from its first cycle on, so
  // also at INIT_DONE.
  a_init_cmd_kind :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_init_busy && dfi_acc_valid |-> (dfi_acc_cmd == MRW) || (dfi_acc_cmd == ZQSTART) ||
      (dfi_acc_cmd == ZQLATCH));

  a_init_banks_closed :
  assert property (@(posedge clk) disable iff (!armed) fsw_init_busy |=> (tim_bank_open == '0));

  // Ready vectors exactly as defined: every command accepted up to two cycles
  // back is accounted for, and nothing later. The lagging history needs two
  // cycles after reset and a register copy before the first command.
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else if (cyc >= 3) settled <= 1'b1;
  end

  a_act_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_act_ready == exp_act);
  a_pre_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_pre_ready == exp_pre);
  a_rd_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_rd_ready == exp_rd);
  a_wr_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_wr_ready == exp_wr);
  a_refpb_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_refpb_ready == exp_refpb);
  a_refab_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_refab_ready == exp_refab);
  a_prea_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_prea_ready == exp_prea);
  a_mr_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_mr_ready == exp_mr);
  a_osc_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_osc_ready == exp_osc);
  a_mrr_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_mrr_ready == exp_mrr);
  a_zql_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_zql_ready == exp_zql);
  a_mpc_rd_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_mpc_rd_ready == exp_mpc_rd);
  a_mpc_wr_ready_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_mpc_wr_ready == exp_mpc_wr);
  a_ref_busy_exact :
  assert property (@(posedge clk) disable iff (!armed || !settled) tim_ref_busy == exp_ref_busy);

  // A low tim_spacing_busy holds no rule of the history past the next cycle,
  // so a load that waits for it clears only counts that have ended.
  a_spacing_idle_sound :
  assert property (@(posedge clk) disable iff (!armed || !settled) !running_after_idle);

  // ===========================================================================
  // Permit response and hold
  // ===========================================================================
  // The form that the starvation bound assumes of the ready vectors. A permit
  // of bank b is up once the longest rule holding it back has run out from
  // the last command that clears it, is never up before the shortest has,
  // and falls only two cycles after such a command. A load or an
  // initialization starts every count again.
  function automatic longint lmax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint lmin(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // Count cycles of a rule, as the engine loads it
  function automatic longint span(longint value);
    return (value > 4) ? value - 4 : 0;
  endfunction

  localparam longint SINCE_FAR = 64'sd1000000;

  longint wide_max, wide_min;
  longint act_hi, act_lo, pre_hi, pre_lo, col_hi, col_lo;

  always_comb begin
    wide_max = lmax(lmax(t_rfcab, t_mrd), lmax(t_mrr, t_zqlat));
    wide_min = lmin(lmin(t_rfcab, t_mrd), lmin(t_mrr, t_zqlat));
    act_hi = span(
      lmax(
        lmax(
          lmax(t_rppb, t_rpab), lmax(t_rc, t_rrd)
        ) + t_derate,
        lmax(
          lmax(t_faw, t_rfcpb), wide_max))
    );
    act_lo = span(lmin(lmin(lmin(t_rppb, t_rpab), lmin(t_rc, t_rrd)), lmin(t_rfcpb, wide_min)));
    pre_hi = span(lmax(lmax(t_ras + t_derate, t_rtp), lmax(t_wrpre, wide_max)));
    pre_lo = span(lmin(lmin(t_ras, t_rtp), lmin(t_wrpre, wide_min)));
    col_hi = span(
      lmax(
        lmax(
          lmax(t_rcd + t_derate, t_ccd), lmax(t_rtrs, t_rtw)
        ),
        lmax(
          lmax(t_wtr, t_wtrr), wide_max))
    );
    col_lo = span(
        lmin(lmin(lmin(t_rcd, t_ccd), lmin(t_rtrs, t_rtw)), lmin(lmin(t_wtr, t_wtrr), wide_min)));
  end

  logic acc_mpc_bus;
  logic acc_mpc_osc;
  logic acc_wide;
  logic acc_col;

  // MPC operations, timed as RD, WR or MRW of the rank
  assign acc_mpc_bus = mpc_rd(dfi_acc_cmd, dfi_acc_mrf) || mpc_wr(dfi_acc_cmd, dfi_acc_mrf);
  assign acc_mpc_osc = mpc_osc(dfi_acc_cmd, dfi_acc_mrf);
  assign acc_wide = dfi_acc_valid && ((dfi_acc_cmd == REFAB) || (dfi_acc_cmd == MRW) ||
                                      (dfi_acc_cmd == MRR) || (dfi_acc_cmd == ZQLATCH) ||
                                      (dfi_acc_cmd == PREA) || acc_mpc_osc);
  assign acc_col = dfi_acc_valid && ((dfi_acc_cmd == RD) || (dfi_acc_cmd == WR) ||
                                     (dfi_acc_cmd == MRR) || acc_mpc_bus);

  logic [15:0] permit_open_q;
  logic        permit_restart_q;
  logic [ 2:0] permit_init_q;
  logic        permit_init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      permit_open_q    <= '0;
      permit_restart_q <= 1'b0;
      permit_init_q    <= '0;
    end else begin
      permit_open_q    <= tim_bank_open;
      permit_restart_q <= fsw_tim_load || fsw_init_busy;
      permit_init_q    <= {permit_init_q[1:0], fsw_init_busy};
    end
  end

  // An initialization closes the banks without a command and leaves the
  // spacing counters running, so the permits are not judged while it lasts
  // and in the three cycles the closing takes to reach the ready flops.
  assign permit_init = fsw_init_busy || (|permit_init_q);

  for (genvar b = 0; b < 16; b++) begin : g_permit
    localparam logic [3:0] ID = 4'(b);
    logic here, rank_here, act_clear, pre_clear, col_clear;
    logic act_clear_q, pre_clear_q, col_clear_q;
    longint act_since, pre_since, col_since;

    assign here = dfi_acc_valid && ({dfi_acc_rank, dfi_acc_bank} == ID);
    assign rank_here = dfi_acc_valid && (dfi_acc_rank == ID[3]);
    assign act_clear = (acc_wide && rank_here) || (here && (dfi_acc_cmd == PRE)) ||
        (rank_here && ((dfi_acc_cmd == ACT) || (dfi_acc_cmd == REFPB)));
    assign pre_clear = (acc_wide && rank_here) || (here && ((dfi_acc_cmd == ACT) ||
        (dfi_acc_cmd == PRE) || (dfi_acc_cmd == RD) || (dfi_acc_cmd == WR)));
    assign col_clear = (acc_wide && rank_here) || acc_col ||
        (here && ((dfi_acc_cmd == ACT) || (dfi_acc_cmd == PRE)));

    // A load clears every count, so the permits owe nothing from its next
    // cycle on.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        act_clear_q <= 1'b0;
        pre_clear_q <= 1'b0;
        col_clear_q <= 1'b0;
        act_since   <= SINCE_FAR;
        pre_since   <= SINCE_FAR;
        col_since   <= SINCE_FAR;
      end else begin
        act_clear_q <= act_clear;
        pre_clear_q <= pre_clear;
        col_clear_q <= col_clear;
        act_since   <= act_clear_q ? 0 : fsw_tim_load ? SINCE_FAR : act_since + 1;
        pre_since   <= pre_clear_q ? 0 : fsw_tim_load ? SINCE_FAR : pre_since + 1;
        col_since   <= col_clear_q ? 0 : fsw_tim_load ? SINCE_FAR : col_since + 1;
      end
    end

    a_act_permit_rise :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_init)
        !permit_open_q[b] && (act_since >= act_hi) |-> tim_act_ready[b]);
    a_pre_permit_rise :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_init)
        permit_open_q[b] && (pre_since >= pre_hi) |-> tim_pre_ready[b]);
    a_col_permit_rise :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_init)
        permit_open_q[b] && (col_since >= col_hi) |-> tim_rd_ready[b] && tim_wr_ready[b]);

    a_act_permit_floor :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_init)
        tim_act_ready[b] |-> !permit_open_q[b] && (act_since >= act_lo));
    a_pre_permit_floor :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_init)
        tim_pre_ready[b] |-> permit_open_q[b] && (pre_since >= pre_lo));
    a_col_permit_floor :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_init)
        tim_rd_ready[b] || tim_wr_ready[b] |-> permit_open_q[b] && (col_since >= col_lo));

    a_act_permit_hold :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_restart_q || permit_init) $fell(
        tim_act_ready[b]
    ) |-> act_since == 0);
    a_pre_permit_hold :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_restart_q || permit_init) $fell(
        tim_pre_ready[b]
    ) |-> pre_since == 0);
    a_rd_permit_hold :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_restart_q || permit_init) $fell(
        tim_rd_ready[b]
    ) |-> col_since == 0);
    a_wr_permit_hold :
    assert property (@(posedge clk) disable iff (!armed || !settled || permit_restart_q || permit_init) $fell(
        tim_wr_ready[b]
    ) |-> col_since == 0);
  end

  // The engine's own bank state follows the model
  logic [15:0] model_open_vec;
  logic        model_row_bad;

  always_comb begin
    model_row_bad = 1'b0;
    for (int b = 0; b < 16; b++) begin
      model_open_vec[b] = model_open[b];
      if (model_open[b] && tim_bank_row[16*b+:16] != model_row[b]) model_row_bad = 1'b1;
    end
  end

  a_open_matches :
  assert property (@(posedge clk) disable iff (!armed) tim_bank_open == model_open_vec);

  a_row_matches :
  assert property (@(posedge clk) disable iff (!armed) !model_row_bad);

endmodule

bind pdm_timing pdm_timing_checker u_pdm_timing_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fsw_tim_load    (fsw_tim_load),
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
