// =============================================================================
// pdm_dqtrain_checker.sv : DQ training engine assertions
// =============================================================================

module pdm_dqtrain_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fsw_dqt_start,
    input logic        fsw_dqt_rank,
    input logic        fsw_dqt_run,
    input logic        ref_pending,
    input logic        ref_margin_ok,
    input logic [ 1:0] tim_mr_ready,
    input logic        tim_mpc_rd_ready,
    input logic        tim_mpc_wr_ready,
    input logic        dfi_acc_valid,
    input logic        dfi_train_rd_valid,
    input logic        phy_wl_valid,
    input logic        drift_base_fail,
    input logic [ 3:0] cfg_patterns,
    input logic [97:0] cfg_all,
    input logic        dqt_cmd_valid,
    input logic [ 3:0] dqt_cmd,
    input logic        dqt_cmd_rank,
    input logic [ 3:0] dqt_cmd_mrf,
    input logic [ 7:0] dqt_cmd_mrv,
    input logic        dqt_pullin_req,
    input logic        dqt_lane_valid,
    input logic [11:0] dqt_lane_wl_delay,
    input logic [11:0] dqt_lane_wr_delay,
    input logic [11:0] dqt_lane_rd_delay,
    input logic [13:0] dqt_lane_rd_vref,
    input logic        phy_wl_pulse,
    input logic        dqt_osc_req,
    input logic        dqt_rank_done,
    input logic        dqt_rank_fail,
    input logic        dqt_attempt_fail,
    input logic [ 1:0] dqt_fail_step,
    input logic        dqt_fail_lane,
    input logic [72:0] dqt_results
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // ===========================================================================
  // Command decode
  // ===========================================================================
  localparam logic [3:0] CMD_MRW = 4'd8;
  localparam logic [3:0] CMD_MPC = 4'd14;
  localparam logic [3:0] MRF_VREF_DQ = 4'd4;
  localparam logic [3:0] MRF_WR_LEV = 4'd9;
  localparam logic [3:0] MRF_RD_PAT_A = 4'd10;
  localparam logic [3:0] MRF_RD_PAT_B = 4'd11;
  localparam logic [3:0] MPC_RDDQ_CAL = 4'd0;
  localparam logic [3:0] MPC_WR_FIFO = 4'd1;
  localparam logic [3:0] MPC_RD_FIFO = 4'd2;

  logic mrw;
  logic lev_enter;
  logic lev_exit;
  logic rd_mpc;
  logic wr_mpc;
  logic acc;

  assign mrw = dqt_cmd_valid && (dqt_cmd == CMD_MRW);
  assign lev_enter = mrw && (dqt_cmd_mrf == MRF_WR_LEV) && (dqt_cmd_mrv == 8'd1);
  assign lev_exit = mrw && (dqt_cmd_mrf == MRF_WR_LEV) && (dqt_cmd_mrv == 8'd0);
  assign rd_mpc    = dqt_cmd_valid && (dqt_cmd == CMD_MPC) &&
      ((dqt_cmd_mrf == MPC_RDDQ_CAL) || (dqt_cmd_mrf == MPC_RD_FIFO));
  assign wr_mpc = dqt_cmd_valid && (dqt_cmd == CMD_MPC) && (dqt_cmd_mrf == MPC_WR_FIFO);
  assign acc = dfi_acc_valid || dqt_cmd_valid;

  logic mr_ready;

  assign mr_ready = tim_mr_ready[fsw_dqt_rank];

  // ===========================================================================
  // History
  // ===========================================================================
  logic       lev_q;
  logic       entered_q;
  logic       exited_q;
  logic       pair_q;
  logic [3:0] point_q;
  int         beats_q;
  int         pulses_q;
  logic [2:0] acc_q;
  logic       pending_q;
  logic       margin_q;

  // A new training or a fall of the run drops the point in progress.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_q     <= 1'b0;
      entered_q <= 1'b0;
      exited_q  <= 1'b0;
      pair_q    <= 1'b0;
      point_q   <= '0;
      beats_q   <= 0;
      pulses_q  <= 0;
      acc_q     <= '0;
      pending_q <= 1'b0;
      margin_q  <= 1'b0;
    end else begin
      acc_q     <= {acc_q[1:0], acc};
      pending_q <= ref_pending;
      margin_q  <= ref_margin_ok;
      if (lev_enter) lev_q <= 1'b1;
      else if (lev_exit) lev_q <= 1'b0;
      if (fsw_dqt_start || dqt_attempt_fail) begin
        entered_q <= 1'b0;
        exited_q  <= 1'b0;
      end else begin
        if (lev_enter) entered_q <= 1'b1;
        if (lev_exit) exited_q <= 1'b1;
      end
      if (fsw_dqt_start || !fsw_dqt_run) begin
        pair_q  <= 1'b0;
        point_q <= '0;
      end else begin
        if (wr_mpc) pair_q <= 1'b1;
        else if (rd_mpc) pair_q <= 1'b0;
        if (rd_mpc) point_q <= (point_q + 4'd1 >= cfg_patterns) ? 4'd0 : point_q + 4'd1;
      end
      beats_q  <= beats_q + (rd_mpc ? 4 : 0) - int'(dfi_train_rd_valid);
      pulses_q <= pulses_q + int'(phy_wl_pulse) - int'(phy_wl_valid);
    end
  end

  // ===========================================================================
  // Command rules
  // ===========================================================================
  // The command and pulse registers are loaded only while the run is high.
  a_cmd_with_run :
  assert property (@(posedge clk) disable iff (!armed) dqt_cmd_valid |-> fsw_dqt_run && $past(
      fsw_dqt_run
  ));

  a_pulse_with_run :
  assert property (@(posedge clk) disable iff (!armed) phy_wl_pulse |-> fsw_dqt_run && $past(
      fsw_dqt_run
  ));

  a_cmd_kind :
  assert property (@(posedge clk) disable iff (!armed) dqt_cmd_valid |->
      (dqt_cmd == CMD_MRW && (dqt_cmd_mrf == MRF_VREF_DQ || dqt_cmd_mrf == MRF_WR_LEV ||
      dqt_cmd_mrf == MRF_RD_PAT_A || dqt_cmd_mrf == MRF_RD_PAT_B)) ||
      (dqt_cmd == CMD_MPC && (dqt_cmd_mrf == MPC_RDDQ_CAL || dqt_cmd_mrf == MPC_WR_FIFO ||
      dqt_cmd_mrf == MPC_RD_FIFO)));

  a_cmd_rank :
  assert property (@(posedge clk) disable iff (!armed)
      dqt_cmd_valid && !lev_exit |-> dqt_cmd_rank == fsw_dqt_rank);

  a_cmd_spacing :
  assert property (@(posedge clk) disable iff (!armed) dqt_cmd_valid |-> acc_q == 3'b000);

  a_mr_permit :
  assert property (@(posedge clk) disable iff (!armed) mrw |-> $past(mr_ready));

  a_rd_permit :
  assert property (@(posedge clk) disable iff (!armed) rd_mpc |-> $past(tim_mpc_rd_ready));

  a_wr_permit :
  assert property (@(posedge clk) disable iff (!armed) wr_mpc |-> $past(tim_mpc_wr_ready));

  // Only a leveling exit decided with the margin out goes ahead of refresh.
  a_cmd_after_refresh :
  assert property (@(posedge clk) disable iff (!armed)
      dqt_cmd_valid && pending_q |-> lev_exit && !margin_q);

  // ===========================================================================
  // Write leveling
  // ===========================================================================
  a_lev_exit_only :
  assert property (@(posedge clk) disable iff (!armed) dqt_cmd_valid && lev_q |-> lev_exit);

  a_lev_enter_once :
  assert property (@(posedge clk) disable iff (!armed) lev_enter |-> !lev_q && beats_q == 0);

  a_lev_pulse :
  assert property (@(posedge clk) disable iff (!armed) phy_wl_pulse |-> lev_q && dqt_lane_valid);

  a_lev_exit_idle :
  assert property (@(posedge clk) disable iff (!armed) lev_exit |-> pulses_q == 0);

  a_lev_lanes_together :
  assert property (@(posedge clk) disable iff (!armed)
      phy_wl_pulse |-> dqt_lane_wl_delay[5:0] == dqt_lane_wl_delay[11:6]);

  // ===========================================================================
  // Lane fields
  // ===========================================================================
  // Settings move only between points, with nothing of the point in flight.
  a_lane_static :
  assert property (@(posedge clk) disable iff (!armed) dqt_lane_valid && $past(
      dqt_lane_valid
  ) && !$stable(
      {dqt_lane_wr_delay, dqt_lane_rd_delay, dqt_lane_rd_vref}
  ) |-> $past(
      beats_q == 0 && point_q == 0 && !pair_q
  ));

  a_lane_wl_static :
  assert property (@(posedge clk) disable iff (!armed) dqt_lane_valid && $past(
      dqt_lane_valid
  ) && !$stable(
      dqt_lane_wl_delay
  ) |-> $past(
      pulses_q == 0
  ));

  a_read_pair :
  assert property (@(posedge clk) disable iff (!armed)
      dqt_cmd_valid && dqt_cmd == CMD_MPC && dqt_cmd_mrf == MPC_RD_FIFO |-> pair_q);

  a_write_pair :
  assert property (@(posedge clk) disable iff (!armed) wr_mpc |-> !pair_q);

  // ===========================================================================
  // Results
  // ===========================================================================
  a_fail_with_done :
  assert property (@(posedge clk) disable iff (!armed) dqt_rank_fail |-> dqt_rank_done);

  a_done_held :
  assert property (@(posedge clk) disable iff (!armed) $past(
      dqt_rank_done
  ) && !$past(
      fsw_dqt_start
  ) |-> dqt_rank_done);

  a_results_stable :
  assert property (@(posedge clk) disable iff (!armed) dqt_rank_done && $past(
      dqt_rank_done
  ) && !$past(
      fsw_dqt_start
  ) |-> $stable(
      {dqt_rank_fail, dqt_fail_step, dqt_fail_lane, dqt_results}
  ));

  // Step 0 is logged only for a baseline the tracker gave up
  logic base_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_fail_q <= 1'b0;
    end else if (fsw_dqt_start || dqt_attempt_fail) begin
      base_fail_q <= 1'b0;
    end else if (drift_base_fail) begin
      base_fail_q <= 1'b1;
    end
  end

  a_attempt_pulse :
  assert property (@(posedge clk) disable iff (!armed) dqt_attempt_fail |-> !$past(
      dqt_attempt_fail
  ) && (dqt_fail_step != 2'd0 || base_fail_q));

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!armed) dqt_rank_done && $past(
      dqt_rank_done
  ) |-> !dqt_cmd_valid && !phy_wl_pulse && !dqt_osc_req && !lev_q);

  a_osc_idle :
  assert property (@(posedge clk) disable iff (!armed) dqt_osc_req |-> !lev_q && beats_q == 0);

  // Settings of the last start, held for the whole training
  logic        started_q;
  logic [97:0] cfg_start_q;
  logic [97:0] cfg_now;

  assign cfg_now = cfg_all;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      cfg_start_q <= '0;
    end else if (fsw_dqt_start) begin
      started_q   <= 1'b1;
      cfg_start_q <= cfg_now;
    end
  end

  a_cfg_held :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_dqt_run && started_q && !dqt_rank_done |-> cfg_now == cfg_start_q);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        dqt_cmd_valid,
        dqt_pullin_req,
        dqt_lane_valid,
        phy_wl_pulse,
        dqt_osc_req,
        dqt_rank_done,
        dqt_rank_fail,
        dqt_attempt_fail
      }
  ));

  // ===========================================================================
  // Cover points
  // ===========================================================================
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= dqt_rank_done;
    end
  end

  c_leveling_exit :
  cover property (@(posedge clk) disable iff (!armed) lev_exit && !exited_q);

  c_session_cut :
  cover property (@(posedge clk) disable iff (!armed) lev_enter && exited_q);

  c_read_eye :
  cover property (@(posedge clk) disable iff (!armed) rd_mpc && dqt_cmd_mrf == MPC_RDDQ_CAL);

  c_write_eye :
  cover property (@(posedge clk) disable iff (!armed) rd_mpc && dqt_cmd_mrf == MPC_RD_FIFO);

  c_baseline :
  cover property (@(posedge clk) disable iff (!armed) dqt_osc_req);

  c_point_cut :
  cover property (@(posedge clk) disable iff (!armed) !fsw_dqt_run && $past(
      fsw_dqt_run
  ) && (point_q != 0 || pair_q));

  c_rank_pass :
  cover property (@(posedge clk) disable iff (!armed) dqt_rank_done && !done_q && !dqt_rank_fail);

  c_retry :
  cover property (@(posedge clk) disable iff (!armed) dqt_attempt_fail && !dqt_rank_done);

  c_fail_leveling :
  cover property (@(posedge clk) disable iff (!armed)
      dqt_rank_fail && !done_q && dqt_fail_step == 2'd1);

  c_fail_read :
  cover property (@(posedge clk) disable iff (!armed)
      dqt_rank_fail && !done_q && dqt_fail_step == 2'd2);

  c_fail_write :
  cover property (@(posedge clk) disable iff (!armed)
      dqt_rank_fail && !done_q && dqt_fail_step == 2'd3);

endmodule

bind pdm_dqtrain pdm_dqtrain_checker u_pdm_dqtrain_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fsw_dqt_start(fsw_dqt_start),
    .fsw_dqt_rank(fsw_dqt_rank),
    .fsw_dqt_run(fsw_dqt_run),
    .ref_pending(ref_pending),
    .ref_margin_ok(ref_margin_ok),
    .tim_mr_ready(tim_mr_ready),
    .tim_mpc_rd_ready(tim_mpc_rd_ready),
    .tim_mpc_wr_ready(tim_mpc_wr_ready),
    .dfi_acc_valid(dfi_acc_valid),
    .dfi_train_rd_valid(dfi_train_rd_valid),
    .phy_wl_valid(phy_wl_valid),
    .drift_base_fail(drift_base_fail),
    .cfg_patterns(cfg_patterns),
    .cfg_all({
      cfg_lev_samples,
      cfg_lev_run,
      cfg_lev_settle,
      cfg_delay_settle,
      cfg_vref_settle,
      cfg_rd_vref_min,
      cfg_rd_vref_max,
      cfg_rd_vref_step,
      cfg_tap_step,
      cfg_min_width,
      cfg_wr_vref_min,
      cfg_wr_vref_max,
      cfg_wr_vref_step,
      cfg_patterns,
      cfg_rd_pat_a,
      cfg_rd_pat_b
    }),
    .dqt_cmd_valid(dqt_cmd_valid),
    .dqt_cmd(dqt_cmd),
    .dqt_cmd_rank(dqt_cmd_rank),
    .dqt_cmd_mrf(dqt_cmd_mrf),
    .dqt_cmd_mrv(dqt_cmd_mrv),
    .dqt_pullin_req(dqt_pullin_req),
    .dqt_lane_valid(dqt_lane_valid),
    .dqt_lane_wl_delay(dqt_lane_wl_delay),
    .dqt_lane_wr_delay(dqt_lane_wr_delay),
    .dqt_lane_rd_delay(dqt_lane_rd_delay),
    .dqt_lane_rd_vref(dqt_lane_rd_vref),
    .phy_wl_pulse(phy_wl_pulse),
    .dqt_osc_req(dqt_osc_req),
    .dqt_rank_done(dqt_rank_done),
    .dqt_rank_fail(dqt_rank_fail),
    .dqt_attempt_fail(dqt_attempt_fail),
    .dqt_fail_step(dqt_fail_step),
    .dqt_fail_lane(dqt_fail_lane),
    .dqt_results({
      dqt_res_base, dqt_res_vref_dq, dqt_res_rd_vref, dqt_res_rd, dqt_res_wr, dqt_res_wl
    })
);
