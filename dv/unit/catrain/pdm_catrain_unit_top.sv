// =============================================================================
// pdm_catrain_unit_top.sv : CA training engine unit testbench top
// =============================================================================

module pdm_catrain_unit_top (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        fsw_cat_start,
    input  logic        fsw_cat_rank,
    input  logic        fsw_cat_run,
    input  logic        ref_margin_ok,
    input  logic [ 6:0] cfg_vref_min,
    input  logic [ 6:0] cfg_vref_max,
    input  logic [ 3:0] cfg_vref_step,
    input  logic [ 3:0] cfg_tap_step,
    input  logic [ 5:0] cfg_min_width,
    input  logic [ 7:0] cfg_vref_settle,
    input  logic [ 7:0] cfg_delay_settle,
    input  logic [ 3:0] cfg_patterns,
    input  logic        phy_ca_sample_valid,
    input  logic [ 5:0] phy_ca_sample,
    output logic [44:0] tb_obs
);

  logic       cat_session_end;
  logic       cat_rank_done;
  logic       cat_rank_fail;
  logic       cat_attempt_fail;
  logic [5:0] cat_res_tap;
  logic [6:0] cat_res_vref;
  logic [5:0] cat_res_width;
  logic       cat_delay_valid;
  logic [5:0] cat_delay;
  logic       phy_ca_valid;
  logic       phy_ca_rank;
  logic [5:0] phy_ca_pattern;
  logic [6:0] phy_ca_vref;

  pdm_catrain u_catrain (
      .clk                (clk),
      .rst_n              (rst_n),
      .fsw_cat_start      (fsw_cat_start),
      .fsw_cat_rank       (fsw_cat_rank),
      .fsw_cat_run        (fsw_cat_run),
      .ref_margin_ok      (ref_margin_ok),
      .cfg_vref_min       (cfg_vref_min),
      .cfg_vref_max       (cfg_vref_max),
      .cfg_vref_step      (cfg_vref_step),
      .cfg_tap_step       (cfg_tap_step),
      .cfg_min_width      (cfg_min_width),
      .cfg_vref_settle    (cfg_vref_settle),
      .cfg_delay_settle   (cfg_delay_settle),
      .cfg_patterns       (cfg_patterns),
      .cat_session_end    (cat_session_end),
      .cat_rank_done      (cat_rank_done),
      .cat_rank_fail      (cat_rank_fail),
      .cat_attempt_fail   (cat_attempt_fail),
      .cat_res_tap        (cat_res_tap),
      .cat_res_vref       (cat_res_vref),
      .cat_res_width      (cat_res_width),
      .cat_delay_valid    (cat_delay_valid),
      .cat_delay          (cat_delay),
      .phy_ca_valid       (phy_ca_valid),
      .phy_ca_rank        (phy_ca_rank),
      .phy_ca_pattern     (phy_ca_pattern),
      .phy_ca_vref        (phy_ca_vref),
      .phy_ca_sample_valid(phy_ca_sample_valid),
      .phy_ca_sample      (phy_ca_sample)
  );

  // One read per cycle for the testbench
  assign tb_obs = {
    cat_attempt_fail,
    cat_session_end,
    cat_rank_done,
    cat_rank_fail,
    cat_res_tap,
    cat_res_vref,
    cat_res_width,
    cat_delay_valid,
    cat_delay,
    phy_ca_valid,
    phy_ca_rank,
    phy_ca_pattern,
    phy_ca_vref
  };

endmodule
