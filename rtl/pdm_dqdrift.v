// =============================================================================
// pdm_dqdrift.v : DQS oscillator drift tracker of one channel
// =============================================================================

module pdm_dqdrift (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_traffic_en,
    input  wire        fsw_tim_load,
    input  wire        cfg_drift_en,
    input  wire        cfg_two_ranks,
    input  wire [23:0] cfg_interval,
    input  wire [15:0] cfg_run,
    input  wire [ 7:0] cfg_tmrw,
    input  wire [ 7:0] cfg_tpc,
    input  wire [ 6:0] cfg_limit,
    input  wire [23:0] cfg_trained_wr,
    input  wire [31:0] cfg_baseline,
    input  wire        dqt_osc_req,
    input  wire        fsw_dqt_rank,
    input  wire [ 1:0] tim_osc_ready,
    input  wire [ 1:0] tim_mrr_ready,
    input  wire        dfi_acc_valid,
    input  wire [ 3:0] dfi_acc_cmd,
    input  wire        dfi_acc_rank,
    input  wire        dfi_drift_accept,
    input  wire        dfi_mrr_valid,
    input  wire        dfi_mrr_src,
    input  wire [ 7:0] dfi_mrr_value,
    input  wire        dfi_upd_done,
    output wire        drift_cmd_valid,
    output wire [ 3:0] drift_cmd,
    output wire        drift_cmd_rank,
    output wire [ 3:0] drift_cmd_mrf,
    output wire        drift_upd_req,
    output wire        drift_upd_rank,
    output wire [11:0] drift_upd_delay,
    output wire [ 1:0] drift_measured,
    output wire        drift_count_valid,
    output wire        drift_count_rank,
    output wire [15:0] drift_count,
    output wire [15:0] drift_corr,
    output wire        drift_limit,
    output wire        drift_base_fail
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes and states
  // ===========================================================================
  localparam integer RANK_DELAY_W = PDM_LANES * PDM_TAP_W;
  localparam integer DIFF_W = PDM_OSC_W + 1;
  localparam integer PROD_W = DIFF_W + PDM_TPC_W;
  localparam integer SHIFT_W = PROD_W - PDM_TPC_FRAC;
  localparam integer SUM_W = PDM_CORR_W + 1;
  localparam integer RUN_W = 16;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_START = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_NEXT = 3'd3;
  localparam [2:0] ST_LO = 3'd4;
  localparam [2:0] ST_HI = 3'd5;
  localparam [2:0] ST_WAIT = 3'd6;
  localparam [2:0] ST_CALC = 3'd7;

  localparam [PDM_INTERVAL_W-1:0] INTERVAL_ONE = {{(PDM_INTERVAL_W - 1) {1'b0}}, 1'b1};
  localparam [RUN_W-1:0] RUN_ONE = {{(RUN_W - 1) {1'b0}}, 1'b1};

  // A run is never shorter than four cycles or tMRW. OSC_STOP enters the issue
  // stages when three cycles of the run are left, so that with no conflict it
  // is accepted in the cycle the count reads one, and a count of zero at its
  // accept marks a late stop.
  localparam [RUN_W-1:0] RUN_MIN = 4;
  localparam [RUN_W-1:0] RUN_LEAD = 3;
  localparam [1:0] LATE_RETRIES = 2'd3;
  localparam [1:0] RESP_ONE = 2'd1;
  localparam signed [SHIFT_W-1:0] CORR_MAX = 127;
  localparam signed [SHIFT_W-1:0] CORR_MIN = -128;
  localparam signed [SUM_W-1:0] TAP_MAX = 63;

  // ===========================================================================
  // Measurement control
  // ===========================================================================
  reg  [              2:0] state_q;
  reg                      meas_rank_q;
  reg                      meas_train_q;
  reg                      start_rank_q;
  reg  [PDM_NUM_RANKS-1:0] batch_q;
  reg  [PDM_NUM_RANKS-1:0] started_q;
  reg  [PDM_NUM_RANKS-1:0] stopped_q;
  reg  [PDM_NUM_RANKS-1:0] late_q;
  reg  [PDM_NUM_RANKS-1:0] read_left_q;
  reg  [PDM_NUM_RANKS-1:0] due_q;
  reg                      train_pend_q;
  reg                      train_rank_q;
  reg                      train_req_q;
  wire                     train_req_rise;
  wire                     train_late;
  wire                     train_retry;
  wire                     train_give_up;
  wire                     running;
  wire                     meas_drop;
  wire                     meas_start_train;
  wire                     meas_start_due;
  wire [PDM_NUM_RANKS-1:0] due_batch;
  wire [PDM_NUM_RANKS-1:0] ranks_used;
  wire [PDM_NUM_RANKS-1:0] kept;
  wire                     runs_over;
  wire                     interval_due;
  wire                     cmd_accept;
  wire                     start_accept;
  wire                     stop_accept;
  wire                     stop_late;
  wire                     calc_done;
  wire                     resp_take;
  wire                     resp_hi_next;
  wire                     runs_periodic;
  wire                     runs_counted;
  wire [PDM_NUM_RANKS-1:0] late_retry;
  wire [PDM_NUM_RANKS-1:0] late_give_up;
  reg                      upd_req_q;

  assign ranks_used = {cfg_two_ranks, 1'b1};
  assign running = fsw_traffic_en && cfg_drift_en;

  // A traffic stop drops a periodic measurement before its correction is
  // taken. The trainer's own measurement runs with traffic stopped.
  assign meas_drop = !meas_train_q && !fsw_traffic_en && (state_q != ST_IDLE) &&
      !((state_q == ST_CALC) && calc_done);

  assign train_req_rise = dqt_osc_req && !train_req_q;
  assign meas_start_train = (state_q == ST_IDLE) && !upd_req_q && train_pend_q;
  assign due_batch = due_q & ranks_used;
  assign meas_start_due = (state_q == ST_IDLE) && !upd_req_q && !train_pend_q && running &&
      |due_batch;

  // Ranks whose run was stopped on time are read in rank order
  assign runs_over = (state_q == ST_RUN) && (stopped_q == batch_q);
  assign kept = batch_q & ~late_q;
  assign train_late = runs_over && meas_train_q && (kept == {PDM_NUM_RANKS{1'b0}});
  assign train_retry = train_late && (late_give_up == {PDM_NUM_RANKS{1'b0}});
  assign train_give_up = train_late && (late_give_up != {PDM_NUM_RANKS{1'b0}});
  assign runs_periodic = runs_over && !meas_train_q && !meas_drop;
  assign runs_counted = runs_over && !meas_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_req_q  <= 1'b0;
      train_pend_q <= 1'b0;
      train_rank_q <= 1'b0;
    end else begin
      train_req_q <= dqt_osc_req;
      if (train_req_rise && !train_pend_q) begin
        train_pend_q <= 1'b1;
        train_rank_q <= fsw_dqt_rank;
      end else if (meas_start_train) begin
        train_pend_q <= 1'b0;
      end else if (train_retry && !fsw_tim_load) begin
        train_pend_q <= 1'b1;
      end
    end
  end

  // Interval count
  reg  [PDM_INTERVAL_W-1:0] interval_q;
  wire [PDM_INTERVAL_W-1:0] interval_m1;

  assign interval_m1 = (cfg_interval == {PDM_INTERVAL_W{1'b0}}) ? {PDM_INTERVAL_W{1'b0}} :
      cfg_interval - INTERVAL_ONE;

  assign interval_due = running && !fsw_tim_load && (interval_q == {PDM_INTERVAL_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q <= {PDM_INTERVAL_W{1'b0}};
    end else if (fsw_tim_load || interval_due) begin
      interval_q <= interval_m1;
    end else if (running) begin
      interval_q <= interval_q - INTERVAL_ONE;
    end
  end

  // Late runs in a row. A rank whose stop came late is run again at once,
  // three times at most. After the fourth a periodic rank keeps its correction
  // and counts as measured until its next interval, so that a rank that cannot
  // be stopped on time holds its WRs for no more than four runs. A baseline
  // request counts from zero, and its fourth late run fails the training step.
  reg [2*PDM_NUM_RANKS-1:0] late_runs_q;

  genvar rank;
  generate
    for (rank = 0; rank < PDM_NUM_RANKS; rank = rank + 1) begin : g_late
      wire [1:0] runs;

      assign runs = late_runs_q[2*rank+:2];
      assign late_retry[rank] = runs_counted && late_q[rank] && (runs != LATE_RETRIES);
      assign late_give_up[rank] = runs_counted && late_q[rank] && (runs == LATE_RETRIES);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          late_runs_q[2*rank+:2] <= 2'd0;
        end else if (fsw_tim_load || late_give_up[rank] ||
                     (runs_counted && batch_q[rank] && !late_q[rank]) ||
                     (train_req_rise && !train_pend_q && (fsw_dqt_rank == rank))) begin
          late_runs_q[2*rank+:2] <= 2'd0;
        end else if (late_retry[rank]) begin
          late_runs_q[2*rank+:2] <= runs + 2'd1;
        end
      end
    end
  endgenerate

  // Ranks due, every rank at a load and at each interval
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= {PDM_NUM_RANKS{1'b0}};
    end else if (fsw_tim_load || interval_due) begin
      due_q <= ranks_used;
    end else if (meas_start_due) begin
      due_q <= due_q & ~due_batch;
    end else if (runs_periodic) begin
      due_q <= due_q | late_retry;
    end
  end

  // Oscillator runs, one count per rank
  reg  [PDM_NUM_RANKS*RUN_W-1:0] run_left_q;
  wire [              RUN_W-1:0] run_load;
  wire [              RUN_W-1:0] run_tmrw;
  reg  [              RUN_W-1:0] run_floor_q;
  wire [      PDM_NUM_RANKS-1:0] stop_want;
  reg                            cmd_rank_s2;

  // The floor takes tMRW at each timing load and resets to the largest
  // value, as the timing engine's copy does, so that a register write while
  // the set point runs cannot make the two differ.
  assign run_tmrw = {{(RUN_W - 8) {1'b0}}, cfg_tmrw};
  assign run_load = (cfg_run < run_floor_q) ? run_floor_q : cfg_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_floor_q <= {{(RUN_W - 8) {1'b0}}, 8'hFF};
    end else if (fsw_tim_load) begin
      run_floor_q <= (run_tmrw > RUN_MIN) ? run_tmrw : RUN_MIN;
    end
  end

  generate
    for (rank = 0; rank < PDM_NUM_RANKS; rank = rank + 1) begin : g_run
      wire [RUN_W-1:0] left;

      assign left = run_left_q[rank*RUN_W+:RUN_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run_left_q[rank*RUN_W+:RUN_W] <= {RUN_W{1'b0}};
        end else if (start_accept && (start_rank_q == rank)) begin
          run_left_q[rank*RUN_W+:RUN_W] <= run_load;
        end else if (left != {RUN_W{1'b0}}) begin
          run_left_q[rank*RUN_W+:RUN_W] <= left - RUN_ONE;
        end
      end

      assign stop_want[rank] = started_q[rank] && !stopped_q[rank] && (left <= RUN_LEAD);
    end
  endgenerate

  // Sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      meas_rank_q  <= 1'b0;
      meas_train_q <= 1'b0;
      start_rank_q <= 1'b0;
      batch_q      <= {PDM_NUM_RANKS{1'b0}};
      started_q    <= {PDM_NUM_RANKS{1'b0}};
      stopped_q    <= {PDM_NUM_RANKS{1'b0}};
      late_q       <= {PDM_NUM_RANKS{1'b0}};
      read_left_q  <= {PDM_NUM_RANKS{1'b0}};
    end else if (meas_drop || fsw_tim_load) begin
      state_q      <= ST_IDLE;
      meas_train_q <= 1'b0;
      batch_q      <= {PDM_NUM_RANKS{1'b0}};
      started_q    <= {PDM_NUM_RANKS{1'b0}};
      stopped_q    <= {PDM_NUM_RANKS{1'b0}};
      late_q       <= {PDM_NUM_RANKS{1'b0}};
      read_left_q  <= {PDM_NUM_RANKS{1'b0}};
    end else begin
      if (start_accept) begin
        started_q[start_rank_q] <= 1'b1;
      end
      if (stop_accept) begin
        stopped_q[cmd_rank_s2] <= 1'b1;
        late_q[cmd_rank_s2]    <= stop_late;
      end

      case (state_q)
        ST_IDLE: begin
          started_q <= {PDM_NUM_RANKS{1'b0}};
          stopped_q <= {PDM_NUM_RANKS{1'b0}};
          late_q    <= {PDM_NUM_RANKS{1'b0}};
          if (meas_start_train) begin
            state_q      <= ST_START;
            batch_q      <= {train_rank_q, !train_rank_q};
            start_rank_q <= train_rank_q;
            meas_train_q <= 1'b1;
          end else if (meas_start_due) begin
            state_q      <= ST_START;
            batch_q      <= due_batch;
            start_rank_q <= !due_batch[0];
            meas_train_q <= 1'b0;
          end
        end
        ST_START: begin
          if (start_accept && batch_q[!start_rank_q] && !started_q[!start_rank_q]) begin
            start_rank_q <= !start_rank_q;
          end else if (start_accept) begin
            state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (runs_over && (kept == {PDM_NUM_RANKS{1'b0}})) begin
            state_q      <= ST_IDLE;
            meas_train_q <= 1'b0;
          end else if (runs_over) begin
            state_q     <= ST_LO;
            meas_rank_q <= !kept[0];
            read_left_q <= kept & {kept[0], 1'b0};
          end
        end
        ST_NEXT: begin
          if (!upd_req_q) begin
            state_q     <= ST_LO;
            meas_rank_q <= read_left_q[1];
            read_left_q <= {PDM_NUM_RANKS{1'b0}};
          end
        end
        ST_LO: begin
          if (cmd_accept) begin
            state_q <= ST_HI;
          end
        end
        ST_HI: begin
          if (cmd_accept) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (resp_take && resp_hi_next) begin
            state_q <= ST_CALC;
          end
        end
        default: begin
          if (calc_done && (read_left_q != {PDM_NUM_RANKS{1'b0}})) begin
            state_q <= ST_NEXT;
          end else if (calc_done) begin
            state_q      <= ST_IDLE;
            meas_train_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Oscillator responses
  // ===========================================================================
  // MRRs of a dropped measurement may still be answered, so their responses
  // are counted off before a later measurement takes any.
  reg  [          1:0] resp_owed_q;
  reg  [          1:0] resp_skip_q;
  reg                  resp_got_lo_q;
  reg  [PDM_MRV_W-1:0] count_lo_q;
  reg  [PDM_OSC_W-1:0] count_q;
  wire                 resp_drift;
  wire                 mrr_accept;
  wire [          1:0] resp_owed_d;

  assign resp_drift = dfi_mrr_valid && (dfi_mrr_src == PDM_MRR_SRC_DRIFT);
  assign resp_take = resp_drift && (resp_skip_q == 2'd0) &&
      ((state_q == ST_HI) || (state_q == ST_WAIT));
  assign resp_hi_next = resp_got_lo_q;
  assign resp_owed_d = resp_owed_q + (mrr_accept ? RESP_ONE : 2'd0) -
      (resp_drift ? RESP_ONE : 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_owed_q   <= 2'd0;
      resp_skip_q   <= 2'd0;
      resp_got_lo_q <= 1'b0;
      count_lo_q    <= {PDM_MRV_W{1'b0}};
      count_q       <= {PDM_OSC_W{1'b0}};
    end else begin
      resp_owed_q <= resp_owed_d;
      if (meas_drop || fsw_tim_load) begin
        resp_skip_q <= resp_owed_d;
      end else if (resp_drift && (resp_skip_q != 2'd0)) begin
        resp_skip_q <= resp_skip_q - RESP_ONE;
      end
      if (state_q == ST_LO) begin
        resp_got_lo_q <= 1'b0;
      end else if (resp_take) begin
        resp_got_lo_q <= 1'b1;
        if (resp_got_lo_q) begin
          count_q <= {dfi_mrr_value, count_lo_q};
        end else begin
          count_lo_q <= dfi_mrr_value;
        end
      end
    end
  end

  // ===========================================================================
  // Command issue
  // ===========================================================================
  // Stage 0 takes the permit, which holds for an accept two cycles later, and
  // drops a candidate that an accept of this or the last cycle conflicts with.
  // Stage 1 drops it for an accept of its own cycle. The command is presented
  // from stage 2 and re-timed every cycle until it is accepted. A stop that
  // is due goes ahead of a start or a read, and a stop still on time goes
  // ahead of a late one.
  reg                  want_cmd;
  reg  [PDM_CMD_W-1:0] want_name;
  reg  [PDM_MRF_W-1:0] want_mrf;
  reg                  want_rank;
  wire                 want_stop;
  wire                 stop_rank;
  wire                 want_mrr;
  wire                 acc_wide_now;
  wire                 acc_bus_now;
  reg                  acc_wide_q1;
  reg                  acc_bus_q1;
  reg                  acc_rank_q1;
  wire                 mask_s0;
  wire                 mask_s1;
  wire                 permit_s0;
  wire                 cand_s0;
  reg                  cand_s1;
  reg                  cmd_rank_s1;
  reg                  cmd_valid_s2;
  reg  [PDM_CMD_W-1:0] cmd_name_s2;
  reg  [PDM_MRF_W-1:0] cmd_mrf_s2;
  wire                 cmd_live;

  assign want_stop = |stop_want;
  assign stop_rank = stop_want[1] && (!stop_want[0] ||
                                      ((run_left_q[0+:RUN_W] == {RUN_W{1'b0}}) &&
                                       (run_left_q[RUN_W+:RUN_W] != {RUN_W{1'b0}})));

  always @(*) begin
    want_cmd  = 1'b1;
    want_name = PDM_CMD_MPC;
    want_mrf  = PDM_MPC_OSC_START;
    want_rank = meas_rank_q;
    if (want_stop) begin
      want_mrf  = PDM_MPC_OSC_STOP;
      want_rank = stop_rank;
    end else begin
      case (state_q)
        ST_START: want_rank = start_rank_q;
        ST_LO: begin
          want_name = PDM_CMD_MRR;
          want_mrf  = PDM_MRF_OSC_LO;
        end
        ST_HI: begin
          want_name = PDM_CMD_MRR;
          want_mrf  = PDM_MRF_OSC_HI;
        end
        default:  want_cmd = 1'b0;
      endcase
    end
  end

  assign want_mrr = (want_name == PDM_CMD_MRR);

  // Only the commands that hold back an MRW or MRR of their rank re-time a
  // tracker command, so row traffic never delays an OSC_STOP.
  assign acc_bus_now = (dfi_acc_cmd == PDM_CMD_RD) || (dfi_acc_cmd == PDM_CMD_WR) ||
      (dfi_acc_cmd == PDM_CMD_MRR) || (dfi_acc_cmd == PDM_CMD_MPC);
  assign acc_wide_now = (dfi_acc_cmd == PDM_CMD_REFAB) || (dfi_acc_cmd == PDM_CMD_MRW) ||
      (dfi_acc_cmd == PDM_CMD_MRR) || (dfi_acc_cmd == PDM_CMD_ZQLATCH) ||
      (dfi_acc_cmd == PDM_CMD_CBTENTER) || (dfi_acc_cmd == PDM_CMD_CBTEXIT) ||
      (dfi_acc_cmd == PDM_CMD_MPC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_wide_q1 <= 1'b0;
      acc_bus_q1  <= 1'b0;
      acc_rank_q1 <= 1'b0;
    end else begin
      acc_wide_q1 <= dfi_acc_valid && acc_wide_now;
      acc_bus_q1  <= dfi_acc_valid && acc_bus_now;
      acc_rank_q1 <= dfi_acc_rank;
    end
  end

  assign mask_s0 = (acc_wide_q1 && (acc_rank_q1 == want_rank)) ||
      (dfi_acc_valid && acc_wide_now && (dfi_acc_rank == want_rank)) ||
      (want_mrr && (acc_bus_q1 || (dfi_acc_valid && acc_bus_now)));
  assign permit_s0 = want_mrr ? tim_mrr_ready[want_rank] : tim_osc_ready[want_rank];
  assign cand_s0 = want_cmd && permit_s0 && !mask_s0;
  assign mask_s1 = dfi_acc_valid && ((acc_wide_now && (dfi_acc_rank == cmd_rank_s1)) ||
                                     (want_mrr && acc_bus_now));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_s1      <= 1'b0;
      cmd_rank_s1  <= 1'b0;
      cmd_valid_s2 <= 1'b0;
      cmd_name_s2  <= PDM_CMD_NOP;
      cmd_mrf_s2   <= {PDM_MRF_W{1'b0}};
      cmd_rank_s2  <= 1'b0;
    end else begin
      cand_s1      <= cand_s0 && !meas_drop;
      cmd_rank_s1  <= want_rank;
      cmd_valid_s2 <= cand_s1 && !mask_s1 && !meas_drop && (cmd_rank_s1 == want_rank);
      cmd_name_s2  <= want_name;
      cmd_mrf_s2   <= want_mrf;
      cmd_rank_s2  <= want_rank;
    end
  end

  // The command bus belongs to the sequencer from the cycle traffic stops, so
  // a periodic measurement's command is cut at once.
  assign cmd_live = cmd_valid_s2 && want_cmd && (cmd_name_s2 == want_name) &&
      (cmd_mrf_s2 == want_mrf) && (cmd_rank_s2 == want_rank) &&
      (meas_train_q || fsw_traffic_en);
  assign cmd_accept = dfi_drift_accept;
  assign start_accept = cmd_accept && (cmd_mrf_s2 == PDM_MPC_OSC_START) &&
      (cmd_name_s2 == PDM_CMD_MPC);
  assign stop_accept = cmd_accept && (cmd_mrf_s2 == PDM_MPC_OSC_STOP) &&
      (cmd_name_s2 == PDM_CMD_MPC);
  assign stop_late = (run_left_q[cmd_rank_s2*RUN_W+:RUN_W] == {RUN_W{1'b0}});
  assign mrr_accept = cmd_accept && (cmd_name_s2 == PDM_CMD_MRR);

  assign drift_cmd_valid = cmd_live;
  assign drift_cmd = cmd_name_s2;
  assign drift_cmd_rank = cmd_rank_s2;
  assign drift_cmd_mrf = cmd_mrf_s2;

  // ===========================================================================
  // Correction pipeline
  // ===========================================================================
  reg                            calc_s1;
  reg                            calc_s2;
  reg                            calc_s3;
  reg                            calc_s4;
  reg signed  [      DIFF_W-1:0] diff_s1;
  reg signed  [     SHIFT_W-1:0] shift_s2;
  reg signed  [  PDM_CORR_W-1:0] corr_s3;
  reg         [RANK_DELAY_W-1:0] delay_s4;
  reg                            limit_s4;
  wire        [   PDM_OSC_W-1:0] base_rank;
  // The fraction bits of the product are dropped, which is the arithmetic
  // shift of the correction formula.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [      PROD_W-1:0] prod_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [RANK_DELAY_W-1:0] trained_rank;
  wire        [    PDM_CORR_W:0] corr_mag_s3;
  wire        [RANK_DELAY_W-1:0] delay_d;
  wire                           calc_start;

  assign base_rank = cfg_baseline[meas_rank_q*PDM_OSC_W+:PDM_OSC_W];
  assign trained_rank = cfg_trained_wr[meas_rank_q*RANK_DELAY_W+:RANK_DELAY_W];
  assign prod_s1 = diff_s1 * $signed(cfg_tpc);
  assign corr_mag_s3 = corr_s3[PDM_CORR_W-1] ? -{corr_s3[PDM_CORR_W-1], corr_s3} : {1'b0, corr_s3};
  assign calc_done = calc_s4;
  assign calc_start = (state_q == ST_WAIT) && resp_take && resp_hi_next && !meas_drop &&
      !fsw_tim_load;

  function automatic [PDM_TAP_W-1:0] f_tap_add;
    input [PDM_TAP_W-1:0] tap;
    input [PDM_CORR_W-1:0] corr;
    reg signed [SUM_W-1:0] sum;
    begin
      sum = $signed({{(SUM_W - PDM_TAP_W) {1'b0}}, tap}) + $signed({corr[PDM_CORR_W-1], corr});
      if (sum < 0) begin
        f_tap_add = {PDM_TAP_W{1'b0}};
      end else if (sum > TAP_MAX) begin
        f_tap_add = {PDM_TAP_W{1'b1}};
      end else begin
        f_tap_add = sum[PDM_TAP_W-1:0];
      end
    end
  endfunction

  genvar lane;
  generate
    for (lane = 0; lane < PDM_LANES; lane = lane + 1) begin : g_lane
      assign delay_d[lane*PDM_TAP_W+:PDM_TAP_W] = f_tap_add(
          trained_rank[lane*PDM_TAP_W+:PDM_TAP_W], corr_s3
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_s1  <= 1'b0;
      calc_s2  <= 1'b0;
      calc_s3  <= 1'b0;
      calc_s4  <= 1'b0;
      diff_s1  <= {DIFF_W{1'b0}};
      shift_s2 <= {SHIFT_W{1'b0}};
      corr_s3  <= {PDM_CORR_W{1'b0}};
      delay_s4 <= {RANK_DELAY_W{1'b0}};
      limit_s4 <= 1'b0;
    end else begin
      calc_s1 <= calc_start;
      calc_s2 <= calc_s1 && !meas_drop && !fsw_tim_load;
      calc_s3 <= calc_s2 && !meas_drop && !fsw_tim_load;
      calc_s4 <= calc_s3 && !meas_drop && !fsw_tim_load;
      if (calc_start) begin
        diff_s1 <= $signed({1'b0, dfi_mrr_value, count_lo_q}) - $signed({1'b0, base_rank});
      end
      if (calc_s1) begin
        shift_s2 <= prod_s1[PROD_W-1:PDM_TPC_FRAC];
      end
      if (calc_s2) begin
        if (shift_s2 > CORR_MAX) begin
          corr_s3 <= CORR_MAX[PDM_CORR_W-1:0];
        end else if (shift_s2 < CORR_MIN) begin
          corr_s3 <= CORR_MIN[PDM_CORR_W-1:0];
        end else begin
          corr_s3 <= shift_s2[PDM_CORR_W-1:0];
        end
      end
      if (calc_s3) begin
        delay_s4 <= delay_d;
        limit_s4 <= (corr_mag_s3 >= {2'b00, cfg_limit});
      end
    end
  end

  // ===========================================================================
  // Results and update window
  // ===========================================================================
  reg                                 upd_rank_q;
  reg  [            RANK_DELAY_W-1:0] upd_delay_q;
  reg  [           PDM_NUM_RANKS-1:0] measured_q;
  reg  [PDM_NUM_RANKS*PDM_CORR_W-1:0] corr_q;
  reg                                 limit_q;
  reg                                 count_valid_q;
  reg                                 count_rank_q;
  reg                                 base_fail_q;
  wire                                result_track;

  assign result_track = calc_s4 && !meas_train_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_req_q     <= 1'b0;
      upd_rank_q    <= 1'b0;
      upd_delay_q   <= {RANK_DELAY_W{1'b0}};
      measured_q    <= {PDM_NUM_RANKS{1'b0}};
      corr_q        <= {(PDM_NUM_RANKS * PDM_CORR_W) {1'b0}};
      limit_q       <= 1'b0;
      count_valid_q <= 1'b0;
      count_rank_q  <= 1'b0;
      base_fail_q   <= 1'b0;
    end else begin
      count_valid_q <= calc_s4;
      base_fail_q   <= train_give_up && !fsw_tim_load;
      limit_q       <= result_track && limit_s4;
      if (calc_s4) begin
        count_rank_q <= meas_rank_q;
      end
      if (fsw_tim_load) begin
        measured_q <= {PDM_NUM_RANKS{1'b0}};
        corr_q     <= {(PDM_NUM_RANKS * PDM_CORR_W) {1'b0}};
      end else if (result_track) begin
        measured_q[meas_rank_q] <= 1'b1;
        corr_q[meas_rank_q*PDM_CORR_W+:PDM_CORR_W] <= corr_s3;
      end else if (!meas_train_q) begin
        measured_q <= measured_q | late_give_up;
      end
      if (dfi_upd_done || fsw_tim_load) begin
        upd_req_q <= 1'b0;
      end else if (result_track) begin
        upd_req_q   <= 1'b1;
        upd_rank_q  <= meas_rank_q;
        upd_delay_q <= delay_s4;
      end
    end
  end

  assign drift_upd_req     = upd_req_q;
  assign drift_upd_rank    = upd_rank_q;
  assign drift_upd_delay   = upd_delay_q;
  assign drift_measured    = measured_q;
  assign drift_corr        = corr_q;
  assign drift_limit       = limit_q;
  assign drift_count_valid = count_valid_q;
  assign drift_count_rank  = count_rank_q;
  assign drift_count       = count_q;
  assign drift_base_fail   = base_fail_q;

endmodule
