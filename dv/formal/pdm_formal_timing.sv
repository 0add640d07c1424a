// =============================================================================
// pdm_formal_timing.sv : timing engine permit response proof
// =============================================================================

module pdm_formal_timing #(
    parameter integer CFG_MAX = 7,
    parameter integer DERATE_MAX = 3,
    parameter integer LEMMAS = 1,
    parameter integer COVERS = 0,
    parameter integer REACH_SPAN = 6,
    parameter [15:0] BANKS = 16'h0101,
    parameter [2:0] KINDS = 3'b111
) (
    input wire       clk,
    input wire       rst_n,
    input wire [7:0] cfg_trcd,
    input wire [7:0] cfg_trppb,
    input wire [7:0] cfg_trpab,
    input wire [7:0] cfg_tras,
    input wire [7:0] cfg_trc,
    input wire [7:0] cfg_trrd,
    input wire [7:0] cfg_tfaw,
    input wire [7:0] cfg_trtp,
    input wire [7:0] cfg_twrpre,
    input wire [7:0] cfg_tccd,
    input wire [7:0] cfg_trtrs,
    input wire [7:0] cfg_trtw,
    input wire [7:0] cfg_twtr,
    input wire [7:0] cfg_twtrr,
    input wire [7:0] cfg_tmrw,
    input wire [7:0] cfg_tmrd,
    input wire [7:0] cfg_trfcpb,
    input wire [7:0] cfg_trfcab,
    input wire [7:0] cfg_tpbr2pbr,
    input wire [7:0] cfg_tmrr,
    input wire [7:0] cfg_tzqlat,
    input wire [7:0] cfg_derate,
    input wire       ref_derate,
    input wire       acc_valid,
    input wire [3:0] acc_cmd,
    input wire       acc_rank,
    input wire [2:0] acc_bank,
    input wire [3:0] acc_mrf,
    input wire       dqt_rank
);

  `include "pdm_defs.vh"

  localparam integer SINCE_W = 4;
  localparam [7:0] LOOP = 8'd4;

  // ===========================================================================
  // Reset, one register load, then commands
  // ===========================================================================
  // The copy reads all ones until the first load, so the load comes in the
  // cycle after reset and no command is accepted in it or in the cycle after,
  // as the switch guarantees. Later loads and initializations are outside
  // this proof.
  reg       first_q = 1'b1;
  reg [1:0] start_q;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 2'd0;
    end else if (start_q != 2'd3) begin
      start_q <= start_q + 2'd1;
    end
  end

  wire load = !first_q && (start_q == 2'd0);
  wire armed = !first_q && (start_q == 2'd3);

  always @(*) begin
    assume (rst_n == !first_q);
    if (start_q != 2'd3) begin
      assume (!acc_valid);
    end
  end

  // ===========================================================================
  // Register values
  // ===========================================================================
  wire [7:0] cfg_all[0:21];

  assign cfg_all[0]  = cfg_trcd;
  assign cfg_all[1]  = cfg_trppb;
  assign cfg_all[2]  = cfg_trpab;
  assign cfg_all[3]  = cfg_tras;
  assign cfg_all[4]  = cfg_trc;
  assign cfg_all[5]  = cfg_trrd;
  assign cfg_all[6]  = cfg_tfaw;
  assign cfg_all[7]  = cfg_trtp;
  assign cfg_all[8]  = cfg_twrpre;
  assign cfg_all[9]  = cfg_tccd;
  assign cfg_all[10] = cfg_trtrs;
  assign cfg_all[11] = cfg_trtw;
  assign cfg_all[12] = cfg_twtr;
  assign cfg_all[13] = cfg_twtrr;
  assign cfg_all[14] = cfg_tmrw;
  assign cfg_all[15] = cfg_tmrd;
  assign cfg_all[16] = cfg_trfcpb;
  assign cfg_all[17] = cfg_trfcab;
  assign cfg_all[18] = cfg_tpbr2pbr;
  assign cfg_all[19] = cfg_tmrr;
  assign cfg_all[20] = cfg_tzqlat;
  assign cfg_all[21] = cfg_derate;

  genvar i;
  generate
    for (i = 0; i < 21; i = i + 1) begin : g_cfg
      always @(*) begin
        if (load) begin
          assume (cfg_all[i] <= CFG_MAX);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (load) begin
      assume (cfg_derate <= DERATE_MAX);
    end
  end

  // Own copy of the loaded values
  reg [7:0] t_q[0:21];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < 22; k = k + 1) begin
        t_q[k] <= 8'd0;
      end
    end else if (load) begin
      for (k = 0; k < 22; k = k + 1) begin
        t_q[k] <= cfg_all[k];
      end
    end
  end

  wire [7:0] d = t_q[21];
  wire [7:0] rcd = t_q[0];
  wire [7:0] rppb = t_q[1];
  wire [7:0] rpab = t_q[2];
  wire [7:0] ras = t_q[3];
  wire [7:0] rc = t_q[4];
  wire [7:0] rrd = t_q[5];
  wire [7:0] faw = t_q[6];
  wire [7:0] rtp = t_q[7];
  wire [7:0] wrpre = t_q[8];
  wire [7:0] ccd = t_q[9];
  wire [7:0] rtrs = t_q[10];
  wire [7:0] rtw = t_q[11];
  wire [7:0] wtr = t_q[12];
  wire [7:0] wtrr = t_q[13];
  wire [7:0] mrd = t_q[15];
  wire [7:0] rfcpb = t_q[16];
  wire [7:0] rfcab = t_q[17];
  wire [7:0] mrr = t_q[19];
  wire [7:0] zqlat = t_q[20];

  function automatic [7:0] max2;
    input [7:0] a;
    input [7:0] b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  function automatic [7:0] min2;
    input [7:0] a;
    input [7:0] b;
    begin
      min2 = (a < b) ? a : b;
    end
  endfunction

  // Cycles of a count from its rule, as the engine loads it
  function automatic [SINCE_W-1:0] span;
    input [7:0] value;
    begin
      span = (value > LOOP) ? value - LOOP : {SINCE_W{1'b0}};
    end
  endfunction

  // Rank-wide rules that hold back every permit of the rank
  wire [7:0] wide_max = max2(max2(rfcab, mrd), max2(mrr, zqlat));
  wire [7:0] wide_min = min2(min2(rfcab, mrd), min2(mrr, zqlat));

  wire [7:0] act_max = max2(
      max2(max2(rppb + d, rpab + d), max2(rc + d, rrd + d)), max2(max2(faw, rfcpb), wide_max)
  );
  wire [7:0] act_min = min2(min2(min2(rppb, rpab), min2(rc, rrd)), min2(rfcpb, wide_min));
  wire [7:0] pre_max = max2(max2(ras + d, rtp), max2(wrpre, wide_max));
  wire [7:0] pre_min = min2(min2(ras, rtp), min2(wrpre, wide_min));
  wire [7:0] col_max = max2(
      max2(max2(rcd + d, ccd), max2(rtrs, rtw)), max2(max2(wtr, wtrr), wide_max)
  );
  wire [7:0] col_min = min2(min2(min2(rcd, ccd), min2(rtrs, rtw)), min2(min2(wtr, wtrr), wide_min));

  // MPC permits, held by the data bus rules and the rank-wide rules
  wire [7:0] mpc_max = max2(max2(max2(ccd, rtrs), max2(rtw, wtr)), max2(wtrr, wide_max));
  wire [7:0] mpc_min = min2(min2(min2(ccd, rtrs), min2(rtw, wtr)), min2(wtrr, wide_min));
  wire [SINCE_W-1:0] mpc_hi = span(mpc_max);
  wire [SINCE_W-1:0] mpc_lo = span(mpc_min);

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire [15:0] tim_act_ready;
  wire [15:0] tim_pre_ready;
  wire [15:0] tim_rd_ready;
  wire [15:0] tim_wr_ready;
  wire [15:0] tim_refpb_ready;
  wire [1:0] tim_refab_ready;
  wire [1:0] tim_prea_ready;
  wire [1:0] tim_mr_ready;
  wire [1:0] tim_mrr_ready;
  wire [1:0] tim_zql_ready;
  wire tim_mpc_rd_ready;
  wire tim_mpc_wr_ready;
  wire tim_ref_busy;
  wire tim_spacing_busy;
  wire [15:0] tim_bank_open;
  wire [255:0] tim_bank_row;

  pdm_timing u_timing (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_tim_load    (load),
      .fsw_init_busy   (1'b0),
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
      .cfg_tzqcal      (16'd0),
      .ref_derate      (ref_derate),
      .dfi_acc_valid   (acc_valid),
      .dfi_acc_cmd     (acc_cmd),
      .dfi_acc_rank    (acc_rank),
      .dfi_acc_bank    (acc_bank),
      .dfi_acc_row     (16'd0),
      .dfi_acc_mrf     (acc_mrf),
      .fsw_dqt_rank    (dqt_rank),
      .tim_act_ready   (tim_act_ready),
      .tim_pre_ready   (tim_pre_ready),
      .tim_rd_ready    (tim_rd_ready),
      .tim_wr_ready    (tim_wr_ready),
      .tim_refpb_ready (tim_refpb_ready),
      .tim_refab_ready (tim_refab_ready),
      .tim_prea_ready  (tim_prea_ready),
      .tim_mr_ready    (tim_mr_ready),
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
  // Permit contract
  // ===========================================================================
  // Commands reach every bank, and the contract is checked on banks 0 and 1
  // of each rank. The other banks are the same logic, and they drop out of
  // the proof with their unread permits.
  pdm_formal_permit #(
      .ASSUME    (0),
      .SINCE_W   (SINCE_W),
      .BANKS     (BANKS),
      .KINDS     (KINDS),
      .COVERS    (COVERS),
      .REACH_SPAN(REACH_SPAN)
  ) u_permit (
      .clk      (clk),
      .rst_n    (rst_n),
      .armed    (armed),
      .acc_valid(acc_valid),
      .acc_cmd  (acc_cmd),
      .acc_rank (acc_rank),
      .acc_bank (acc_bank),
      .acc_mrf  (acc_mrf),
      .bank_open(tim_bank_open),
      .act_ready(tim_act_ready),
      .pre_ready(tim_pre_ready),
      .rd_ready (tim_rd_ready),
      .wr_ready (tim_wr_ready),
      .act_lo   (span(act_min)),
      .act_hi   (span(act_max)),
      .pre_lo   (span(pre_min)),
      .pre_hi   (span(pre_max)),
      .col_lo   (span(col_min)),
      .col_hi   (span(col_max))
  );

  // ===========================================================================
  // MPC permit contract
  // ===========================================================================
  // The MPC permits serve the rank named in the cycle before, so a permit may
  // also fall when that rank changes or a bank of it opens. A PREA clears
  // neither, because tRPab does not hold an MPC.
  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};

  wire mpc_wide = acc_valid && ((acc_cmd == PDM_CMD_REFAB) || (acc_cmd == PDM_CMD_MRW) ||
                                (acc_cmd == PDM_CMD_MRR) || (acc_cmd == PDM_CMD_ZQLATCH));
  wire [1:0] mpc_clear;

  assign mpc_clear[0] = u_permit.acc_col || ((mpc_wide || u_permit.acc_mpc_osc) && !acc_rank);
  assign mpc_clear[1] = u_permit.acc_col || ((mpc_wide || u_permit.acc_mpc_osc) && acc_rank);

  reg [1:0] mpc_clear_q;
  reg [SINCE_W-1:0] mpc_since_q[0:1];
  reg dqt_rank_q;
  reg dqt_rank_qq;
  reg mpc_rd_ready_q;
  reg mpc_wr_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mpc_clear_q    <= 2'd0;
      mpc_since_q[0] <= SINCE_MAX;
      mpc_since_q[1] <= SINCE_MAX;
      dqt_rank_q     <= 1'b0;
      dqt_rank_qq    <= 1'b0;
      mpc_rd_ready_q <= 1'b0;
      mpc_wr_ready_q <= 1'b0;
    end else begin
      mpc_clear_q <= mpc_clear;
      mpc_since_q[0] <= mpc_clear_q[0] ? {SINCE_W{1'b0}} :
          (mpc_since_q[0] != SINCE_MAX) ? mpc_since_q[0] + 1'b1 : mpc_since_q[0];
      mpc_since_q[1] <= mpc_clear_q[1] ? {SINCE_W{1'b0}} :
          (mpc_since_q[1] != SINCE_MAX) ? mpc_since_q[1] + 1'b1 : mpc_since_q[1];
      dqt_rank_q <= dqt_rank;
      dqt_rank_qq <= dqt_rank_q;
      mpc_rd_ready_q <= tim_mpc_rd_ready;
      mpc_wr_ready_q <= tim_mpc_wr_ready;
    end
  end

  wire [SINCE_W-1:0] mpc_since = mpc_since_q[dqt_rank_q];
  wire mpc_closed = dqt_rank_q ? (u_permit.open_q[15:8] == 8'd0) : (u_permit.open_q[7:0] == 8'd0);
  wire mpc_due = mpc_closed && (mpc_since >= mpc_hi);
  wire mpc_early = !mpc_closed || (mpc_since < mpc_lo);
  wire mpc_free = (mpc_since == {SINCE_W{1'b0}}) || !mpc_closed || (dqt_rank_q != dqt_rank_qq);

  always @(*) begin
    if (armed) begin
      a_timing_mpc_rd_rise : assert (!mpc_due || tim_mpc_rd_ready);
      a_timing_mpc_wr_rise : assert (!mpc_due || tim_mpc_wr_ready);
      a_timing_mpc_rd_floor : assert (!mpc_early || !tim_mpc_rd_ready);
      a_timing_mpc_wr_floor : assert (!mpc_early || !tim_mpc_wr_ready);
      a_timing_mpc_rd_hold : assert (!(mpc_rd_ready_q && !tim_mpc_rd_ready) || mpc_free);
      a_timing_mpc_wr_hold : assert (!(mpc_wr_ready_q && !tim_mpc_wr_ready) || mpc_free);
    end
  end

  // ===========================================================================
  // Counter lemmas
  // ===========================================================================
  // Induction needs the engine's copy and load values to be those loaded, and
  // every count to be at most its own rule, so that a count seen in an
  // arbitrary state runs out as one loaded by a real command would.
  localparam integer CNT_W = 9;

  function automatic [CNT_W-1:0] cap;
    input [7:0] value;
    begin
      cap = {{(CNT_W - SINCE_W) {1'b0}}, span(value)};
    end
  endfunction

  genvar b;
  genvar r;
  generate
    if (LEMMAS) begin : g_lemmas
      for (i = 0; i < 22; i = i + 1) begin : g_value
        always @(*) begin
          if (!first_q && (start_q != 2'd0)) begin
            a_timing_value : assert (t_q[i] <= ((i == 21) ? DERATE_MAX : CFG_MAX));
          end
        end
      end

      always @(*) begin
        if (!first_q && (start_q != 2'd0)) begin
          a_timing_copy :
          assert ((u_timing.tim_trcd_q == rcd) && (u_timing.tim_trppb_q == rppb) &&
                  (u_timing.tim_trpab_q == rpab) && (u_timing.tim_tras_q == ras) &&
                  (u_timing.tim_trc_q == rc) && (u_timing.tim_trrd_q == rrd) &&
                  (u_timing.tim_tfaw_q == faw) && (u_timing.tim_trtp_q == rtp) &&
                  (u_timing.tim_twrpre_q == wrpre) && (u_timing.tim_tccd_q == ccd) &&
                  (u_timing.tim_trtrs_q == rtrs) && (u_timing.tim_trtw_q == rtw) &&
                  (u_timing.tim_twtr_q == wtr) && (u_timing.tim_twtrr_q == wtrr) &&
                  (u_timing.tim_tmrw_q == t_q[14]) && (u_timing.tim_tmrd_q == mrd) &&
                  (u_timing.tim_trfcpb_q == rfcpb) && (u_timing.tim_trfcab_q == rfcab) &&
                  (u_timing.tim_tpbr2pbr_q == t_q[18]) && (u_timing.tim_tmrr_q == mrr) &&
                  (u_timing.tim_tzqlat_q == zqlat) && (u_timing.tim_derate_q == d));
        end
        if (!first_q && start_q[1]) begin
          a_timing_load :
          assert ((u_timing.tim_ld_rcd_q == cap(
              rcd
          )) && (u_timing.tim_ld_rcd_der_q == cap(
              rcd + d
          )) && (u_timing.tim_ld_rppb_q == cap(
              rppb
          )) && (u_timing.tim_ld_rppb_der_q == cap(
              rppb + d
          )) && (u_timing.tim_ld_rpab_q == cap(
              rpab
          )) && (u_timing.tim_ld_rpab_der_q == cap(
              rpab + d
          )) && (u_timing.tim_ld_ras_q == cap(
              ras
          )) && (u_timing.tim_ld_ras_der_q == cap(
              ras + d
          )) && (u_timing.tim_ld_rc_q == cap(
              rc
          )) && (u_timing.tim_ld_rc_der_q == cap(
              rc + d
          )) && (u_timing.tim_ld_rrd_q == cap(
              rrd
          )) && (u_timing.tim_ld_rrd_der_q == cap(
              rrd + d
          )) && (u_timing.tim_ld_faw_q == cap(
              faw
          )) && (u_timing.tim_ld_rtp_q == cap(
              rtp
          )) && (u_timing.tim_ld_wrpre_q == cap(
              wrpre
          )) && (u_timing.tim_ld_ccd_q == cap(
              ccd
          )) && (u_timing.tim_ld_rtrs_q == cap(
              rtrs
          )) && (u_timing.tim_ld_rtw_q == cap(
              rtw
          )) && (u_timing.tim_ld_wtr_q == cap(
              wtr
          )) && (u_timing.tim_ld_wtrr_q == cap(
              wtrr
          )) && (u_timing.tim_ld_mrw_q == cap(
              t_q[14]
          )) && (u_timing.tim_ld_mrd_q == cap(
              mrd
          )) && (u_timing.tim_ld_rfcpb_q == cap(
              rfcpb
          )) && (u_timing.tim_ld_rfcab_q == cap(
              rfcab
          )) && (u_timing.tim_ld_pbr_q == cap(
              t_q[18]
          )) && (u_timing.tim_ld_mrr_q == cap(
              mrr
          )) && (u_timing.tim_ld_zqlat_q == cap(
              zqlat
          )));
        end
      end

      for (b = 0; b < 16; b = b + 1) begin : g_bank_cnt
        always @(*) begin
          if (!first_q && (start_q != 2'd0) && BANKS[b]) begin
            a_timing_bank_cnt :
            assert ((u_timing.g_bank[b].u_bank.u_rcd.cnt_q <= cap(
                rcd + d
            )) && (u_timing.g_bank[b].u_bank.u_rppb.cnt_q <= cap(
                rppb + d
            )) && (u_timing.g_bank[b].u_bank.u_ras.cnt_q <= cap(
                ras + d
            )) && (u_timing.g_bank[b].u_bank.u_rc.cnt_q <= cap(
                rc + d
            )) && (u_timing.g_bank[b].u_bank.u_rtp.cnt_q <= cap(
                rtp
            )) && (u_timing.g_bank[b].u_bank.u_wrpre.cnt_q <= cap(
                wrpre
            )) && (u_timing.g_bank[b].u_bank.u_rfcpb.cnt_q <= cap(
                rfcpb
            )) && (u_timing.g_bank[b].u_bank.u_rrd.cnt_q <= cap(
                rrd + d
            )));
          end
        end
      end

      for (r = 0; r < 2; r = r + 1) begin : g_rank_cnt
        always @(*) begin
          if (!first_q && (start_q != 2'd0)) begin
            a_timing_rank_cnt :
            assert ((u_timing.g_rank[r].u_rpab.cnt_q <= cap(
                rpab + d
            )) && (u_timing.g_rank[r].u_rfcab.cnt_q <= cap(
                rfcab
            )) && (u_timing.g_rank[r].u_mrd.cnt_q <= cap(
                mrd
            )) && (u_timing.g_rank[r].u_mrr.cnt_q <= cap(
                mrr
            )) && (u_timing.g_rank[r].u_zqlat.cnt_q <= cap(
                zqlat
            )) && (u_timing.g_rank[r].u_ccd_rd.cnt_q <= cap(
                ccd
            )) && (u_timing.g_rank[r].u_ccd_wr.cnt_q <= cap(
                ccd
            )) && (u_timing.g_rank[r].u_rtrs_rd.cnt_q <= cap(
                rtrs
            )) && (u_timing.g_rank[r].u_rtrs_wr.cnt_q <= cap(
                rtrs
            )) && (u_timing.g_rank[r].u_wtr.cnt_q <= cap(
                wtr
            )) && (u_timing.g_rank[r].u_wtrr.cnt_q <= cap(
                wtrr
            )) && (u_timing.g_rank[r].g_faw[0].u_faw.cnt_q <= cap(
                faw
            )) && (u_timing.g_rank[r].g_faw[1].u_faw.cnt_q <= cap(
                faw
            )) && (u_timing.g_rank[r].g_faw[2].u_faw.cnt_q <= cap(
                faw
            )) && (u_timing.g_rank[r].g_faw[3].u_faw.cnt_q <= cap(
                faw
            )));
          end
        end
      end

      always @(*) begin
        if (!first_q && (start_q != 2'd0)) begin
          a_timing_rtw_cnt : assert (u_timing.u_rtw.cnt_q <= cap(rtw));
        end
      end

      always @(*) begin
        if (!first_q && (start_q != 2'd3)) begin
          a_timing_mpc_since :
          assert ((mpc_since_q[0] == SINCE_MAX) && (mpc_since_q[1] == SINCE_MAX) &&
                  (mpc_clear_q == 2'd0));
        end
      end

      // Nothing is owed before the first command
      for (b = 0; b < 16; b = b + 1) begin : g_since
        if (BANKS[b]) begin : g_used
          always @(*) begin
            if (!first_q && (start_q != 2'd3)) begin
              a_timing_since :
              assert ((u_permit.g_bank[b].g_used.act_since_q == {SINCE_W{1'b1}}) &&
                      (u_permit.g_bank[b].g_used.pre_since_q == {SINCE_W{1'b1}}) &&
                      (u_permit.g_bank[b].g_used.col_since_q == {SINCE_W{1'b1}}) &&
                      !u_permit.g_bank[b].g_used.act_clear_q &&
                      !u_permit.g_bank[b].g_used.pre_clear_q &&
                      !u_permit.g_bank[b].g_used.col_clear_q && !tim_bank_open[b] &&
                      !u_permit.open_q[b]);
            end
          end
        end
      end
    end
  endgenerate

  // No MPC rule is derated, so the longest MPC count is that of CFG_MAX
  localparam [SINCE_W-1:0] MPC_SPAN_MAX = CFG_MAX - LOOP;

  // A derated ACT permit rises later than any plain rule allows
  wire [7:0] act_plain = max2(
      max2(max2(rppb, rpab), max2(rc, rrd)), max2(max2(faw, rfcpb), wide_max)
  );

  generate
    if (COVERS) begin : g_covers
      always @(*) begin
        if (armed) begin
          c_timing_derated :
          cover (tim_act_ready[0] && !u_permit.g_bank[0].g_used.act_ready_q &&
                 (u_permit.g_bank[0].g_used.act_since_q > span(
              act_plain
          )));
          c_timing_mpc_late :
          cover (tim_mpc_rd_ready && !mpc_rd_ready_q && (dqt_rank_q == dqt_rank_qq) &&
                 (mpc_since == mpc_hi) && (mpc_hi > mpc_lo) && (mpc_hi == MPC_SPAN_MAX));
          c_timing_mpc_fall : cover (mpc_wr_ready_q && !tim_mpc_wr_ready && mpc_closed);
        end
      end
    end
  endgenerate

endmodule
