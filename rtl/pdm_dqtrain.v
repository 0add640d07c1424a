// =============================================================================
// pdm_dqtrain.v : DQ leveling and eye training of one channel
// =============================================================================

module pdm_dqtrain (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         fsw_dqt_start,
    input  wire         fsw_dqt_rank,
    input  wire         fsw_dqt_run,
    input  wire         ref_margin_ok,
    input  wire         ref_pullin_done,
    input  wire         ref_pending,
    input  wire [  1:0] tim_mr_ready,
    input  wire         tim_mpc_rd_ready,
    input  wire         tim_mpc_wr_ready,
    input  wire         dfi_acc_valid,
    input  wire         dfi_train_rd_valid,
    input  wire [127:0] dfi_train_rd_data,
    input  wire         phy_wl_valid,
    input  wire [  1:0] phy_wl_level,
    input  wire         drift_count_valid,
    input  wire [ 15:0] drift_count,
    input  wire         drift_base_fail,
    input  wire [  3:0] cfg_lev_samples,
    input  wire [  3:0] cfg_lev_run,
    input  wire [  7:0] cfg_lev_settle,
    input  wire [  7:0] cfg_delay_settle,
    input  wire [  7:0] cfg_vref_settle,
    input  wire [  6:0] cfg_rd_vref_min,
    input  wire [  6:0] cfg_rd_vref_max,
    input  wire [  3:0] cfg_rd_vref_step,
    input  wire [  3:0] cfg_tap_step,
    input  wire [  5:0] cfg_min_width,
    input  wire [  6:0] cfg_wr_vref_min,
    input  wire [  6:0] cfg_wr_vref_max,
    input  wire [  3:0] cfg_wr_vref_step,
    input  wire [  3:0] cfg_patterns,
    input  wire [  7:0] cfg_rd_pat_a,
    input  wire [  7:0] cfg_rd_pat_b,
    output wire         dqt_cmd_valid,
    output reg  [  3:0] dqt_cmd,
    output reg          dqt_cmd_rank,
    output reg  [  3:0] dqt_cmd_mrf,
    output reg  [  7:0] dqt_cmd_mrv,
    output reg          dqt_pullin_req,
    output wire [  1:0] dqt_lev_hold,
    output reg          dqt_lane_valid,
    output reg  [ 11:0] dqt_lane_wl_delay,
    output reg  [ 11:0] dqt_lane_wr_delay,
    output reg  [ 11:0] dqt_lane_rd_delay,
    output reg  [ 13:0] dqt_lane_rd_vref,
    output wire         phy_wl_pulse,
    output reg          dqt_osc_req,
    output reg          dqt_rank_done,
    output reg          dqt_rank_fail,
    output reg          dqt_attempt_fail,
    output reg  [  1:0] dqt_fail_step,
    output reg          dqt_fail_lane,
    output reg  [ 11:0] dqt_res_wl,
    output reg  [ 11:0] dqt_res_wr,
    output reg  [ 11:0] dqt_res_rd,
    output reg  [ 13:0] dqt_res_rd_vref,
    output reg  [  6:0] dqt_res_vref_dq,
    output reg  [ 15:0] dqt_res_base
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "pdm_dqt_seed.vh"

  // ===========================================================================
  // States
  // ===========================================================================
  localparam integer STATE_W = 5;
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_BEGIN = 5'd1;
  localparam [STATE_W-1:0] ST_QUIT = 5'd2;
  localparam [STATE_W-1:0] ST_PULLIN = 5'd3;
  localparam [STATE_W-1:0] ST_LEV_ENTER = 5'd4;
  localparam [STATE_W-1:0] ST_LEV_SETTLE = 5'd5;
  localparam [STATE_W-1:0] ST_LEV_POINT = 5'd6;
  localparam [STATE_W-1:0] ST_LEV_EVAL = 5'd7;
  localparam [STATE_W-1:0] ST_LEV_STEP = 5'd8;
  localparam [STATE_W-1:0] ST_LEV_EXIT = 5'd9;
  localparam [STATE_W-1:0] ST_LEV_END = 5'd11;
  localparam [STATE_W-1:0] ST_PATTERN = 5'd12;
  localparam [STATE_W-1:0] ST_EYE_BEGIN = 5'd13;
  localparam [STATE_W-1:0] ST_VREF = 5'd14;
  localparam [STATE_W-1:0] ST_SETTLE = 5'd15;
  localparam [STATE_W-1:0] ST_POINT = 5'd16;
  localparam [STATE_W-1:0] ST_EVAL = 5'd17;
  localparam [STATE_W-1:0] ST_STEP = 5'd18;
  localparam [STATE_W-1:0] ST_CENTRE = 5'd19;
  localparam [STATE_W-1:0] ST_SCAN = 5'd20;
  localparam [STATE_W-1:0] ST_CHOOSE = 5'd21;
  localparam [STATE_W-1:0] ST_FINAL = 5'd22;
  localparam [STATE_W-1:0] ST_OSC = 5'd23;
  localparam [STATE_W-1:0] ST_OSC_WAIT = 5'd24;
  localparam [STATE_W-1:0] ST_RETRY = 5'd25;
  localparam [STATE_W-1:0] ST_DONE = 5'd26;

  // Steps, as logged
  localparam [1:0] STEP_BASE = 2'd0;
  localparam [1:0] STEP_LEVEL = 2'd1;
  localparam [1:0] STEP_READ = 2'd2;
  localparam [1:0] STEP_WRITE = 2'd3;

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================
  localparam integer INDEX_W = 5;
  localparam integer LEN_W = PDM_TAP_W + 1;
  localparam integer SETTLE_W = 9;
  localparam integer COUNT_W = 4;
  localparam integer FLIGHT_W = 5;
  localparam integer SEED_W = 8;

  localparam [INDEX_W-1:0] INDEX_LAST = {INDEX_W{1'b1}};
  localparam [PDM_TAP_W-1:0] TAP_ZERO = {PDM_TAP_W{1'b0}};
  localparam [PDM_TAP_W-1:0] TAP_LAST = {PDM_TAP_W{1'b1}};
  localparam [SETTLE_W-1:0] SETTLE_ZERO = {SETTLE_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [FLIGHT_W-1:0] FLIGHT_ZERO = {FLIGHT_W{1'b0}};
  localparam [PDM_VREF_W-1:0] VREF_ZERO = {PDM_VREF_W{1'b0}};

  // ===========================================================================
  // State
  // ===========================================================================
  reg [STATE_W-1:0] dqt_state_q;
  reg [1:0] dqt_step_q;
  reg dqt_retry_q;
  reg dqt_fine_q;
  reg dqt_run_q;
  reg dqt_in_lev_q;
  reg dqt_lev_rank_q;
  reg dqt_lev_cut_q;
  reg dqt_pat_b_q;
  reg [SETTLE_W-1:0] dqt_settle_q;
  reg [SETTLE_W-1:0] dqt_wake_q;

  // Point under test
  reg [PDM_TAP_W-1:0] dqt_tap_q;
  reg [PDM_VREF_W-1:0] dqt_code_q;
  reg [INDEX_W-1:0] dqt_index_q;
  reg [INDEX_W-1:0] dqt_last_q;
  reg [COUNT_W-1:0] dqt_sent_q;
  reg [COUNT_W-1:0] dqt_recv_q;
  reg dqt_pair_rd_q;
  reg [1:0] dqt_miss_q;
  reg [1:0] dqt_high_q;
  reg [1:0] dqt_lev_done_q;
  reg [SEED_W-1:0] dqt_seed_q;

  // Commands, pulses and returns in flight
  reg dqt_cmd_valid_q;
  reg dqt_pulse_q;
  reg [1:0] dqt_acc_hist_q;
  reg [1:0] dqt_mr_ready_q;
  reg dqt_mpc_rd_ready_q;
  reg dqt_mpc_wr_ready_q;
  reg [FLIGHT_W-1:0] dqt_lines_q;
  reg [FLIGHT_W-1:0] dqt_pulses_q;

  // ===========================================================================
  // Command slot
  // ===========================================================================
  // A command goes out one cycle after it is loaded, and only if the run is
  // still high then. Its state waits for that cycle, so a command cut off by
  // the run is loaded again and never taken as sent.
  wire dqt_acc_now = dfi_acc_valid || dqt_cmd_valid;
  wire dqt_slot_free = fsw_dqt_run && !dqt_cmd_valid_q && !dqt_acc_now && !(|dqt_acc_hist_q);
  wire dqt_cmd_to = (dqt_state_q == ST_QUIT) ? dqt_lev_rank_q : fsw_dqt_rank;

  // A ready input allows a command two cycles after it, and a command here
  // leaves one cycle after its decision, so the ready of the cycle before is
  // taken. The slot rule covers every accept that this copy does not see.
  wire dqt_mr_free = dqt_slot_free && dqt_mr_ready_q[dqt_cmd_to];

  // The commands of a point also wait while refresh has one on its way.
  // This path goes ahead of refresh, so an MPC would take the slot of an
  // urgent REFAB and also drop a REFAB of its own rank picked behind it.
  wire dqt_rd_free = dqt_slot_free && dqt_mpc_rd_ready_q && !ref_pending;
  wire dqt_wr_free = dqt_slot_free && dqt_mpc_wr_ready_q && !ref_pending;

  // A leveling exit also waits, but only while the margin is in. Refresh
  // keeps every command of the leveling rank out of its pick, so the wait is
  // for the other rank and can last a ZQ calibration. The margin covers a tap
  // and not such a wait, so an exit with the margin out goes first.
  wire dqt_exit_free = dqt_mr_free && (!ref_pending || !ref_margin_ok);

  wire dqt_cmd_fire = dqt_cmd_valid;
  wire dqt_read_fire = dqt_cmd_fire && (dqt_cmd == PDM_CMD_MPC) && (dqt_cmd_mrf != PDM_MPC_WR_FIFO);

  assign dqt_cmd_valid = dqt_cmd_valid_q && fsw_dqt_run;
  assign phy_wl_pulse  = dqt_pulse_q && fsw_dqt_run;

  // Ranks in leveling
  // The hold rises in the cycle that the entry MRW is on the command port and
  // falls after the exit MRW has gone, so refresh drops any command of the
  // rank that it has already formed.
  wire dqt_lev_entry = dqt_cmd_valid_q && (dqt_cmd == PDM_CMD_MRW) &&
      (dqt_cmd_mrf == PDM_MRF_WR_LEV) && dqt_cmd_mrv[0];

  assign dqt_lev_hold = {
    (dqt_in_lev_q && dqt_lev_rank_q) || (dqt_lev_entry && dqt_cmd_rank),
    (dqt_in_lev_q && !dqt_lev_rank_q) || (dqt_lev_entry && !dqt_cmd_rank)
  };

  // ===========================================================================
  // Settings
  // ===========================================================================
  wire dqt_run_rise = fsw_dqt_run && !dqt_run_q;
  wire dqt_settled = (dqt_settle_q == SETTLE_ZERO) && (dqt_wake_q == SETTLE_ZERO);
  wire dqt_write = (dqt_step_q == STEP_WRITE);
  wire [SETTLE_W-1:0] dqt_delay_wait = {1'b0, cfg_delay_settle};
  wire [SETTLE_W-1:0] dqt_lev_wait = {1'b0, cfg_lev_settle};

  // A code step also moves the tap back to zero, so both settle times are
  // waited one after the other, as they are when the run rises.
  wire [SETTLE_W-1:0] dqt_both_wait = {1'b0, cfg_vref_settle} + {1'b0, cfg_delay_settle};

  // Leveling waits its own settle time when the run rises.
  wire [SETTLE_W-1:0] dqt_wake_wait = (dqt_step_q == STEP_LEVEL) ? dqt_lev_wait : dqt_both_wait;

  // Zero steps, samples and run lengths are taken as one.
  wire [3:0] dqt_tap_step = (dqt_fine_q || (cfg_tap_step == 4'd0)) ? 4'd1 : cfg_tap_step;
  wire [COUNT_W-1:0] dqt_samples = (cfg_lev_samples == COUNT_ZERO) ? COUNT_ONE : cfg_lev_samples;
  wire [LEN_W-1:0] dqt_lev_run = (cfg_lev_run == 4'd0) ? 7'd1 : {3'd0, cfg_lev_run};

  wire [LEN_W-1:0] dqt_tap_next = {1'b0, dqt_tap_q} + {3'd0, dqt_tap_step};
  wire dqt_tap_end = dqt_tap_next[LEN_W-1];

  wire [PDM_VREF_W-1:0] dqt_code_min = dqt_write ? cfg_wr_vref_min : cfg_rd_vref_min;
  wire [PDM_VREF_W-1:0] dqt_code_max = dqt_write ? cfg_wr_vref_max : cfg_rd_vref_max;
  wire [3:0] dqt_code_step = dqt_write ? cfg_wr_vref_step : cfg_rd_vref_step;
  wire [PDM_VREF_W:0] dqt_code_next = {1'b0, dqt_code_q} + {4'd0, dqt_code_step};
  wire dqt_code_end = (dqt_index_q == INDEX_LAST) || (dqt_code_next > {1'b0, dqt_code_max});

  wire dqt_point_ready = fsw_dqt_run && dqt_settled && !dqt_run_rise && !ref_pending &&
      (dqt_lines_q == FLIGHT_ZERO);
  wire dqt_lev_ready = fsw_dqt_run && dqt_settled && !dqt_run_rise && (dqt_pulses_q == FLIGHT_ZERO);

  // ===========================================================================
  // Line checks and leveling samples
  // ===========================================================================
  wire dqt_line_valid;
  wire [1:0] dqt_line_miss;
  wire [SEED_W-1:0] dqt_check_seed;

  pdm_dqtrain_data u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .chk_fifo          (dqt_write),
      .cfg_rd_pat_a      (cfg_rd_pat_a),
      .cfg_rd_pat_b      (cfg_rd_pat_b),
      .dfi_train_rd_valid(dfi_train_rd_valid),
      .dfi_train_rd_data (dfi_train_rd_data),
      .chk_line_valid    (dqt_line_valid),
      .chk_line_miss     (dqt_line_miss),
      .chk_seed          (dqt_check_seed)
  );

  wire [COUNT_W-1:0] dqt_recv_next = dqt_recv_q + 1'b1;
  wire [1:0] dqt_miss_next = dqt_miss_q | dqt_line_miss;

  reg phy_wl_valid_q;
  reg [1:0] phy_wl_level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_wl_valid_q <= 1'b0;
      phy_wl_level_q <= 2'b00;
    end else begin
      phy_wl_valid_q <= phy_wl_valid;
      phy_wl_level_q <= phy_wl_level;
    end
  end

  wire [1:0] dqt_level_next = dqt_high_q & phy_wl_level_q;

  // Lines and pulses in flight, counted at the port so that the returns of a
  // dropped point are waited out before the next one starts. A start keeps
  // the counts, because the returns of an abandoned training still come back.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dqt_lines_q  <= FLIGHT_ZERO;
      dqt_pulses_q <= FLIGHT_ZERO;
    end else begin
      if (dqt_read_fire && !dqt_line_valid) begin
        dqt_lines_q <= dqt_lines_q + 1'b1;
      end else if (!dqt_read_fire && dqt_line_valid && (dqt_lines_q != FLIGHT_ZERO)) begin
        dqt_lines_q <= dqt_lines_q - 1'b1;
      end
      if (phy_wl_pulse && !phy_wl_valid_q) begin
        dqt_pulses_q <= dqt_pulses_q + 1'b1;
      end else if (!phy_wl_pulse && phy_wl_valid_q && (dqt_pulses_q != FLIGHT_ZERO)) begin
        dqt_pulses_q <= dqt_pulses_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Window units, one per lane
  // ===========================================================================
  wire dqt_go = !fsw_dqt_start;
  wire dqt_sweep_restart = dqt_go && ((dqt_state_q == ST_BEGIN) || (dqt_state_q == ST_EYE_BEGIN));
  wire dqt_sweep_clear = dqt_go && (dqt_state_q == ST_CHOOSE);
  wire dqt_sweep_store = dqt_go && (dqt_state_q == ST_STEP) && !dqt_fine_q && dqt_tap_end;
  wire dqt_sweep_scan = dqt_go && (dqt_state_q == ST_SCAN);
  wire dqt_lev_point = dqt_go && (dqt_state_q == ST_LEV_EVAL);
  wire dqt_eye_point = dqt_go && (dqt_state_q == ST_EVAL);
  wire [1:0] dqt_sweep_pass = (dqt_state_q == ST_LEV_EVAL) ? dqt_high_q : ~dqt_miss_q;

  wire [1:0] dqt_found;
  wire [1:0] dqt_entry_pass;
  wire [1:0] dqt_scan_done;
  wire [1:0] dqt_choice_found;
  wire [PDM_VREF_W-1:0] dqt_choice[0:1];
  wire [PDM_TAP_W-1:0] dqt_result_tap[0:1];
  wire [1:0] dqt_width_ok;
  wire [PDM_TAP_W-1:0] dqt_run_first[0:1];
  wire [LEN_W-1:0] dqt_run_len[0:1];
  wire dqt_sweep_scan_start = dqt_go && (dqt_state_q == ST_CENTRE) && (&dqt_found);

  wire [PDM_TAP_W-1:0] dqt_result_width[0:1];

  // The fine width is checked against MIN_WIDTH only, and both lanes scan
  // and choose alike in the write eye.
  /* verilator lint_off UNUSEDSIGNAL */
  wire dqt_unused_lane = dqt_scan_done[1] ^ dqt_choice_found[1] ^ (^dqt_result_width[0]) ^
      (^dqt_result_width[1]);
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  generate
    for (lane = 0; lane < PDM_LANES; lane = lane + 1) begin : g_lane
      // Both lanes of the write eye need a common code.
      wire dqt_peer_pass = !dqt_write || dqt_entry_pass[PDM_LANES-1-lane];

      pdm_train_sweep u_sweep (
          .clk             (clk),
          .rst_n           (rst_n),
          .swp_restart     (dqt_sweep_restart),
          .swp_window_clear(dqt_sweep_clear),
          .swp_point       (dqt_lev_point || dqt_eye_point),
          .swp_pass        (dqt_sweep_pass[lane]),
          .swp_tap         (dqt_tap_q),
          .swp_store       (dqt_sweep_store),
          .swp_index       (dqt_index_q),
          .swp_scan_start  (dqt_sweep_scan_start),
          .swp_scan        (dqt_sweep_scan),
          .swp_last        (dqt_last_q),
          .swp_peer_pass   (dqt_peer_pass),
          .swp_grid        (1'b1),
          .cfg_code_base   (dqt_code_min),
          .cfg_code_step   (dqt_code_step),
          .cfg_min_width   (cfg_min_width),
          .swp_found       (dqt_found[lane]),
          .swp_entry_pass  (dqt_entry_pass[lane]),
          .swp_scan_done   (dqt_scan_done[lane]),
          .swp_choice_found(dqt_choice_found[lane]),
          .swp_choice      (dqt_choice[lane]),
          .swp_res_tap     (dqt_result_tap[lane]),
          .swp_res_width   (dqt_result_width[lane]),
          .swp_width_ok    (dqt_width_ok[lane]),
          .swp_run_first   (dqt_run_first[lane]),
          .swp_run_len     (dqt_run_len[lane])
      );
    end
  endgenerate

  // Leveling result of each lane: the first run of LEV_RUN high taps
  wire [1:0] dqt_lev_hit = {
    dqt_run_len[1] >= dqt_lev_run, dqt_run_len[0] >= dqt_lev_run
  } & ~dqt_lev_done_q;
  wire [1:0] dqt_lev_done_next = dqt_lev_done_q | dqt_lev_hit;

  // The failing lane is the lowest one.
  wire dqt_found_lane = dqt_found[0];
  wire dqt_width_lane = dqt_width_ok[0];
  wire dqt_lev_lane = dqt_lev_done_q[0];

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dqt_state_q       <= ST_IDLE;
      dqt_step_q        <= STEP_LEVEL;
      dqt_retry_q       <= 1'b0;
      dqt_fine_q        <= 1'b0;
      dqt_in_lev_q      <= 1'b0;
      dqt_lev_rank_q    <= 1'b0;
      dqt_lev_cut_q     <= 1'b0;
      dqt_pat_b_q       <= 1'b0;
      dqt_settle_q      <= SETTLE_ZERO;
      dqt_wake_q        <= SETTLE_ZERO;
      dqt_tap_q         <= TAP_ZERO;
      dqt_code_q        <= VREF_ZERO;
      dqt_index_q       <= {INDEX_W{1'b0}};
      dqt_last_q        <= {INDEX_W{1'b0}};
      dqt_sent_q        <= COUNT_ZERO;
      dqt_recv_q        <= COUNT_ZERO;
      dqt_pair_rd_q     <= 1'b0;
      dqt_miss_q        <= 2'b00;
      dqt_high_q        <= 2'b00;
      dqt_lev_done_q    <= 2'b00;
      dqt_seed_q        <= PDM_DQT_SEED_INIT;
      dqt_cmd_valid_q   <= 1'b0;
      dqt_cmd           <= PDM_CMD_MRW;
      dqt_cmd_mrf       <= PDM_MRF_WR_LEV;
      dqt_cmd_mrv       <= 8'd0;
      dqt_cmd_rank      <= 1'b0;
      dqt_pulse_q       <= 1'b0;
      dqt_pullin_req    <= 1'b0;
      dqt_osc_req       <= 1'b0;
      dqt_rank_done     <= 1'b0;
      dqt_rank_fail     <= 1'b0;
      dqt_attempt_fail  <= 1'b0;
      dqt_fail_step     <= 2'd0;
      dqt_fail_lane     <= 1'b0;
      dqt_lane_wl_delay <= 12'd0;
      dqt_lane_wr_delay <= 12'd0;
      dqt_lane_rd_delay <= 12'd0;
      dqt_lane_rd_vref  <= 14'd0;
      dqt_res_wl        <= 12'd0;
      dqt_res_wr        <= 12'd0;
      dqt_res_rd        <= 12'd0;
      dqt_res_rd_vref   <= 14'd0;
      dqt_res_vref_dq   <= VREF_ZERO;
      dqt_res_base      <= 16'd0;
    end else begin
      // Pulses
      dqt_cmd_valid_q  <= 1'b0;
      dqt_cmd_rank     <= dqt_cmd_to;
      dqt_pulse_q      <= 1'b0;
      dqt_osc_req      <= 1'b0;
      dqt_attempt_fail <= 1'b0;

      // Settle counters
      if (dqt_settle_q != SETTLE_ZERO) begin
        dqt_settle_q <= dqt_settle_q - 1'b1;
      end
      if (dqt_run_rise) begin
        dqt_wake_q <= dqt_wake_wait;
      end else if (dqt_wake_q != SETTLE_ZERO) begin
        dqt_wake_q <= dqt_wake_q - 1'b1;
      end

      // Leveling state of the device, as sent
      if (dqt_cmd_fire && (dqt_cmd == PDM_CMD_MRW) && (dqt_cmd_mrf == PDM_MRF_WR_LEV)) begin
        dqt_in_lev_q   <= dqt_cmd_mrv[0];
        dqt_lev_rank_q <= dqt_cmd_rank;
      end

      if (fsw_dqt_start) begin
        // New training of the rank
        dqt_state_q    <= ST_BEGIN;
        dqt_retry_q    <= 1'b0;
        dqt_pullin_req <= 1'b0;
        dqt_rank_done <= 1'b0;
        dqt_rank_fail <= 1'b0;
        dqt_fail_step <= 2'd0;
        dqt_fail_lane <= 1'b0;
      end else begin
        case (dqt_state_q)
          // Start of an attempt, once the returns of an abandoned training are
          // in, leaving any leveling it left behind
          ST_BEGIN: begin
            if ((dqt_lines_q == FLIGHT_ZERO) && (dqt_pulses_q == FLIGHT_ZERO)) begin
              dqt_step_q        <= STEP_LEVEL;
              dqt_fine_q        <= 1'b0;
              dqt_tap_q         <= TAP_ZERO;
              dqt_lev_done_q    <= 2'b00;
              dqt_lev_cut_q     <= 1'b0;
              dqt_lane_wl_delay <= 12'd0;
              dqt_lane_wr_delay <= 12'd0;
              dqt_lane_rd_delay <= 12'd0;
              dqt_lane_rd_vref  <= 14'd0;
              dqt_state_q       <= dqt_in_lev_q ? ST_QUIT : ST_PULLIN;
            end
          end

          // An abandoned training may leave either rank in leveling.
          ST_QUIT: begin
            if (dqt_cmd_fire) begin
              dqt_state_q <= ST_PULLIN;
            end else if (dqt_exit_free) begin
              dqt_cmd_valid_q <= 1'b1;
              dqt_cmd         <= PDM_CMD_MRW;
              dqt_cmd_mrf     <= PDM_MRF_WR_LEV;
              dqt_cmd_mrv     <= 8'd0;
            end
          end

          // Refresh pulled in ahead of leveling and of the baseline
          ST_PULLIN: begin
            dqt_pullin_req <= 1'b1;
            if (dqt_pullin_req && ref_pullin_done) begin
              dqt_pullin_req <= !dqt_write;
              dqt_state_q    <= dqt_write ? ST_OSC : ST_LEV_ENTER;
            end
          end

          // Leveling entry, at the first tap or the saved one
          // The pull-in is held up to the entry, because a ZQ calibration can
          // keep the entry waiting for several intervals.
          ST_LEV_ENTER: begin
            if (dqt_cmd_fire) begin
              dqt_pullin_req <= 1'b0;
              dqt_settle_q   <= dqt_lev_wait;
              dqt_state_q    <= ST_LEV_SETTLE;
            end else if (dqt_mr_free && ref_margin_ok && !ref_pending) begin
              dqt_cmd_valid_q <= 1'b1;
              dqt_cmd         <= PDM_CMD_MRW;
              dqt_cmd_mrf     <= PDM_MRF_WR_LEV;
              dqt_cmd_mrv     <= 8'd1;
            end
          end

          ST_LEV_SETTLE: begin
            if (dqt_lev_ready) begin
              dqt_pulse_q <= 1'b1;
              dqt_sent_q  <= COUNT_ONE;
              dqt_recv_q  <= COUNT_ZERO;
              dqt_high_q  <= 2'b11;
              dqt_state_q <= ST_LEV_POINT;
            end
          end

          // Pulses out, levels in
          ST_LEV_POINT: begin
            if (!fsw_dqt_run) begin
              dqt_state_q <= ST_LEV_SETTLE;
            end else begin
              if (dqt_sent_q != dqt_samples) begin
                dqt_pulse_q <= 1'b1;
                dqt_sent_q  <= dqt_sent_q + 1'b1;
              end
              if (phy_wl_valid_q) begin
                dqt_high_q <= dqt_level_next;
                dqt_recv_q <= dqt_recv_next;
                if (dqt_recv_next == dqt_samples) begin
                  dqt_state_q <= ST_LEV_EVAL;
                end
              end
            end
          end

          ST_LEV_EVAL: begin
            dqt_state_q <= ST_LEV_STEP;
          end

          // Next tap, or leave leveling once both lanes are found
          // A tap starts with its settle time, so the margin is checked before
          // the settle. Checked after it, a LEV_SETTLE longer than the margin
          // would end every session before its first pulse.
          ST_LEV_STEP: begin
            dqt_lev_done_q <= dqt_lev_done_next;
            if (dqt_lev_hit[0]) begin
              dqt_res_wl[0+:PDM_TAP_W] <= dqt_run_first[0];
            end
            if (dqt_lev_hit[1]) begin
              dqt_res_wl[PDM_TAP_W+:PDM_TAP_W] <= dqt_run_first[1];
            end
            if ((&dqt_lev_done_next) || (dqt_tap_q == TAP_LAST)) begin
              dqt_state_q <= ST_LEV_EXIT;
            end else begin
              dqt_tap_q         <= dqt_tap_q + 1'b1;
              dqt_lane_wl_delay <= {2{dqt_tap_q + 1'b1}};
              dqt_settle_q      <= dqt_lev_wait;
              dqt_lev_cut_q     <= !ref_margin_ok;
              dqt_state_q       <= ref_margin_ok ? ST_LEV_SETTLE : ST_LEV_EXIT;
            end
          end

          // Leveling exit, which the device takes at any time
          // Every session starts from a new pull-in. Entered at the margin, a
          // session whose tap is longer than the margin would run the debt
          // past POSTPONE.
          ST_LEV_EXIT: begin
            if (dqt_cmd_fire) begin
              dqt_lev_cut_q <= 1'b0;
              dqt_state_q   <= dqt_lev_cut_q ? ST_PULLIN : ST_LEV_END;
            end else if (dqt_exit_free) begin
              dqt_cmd_valid_q <= 1'b1;
              dqt_cmd         <= PDM_CMD_MRW;
              dqt_cmd_mrf     <= PDM_MRF_WR_LEV;
              dqt_cmd_mrv     <= 8'd0;
            end
          end

          ST_LEV_END: begin
            if (!(&dqt_lev_done_q)) begin
              dqt_fail_step <= STEP_LEVEL;
              dqt_fail_lane <= dqt_lev_lane;
              dqt_state_q   <= ST_RETRY;
            end else begin
              dqt_lane_wl_delay <= dqt_res_wl;
              dqt_pat_b_q       <= 1'b0;
              dqt_step_q        <= STEP_READ;
              dqt_state_q       <= ST_PATTERN;
            end
          end

          // Read calibration pattern
          ST_PATTERN: begin
            if (dqt_cmd_fire) begin
              dqt_pat_b_q <= 1'b1;
              if (dqt_pat_b_q) begin
                dqt_state_q <= ST_EYE_BEGIN;
              end
            end else if (dqt_mr_free && !ref_pending) begin
              dqt_cmd_valid_q <= 1'b1;
              dqt_cmd         <= PDM_CMD_MRW;
              dqt_cmd_mrf     <= dqt_pat_b_q ? PDM_MRF_RD_PAT_B : PDM_MRF_RD_PAT_A;
              dqt_cmd_mrv     <= dqt_pat_b_q ? cfg_rd_pat_b : cfg_rd_pat_a;
            end
          end

          // Coarse pass of an eye from its first code
          ST_EYE_BEGIN: begin
            dqt_fine_q  <= 1'b0;
            dqt_tap_q   <= TAP_ZERO;
            dqt_code_q  <= dqt_code_min;
            dqt_index_q <= {INDEX_W{1'b0}};
            if (dqt_write) begin
              dqt_lane_wr_delay <= 12'd0;
            end else begin
              dqt_lane_rd_delay <= 12'd0;
              dqt_lane_rd_vref  <= {2{dqt_code_min}};
            end
            if (dqt_code_min > dqt_code_max) begin
              dqt_fail_step <= dqt_step_q;
              dqt_fail_lane <= 1'b0;
              dqt_state_q   <= ST_RETRY;
            end else if (dqt_write) begin
              dqt_state_q <= ST_VREF;
            end else begin
              dqt_settle_q <= dqt_both_wait;
              dqt_state_q  <= ST_SETTLE;
            end
          end

          // VREF(DQ) of the rank by MRW
          ST_VREF: begin
            if (dqt_cmd_fire) begin
              dqt_settle_q <= dqt_both_wait;
              dqt_state_q  <= ST_SETTLE;
            end else if (dqt_mr_free && !ref_pending) begin
              dqt_cmd_valid_q <= 1'b1;
              dqt_cmd         <= PDM_CMD_MRW;
              dqt_cmd_mrf     <= PDM_MRF_VREF_DQ;
              dqt_cmd_mrv     <= {1'b0, dqt_code_q};
            end
          end

          // Settle, then a point once refresh has taken the slot
          ST_SETTLE: begin
            if (dqt_point_ready) begin
              dqt_sent_q    <= COUNT_ZERO;
              dqt_recv_q    <= COUNT_ZERO;
              dqt_pair_rd_q <= 1'b0;
              dqt_miss_q    <= 2'b00;
              dqt_seed_q    <= dqt_check_seed;
              if (cfg_patterns == COUNT_ZERO) begin
                dqt_state_q <= ST_EVAL;
              end else begin
                dqt_state_q <= ST_POINT;
              end
            end
          end

          // Reads out, lines checked
          // A point cut off by the run is dropped and run again in full.
          ST_POINT: begin
            if (!fsw_dqt_run) begin
              dqt_state_q <= ST_SETTLE;
            end else begin
              if (dqt_cmd_fire) begin
                if (dqt_write && !dqt_pair_rd_q) begin
                  dqt_pair_rd_q <= 1'b1;
                  dqt_seed_q    <= pdm_dqt_seed_next(dqt_seed_q);
                end else begin
                  dqt_pair_rd_q <= 1'b0;
                  dqt_sent_q    <= dqt_sent_q + 1'b1;
                end
              end else if (dqt_sent_q != cfg_patterns) begin
                if (dqt_write && !dqt_pair_rd_q) begin
                  if (dqt_wr_free) begin
                    dqt_cmd_valid_q <= 1'b1;
                    dqt_cmd         <= PDM_CMD_MPC;
                    dqt_cmd_mrf     <= PDM_MPC_WR_FIFO;
                    dqt_cmd_mrv     <= dqt_seed_q;
                  end
                end else if (dqt_rd_free) begin
                  dqt_cmd_valid_q <= 1'b1;
                  dqt_cmd         <= PDM_CMD_MPC;
                  dqt_cmd_mrf     <= dqt_write ? PDM_MPC_RD_FIFO : PDM_MPC_RDDQ_CAL;
                  dqt_cmd_mrv     <= 8'd0;
                end
              end
              if (dqt_line_valid) begin
                dqt_recv_q <= dqt_recv_next;
                dqt_miss_q <= dqt_miss_next;
                if (dqt_recv_next == cfg_patterns) begin
                  dqt_state_q <= ST_EVAL;
                end
              end
            end
          end

          ST_EVAL: begin
            dqt_state_q <= ST_STEP;
          end

          // Next tap, next code or end of pass
          ST_STEP: begin
            if (!dqt_tap_end) begin
              dqt_tap_q    <= dqt_tap_next[PDM_TAP_W-1:0];
              dqt_settle_q <= dqt_delay_wait;
              dqt_state_q  <= ST_SETTLE;
              if (dqt_write) begin
                dqt_lane_wr_delay <= {2{dqt_tap_next[PDM_TAP_W-1:0]}};
              end else begin
                dqt_lane_rd_delay <= {2{dqt_tap_next[PDM_TAP_W-1:0]}};
              end
            end else if (dqt_fine_q) begin
              dqt_state_q <= ST_FINAL;
            end else begin
              dqt_tap_q <= TAP_ZERO;
              if (dqt_write) begin
                dqt_lane_wr_delay <= 12'd0;
              end else begin
                dqt_lane_rd_delay <= 12'd0;
              end
              if (dqt_code_end) begin
                dqt_last_q  <= dqt_index_q;
                dqt_state_q <= ST_CENTRE;
              end else begin
                dqt_index_q <= dqt_index_q + 1'b1;
                dqt_code_q  <= dqt_code_next[PDM_VREF_W-1:0];
                if (dqt_write) begin
                  dqt_state_q <= ST_VREF;
                end else begin
                  dqt_lane_rd_vref <= {2{dqt_code_next[PDM_VREF_W-1:0]}};
                  dqt_settle_q     <= dqt_both_wait;
                  dqt_state_q      <= ST_SETTLE;
                end
              end
            end
          end

          // Centre taps of the widest coarse windows
          ST_CENTRE: begin
            if (!(&dqt_found)) begin
              dqt_fail_step <= dqt_step_q;
              dqt_fail_lane <= dqt_found_lane;
              dqt_state_q   <= ST_RETRY;
            end else begin
              dqt_state_q <= ST_SCAN;
            end
          end

          // Table scans of both lanes side by side
          ST_SCAN: begin
            if (dqt_scan_done[0]) begin
              dqt_state_q <= ST_CHOOSE;
            end
          end

          // Fine pass at the chosen codes
          // With no code common to both lanes the write eye fails on lane 0.
          ST_CHOOSE: begin
            dqt_fine_q <= 1'b1;
            dqt_tap_q  <= TAP_ZERO;
            if (dqt_write) begin
              dqt_code_q <= dqt_choice[0];
              if (!dqt_choice_found[0]) begin
                dqt_fail_step <= STEP_WRITE;
                dqt_fail_lane <= 1'b0;
                dqt_state_q   <= ST_RETRY;
              end else begin
                dqt_state_q <= ST_VREF;
              end
            end else begin
              dqt_lane_rd_vref <= {dqt_choice[1], dqt_choice[0]};
              dqt_settle_q     <= dqt_both_wait;
              dqt_state_q      <= ST_SETTLE;
            end
          end

          // Width check and results of the eye
          ST_FINAL: begin
            if (!(&dqt_width_ok)) begin
              dqt_fail_step <= dqt_step_q;
              dqt_fail_lane <= dqt_width_lane;
              dqt_state_q   <= ST_RETRY;
            end else if (dqt_write) begin
              dqt_res_wr        <= {dqt_result_tap[1], dqt_result_tap[0]};
              dqt_res_vref_dq   <= dqt_code_q;
              dqt_lane_wr_delay <= {dqt_result_tap[1], dqt_result_tap[0]};
              dqt_state_q       <= ST_PULLIN;
            end else begin
              dqt_res_rd        <= {dqt_result_tap[1], dqt_result_tap[0]};
              dqt_res_rd_vref   <= dqt_lane_rd_vref;
              dqt_lane_rd_delay <= {dqt_result_tap[1], dqt_result_tap[0]};
              dqt_step_q        <= STEP_WRITE;
              dqt_state_q       <= ST_EYE_BEGIN;
            end
          end

          // Oscillator baseline, asked again after a new pull-in if the run
          // fell meanwhile
          // The run starts from a pulled-in debt. From the debt left by the
          // eyes it can end inside the next all-bank burst, which makes the
          // stop late, and the tracker then repeats the run at once. Four
          // late runs in a row fail the step.
          ST_OSC: begin
            if (fsw_dqt_run && !dqt_run_rise) begin
              dqt_osc_req <= 1'b1;
              dqt_state_q <= ST_OSC_WAIT;
            end
          end

          ST_OSC_WAIT: begin
            if (drift_count_valid) begin
              dqt_res_base  <= drift_count;
              dqt_rank_done <= 1'b1;
              dqt_state_q   <= ST_DONE;
            end else if (drift_base_fail) begin
              dqt_fail_step <= STEP_BASE;
              dqt_fail_lane <= 1'b0;
              dqt_state_q   <= ST_RETRY;
            end else if (dqt_run_rise) begin
              dqt_state_q <= ST_PULLIN;
            end
          end

          // One more attempt, then the rank fails
          ST_RETRY: begin
            dqt_attempt_fail <= 1'b1;
            if (!dqt_retry_q) begin
              dqt_retry_q <= 1'b1;
              dqt_state_q <= ST_BEGIN;
            end else begin
              dqt_rank_fail <= 1'b1;
              dqt_rank_done <= 1'b1;
              dqt_state_q   <= ST_DONE;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Session status
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dqt_run_q          <= 1'b0;
      dqt_acc_hist_q     <= 2'b00;
      dqt_mr_ready_q     <= 2'b00;
      dqt_mpc_rd_ready_q <= 1'b0;
      dqt_mpc_wr_ready_q <= 1'b0;
      dqt_lane_valid     <= 1'b0;
    end else begin
      dqt_run_q          <= fsw_dqt_run;
      dqt_acc_hist_q     <= {dqt_acc_hist_q[0], dqt_acc_now};
      dqt_mr_ready_q     <= tim_mr_ready;
      dqt_mpc_rd_ready_q <= tim_mpc_rd_ready;
      dqt_mpc_wr_ready_q <= tim_mpc_wr_ready;
      dqt_lane_valid     <= fsw_dqt_run && (dqt_state_q != ST_IDLE);
    end
  end

endmodule
