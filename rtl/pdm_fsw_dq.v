// =============================================================================
// pdm_fsw_dq.v : DQ training record, rank walk and drift watch
// =============================================================================

module pdm_fsw_dq (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       cfg_dqt_en,
    input  wire       cfg_drift_en,
    input  wire       cfg_two_ranks,
    input  wire [3:0] cfg_dqt_valid,
    input  wire [3:0] cfg_dqt_stale,
    input  wire [4:0] fsw_state,
    input  wire [1:0] fsw_run_sp,
    input  wire       fsw_init_go,
    input  wire       fsw_tim_load,
    input  wire       fsw_switch_go,
    input  wire [1:0] fsw_switch_sp,
    input  wire       fsw_switch_end,
    input  wire       fsw_retrain_open,
    input  wire       fsw_aborting,
    input  wire       regs_dqt_retrain,
    input  wire [1:0] chan_dqt_rank_done,
    input  wire [1:0] chan_dqt_rank_fail,
    input  wire [1:0] chan_dqt_attempt_fail,
    input  wire [3:0] chan_dqt_fail_step,
    input  wire [1:0] chan_dqt_fail_lane,
    input  wire [3:0] chan_drift_measured,
    input  wire [1:0] chan_drift_limit,
    output wire       dq_switch_todo,
    output wire       dq_meas_wait,
    output wire       dq_retrain_go,
    output wire       dq_retraining,
    output wire       dq_at_init,
    output wire       dq_pass,
    output wire       dq_fail,
    output reg        fsw_dqt_start,
    output wire       fsw_dqt_rank,
    output wire       fsw_dqt_run,
    output wire       fsw_dqt_busy,
    output reg        fsw_dqt_hold,
    output reg        fsw_dqt_commit,
    output reg        fsw_dqt_stale,
    output reg  [3:0] fsw_dqt_unusable,
    output wire [1:0] fsw_dqt_sp,
    output wire       fsw_init_hold,
    output wire       fsw_init_fail,
    output reg        fsw_irq_dqt_fail,
    output reg        fsw_dqt_fail_valid,
    output reg  [1:0] fsw_dqt_fail_sp,
    output reg        fsw_dqt_fail_chan,
    output reg        fsw_dqt_fail_rank,
    output reg  [1:0] fsw_dqt_fail_step,
    output reg        fsw_dqt_fail_lane,
    output reg        fsw_dqt_fail_retry
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_fsw_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The done and fail levels of the trainers fall one cycle after the start,
  // and the copy taken here adds one more.
  localparam integer GUARD_W = 2;
  localparam [GUARD_W-1:0] GUARD_CYCLES = 2'd3;

  // ===========================================================================
  // Training record
  // ===========================================================================
  reg switch_todo_q;
  reg retrain_q;
  reg init_q;
  reg init_fail_q;
  reg drift_watch_q;
  reg drift_retrain_q;
  reg rank_q;
  reg [GUARD_W-1:0] guard_q;
  reg [1:0] done_q;
  reg [1:0] fail_q;
  reg dq_busy_q;
  reg train_q;
  reg end_q;
  reg quiet_q;

  wire in_train = (fsw_state == FSW_DQ_TRAIN);

  // DQT_EN is read with the RETRAIN pulse, which comes with the stored write
  wire dq_retrain_asked = regs_dqt_retrain && cfg_dqt_en;

  // Paydown and refresh quiet wait that end a training
  wire in_quiet = ((fsw_state == FSW_SW_PULLIN) || (fsw_state == FSW_SW_QUIET)) &&
      (end_q || quiet_q);
  wire in_dq = (fsw_state == FSW_DQ_WRITE) || in_train || (fsw_state == FSW_DQ_VREF);
  wire dq_enter = (fsw_state == FSW_DQ_WRITE) && !dq_busy_q;
  wire both_done = in_train && train_q && (guard_q == {GUARD_W{1'b0}}) && (&done_q) &&
      !fsw_dqt_start;
  wire rank_fail = |fail_q;
  wire more_ranks = cfg_two_ranks && !rank_q;
  wire next_rank = both_done && !rank_fail && more_ranks;

  assign dq_pass = both_done && !rank_fail && !more_ranks;
  assign dq_fail = both_done && rank_fail;

  // Every rank in use measured on both channels
  wire [PDM_NUM_RANKS-1:0] ranks_used = {cfg_two_ranks, 1'b1};
  wire measured = &((chan_drift_measured[1:0] & chan_drift_measured[3:2]) | ~ranks_used);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_todo_q    <= 1'b0;
      retrain_q        <= 1'b0;
      init_q           <= 1'b0;
      init_fail_q      <= 1'b0;
      drift_watch_q    <= 1'b0;
      drift_retrain_q  <= 1'b0;
      rank_q           <= 1'b0;
      guard_q          <= {GUARD_W{1'b0}};
      done_q           <= 2'b00;
      fail_q           <= 2'b00;
      dq_busy_q        <= 1'b0;
      train_q          <= 1'b0;
      end_q            <= 1'b0;
      quiet_q          <= 1'b0;
      fsw_dqt_start    <= 1'b0;
      fsw_dqt_hold     <= 1'b0;
      fsw_dqt_commit   <= 1'b0;
      fsw_dqt_stale    <= 1'b0;
      fsw_dqt_unusable <= 4'd0;
    end else begin
      fsw_dqt_start    <= 1'b0;
      fsw_dqt_hold     <= 1'b0;
      fsw_dqt_commit   <= 1'b0;
      fsw_dqt_stale    <= 1'b0;
      fsw_dqt_unusable <= 4'd0;
      done_q           <= chan_dqt_rank_done;
      fail_q           <= chan_dqt_rank_fail;
      dq_busy_q        <= (fsw_state == FSW_DQ_WRITE) || in_train;
      train_q          <= in_train;
      end_q            <= in_dq;
      quiet_q          <= in_quiet;
      if (guard_q != {GUARD_W{1'b0}}) begin
        guard_q <= guard_q - 1'b1;
      end

      // Kind of training
      if (fsw_init_go) begin
        init_q      <= cfg_dqt_en;
        init_fail_q <= 1'b0;
        retrain_q   <= 1'b0;
      end

      // The abort flag of the last switch is still up in the cycle that
      // accepts the next one, so the accept takes precedence.
      if (fsw_switch_go) begin
        switch_todo_q <= cfg_dqt_en && (!cfg_dqt_valid[fsw_switch_sp] ||
                                        cfg_dqt_stale[fsw_switch_sp]);
        drift_watch_q <= 1'b0;
      end else if (fsw_aborting) begin
        switch_todo_q <= 1'b0;
      end
      if (dq_retrain_go) begin
        retrain_q <= 1'b1;
      end

      // Ranks in turn
      if (dq_enter) begin
        switch_todo_q <= 1'b0;
        rank_q        <= 1'b0;
      end
      if (in_train && !train_q) begin
        fsw_dqt_start <= 1'b1;
        guard_q       <= GUARD_CYCLES;
      end
      if (next_rank) begin
        rank_q        <= 1'b1;
        fsw_dqt_hold  <= 1'b1;
        fsw_dqt_start <= 1'b1;
        guard_q       <= GUARD_CYCLES;
      end

      // Outcome
      if (dq_pass) begin
        fsw_dqt_commit <= 1'b1;
      end
      if (dq_fail) begin
        fsw_dqt_stale <= retrain_q;
        if (!retrain_q && !init_q) begin
          fsw_dqt_unusable <= 4'b0001 << fsw_run_sp;
        end
        init_fail_q <= init_q;
        init_q      <= 1'b0;
      end
      if (fsw_state == FSW_SW_ON) begin
        init_q    <= 1'b0;
        retrain_q <= 1'b0;
      end

      // After a switch the first measurement of each rank decides whether the
      // set point is retrained.
      if (fsw_switch_end) begin
        drift_watch_q <= cfg_drift_en;
      end else if (dq_retrain_go || (drift_watch_q && measured)) begin
        drift_watch_q <= 1'b0;
      end
      // A switch accepted in the cycle the retraining would start leaves the
      // stale set point, so the retraining is dropped and STALE kept.
      if (fsw_switch_go || dq_retrain_go) begin
        drift_retrain_q <= 1'b0;
      end else if (drift_watch_q && cfg_dqt_en && (|chan_drift_limit)) begin
        drift_retrain_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Measurement hold
  // ===========================================================================
  // The lanes hold the WRs of a rank after a timing load with tracking on
  // until its first measurement. The lanes take the load a cycle later and
  // clear the measured bits a cycle after that, so the wait is read only in
  // steps that start at least three cycles after a load.
  reg meas_armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_armed_q <= 1'b0;
    end else if (fsw_tim_load) begin
      meas_armed_q <= cfg_drift_en;
    end
  end

  assign dq_meas_wait   = meas_armed_q && cfg_drift_en && !measured;

  assign dq_retrain_go  = fsw_retrain_open && (dq_retrain_asked || drift_retrain_q);
  assign dq_switch_todo = switch_todo_q;
  assign dq_retraining  = retrain_q;
  assign dq_at_init     = init_q;
  assign fsw_dqt_rank   = rank_q;
  assign fsw_dqt_run    = in_train;
  assign fsw_dqt_busy   = in_dq || in_quiet;
  assign fsw_dqt_sp     = fsw_run_sp;
  assign fsw_init_hold  = init_q || init_fail_q;
  assign fsw_init_fail  = init_fail_q;

  // ===========================================================================
  // Failure log
  // ===========================================================================
  // Each failed attempt is logged. When both channels fail in one cycle the
  // log names channel 0, and the interrupt covers both.
  wire log_chan = !chan_dqt_attempt_fail[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsw_irq_dqt_fail   <= 1'b0;
      fsw_dqt_fail_valid <= 1'b0;
      fsw_dqt_fail_sp    <= {PDM_SP_W{1'b0}};
      fsw_dqt_fail_chan  <= 1'b0;
      fsw_dqt_fail_rank  <= 1'b0;
      fsw_dqt_fail_step  <= 2'd0;
      fsw_dqt_fail_lane  <= 1'b0;
      fsw_dqt_fail_retry <= 1'b0;
    end else begin
      fsw_irq_dqt_fail   <= in_train && (|chan_dqt_attempt_fail);
      fsw_dqt_fail_valid <= in_train && (|chan_dqt_attempt_fail);
      fsw_dqt_fail_sp    <= fsw_run_sp;
      fsw_dqt_fail_chan  <= log_chan;
      fsw_dqt_fail_rank  <= rank_q;
      fsw_dqt_fail_step  <= chan_dqt_fail_step[2*log_chan+:2];
      fsw_dqt_fail_lane  <= chan_dqt_fail_lane[log_chan];
      fsw_dqt_fail_retry <= chan_dqt_rank_fail[log_chan];
    end
  end

endmodule
