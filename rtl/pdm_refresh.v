// =============================================================================
// pdm_refresh.v : refresh rate, rank refresh and command pick
// =============================================================================

module pdm_refresh (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_traffic_en,
    input  wire        fsw_dqt_busy,
    input  wire        fsw_init_busy,
    input  wire [ 1:0] dqt_lev_hold,
    input  wire        fsw_tim_load,
    input  wire        fsw_pullin_req,
    output wire        ref_pullin_done,
    input  wire        fsw_ref_hold,
    input  wire        fsw_freq_window,
    input  wire        fsw_seq_valid,
    input  wire [ 3:0] fsw_seq_cmd,
    input  wire        fsw_seq_rank,
    input  wire [ 3:0] fsw_seq_mrf,
    input  wire [ 7:0] fsw_seq_mrv,
    output wire        ref_seq_accept,
    output wire        ref_quiet,
    input  wire        cfg_two_ranks,
    input  wire        cfg_ref_en,
    input  wire        cfg_mr4_en,
    input  wire        cfg_zq_en,
    input  wire [15:0] cfg_trefi,
    input  wire        cfg_ref_all_bank,
    input  wire [15:0] cfg_tgt_trefi,
    input  wire [23:0] cfg_mr4_interval,
    input  wire [23:0] cfg_zq_interval,
    input  wire [ 6:0] cfg_postpone,
    input  wire [ 6:0] cfg_urgent,
    input  wire [ 6:0] cfg_cat_margin,
    output wire        ref_margin_ok,
    input  wire [15:0] tim_refpb_ready,
    input  wire [ 1:0] tim_refab_ready,
    input  wire [ 1:0] tim_prea_ready,
    input  wire [ 1:0] tim_mr_ready,
    input  wire [ 1:0] tim_mrr_ready,
    input  wire [ 1:0] tim_zql_ready,
    input  wire [15:0] tim_bank_open,
    input  wire [15:0] sched_bank_busy,
    input  wire        sched_head_valid,
    input  wire        sched_head_rank,
    input  wire        dfi_acc_valid,
    input  wire [ 3:0] dfi_acc_cmd,
    input  wire        dfi_acc_rank,
    input  wire [ 2:0] dfi_acc_bank,
    input  wire        dfi_ref_accept,
    input  wire        dfi_mrr_valid,
    input  wire [ 7:0] dfi_mrr_value,
    output wire        ref_cmd_valid,
    output wire        ref_cmd_urgent,
    output wire [ 3:0] ref_cmd,
    output wire        ref_cmd_rank,
    output wire [ 2:0] ref_cmd_bank,
    output wire [ 3:0] ref_cmd_mrf,
    output wire [ 7:0] ref_cmd_mrv,
    output wire [15:0] ref_block,
    output wire [ 1:0] ref_urgent,
    output wire        ref_derate,
    output wire [ 5:0] ref_rank_rate,
    output wire        ref_rate_change,
    output wire [15:0] ref_debt,
    output wire        ref_pending
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer TICK_W = PDM_TREFI_W + 2;
  localparam integer DEBT_W = PDM_DEBT_W + 1;
  localparam integer PULLIN_BANKS = 8;
  localparam integer DEBT_BIAS = 2 * PULLIN_BANKS;

  // The debt registers hold the debt plus twice the pull-in limit, so no
  // signed arithmetic is needed.
  localparam [DEBT_W-1:0] DEBT_ZERO = DEBT_BIAS[DEBT_W-1:0];

  // Largest debt shown on ref_debt
  localparam [DEBT_W-1:0] SHOWN_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam [DEBT_W-1:0] DEBT_SHOWN_MAX = DEBT_ZERO + SHOWN_MAX;

  // Distance below POSTPONE at which a rank falls back to REFAB
  localparam [DEBT_W-1:0] REFAB_MARGIN = 4;

  localparam [TICK_W-1:0] TICK_ONE = {{(TICK_W - 1) {1'b0}}, 1'b1};

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Per-bank interval less one, shifted by the refresh rate
  function [TICK_W-1:0] scaled_interval_m1;
    input [PDM_TREFI_W-1:0] trefi;
    input [PDM_RATE_W-1:0] rate;
    reg [TICK_W-1:0] scaled;
    begin
      case (rate)
        PDM_RATE_4X:   scaled = {trefi, 2'b00};
        PDM_RATE_2X:   scaled = {1'b0, trefi, 1'b0};
        PDM_RATE_1X:   scaled = {2'b00, trefi};
        PDM_RATE_HALF: scaled = {3'b000, trefi[PDM_TREFI_W-1:1]};
        default:       scaled = {4'b0000, trefi[PDM_TREFI_W-1:2]};
      endcase
      scaled_interval_m1 = (scaled == {TICK_W{1'b0}}) ? {TICK_W{1'b0}} : scaled - TICK_ONE;
    end
  endfunction

  // ===========================================================================
  // Set-point copies and start
  // ===========================================================================
  reg [PDM_TREFI_W-1:0] ref_trefi_q;
  reg                   ref_all_bank_q;
  reg                   ref_started_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_trefi_q    <= {PDM_TREFI_W{1'b0}};
      ref_all_bank_q <= 1'b0;
    end else if (fsw_tim_load) begin
      ref_trefi_q    <= cfg_trefi;
      ref_all_bank_q <= cfg_ref_all_bank;
    end
  end

  // Refresh runs with traffic and beside DQ training, which stops traffic.
  wire ref_run_en = fsw_traffic_en || fsw_dqt_busy;

  // Counting starts when traffic is enabled at the end of initialization, or
  // with the DQ training of the boot set point, and stops for the whole of a
  // later initialization, whose DRAM reset takes no refresh, MR4 read or
  // calibration. It also stops when refresh neither runs nor is held off,
  // which happens only after a failed initialization, because the DRAM then
  // holds no data and traffic stays off until the next start.
  reg  ref_dq_seen_q;
  wire ref_stop;

  assign ref_stop = !ref_run_en && !fsw_ref_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_dq_seen_q <= 1'b0;
    end else begin
      ref_dq_seen_q <= fsw_init_busy && (ref_dq_seen_q || fsw_dqt_busy);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_started_q <= 1'b0;
    end else if ((fsw_init_busy && !fsw_dqt_busy && !ref_dq_seen_q) || ref_stop) begin
      ref_started_q <= 1'b0;
    end else if (ref_run_en) begin
      ref_started_q <= 1'b1;
    end
  end

  // Rank count copy
  // CTRL.TWO_RANKS fans out to every port and both channels, and the load
  // delay of that net sat on the MRR pick path into the scheduler, so the
  // engine uses a registered copy. The field is static after INIT_START.
  reg                      ref_two_ranks_q;
  wire [PDM_NUM_RANKS-1:0] ref_rank_used;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_two_ranks_q <= 1'b0;
    end else begin
      ref_two_ranks_q <= cfg_two_ranks;
    end
  end

  assign ref_rank_used = {ref_two_ranks_q, 1'b1};

  // Ranks in write leveling
  // The device takes nothing but the leveling exit, so every command of a
  // leveling rank is withheld at each stage of the pick. The hold counts only
  // during DQ training, because an initialization that cuts a training resets
  // the DRAM out of leveling while the trainer still shows it.
  wire [PDM_NUM_RANKS-1:0] ref_lev;

  assign ref_lev = dqt_lev_hold & {PDM_NUM_RANKS{fsw_dqt_busy}};

  // ===========================================================================
  // Accept history
  // ===========================================================================
  // RD, WR and PRE to another bank place no rule on a refresh or maintenance
  // command, so only the other commands of a rank mask the whole rank. REFAB
  // and PREA are masked by every command of their rank.
  wire                  acc_bus_now;
  wire                  acc_rank_wide_now;
  reg                   acc_valid_q1;
  reg                   acc_rank_q1;
  reg  [PDM_BANK_W-1:0] acc_bank_q1;
  reg                   acc_rank_wide_q1;
  reg                   acc_bus_q1;

  assign acc_bus_now = (dfi_acc_cmd == PDM_CMD_RD) || (dfi_acc_cmd == PDM_CMD_WR) ||
      (dfi_acc_cmd == PDM_CMD_MRR);
  assign acc_rank_wide_now = (dfi_acc_cmd != PDM_CMD_RD) && (dfi_acc_cmd != PDM_CMD_WR) &&
      (dfi_acc_cmd != PDM_CMD_PRE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q1     <= 1'b0;
      acc_rank_q1      <= 1'b0;
      acc_bank_q1      <= {PDM_BANK_W{1'b0}};
      acc_rank_wide_q1 <= 1'b0;
      acc_bus_q1       <= 1'b0;
    end else begin
      acc_valid_q1     <= dfi_acc_valid;
      acc_rank_q1      <= dfi_acc_rank;
      acc_bank_q1      <= dfi_acc_bank;
      acc_rank_wide_q1 <= dfi_acc_valid && acc_rank_wide_now;
      acc_bus_q1       <= dfi_acc_valid && acc_bus_now;
    end
  end

  wire [PDM_NUM_RANKS-1:0] mask_rank_s0;
  wire [PDM_NUM_RANKS-1:0] mask_any_s0;
  wire                     mask_bus_s0;

  assign mask_rank_s0[0] = (acc_rank_wide_q1 && !acc_rank_q1) ||
      (dfi_acc_valid && acc_rank_wide_now && !dfi_acc_rank);
  assign mask_rank_s0[1] = (acc_rank_wide_q1 && acc_rank_q1) ||
      (dfi_acc_valid && acc_rank_wide_now && dfi_acc_rank);
  assign mask_any_s0[0] = (acc_valid_q1 && !acc_rank_q1) || (dfi_acc_valid && !dfi_acc_rank);
  assign mask_any_s0[1] = (acc_valid_q1 && acc_rank_q1) || (dfi_acc_valid && dfi_acc_rank);
  assign mask_bus_s0 = acc_bus_q1 || (dfi_acc_valid && acc_bus_now);

  // Own commands also skip a rank in leveling
  wire [PDM_NUM_RANKS-1:0] mask_own_wide_s0;
  wire [PDM_NUM_RANKS-1:0] mask_own_any_s0;

  assign mask_own_wide_s0 = mask_rank_s0 | ref_lev;
  assign mask_own_any_s0  = mask_any_s0 | ref_lev;

  // ===========================================================================
  // Refresh rate and interval
  // ===========================================================================
  reg  [PDM_RATE_W-1:0] ref_rate_q         [0:PDM_NUM_RANKS-1];
  reg  [PDM_RATE_W-1:0] ref_worse_rate_q;
  reg                   ref_derate_q;
  reg                   ref_rate_change_q;
  reg  [    TICK_W-1:0] ref_interval_m1_q;
  wire [PDM_RATE_W-1:0] ref_worse_rate_d;
  wire [    TICK_W-1:0] ref_interval_m1_d;
  wire [    TICK_W-1:0] ref_load_m1;
  wire [    TICK_W-1:0] ref_run_m1;
  wire [    TICK_W-1:0] ref_tgt_m1;
  wire [    TICK_W-1:0] ref_window_m1;
  wire [PDM_RATE_W-1:0] mrr_rate;
  wire                  maint_mrr_response;
  wire                  maint_mrr_rank;

  // Codes above RATE_HOT are stored as RATE_HOT.
  assign mrr_rate = (dfi_mrr_value > {5'b00000, PDM_RATE_HOT}) ? PDM_RATE_HOT :
      dfi_mrr_value[PDM_RATE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rate_q[0] <= PDM_RATE_1X;
      ref_rate_q[1] <= PDM_RATE_1X;
    end else if (maint_mrr_response) begin
      ref_rate_q[maint_mrr_rank] <= mrr_rate;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rate_change_q <= 1'b0;
    end else begin
      ref_rate_change_q <= maint_mrr_response && (ref_rate_q[maint_mrr_rank] != mrr_rate);
    end
  end

  // ===========================================================================
  // Interval across a clock change
  // ===========================================================================
  // Between the PHY's acknowledge and its ready either clock may run, so every
  // edge counts as the longest period in play. That is the smallest TREFI of
  // the running copy and of every set point requested since the window
  // opened, kept because an abort can change the target inside the window.
  // From the tagged ready to the timing load the requested set point's clock
  // runs, and its interval is used at once.
  reg  [PDM_TREFI_W-1:0] ref_window_trefi_q;
  reg                    ref_window_q;
  reg                    ref_clock_new_q;
  wire                   ref_restart;
  wire [     TICK_W-1:0] ref_restart_m1;
  wire [PDM_TREFI_W-1:0] ref_window_base;
  wire [PDM_TREFI_W-1:0] ref_window_trefi;

  assign ref_window_base  = ref_window_q ? ref_window_trefi_q : ref_trefi_q;
  assign ref_window_trefi = (cfg_tgt_trefi < ref_window_base) ? cfg_tgt_trefi : ref_window_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_window_trefi_q <= {PDM_TREFI_W{1'b0}};
      ref_window_q       <= 1'b0;
      ref_clock_new_q    <= 1'b0;
    end else begin
      ref_window_trefi_q <= ref_window_trefi;
      ref_window_q       <= fsw_freq_window;
      ref_clock_new_q    <= !fsw_tim_load && !fsw_freq_window && (ref_clock_new_q || ref_window_q);
    end
  end

  assign ref_load_m1 = scaled_interval_m1(cfg_trefi, ref_worse_rate_q);
  assign ref_run_m1 = scaled_interval_m1(ref_trefi_q, ref_worse_rate_q);
  assign ref_tgt_m1 = scaled_interval_m1(cfg_tgt_trefi, ref_worse_rate_q);
  assign ref_window_m1 = scaled_interval_m1(ref_window_trefi, ref_worse_rate_q);
  assign ref_interval_m1_d = fsw_tim_load ? ref_load_m1 : fsw_freq_window ? ref_window_m1 :
      ref_clock_new_q ? ref_tgt_m1 : ref_run_m1;

  // A window interval below the one in use means that a slower clock may now
  // run, so the ranks restart their count with a tick. The restart cycle may
  // already run on the slower clock, so it counts as the first edge of the
  // new interval.
  assign ref_restart = fsw_freq_window && !fsw_tim_load && (ref_window_m1 < ref_interval_m1_q);
  assign ref_restart_m1 = (ref_window_m1 == {TICK_W{1'b0}}) ? ref_window_m1 :
      ref_window_m1 - TICK_ONE;

  // DQ training holds MR4 polling, so the rate of the device is not known
  // from its start until the first MR4 read after it, and the hot rate is
  // taken in between.
  reg ref_dq_hot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_dq_hot_q <= 1'b0;
    end else if (fsw_dqt_busy) begin
      ref_dq_hot_q <= 1'b1;
    end else if (maint_mrr_response) begin
      ref_dq_hot_q <= 1'b0;
    end
  end

  assign ref_worse_rate_d = ref_dq_hot_q ? PDM_RATE_HOT :
      (ref_two_ranks_q && (ref_rate_q[1] > ref_rate_q[0])) ? ref_rate_q[1] : ref_rate_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_worse_rate_q  <= PDM_RATE_1X;
      ref_derate_q      <= 1'b0;
      ref_interval_m1_q <= {TICK_W{1'b0}};
    end else begin
      ref_worse_rate_q  <= ref_worse_rate_d;
      ref_derate_q      <= (ref_worse_rate_d >= PDM_RATE_DERATE);
      ref_interval_m1_q <= ref_interval_m1_d;
    end
  end

  // ===========================================================================
  // Burst window steps
  // ===========================================================================
  // A step is one per-bank interval at RATE_1X of the clock that runs, taken
  // as TREFI + 1 cycles so that 16 steps are never shorter than two tREFI of
  // the device. From the acknowledge to the ready either clock may run, so no
  // step ends, and the count starts again from the requested set point's
  // TREFI.
  reg  [PDM_TREFI_W-1:0] ref_step_count_q;
  reg                    ref_step_q;
  wire                   ref_step_hold;
  wire [PDM_TREFI_W-1:0] ref_step_base;

  assign ref_step_hold = fsw_freq_window || ref_window_q;
  assign ref_step_base = (ref_window_q || ref_clock_new_q) ? cfg_tgt_trefi : ref_trefi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_step_count_q <= {PDM_TREFI_W{1'b0}};
      ref_step_q       <= 1'b0;
    end else begin
      ref_step_q <= !ref_step_hold && (ref_step_count_q == {PDM_TREFI_W{1'b0}});
      if (ref_step_hold || (ref_step_count_q == {PDM_TREFI_W{1'b0}})) begin
        ref_step_count_q <= ref_step_base;
      end else begin
        ref_step_count_q <= ref_step_count_q - {{(PDM_TREFI_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // At RATE_1X and slower, outside clock changes, the ticks of 17 steps and
  // the debt's range of -16 to POSTPONE keep any window at 106 refreshes or
  // fewer, so the ranks' credits are not consulted once the channel has run
  // so for 17 steps.
  localparam [4:0] CALM_STEPS = 5'd17;

  reg  [                          4:0] ref_calm_q;
  wire                                 ref_burst_free;
  wire [PDM_NUM_RANKS*PDM_BURST_W-1:0] ref_burst_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_calm_q <= CALM_STEPS;
    end else if (ref_step_hold || (ref_worse_rate_q > PDM_RATE_1X)) begin
      ref_calm_q <= 5'd0;
    end else if (ref_step_q && (ref_calm_q != CALM_STEPS)) begin
      ref_calm_q <= ref_calm_q + 5'd1;
    end
  end

  assign ref_burst_free  = (ref_calm_q == CALM_STEPS);

  assign ref_rank_rate   = {ref_rate_q[1], ref_rate_q[0]};
  assign ref_derate      = ref_derate_q;
  assign ref_rate_change = ref_rate_change_q;

  // ===========================================================================
  // Ranks
  // ===========================================================================
  wire [                  DEBT_W-1:0] ref_urgent_level;
  wire [                  DEBT_W-1:0] ref_postpone_level;
  wire [                  DEBT_W-1:0] ref_refab_level;
  wire [           PDM_NUM_RANKS-1:0] rank_cand_s0;
  wire [           PDM_NUM_RANKS-1:0] rank_refab_s0;
  wire [           PDM_NUM_RANKS-1:0] rank_urgent_s0;
  wire [           PDM_NUM_RANKS-1:0] rank_settled;
  wire [           PDM_NUM_RANKS-1:0] rank_yield;
  wire [PDM_NUM_RANKS*PDM_BANK_W-1:0] rank_bank_s0;

  wire [    PDM_NUM_RANKS*DEBT_W-1:0] ref_debt_stored;

  assign ref_urgent_level   = {1'b0, cfg_urgent} + DEBT_ZERO;
  assign ref_postpone_level = {1'b0, cfg_postpone} + DEBT_ZERO;
  assign ref_refab_level    = ref_postpone_level - REFAB_MARGIN;

  genvar rank;
  generate
    for (rank = 0; rank < PDM_NUM_RANKS; rank = rank + 1) begin : g_rank
      pdm_refresh_rank #(
          .RANK(rank)
      ) u_rank (
          .clk               (clk),
          .rst_n             (rst_n),
          .rank_running      (ref_started_q && cfg_ref_en && ref_rank_used[rank]),
          .rank_all_bank     (ref_all_bank_q),
          .sched_head_valid  (sched_head_valid),
          .sched_head_rank   (sched_head_rank),
          .fsw_init_busy     (fsw_init_busy),
          .fsw_traffic_en    (ref_run_en),
          .fsw_tim_load      (fsw_tim_load),
          .fsw_pullin_req    (fsw_pullin_req),
          .fsw_ref_hold      (fsw_ref_hold),
          .ref_load_m1       (ref_load_m1),
          .ref_interval_m1   (ref_interval_m1_q),
          .ref_restart       (ref_restart),
          .ref_restart_m1    (ref_restart_m1),
          .ref_urgent_level  (ref_urgent_level),
          .ref_postpone_level(ref_postpone_level),
          .ref_refab_level   (ref_refab_level),
          .ref_burst_step    (ref_step_q),
          .ref_burst_free    (ref_burst_free),
          .ref_burst_pending (ref_burst_pending[rank*PDM_BURST_W+:PDM_BURST_W]),
          .dfi_acc_valid     (dfi_acc_valid),
          .dfi_acc_cmd       (dfi_acc_cmd),
          .dfi_acc_rank      (dfi_acc_rank),
          .dfi_acc_bank      (dfi_acc_bank),
          .acc_valid_q1      (acc_valid_q1),
          .acc_rank_q1       (acc_rank_q1),
          .acc_bank_q1       (acc_bank_q1),
          .mask_wide_s0      (mask_own_wide_s0[rank]),
          .mask_any_s0       (mask_own_any_s0[rank]),
          .tim_refpb_ready   (tim_refpb_ready[rank*PDM_NUM_BANKS+:PDM_NUM_BANKS]),
          .tim_refab_ready   (tim_refab_ready[rank]),
          .tim_bank_open     (tim_bank_open[rank*PDM_NUM_BANKS+:PDM_NUM_BANKS]),
          .sched_bank_busy   (sched_bank_busy[rank*PDM_NUM_BANKS+:PDM_NUM_BANKS]),
          .rank_cand_s0      (rank_cand_s0[rank]),
          .rank_refab_s0     (rank_refab_s0[rank]),
          .rank_urgent_s0    (rank_urgent_s0[rank]),
          .rank_act_hold     (ref_urgent[rank]),
          .rank_yield        (rank_yield[rank]),
          .rank_bank_s0      (rank_bank_s0[rank*PDM_BANK_W+:PDM_BANK_W]),
          .rank_settled      (rank_settled[rank]),
          .rank_debt         (ref_debt_stored[rank*DEBT_W+:DEBT_W]),
          .rank_block        (ref_block[rank*PDM_NUM_BANKS+:PDM_NUM_BANKS])
      );
    end
  endgenerate

  // ===========================================================================
  // Training margin
  // ===========================================================================
  // The margin is added to the debt rather than taken from POSTPONE, so a
  // margin above POSTPONE needs a pulled-in debt and never wraps.
  localparam integer MARGIN_W = DEBT_W + 1;

  reg     [PDM_NUM_RANKS-1:0] ref_rank_margin;
  reg                         ref_margin_ok_q;
  wire    [     MARGIN_W-1:0] ref_margin_limit;
  integer                     margin_rank;

  assign ref_margin_limit = {1'b0, ref_postpone_level};

  always @(*) begin
    for (margin_rank = 0; margin_rank < PDM_NUM_RANKS; margin_rank = margin_rank + 1) begin
      ref_rank_margin[margin_rank] = !ref_rank_used[margin_rank] ||
          (({1'b0, ref_debt_stored[margin_rank*DEBT_W+:DEBT_W]} + {2'b00, cfg_cat_margin}) <=
           ref_margin_limit);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_margin_ok_q <= 1'b0;
    end else begin
      ref_margin_ok_q <= &ref_rank_margin;
    end
  end

  assign ref_margin_ok = ref_margin_ok_q;

  reg ref_pullin_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pullin_done_q <= 1'b0;
    end else begin
      ref_pullin_done_q <= fsw_pullin_req && (&rank_settled);
    end
  end

  assign ref_pullin_done = ref_pullin_done_q;

  // ===========================================================================
  // Debt for the registers
  // ===========================================================================
  // Debts above 127 are shown as 127.
  reg     [PDM_NUM_RANKS*DEBT_W-1:0] ref_debt_q;
  integer                            shown_rank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_debt_q <= {(PDM_NUM_RANKS * DEBT_W) {1'b0}};
    end else begin
      for (shown_rank = 0; shown_rank < PDM_NUM_RANKS; shown_rank = shown_rank + 1) begin
        ref_debt_q[shown_rank*DEBT_W+:DEBT_W] <=
            (ref_debt_stored[shown_rank*DEBT_W+:DEBT_W] > DEBT_SHOWN_MAX) ? SHOWN_MAX :
            ref_debt_stored[shown_rank*DEBT_W+:DEBT_W] - DEBT_ZERO;
      end
    end
  end

  assign ref_debt = ref_debt_q;

  // ===========================================================================
  // MR4 polling and ZQ calibration
  // ===========================================================================
  wire maint_mrr_cand_s0;
  wire maint_mrr_rank_s0;
  wire maint_mrr_wait;
  wire maint_zq_cand_s0;
  wire maint_zq_latch;
  wire maint_zq_rank;

  pdm_refresh_maint u_maint (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsw_traffic_en    (ref_run_en),
      .fsw_init_busy     (fsw_init_busy),
      .fsw_tim_load      (fsw_tim_load),
      .fsw_ref_hold      (fsw_ref_hold),
      .cfg_mr4_en        (cfg_mr4_en),
      .cfg_zq_en         (cfg_zq_en),
      .cfg_mr4_interval  (cfg_mr4_interval),
      .cfg_zq_interval   (cfg_zq_interval),
      .maint_started     (ref_started_q),
      .maint_rank_used   (ref_rank_used),
      .tim_mr_ready      (tim_mr_ready),
      .tim_mrr_ready     (tim_mrr_ready),
      .tim_zql_ready     (tim_zql_ready),
      .mask_rank_s0      (mask_own_wide_s0),
      .mask_bus_s0       (mask_bus_s0),
      .dfi_ref_accept    (dfi_ref_accept),
      .ref_cmd           (ref_cmd),
      .ref_cmd_rank      (ref_cmd_rank),
      .dfi_mrr_valid     (dfi_mrr_valid),
      .maint_mrr_cand_s0 (maint_mrr_cand_s0),
      .maint_mrr_rank_s0 (maint_mrr_rank_s0),
      .maint_mrr_response(maint_mrr_response),
      .maint_mrr_rank    (maint_mrr_rank),
      .maint_mrr_wait    (maint_mrr_wait),
      .maint_zq_cand_s0  (maint_zq_cand_s0),
      .maint_zq_latch    (maint_zq_latch),
      .maint_zq_rank     (maint_zq_rank)
  );

  // ===========================================================================
  // Sequencer port command
  // ===========================================================================
  // The port command is rank-wide, so its accept masks the copies picked in
  // the two cycles before, and the sequencer drops it in the next cycle.
  wire port_mrw_s0;
  wire port_prea_s0;
  wire port_cand_s0;
  reg  pick_port_s1;
  reg  ref_port_s2;

  assign port_mrw_s0 = (fsw_seq_cmd == PDM_CMD_MRW) && tim_mr_ready[fsw_seq_rank] &&
      !mask_rank_s0[fsw_seq_rank];
  assign port_prea_s0 = (fsw_seq_cmd == PDM_CMD_PREA) && tim_prea_ready[fsw_seq_rank] &&
      !mask_any_s0[fsw_seq_rank];
  assign port_cand_s0 = fsw_seq_valid && (port_mrw_s0 || port_prea_s0);

  // ===========================================================================
  // Command pick, stage 0
  // ===========================================================================
  reg                   pick_valid_s0;
  reg                   pick_port_s0;
  reg                   pick_urgent_s0;
  reg  [ PDM_CMD_W-1:0] pick_cmd_s0;
  reg                   pick_rank_s0;
  reg  [PDM_BANK_W-1:0] pick_bank_s0;
  reg  [ PDM_MRF_W-1:0] pick_mrf_s0;
  reg  [ PDM_MRV_W-1:0] pick_mrv_s0;
  wire                  pick_first_s0;
  wire                  pick_second_s0;
  wire [ PDM_CMD_W-1:0] pick_first_cmd_s0;
  wire [ PDM_CMD_W-1:0] pick_second_cmd_s0;
  wire [PDM_BANK_W-1:0] pick_first_bank_s0;
  wire [PDM_BANK_W-1:0] pick_second_bank_s0;
  reg                   pick_valid_s1;
  reg                   pick_urgent_s1;
  reg  [ PDM_CMD_W-1:0] pick_cmd_s1;
  reg                   pick_rank_s1;
  reg  [PDM_BANK_W-1:0] pick_bank_s1;
  reg  [ PDM_MRF_W-1:0] pick_mrf_s1;
  reg  [ PDM_MRV_W-1:0] pick_mrv_s1;

  // Rank order
  // A rank whose refresh is already in stage 1 goes second, so the other rank
  // fills the tPBR2PBR gap instead of a pick that the rank mask will drop.
  assign pick_first_s0 = pick_valid_s1 && !pick_port_s1 && !pick_rank_s1 &&
      ((pick_cmd_s1 == PDM_CMD_REFPB) || (pick_cmd_s1 == PDM_CMD_REFAB));
  assign pick_second_s0 = !pick_first_s0;
  assign pick_first_cmd_s0 = rank_refab_s0[pick_first_s0] ? PDM_CMD_REFAB : PDM_CMD_REFPB;
  assign pick_second_cmd_s0 = rank_refab_s0[pick_second_s0] ? PDM_CMD_REFAB : PDM_CMD_REFPB;
  assign pick_first_bank_s0 = rank_refab_s0[pick_first_s0] ? {PDM_BANK_W{1'b0}} :
      rank_bank_s0[pick_first_s0*PDM_BANK_W+:PDM_BANK_W];
  assign pick_second_bank_s0 = rank_refab_s0[pick_second_s0] ? {PDM_BANK_W{1'b0}} :
      rank_bank_s0[pick_second_s0*PDM_BANK_W+:PDM_BANK_W];

  // Urgent refresh, port command, ZQ, MRR, then refresh that yields to traffic.
  // The slot writes of a switch run beside traffic, so a rank near its limit
  // is refreshed before them.
  wire pick_ref_urgent_s0;

  assign pick_ref_urgent_s0 = (rank_cand_s0[pick_first_s0] && rank_urgent_s0[pick_first_s0]) ||
      (rank_cand_s0[pick_second_s0] && rank_urgent_s0[pick_second_s0]);

  always @(*) begin
    pick_valid_s0  = 1'b1;
    pick_port_s0   = 1'b0;
    pick_urgent_s0 = 1'b0;
    pick_cmd_s0    = pick_first_cmd_s0;
    pick_rank_s0   = pick_first_s0;
    pick_bank_s0   = pick_first_bank_s0;
    pick_mrf_s0    = {PDM_MRF_W{1'b0}};
    pick_mrv_s0    = {PDM_MRV_W{1'b0}};
    if (port_cand_s0 && !pick_ref_urgent_s0) begin
      pick_port_s0   = 1'b1;
      pick_urgent_s0 = 1'b1;
      pick_cmd_s0    = fsw_seq_cmd;
      pick_rank_s0   = fsw_seq_rank;
      pick_bank_s0   = {PDM_BANK_W{1'b0}};
      pick_mrf_s0    = fsw_seq_mrf;
      pick_mrv_s0    = fsw_seq_mrv;
    end else if (rank_cand_s0[pick_first_s0] && rank_urgent_s0[pick_first_s0]) begin
      pick_urgent_s0 = 1'b1;
    end else if (rank_cand_s0[pick_second_s0] && rank_urgent_s0[pick_second_s0]) begin
      pick_urgent_s0 = 1'b1;
      pick_cmd_s0    = pick_second_cmd_s0;
      pick_rank_s0   = pick_second_s0;
      pick_bank_s0   = pick_second_bank_s0;
    end else if (maint_zq_cand_s0) begin
      pick_cmd_s0  = maint_zq_latch ? PDM_CMD_ZQLATCH : PDM_CMD_ZQSTART;
      pick_rank_s0 = maint_zq_rank;
      pick_bank_s0 = {PDM_BANK_W{1'b0}};
    end else if (maint_mrr_cand_s0 && !fsw_dqt_busy) begin
      pick_cmd_s0  = PDM_CMD_MRR;
      pick_rank_s0 = maint_mrr_rank_s0;
      pick_bank_s0 = {PDM_BANK_W{1'b0}};
      pick_mrf_s0  = PDM_MRF_REF_RATE;
    end else if (rank_cand_s0[pick_first_s0]) begin
      pick_rank_s0 = pick_first_s0;
    end else if (rank_cand_s0[pick_second_s0]) begin
      pick_cmd_s0  = pick_second_cmd_s0;
      pick_rank_s0 = pick_second_s0;
      pick_bank_s0 = pick_second_bank_s0;
    end else begin
      pick_valid_s0 = 1'b0;
    end
  end

  // ===========================================================================
  // Stage 1
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s1  <= 1'b0;
      pick_port_s1   <= 1'b0;
      pick_urgent_s1 <= 1'b0;
      pick_cmd_s1    <= PDM_CMD_NOP;
      pick_rank_s1   <= 1'b0;
      pick_bank_s1   <= {PDM_BANK_W{1'b0}};
      pick_mrf_s1    <= {PDM_MRF_W{1'b0}};
      pick_mrv_s1    <= {PDM_MRV_W{1'b0}};
    end else begin
      pick_valid_s1  <= pick_valid_s0;
      pick_port_s1   <= pick_valid_s0 && pick_port_s0;
      pick_urgent_s1 <= pick_urgent_s0;
      pick_cmd_s1    <= pick_cmd_s0;
      pick_rank_s1   <= pick_rank_s0;
      pick_bank_s1   <= pick_bank_s0;
      pick_mrf_s1    <= pick_mrf_s0;
      pick_mrv_s1    <= pick_mrv_s0;
    end
  end

  // Last mask: a conflicting accept in this cycle drops the pick, and stage 0
  // tries again from fresh ready bits.
  wire pick_whole_rank_s1;
  wire mask_s1;
  wire pick_go_s1;

  assign pick_whole_rank_s1 = (pick_cmd_s1 == PDM_CMD_REFAB) || (pick_cmd_s1 == PDM_CMD_PREA);
  assign mask_s1 = (dfi_acc_valid && (((dfi_acc_rank == pick_rank_s1) && (acc_rank_wide_now ||
      pick_whole_rank_s1 || ((pick_cmd_s1 == PDM_CMD_REFPB) && (dfi_acc_bank == pick_bank_s1)))) ||
      ((pick_cmd_s1 == PDM_CMD_MRR) && acc_bus_now))) ||
      ((pick_cmd_s1 == PDM_CMD_REFPB) && rank_yield[pick_rank_s1]) ||
      (!pick_port_s1 && ref_lev[pick_rank_s1]);

  // Own commands stop at once when traffic stops or the hold-off starts, except
  // the ZQLATCH of a calibration in progress. The port command goes on.
  assign pick_go_s1 = pick_port_s1 || (ref_run_en &&
                                       (!fsw_ref_hold || (pick_cmd_s1 == PDM_CMD_ZQLATCH)));

  // ===========================================================================
  // Stage 2 and presented command
  // ===========================================================================
  reg                  ref_valid_s2;
  reg                  ref_urgent_s2;
  reg [ PDM_CMD_W-1:0] ref_cmd_s2;
  reg                  ref_rank_s2;
  reg [PDM_BANK_W-1:0] ref_bank_s2;
  reg [ PDM_MRF_W-1:0] ref_mrf_s2;
  reg [ PDM_MRV_W-1:0] ref_mrv_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_s2  <= 1'b0;
      ref_port_s2   <= 1'b0;
      ref_urgent_s2 <= 1'b0;
      ref_cmd_s2    <= PDM_CMD_NOP;
      ref_rank_s2   <= 1'b0;
      ref_bank_s2   <= {PDM_BANK_W{1'b0}};
      ref_mrf_s2    <= {PDM_MRF_W{1'b0}};
      ref_mrv_s2    <= {PDM_MRV_W{1'b0}};
    end else begin
      ref_valid_s2  <= pick_valid_s1 && !mask_s1 && pick_go_s1;
      ref_port_s2   <= pick_port_s1 && !mask_s1;
      ref_urgent_s2 <= pick_urgent_s1;
      ref_cmd_s2    <= pick_cmd_s1;
      ref_rank_s2   <= pick_rank_s1;
      ref_bank_s2   <= pick_bank_s1;
      ref_mrf_s2    <= pick_mrf_s1;
      ref_mrv_s2    <= pick_mrv_s1;
    end
  end

  // Refreshes in the pick
  // A refresh in stage 1 or 2 is not yet taken from its rank's burst credit,
  // so its weight is reserved until the accept reaches the credit.
  function [PDM_BURST_W-1:0] burst_weight;
    input valid;
    input [PDM_CMD_W-1:0] cmd;
    begin
      burst_weight = !valid ? {PDM_BURST_W{1'b0}} :
          (cmd == PDM_CMD_REFAB) ? PDM_NUM_BANKS[PDM_BURST_W-1:0] :
          (cmd == PDM_CMD_REFPB) ? {{(PDM_BURST_W - 1) {1'b0}}, 1'b1} : {PDM_BURST_W{1'b0}};
    end
  endfunction

  genvar pending_rank;
  generate
    for (
        pending_rank = 0; pending_rank < PDM_NUM_RANKS; pending_rank = pending_rank + 1
    ) begin : g_pending
      localparam [0:0] PENDING_RANK = pending_rank;

      assign ref_burst_pending[pending_rank*PDM_BURST_W+:PDM_BURST_W] = burst_weight(
          pick_valid_s1 && !pick_port_s1 && (pick_rank_s1 == PENDING_RANK), pick_cmd_s1
      ) + burst_weight(
          ref_valid_s2 && !ref_port_s2 && (ref_rank_s2 == PENDING_RANK), ref_cmd_s2
      );
    end
  endgenerate

  // The valid of an own command is cut at once when traffic stops, because the
  // sequencer owns the command bus from that cycle on.
  wire ref_own_go;

  assign ref_own_go = ref_run_en && (!fsw_ref_hold || (ref_cmd_s2 == PDM_CMD_ZQLATCH));

  // A REFAB decided in a pull-in is cut when its rank leaves the fallback,
  // because the pull-in may end while it is in the pipeline.
  wire ref_refab_live;

  assign ref_refab_live = (ref_cmd_s2 != PDM_CMD_REFAB) || rank_refab_s0[ref_rank_s2];

  // A REFPB of a rank that yields to the scheduler's head is cut as well
  wire ref_refpb_live;

  assign ref_refpb_live = (ref_cmd_s2 != PDM_CMD_REFPB) || !rank_yield[ref_rank_s2];

  // An own command of a rank that has entered leveling is cut as well
  wire ref_lev_live;

  assign ref_lev_live = ref_port_s2 || !ref_lev[ref_rank_s2];

  // Presented command
  assign ref_cmd_valid  = ref_valid_s2 && ref_refab_live && ref_refpb_live && ref_lev_live &&
      (ref_port_s2 ? fsw_seq_valid : ref_own_go);
  assign ref_seq_accept = dfi_ref_accept && ref_port_s2;

  assign ref_cmd_urgent = ref_urgent_s2;
  assign ref_cmd = ref_cmd_s2;
  assign ref_cmd_rank = ref_rank_s2;
  assign ref_cmd_bank = ref_bank_s2;
  assign ref_cmd_mrf = ref_mrf_s2;
  assign ref_cmd_mrv = ref_mrv_s2;

  // ===========================================================================
  // Quiet
  // ===========================================================================
  wire ref_own_busy;

  assign ref_own_busy = (pick_valid_s1 && !pick_port_s1) || (ref_valid_s2 && !ref_port_s2);
  assign ref_quiet    = fsw_ref_hold && !ref_own_busy && !maint_zq_latch && !maint_mrr_wait;

  // A refresh or ZQ command of its own waits or is on its way, or a
  // calibration is open. The trainer enters leveling only with nothing
  // pending, so no calibration of the rank spans a leveling session.
  assign ref_pending  = (|rank_cand_s0) || maint_zq_cand_s0 || maint_zq_latch || ref_own_busy;

endmodule
