// =============================================================================
// pdm_dqtrain_unit_top.sv : DQ training engine unit testbench top
// =============================================================================

module pdm_dqtrain_unit_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         fsw_dqt_start,
    input  logic         fsw_dqt_rank,
    input  logic         fsw_dqt_run,
    input  logic         ref_margin_ok,
    input  logic         ref_pullin_done,
    input  logic         ref_pending,
    input  logic [  1:0] tim_mr_ready,
    input  logic         tim_mpc_rd_ready,
    input  logic         tim_mpc_wr_ready,
    input  logic         dfi_acc_valid,
    input  logic         dfi_train_rd_valid,
    input  logic [127:0] dfi_train_rd_data,
    input  logic         phy_wl_valid,
    input  logic [  1:0] phy_wl_level,
    input  logic         drift_count_valid,
    input  logic [ 15:0] drift_count,
    input  logic         drift_base_fail,
    input  logic [  3:0] cfg_lev_samples,
    input  logic [  3:0] cfg_lev_run,
    input  logic [  7:0] cfg_lev_settle,
    input  logic [  7:0] cfg_delay_settle,
    input  logic [  7:0] cfg_vref_settle,
    input  logic [  6:0] cfg_rd_vref_min,
    input  logic [  6:0] cfg_rd_vref_max,
    input  logic [  3:0] cfg_rd_vref_step,
    input  logic [  3:0] cfg_tap_step,
    input  logic [  5:0] cfg_min_width,
    input  logic [  6:0] cfg_wr_vref_min,
    input  logic [  6:0] cfg_wr_vref_max,
    input  logic [  3:0] cfg_wr_vref_step,
    input  logic [  3:0] cfg_patterns,
    input  logic [  7:0] cfg_rd_pat_a,
    input  logic [  7:0] cfg_rd_pat_b,
    output logic [ 77:0] tb_obs,
    output logic [ 72:0] tb_res
);

  logic        dqt_cmd_valid;
  logic [ 3:0] dqt_cmd;
  logic        dqt_cmd_rank;
  logic [ 3:0] dqt_cmd_mrf;
  logic [ 7:0] dqt_cmd_mrv;
  logic        dqt_pullin_req;
  logic        dqt_lane_valid;
  logic [11:0] dqt_lane_wl_delay;
  logic [11:0] dqt_lane_wr_delay;
  logic [11:0] dqt_lane_rd_delay;
  logic [13:0] dqt_lane_rd_vref;
  logic        phy_wl_pulse;
  logic        dqt_osc_req;
  logic        dqt_rank_done;
  logic        dqt_rank_fail;
  logic        dqt_attempt_fail;
  logic [ 1:0] dqt_fail_step;
  logic        dqt_fail_lane;
  logic [11:0] dqt_res_wl;
  logic [11:0] dqt_res_wr;
  logic [11:0] dqt_res_rd;
  logic [13:0] dqt_res_rd_vref;
  logic [ 6:0] dqt_res_vref_dq;
  logic [15:0] dqt_res_base;

  pdm_dqtrain u_dqtrain (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsw_dqt_start     (fsw_dqt_start),
      .fsw_dqt_rank      (fsw_dqt_rank),
      .fsw_dqt_run       (fsw_dqt_run),
      .ref_margin_ok     (ref_margin_ok),
      .ref_pullin_done   (ref_pullin_done),
      .ref_pending       (ref_pending),
      .tim_mr_ready      (tim_mr_ready),
      .tim_mpc_rd_ready  (tim_mpc_rd_ready),
      .tim_mpc_wr_ready  (tim_mpc_wr_ready),
      .dfi_acc_valid     (dfi_acc_valid),
      .dfi_train_rd_valid(dfi_train_rd_valid),
      .dfi_train_rd_data (dfi_train_rd_data),
      .phy_wl_valid      (phy_wl_valid),
      .phy_wl_level      (phy_wl_level),
      .drift_count_valid (drift_count_valid),
      .drift_count       (drift_count),
      .drift_base_fail   (drift_base_fail),
      .cfg_lev_samples   (cfg_lev_samples),
      .cfg_lev_run       (cfg_lev_run),
      .cfg_lev_settle    (cfg_lev_settle),
      .cfg_delay_settle  (cfg_delay_settle),
      .cfg_vref_settle   (cfg_vref_settle),
      .cfg_rd_vref_min   (cfg_rd_vref_min),
      .cfg_rd_vref_max   (cfg_rd_vref_max),
      .cfg_rd_vref_step  (cfg_rd_vref_step),
      .cfg_tap_step      (cfg_tap_step),
      .cfg_min_width     (cfg_min_width),
      .cfg_wr_vref_min   (cfg_wr_vref_min),
      .cfg_wr_vref_max   (cfg_wr_vref_max),
      .cfg_wr_vref_step  (cfg_wr_vref_step),
      .cfg_patterns      (cfg_patterns),
      .cfg_rd_pat_a      (cfg_rd_pat_a),
      .cfg_rd_pat_b      (cfg_rd_pat_b),
      .dqt_cmd_valid     (dqt_cmd_valid),
      .dqt_cmd           (dqt_cmd),
      .dqt_cmd_rank      (dqt_cmd_rank),
      .dqt_cmd_mrf       (dqt_cmd_mrf),
      .dqt_cmd_mrv       (dqt_cmd_mrv),
      .dqt_pullin_req    (dqt_pullin_req),
      .dqt_lane_valid    (dqt_lane_valid),
      .dqt_lane_wl_delay (dqt_lane_wl_delay),
      .dqt_lane_wr_delay (dqt_lane_wr_delay),
      .dqt_lane_rd_delay (dqt_lane_rd_delay),
      .dqt_lane_rd_vref  (dqt_lane_rd_vref),
      .phy_wl_pulse      (phy_wl_pulse),
      .dqt_osc_req       (dqt_osc_req),
      .dqt_rank_done     (dqt_rank_done),
      .dqt_rank_fail     (dqt_rank_fail),
      .dqt_attempt_fail  (dqt_attempt_fail),
      .dqt_fail_step     (dqt_fail_step),
      .dqt_fail_lane     (dqt_fail_lane),
      .dqt_res_wl        (dqt_res_wl),
      .dqt_res_wr        (dqt_res_wr),
      .dqt_res_rd        (dqt_res_rd),
      .dqt_res_rd_vref   (dqt_res_rd_vref),
      .dqt_res_vref_dq   (dqt_res_vref_dq),
      .dqt_res_base      (dqt_res_base)
  );

  // One read per cycle for the testbench, commands and pulses low first
  assign tb_obs = {
    dqt_fail_lane,
    dqt_fail_step,
    dqt_attempt_fail,
    dqt_rank_fail,
    dqt_rank_done,
    dqt_osc_req,
    dqt_lane_rd_vref,
    dqt_lane_rd_delay,
    dqt_lane_wr_delay,
    dqt_lane_wl_delay,
    dqt_lane_valid,
    dqt_pullin_req,
    phy_wl_pulse,
    dqt_cmd_mrv,
    dqt_cmd_mrf,
    dqt_cmd_rank,
    dqt_cmd,
    dqt_cmd_valid
  };

  assign tb_res = {
    dqt_res_base, dqt_res_vref_dq, dqt_res_rd_vref, dqt_res_rd, dqt_res_wr, dqt_res_wl
  };

endmodule
