// =============================================================================
// pdm_catrain_checker.sv : CA training engine assertions
// =============================================================================

module pdm_catrain_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       fsw_cat_start,
    input logic       fsw_cat_run,
    input logic       ref_margin_ok,
    input logic [6:0] cfg_vref_min,
    input logic [6:0] cfg_vref_max,
    input logic [3:0] cfg_vref_step,
    input logic [3:0] cfg_tap_step,
    input logic [5:0] cfg_min_width,
    input logic [7:0] cfg_vref_settle,
    input logic [7:0] cfg_delay_settle,
    input logic [3:0] cfg_patterns,
    input logic       cat_session_end,
    input logic       cat_rank_done,
    input logic       cat_rank_fail,
    input logic       cat_attempt_fail,
    input logic [5:0] cat_res_tap,
    input logic [6:0] cat_res_vref,
    input logic [5:0] cat_res_width,
    input logic       cat_delay_valid,
    input logic [5:0] cat_delay,
    input logic       phy_ca_valid,
    input logic [6:0] phy_ca_vref,
    input logic       phy_ca_sample_valid
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // ===========================================================================
  // History
  // ===========================================================================
  localparam int AGE_MAX = 1023;

  int         inflight_q;
  int         burst_q;
  int         tap_age_q;
  int         code_age_q;
  int         wake_age_q;
  logic       run_q;
  logic       delay_valid_q;
  logic [5:0] delay_q;
  logic [6:0] vref_q;
  logic       tap_change;
  logic       code_change;
  logic       run_rise;

  // The PHY delay also moves when cat_delay is first selected.
  assign tap_change  = (cat_delay != delay_q) || (cat_delay_valid && !delay_valid_q);
  assign code_change = (phy_ca_vref != vref_q);
  assign run_rise    = fsw_cat_run && !run_q;

  // The count is dropped while the run is low and at a new training, because
  // the samples of a point cut off by an abort may never return.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q    <= 0;
      burst_q       <= 0;
      tap_age_q     <= AGE_MAX;
      code_age_q    <= AGE_MAX;
      wake_age_q    <= AGE_MAX;
      run_q         <= 1'b0;
      delay_valid_q <= 1'b0;
      delay_q       <= '0;
      vref_q        <= '0;
    end else begin
      if (fsw_cat_start || !fsw_cat_run) begin
        inflight_q <= 0;
      end else if (inflight_q + int'(phy_ca_valid) > int'(phy_ca_sample_valid)) begin
        inflight_q <= inflight_q + int'(phy_ca_valid) - int'(phy_ca_sample_valid);
      end else begin
        inflight_q <= 0;
      end
      burst_q       <= phy_ca_valid ? burst_q + 1 : 0;
      tap_age_q     <= tap_change ? 1 : ((tap_age_q < AGE_MAX) ? tap_age_q + 1 : AGE_MAX);
      code_age_q    <= code_change ? 1 : ((code_age_q < AGE_MAX) ? code_age_q + 1 : AGE_MAX);
      wake_age_q    <= run_rise ? 1 : ((wake_age_q < AGE_MAX) ? wake_age_q + 1 : AGE_MAX);
      run_q         <= fsw_cat_run;
      delay_valid_q <= cat_delay_valid;
      delay_q       <= cat_delay;
      vref_q        <= phy_ca_vref;
    end
  end

  // Cycles since the value now on the port appeared
  int tap_age;
  int code_age;
  int wake_age;

  assign tap_age  = tap_change ? 0 : tap_age_q;
  assign code_age = code_change ? 0 : code_age_q;
  assign wake_age = run_rise ? 0 : wake_age_q;

  // ===========================================================================
  // Patterns
  // ===========================================================================
  // Registered outputs follow the run by one cycle.
  a_pattern_with_run :
  assert property (@(posedge clk) disable iff (!armed) phy_ca_valid |-> $past(fsw_cat_run));

  a_pattern_with_delay :
  assert property (@(posedge clk) disable iff (!armed) phy_ca_valid |-> cat_delay_valid);

  a_pattern_not_done :
  assert property (@(posedge clk) disable iff (!armed)
      phy_ca_valid |-> !cat_rank_done && !cat_session_end);

  a_pattern_code_range :
  assert property (@(posedge clk) disable iff (!armed)
      phy_ca_valid |-> (phy_ca_vref >= cfg_vref_min) && (phy_ca_vref <= cfg_vref_max));

  // The margin is sampled when the point starts, two cycles before its first
  // pattern reaches the port.
  a_point_margin :
  assert property (@(posedge clk) disable iff (!armed) phy_ca_valid && !$past(
      phy_ca_valid
  ) |-> $past(
      ref_margin_ok, 2
  ));

  // Back to back, PATTERNS of them, unless the run fell during the point
  a_point_length :
  assert property (@(posedge clk) disable iff (!armed) !phy_ca_valid && $past(
      phy_ca_valid
  ) && $past(
      fsw_cat_run
  ) |-> burst_q == int'(cfg_patterns));

  // ===========================================================================
  // Tap and code changes
  // ===========================================================================
  a_tap_change_idle :
  assert property (@(posedge clk) disable iff (!armed) cat_delay != delay_q |-> inflight_q == 0);

  a_code_change_idle :
  assert property (@(posedge clk) disable iff (!armed) code_change |-> inflight_q == 0);

  // Settle counted in whole cycles after the change
  a_delay_settle :
  assert property (@(posedge clk) disable iff (!armed)
      phy_ca_valid |-> tap_age > int'(cfg_delay_settle));

  a_vref_settle :
  assert property (@(posedge clk) disable iff (!armed)
      phy_ca_valid |-> code_age > int'(cfg_vref_settle));

  a_run_settle :
  assert property (@(posedge clk) disable iff (!armed)
      phy_ca_valid |-> wake_age > int'(cfg_vref_settle) + int'(cfg_delay_settle));

  // ===========================================================================
  // Session end
  // ===========================================================================
  a_session_end_idle :
  assert property (@(posedge clk) disable iff (!armed)
      cat_session_end |-> inflight_q == 0 && !phy_ca_valid);

  a_session_end_with_run :
  assert property (@(posedge clk) disable iff (!armed) cat_session_end |-> $past(fsw_cat_run));

  a_session_end_after_done :
  assert property (@(posedge clk) disable iff (!armed) $past(
      cat_rank_done
  ) && $past(
      fsw_cat_run
  ) && !$past(
      fsw_cat_start
  ) |-> cat_session_end);

  // ===========================================================================
  // Results
  // ===========================================================================
  a_fail_with_done :
  assert property (@(posedge clk) disable iff (!armed) cat_rank_fail |-> cat_rank_done);

  a_done_held :
  assert property (@(posedge clk) disable iff (!armed) $past(
      cat_rank_done
  ) && !$past(
      fsw_cat_start
  ) |-> cat_rank_done);

  a_results_stable :
  assert property (@(posedge clk) disable iff (!armed) cat_rank_done && $past(
      cat_rank_done
  ) && !$past(
      fsw_cat_start
  ) |-> $stable(
      cat_rank_fail
  ) && $stable(
      cat_res_tap
  ) && $stable(
      cat_res_vref
  ) && $stable(
      cat_res_width
  ));

  // ===========================================================================
  // Failed first attempt
  // ===========================================================================
  logic attempt_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_seen_q <= 1'b0;
    end else if (fsw_cat_start) begin
      attempt_seen_q <= 1'b0;
    end else if (cat_attempt_fail) begin
      attempt_seen_q <= 1'b1;
    end
  end

  a_attempt_once :
  assert property (@(posedge clk) disable iff (!armed) cat_attempt_fail |-> !attempt_seen_q);

  a_attempt_not_done :
  assert property (@(posedge clk) disable iff (!armed)
      cat_attempt_fail |-> !cat_rank_done && !phy_ca_valid && inflight_q == 0);

  a_fail_after_attempt :
  assert property (@(posedge clk) disable iff (!armed) cat_rank_fail |-> attempt_seen_q);

  // ===========================================================================
  // Sweep settings
  // ===========================================================================
  // Settings of the last start, checked in every session
  logic        started_q;
  logic [47:0] cfg_start_q;
  logic [47:0] cfg_now;

  assign cfg_now = {
    cfg_vref_min,
    cfg_vref_max,
    cfg_vref_step,
    cfg_tap_step,
    cfg_min_width,
    cfg_vref_settle,
    cfg_delay_settle,
    cfg_patterns
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      cfg_start_q <= '0;
    end else if (fsw_cat_start) begin
      started_q   <= 1'b1;
      cfg_start_q <= cfg_now;
    end
  end

  a_cfg_held :
  assert property (@(posedge clk) disable iff (!armed)
      fsw_cat_run && started_q |-> cfg_now == cfg_start_q);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        cat_session_end,
        cat_rank_done,
        cat_rank_fail,
        cat_attempt_fail,
        cat_delay_valid,
        phy_ca_valid
      }
  ));

endmodule

bind pdm_catrain pdm_catrain_checker u_pdm_catrain_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .fsw_cat_start      (fsw_cat_start),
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
    .phy_ca_vref        (phy_ca_vref),
    .phy_ca_sample_valid(phy_ca_sample_valid)
);
