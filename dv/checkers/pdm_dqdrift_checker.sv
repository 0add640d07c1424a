// =============================================================================
// pdm_dqdrift_checker.sv : drift tracker command and window assertions
// =============================================================================

module pdm_dqdrift_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fsw_traffic_en,
    input logic        fsw_tim_load,
    input logic        cfg_drift_en,
    input logic        cfg_two_ranks,
    input logic [15:0] cfg_run,
    input logic [ 7:0] cfg_tmrw,
    input logic        dqt_osc_req,
    input logic [ 1:0] tim_osc_ready,
    input logic [ 1:0] tim_mrr_ready,
    input logic        dfi_drift_accept,
    input logic        dfi_upd_done,
    input logic        drift_cmd_valid,
    input logic [ 3:0] drift_cmd,
    input logic        drift_cmd_rank,
    input logic [ 3:0] drift_cmd_mrf,
    input logic        drift_upd_req,
    input logic        drift_upd_rank,
    input logic [11:0] drift_upd_delay,
    input logic [ 1:0] drift_measured,
    input logic        meas_train
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Commands
  // ===========================================================================
  a_accept_presented :
  assert property (@(posedge clk) disable iff (!armed) dfi_drift_accept |-> drift_cmd_valid);

  a_cmd_kind :
  assert property (@(posedge clk) disable iff (!armed)
      drift_cmd_valid |-> ((drift_cmd == PDM_CMD_MPC) &&
      ((drift_cmd_mrf == PDM_MPC_OSC_START) || (drift_cmd_mrf == PDM_MPC_OSC_STOP))) ||
      ((drift_cmd == PDM_CMD_MRR) &&
      ((drift_cmd_mrf == PDM_MRF_OSC_LO) || (drift_cmd_mrf == PDM_MRF_OSC_HI))));

  a_cmd_rank_used :
  assert property (@(posedge clk) disable iff (!armed)
      drift_cmd_valid && !meas_train |-> cfg_two_ranks || !drift_cmd_rank);

  // A command presented in cycle c rests on the permits of cycle c-2
  logic [1:0] osc_ready_q1;
  logic [1:0] osc_ready_q2;
  logic [1:0] mrr_ready_q1;
  logic [1:0] mrr_ready_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osc_ready_q1 <= '0;
      osc_ready_q2 <= '0;
      mrr_ready_q1 <= '0;
      mrr_ready_q2 <= '0;
    end else begin
      osc_ready_q1 <= tim_osc_ready;
      osc_ready_q2 <= osc_ready_q1;
      mrr_ready_q1 <= tim_mrr_ready;
      mrr_ready_q2 <= mrr_ready_q1;
    end
  end

  a_cmd_permit :
  assert property (@(posedge clk) disable iff (!armed)
      drift_cmd_valid |-> ((drift_cmd == PDM_CMD_MRR) ? mrr_ready_q2[drift_cmd_rank] :
      osc_ready_q2[drift_cmd_rank]));

  a_cmd_off_with_traffic :
  assert property (@(posedge clk) disable iff (!armed)
      drift_cmd_valid && !meas_train |-> fsw_traffic_en);

  // Oscillator runs
  // Each run is the largest of RUN, four and the tMRW of the last timing load
  // at its OSC_START. A stop never comes before the run is over, and only a
  // run stopped exactly on time is read.
  logic [ 7:0] tmrw_loaded;
  logic [16:0] run_since   [2];
  logic [16:0] run_exact   [2];
  logic [ 1:0] run_on_time;
  logic [16:0] run_start;
  logic        acc_start;
  logic        acc_stop;
  logic        acc_mrr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tmrw_loaded <= 8'hFF;
    else if (fsw_tim_load) tmrw_loaded <= cfg_tmrw;
  end

  always_comb begin
    run_start = 17'd4;
    if (tmrw_loaded > 8'd4) run_start = {9'd0, tmrw_loaded};
    if ({1'b0, cfg_run} > run_start) run_start = {1'b0, cfg_run};
  end
  assign acc_start = dfi_drift_accept && (drift_cmd == PDM_CMD_MPC) &&
      (drift_cmd_mrf == PDM_MPC_OSC_START);
  assign acc_stop = dfi_drift_accept && (drift_cmd == PDM_CMD_MPC) &&
      (drift_cmd_mrf == PDM_MPC_OSC_STOP);
  assign acc_mrr = dfi_drift_accept && (drift_cmd == PDM_CMD_MRR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_since   <= '{default: '1};
      run_exact   <= '{default: '1};
      run_on_time <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (acc_start && (drift_cmd_rank == r[0])) begin
          run_since[r]   <= 17'd1;
          run_exact[r]   <= run_start;
          run_on_time[r] <= 1'b0;
        end else begin
          if (run_since[r] != '1) run_since[r] <= run_since[r] + 17'd1;
          if (acc_stop && (drift_cmd_rank == r[0])) begin
            run_on_time[r] <= (run_since[r] == run_exact[r]);
          end
        end
      end
    end
  end

  a_stop_not_early :
  assert property (@(posedge clk) disable iff (!armed || fsw_tim_load)
      acc_stop |-> run_since[drift_cmd_rank] >= run_exact[drift_cmd_rank]);

  a_read_on_time :
  assert property (@(posedge clk) disable iff (!armed) acc_mrr |-> run_on_time[drift_cmd_rank]);

  // After four periodic runs in a row stopped late, the rank is started again
  // only as measured, so its WRs are no longer held. A traffic stop may drop
  // the last of them uncounted, so it starts the count again.
  logic [2:0] late_row[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_row <= '{default: '0};
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (fsw_tim_load || (!fsw_traffic_en && !meas_train)) begin
          late_row[r] <= '0;
        end else if (acc_stop && !meas_train && (drift_cmd_rank == r[0])) begin
          if (run_since[r] == run_exact[r]) late_row[r] <= '0;
          else if (late_row[r] != 3'd4) late_row[r] <= late_row[r] + 3'd1;
        end
      end
    end
  end

  a_late_runs_bounded :
  assert property (@(posedge clk) disable iff (!armed)
      acc_start && !meas_train && (late_row[drift_cmd_rank] == 3'd4) |->
      drift_measured[drift_cmd_rank]);

  // A baseline request runs its rank at most four times
  logic [2:0] base_late_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_late_row <= '0;
    end else if (fsw_tim_load || dqt_osc_req) begin
      base_late_row <= '0;
    end else if (acc_stop && meas_train) begin
      if (run_since[drift_cmd_rank] == run_exact[drift_cmd_rank]) base_late_row <= '0;
      else if (base_late_row != 3'd4) base_late_row <= base_late_row + 3'd1;
    end
  end

  a_base_late_bounded :
  assert property (@(posedge clk) disable iff (!armed)
      acc_start && meas_train |-> base_late_row != 3'd4);

  // WR hold after a load
  // A rank's WRs are held from a load with tracking on until one measurement
  // has set its correction. While the hold is up the rank is run at most four
  // times, and a run stopped on time is its last. A traffic stop drops the run
  // in progress, so it starts the count again.
  localparam int HOLD_RUNS = 4;

  logic       meas_armed_q;
  logic [1:0] meas_hold;
  logic [2:0] hold_runs    [2];
  logic [1:0] hold_read;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      meas_hold[r] = meas_armed_q && cfg_drift_en && !drift_measured[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_armed_q <= 1'b0;
      hold_runs    <= '{default: '0};
      hold_read    <= '0;
    end else begin
      if (fsw_tim_load) meas_armed_q <= cfg_drift_en;
      for (int r = 0; r < 2; r++) begin
        if (fsw_tim_load || (!fsw_traffic_en && !meas_train)) begin
          hold_runs[r] <= '0;
          hold_read[r] <= 1'b0;
        end else if (!meas_train && meas_hold[r] && (drift_cmd_rank == r[0])) begin
          if (acc_start && (hold_runs[r] != '1)) hold_runs[r] <= hold_runs[r] + 3'd1;
          if (acc_stop && (run_since[r] == run_exact[r])) hold_read[r] <= 1'b1;
        end
      end
    end
  end

  a_hold_runs_bounded :
  assert property (@(posedge clk) disable iff (!armed)
      acc_start && !meas_train && meas_hold[drift_cmd_rank] |->
      (32'(hold_runs[drift_cmd_rank]) < HOLD_RUNS));

  a_hold_ends_on_time :
  assert property (@(posedge clk) disable iff (!armed)
      acc_start && !meas_train && meas_hold[drift_cmd_rank] |-> !hold_read[drift_cmd_rank]);

  // ===========================================================================
  // Update window
  // ===========================================================================
  a_upd_held :
  assert property (@(posedge clk) disable iff (!armed)
      drift_upd_req && !dfi_upd_done && !fsw_tim_load |=> drift_upd_req &&
      $stable(
      drift_upd_rank
  ) && $stable(
      drift_upd_delay
  ));

  a_upd_ends_at_done :
  assert property (@(posedge clk) disable iff (!armed) dfi_upd_done |=> !drift_upd_req);

  a_upd_measured :
  assert property (@(posedge clk) disable iff (!armed)
      drift_upd_req |-> drift_measured[drift_upd_rank]);

  a_measured_clear_at_load :
  assert property (@(posedge clk) disable iff (!armed) fsw_tim_load |=> drift_measured == 2'b00);

  // Environment: done answers a window
  a_done_in_window :
  assert property (@(posedge clk) disable iff (!armed) dfi_upd_done |-> drift_upd_req);

endmodule

bind pdm_dqdrift pdm_dqdrift_checker u_pdm_dqdrift_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fsw_traffic_en  (fsw_traffic_en),
    .fsw_tim_load    (fsw_tim_load),
    .cfg_drift_en    (cfg_drift_en),
    .cfg_two_ranks   (cfg_two_ranks),
    .cfg_run         (cfg_run),
    .cfg_tmrw        (cfg_tmrw),
    .dqt_osc_req     (dqt_osc_req),
    .tim_osc_ready   (tim_osc_ready),
    .tim_mrr_ready   (tim_mrr_ready),
    .dfi_drift_accept(dfi_drift_accept),
    .dfi_upd_done    (dfi_upd_done),
    .drift_cmd_valid (drift_cmd_valid),
    .drift_cmd       (drift_cmd),
    .drift_cmd_rank  (drift_cmd_rank),
    .drift_cmd_mrf   (drift_cmd_mrf),
    .drift_upd_req   (drift_upd_req),
    .drift_upd_rank  (drift_upd_rank),
    .drift_upd_delay (drift_upd_delay),
    .drift_measured  (drift_measured),
    .meas_train      (meas_train_q)
);
