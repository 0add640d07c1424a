// =============================================================================
// pdm_refresh.v : per-bank refresh, MR4 polling and ZQ calibration
// =============================================================================

module pdm_refresh (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_traffic_en,
    input  wire        fsw_tim_load,
    input  wire        fsw_pullin_req,
    output wire        ref_pullin_done,
    input  wire        cfg_two_ranks,
    input  wire        cfg_ref_en,
    input  wire        cfg_mr4_en,
    input  wire        cfg_zq_en,
    input  wire [15:0] cfg_trefi,
    input  wire [23:0] cfg_mr4_interval,
    input  wire [23:0] cfg_zq_interval,
    input  wire [ 6:0] cfg_postpone,
    input  wire [ 6:0] cfg_urgent,
    input  wire [15:0] tim_refpb_ready,
    input  wire [ 1:0] tim_refab_ready,
    input  wire [ 1:0] tim_mr_ready,
    input  wire [ 1:0] tim_mrr_ready,
    input  wire [ 1:0] tim_zql_ready,
    input  wire [15:0] tim_bank_open,
    input  wire [15:0] sched_bank_busy,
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
    output wire [15:0] ref_block,
    output wire        ref_derate,
    output wire [ 5:0] ref_rank_rate,
    output wire        ref_rate_change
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

  // The debt registers hold the debt plus the pull-in limit, so a rank that is
  // fully pulled in reads zero and no signed arithmetic is needed.
  localparam [DEBT_W-1:0] DEBT_ZERO = PULLIN_BANKS[DEBT_W-1:0];
  localparam [DEBT_W-1:0] DEBT_FLOOR = {DEBT_W{1'b0}};
  localparam [DEBT_W-1:0] DEBT_REFAB = PDM_NUM_BANKS[DEBT_W-1:0];
  localparam [DEBT_W-1:0] DEBT_ONE = {{(DEBT_W - 1) {1'b0}}, 1'b1};

  localparam [TICK_W-1:0] TICK_ONE = {{(TICK_W - 1) {1'b0}}, 1'b1};
  localparam [PDM_INTERVAL_W-1:0] INTERVAL_ONE = {{(PDM_INTERVAL_W - 1) {1'b0}}, 1'b1};

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function [PDM_BANK_W-1:0] first_bank;
    input [PDM_NUM_BANKS-1:0] banks;
    integer i;
    begin
      first_bank = {PDM_BANK_W{1'b0}};
      for (i = PDM_NUM_BANKS - 1; i >= 0; i = i - 1) begin
        if (banks[i]) begin
          first_bank = i[PDM_BANK_W-1:0];
        end
      end
    end
  endfunction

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

  function [PDM_INTERVAL_W-1:0] interval_m1;
    input [PDM_INTERVAL_W-1:0] interval;
    begin
      interval_m1 = (interval == {PDM_INTERVAL_W{1'b0}}) ? interval : interval - INTERVAL_ONE;
    end
  endfunction

  // ===========================================================================
  // Set-point copies and start
  // ===========================================================================
  reg  [   PDM_TREFI_W-1:0] ref_trefi_q;
  reg  [PDM_INTERVAL_W-1:0] ref_mr4_m1_q;
  reg  [PDM_INTERVAL_W-1:0] ref_zq_m1_q;
  reg                       ref_started_q;
  wire [PDM_INTERVAL_W-1:0] ref_mr4_load_m1;
  wire [PDM_INTERVAL_W-1:0] ref_zq_load_m1;

  assign ref_mr4_load_m1 = interval_m1(cfg_mr4_interval);
  assign ref_zq_load_m1  = interval_m1(cfg_zq_interval);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_trefi_q  <= {PDM_TREFI_W{1'b0}};
      ref_mr4_m1_q <= {PDM_INTERVAL_W{1'b0}};
      ref_zq_m1_q  <= {PDM_INTERVAL_W{1'b0}};
    end else if (fsw_tim_load) begin
      ref_trefi_q  <= cfg_trefi;
      ref_mr4_m1_q <= ref_mr4_load_m1;
      ref_zq_m1_q  <= ref_zq_load_m1;
    end
  end

  // Counting starts when traffic is first enabled, at the end of initialization.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_started_q <= 1'b0;
    end else if (fsw_traffic_en) begin
      ref_started_q <= 1'b1;
    end
  end

  wire [PDM_NUM_RANKS-1:0] ref_rank_used;

  assign ref_rank_used = {cfg_two_ranks, 1'b1};

  // ===========================================================================
  // Accept history
  // ===========================================================================
  // RD, WR and PRE to another bank place no rule on a refresh or maintenance
  // command, so only the other commands of a rank mask the whole rank.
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
  wire                     mask_bus_s0;

  assign mask_rank_s0[0] = (acc_rank_wide_q1 && !acc_rank_q1) ||
      (dfi_acc_valid && acc_rank_wide_now && !dfi_acc_rank);
  assign mask_rank_s0[1] = (acc_rank_wide_q1 && acc_rank_q1) ||
      (dfi_acc_valid && acc_rank_wide_now && dfi_acc_rank);
  assign mask_bus_s0 = acc_bus_q1 || (dfi_acc_valid && acc_bus_now);

  // ===========================================================================
  // Refresh rate
  // ===========================================================================
  reg  [PDM_RATE_W-1:0] ref_rate_q        [0:PDM_NUM_RANKS-1];
  reg  [PDM_RATE_W-1:0] ref_worse_rate_q;
  reg                   ref_derate_q;
  reg                   ref_rate_change_q;
  reg  [    TICK_W-1:0] ref_interval_m1_q;
  wire [PDM_RATE_W-1:0] ref_worse_rate_d;
  wire [    TICK_W-1:0] ref_interval_m1_d;
  wire [    TICK_W-1:0] ref_load_m1;
  wire [PDM_RATE_W-1:0] mrr_rate;
  reg                   mrr_wait_q;
  reg                   mrr_rank_q;
  wire                  mrr_response;

  // Codes above RATE_HOT are stored as RATE_HOT.
  assign mrr_rate = (dfi_mrr_value > {5'b00000, PDM_RATE_HOT}) ? PDM_RATE_HOT :
      dfi_mrr_value[PDM_RATE_W-1:0];
  assign mrr_response = dfi_mrr_valid && mrr_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rate_q[0] <= PDM_RATE_1X;
      ref_rate_q[1] <= PDM_RATE_1X;
    end else if (mrr_response) begin
      ref_rate_q[mrr_rank_q] <= mrr_rate;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rate_change_q <= 1'b0;
    end else begin
      ref_rate_change_q <= mrr_response && (ref_rate_q[mrr_rank_q] != mrr_rate);
    end
  end

  assign ref_interval_m1_d = scaled_interval_m1(ref_trefi_q, ref_worse_rate_q);
  assign ref_load_m1 = scaled_interval_m1(cfg_trefi, ref_worse_rate_q);

  assign ref_worse_rate_d = (cfg_two_ranks && (ref_rate_q[1] > ref_rate_q[0])) ? ref_rate_q[1] :
      ref_rate_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_worse_rate_q  <= PDM_RATE_1X;
      ref_derate_q      <= 1'b0;
      ref_interval_m1_q <= {TICK_W{1'b0}};
    end else begin
      ref_worse_rate_q  <= ref_worse_rate_d;
      ref_derate_q      <= (ref_worse_rate_d >= PDM_RATE_DERATE);
      ref_interval_m1_q <= fsw_tim_load ? ref_load_m1 : ref_interval_m1_d;
    end
  end

  assign ref_rank_rate   = {ref_rate_q[1], ref_rate_q[0]};
  assign ref_derate      = ref_derate_q;
  assign ref_rate_change = ref_rate_change_q;

  // ===========================================================================
  // Per-rank tick, debt, round and target
  // ===========================================================================
  wire [                  DEBT_W-1:0] ref_urgent_level;
  wire [                  DEBT_W-1:0] ref_postpone_level;
  wire                                acc_refpb;
  wire                                acc_refab;

  wire [           PDM_NUM_RANKS-1:0] rank_cand_s0;
  wire [           PDM_NUM_RANKS-1:0] rank_urgent_s0;
  wire [           PDM_NUM_RANKS-1:0] rank_settled;
  wire [PDM_NUM_RANKS*PDM_BANK_W-1:0] rank_target;

  // Debt of both ranks, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    PDM_NUM_RANKS*DEBT_W-1:0] ref_debt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ref_urgent_level   = {1'b0, cfg_urgent} + DEBT_ZERO;
  assign ref_postpone_level = {1'b0, cfg_postpone} + DEBT_ZERO;
  assign acc_refpb          = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_REFPB);
  assign acc_refab          = dfi_acc_valid && (dfi_acc_cmd == PDM_CMD_REFAB);

  genvar rank;
  generate
    for (rank = 0; rank < PDM_NUM_RANKS; rank = rank + 1) begin : g_rank
      localparam [0:0] RANK_INDEX = rank;
      reg  [       TICK_W-1:0] tick_count_q;
      reg  [       DEBT_W-1:0] debt_q;
      reg  [       DEBT_W-1:0] debt_d;
      reg  [PDM_NUM_BANKS-1:0] round_done_q;
      wire [PDM_NUM_BANKS-1:0] round_done_now;
      reg                      target_valid_q;
      reg  [   PDM_BANK_W-1:0] target_q;
      reg                      ahead_valid_q;
      reg                      ahead_next_q;
      reg  [   PDM_BANK_W-1:0] ahead_q;
      wire                     running;
      wire                     tick;
      wire                     need;
      wire                     behind;
      wire                     acc_own_refpb;
      wire                     acc_own_refab;
      wire                     target_refreshed;
      wire                     ahead_refreshed;
      wire [PDM_NUM_BANKS-1:0] target_bit;
      wire [PDM_NUM_BANKS-1:0] ahead_bit;
      wire [PDM_NUM_BANKS-1:0] bank_masked;
      wire [PDM_NUM_BANKS-1:0] bank_cand;
      wire [PDM_NUM_BANKS-1:0] bank_left;
      wire [PDM_NUM_BANKS-1:0] bank_free;
      wire [PDM_NUM_BANKS-1:0] bank_idle;
      wire [PDM_NUM_BANKS-1:0] bank_closed;
      wire [   PDM_BANK_W-1:0] first_closed;
      wire [   PDM_BANK_W-1:0] first_idle;
      wire [   PDM_BANK_W-1:0] first_free;
      wire [   PDM_BANK_W-1:0] choice;

      assign running = ref_started_q && cfg_ref_en && ref_rank_used[rank];

      // Tick timer
      // A shorter interval after a rate change cuts the current count at once
      // instead of waiting for the old, longer interval to run out.
      assign tick = running && !fsw_tim_load && (tick_count_q == {TICK_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tick_count_q <= {TICK_W{1'b0}};
        end else if (fsw_tim_load) begin
          tick_count_q <= ref_load_m1;
        end else if (running) begin
          if (tick_count_q == {TICK_W{1'b0}}) begin
            tick_count_q <= ref_interval_m1_q;
          end else if (tick_count_q > ref_interval_m1_q) begin
            tick_count_q <= ref_interval_m1_q;
          end else begin
            tick_count_q <= tick_count_q - TICK_ONE;
          end
        end
      end

      // Debt
      assign acc_own_refpb = acc_refpb && (dfi_acc_rank == RANK_INDEX);
      assign acc_own_refab = acc_refab && (dfi_acc_rank == RANK_INDEX);

      always @(*) begin
        debt_d = debt_q;
        if (fsw_tim_load ? running : tick) begin
          debt_d = debt_d + DEBT_ONE;
        end
        if (acc_own_refpb) begin
          debt_d = debt_d - DEBT_ONE;
        end
        if (acc_own_refab) begin
          debt_d = debt_d - DEBT_REFAB;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          debt_q <= DEBT_ZERO;
        end else begin
          debt_q <= debt_d;
        end
      end

      // Round
      assign round_done_now = round_done_q | ({{(PDM_NUM_BANKS - 1) {1'b0}}, acc_own_refpb} <<
                                              dfi_acc_bank);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          round_done_q <= {PDM_NUM_BANKS{1'b0}};
        end else if (acc_own_refab || (&round_done_now)) begin
          round_done_q <= {PDM_NUM_BANKS{1'b0}};
        end else begin
          round_done_q <= round_done_now;
        end
      end

      // Target and ahead banks
      assign need = running && ((debt_q > DEBT_ZERO) || (fsw_pullin_req && (debt_q > DEBT_FLOOR)));
      assign behind = running && (debt_q > ref_urgent_level);
      assign target_bit = {{(PDM_NUM_BANKS - 1) {1'b0}}, target_valid_q} << target_q;
      assign ahead_bit = {{(PDM_NUM_BANKS - 1) {1'b0}}, ahead_valid_q} << ahead_q;

      // When the target is the last bank of the round, the ahead bank is taken
      // from the next round. It stays out of the candidates until it becomes
      // the target, which happens at the REFPB that ends the round.
      assign bank_left = ~round_done_q & ~target_bit;
      assign bank_free = target_valid_q ? ((|bank_left) ? bank_left : ~target_bit) : ~round_done_q;
      assign bank_idle = bank_free & ~sched_bank_busy[rank*PDM_NUM_BANKS+:PDM_NUM_BANKS];
      assign bank_closed = bank_idle & ~tim_bank_open[rank*PDM_NUM_BANKS+:PDM_NUM_BANKS];

      // Prefer idle closed banks, then idle banks, then any bank left in the round
      assign first_closed = first_bank(bank_closed);
      assign first_idle = first_bank(bank_idle);
      assign first_free = first_bank(bank_free);
      assign choice = (|bank_closed) ? first_closed : (|bank_idle) ? first_idle : first_free;

      assign target_refreshed = acc_own_refpb && (dfi_acc_bank == target_q);
      assign ahead_refreshed = acc_own_refpb && (dfi_acc_bank == ahead_q);

      // A second bank is blocked only while the debt is above URGENT, so the
      // scheduler can close it while the first waits out tPBR2PBR. Below that
      // level a second blocked bank would hold its traffic off for a whole
      // interval. Either bank of the round may be refreshed first, and the
      // ahead bank moves up at the target's REFPB.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          target_valid_q <= 1'b0;
          target_q       <= {PDM_BANK_W{1'b0}};
          ahead_valid_q  <= 1'b0;
          ahead_next_q   <= 1'b0;
          ahead_q        <= {PDM_BANK_W{1'b0}};
        end else if (!running || acc_own_refab) begin
          target_valid_q <= 1'b0;
          ahead_valid_q  <= 1'b0;
        end else if (target_valid_q && target_refreshed) begin
          target_valid_q <= ahead_valid_q;
          target_q       <= ahead_q;
          ahead_valid_q  <= 1'b0;
        end else if (ahead_valid_q && ahead_refreshed) begin
          ahead_valid_q <= 1'b0;
        end else if (!target_valid_q && need) begin
          target_valid_q <= 1'b1;
          target_q       <= choice;
        end else if (target_valid_q && !ahead_valid_q && behind) begin
          ahead_valid_q <= 1'b1;
          ahead_next_q  <= ~|bank_left;
          ahead_q       <= choice;
        end
      end

      // Candidate
      assign bank_masked = ({{(PDM_NUM_BANKS - 1) {1'b0}},
                             acc_valid_q1 && (acc_rank_q1 == RANK_INDEX)} << acc_bank_q1) |
          ({{(PDM_NUM_BANKS - 1) {1'b0}}, dfi_acc_valid && (dfi_acc_rank == RANK_INDEX)} <<
           dfi_acc_bank);
      assign bank_cand = (target_bit | (ahead_next_q ? {PDM_NUM_BANKS{1'b0}} : ahead_bit)) &
          tim_refpb_ready[rank*PDM_NUM_BANKS+:PDM_NUM_BANKS] & ~bank_masked;
      assign rank_cand_s0[rank] = fsw_traffic_en && need && (|bank_cand) && !mask_rank_s0[rank];
      assign rank_urgent_s0[rank] = fsw_pullin_req || (debt_q >= ref_urgent_level) ||
          (debt_q >= ref_postpone_level);
      assign rank_settled[rank] = !running || (debt_q == DEBT_FLOOR);
      assign rank_target[rank*PDM_BANK_W+:PDM_BANK_W] = bank_cand[target_q] ? target_q : ahead_q;
      assign ref_debt[rank*DEBT_W+:DEBT_W] = debt_q;
      assign ref_block[rank*PDM_NUM_BANKS+:PDM_NUM_BANKS] = target_bit | ahead_bit;
    end
  endgenerate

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
  // MR4 polling
  // ===========================================================================
  reg  [PDM_INTERVAL_W-1:0] mr4_count_q;
  reg  [ PDM_NUM_RANKS-1:0] mr4_pending_q;
  wire                      mr4_running;
  wire                      mr4_due;
  wire                      mrr_rank_s0;
  wire                      mrr_cand_s0;
  wire                      ref_acc_mrr;

  assign mr4_running = ref_started_q && cfg_mr4_en;
  assign mr4_due = mr4_running && !fsw_tim_load && (mr4_count_q == {PDM_INTERVAL_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr4_count_q <= {PDM_INTERVAL_W{1'b0}};
    end else if (fsw_tim_load) begin
      mr4_count_q <= ref_mr4_load_m1;
    end else if (mr4_running) begin
      mr4_count_q <= mr4_due ? ref_mr4_m1_q : mr4_count_q - INTERVAL_ONE;
    end
  end

  assign ref_acc_mrr = dfi_ref_accept && (ref_cmd == PDM_CMD_MRR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr4_pending_q <= {PDM_NUM_RANKS{1'b0}};
    end else begin
      mr4_pending_q <= (mr4_pending_q & ~({{(PDM_NUM_RANKS - 1) {1'b0}}, ref_acc_mrr} <<
                                          ref_cmd_rank)) | ({PDM_NUM_RANKS{mr4_due}} &
                                                            ref_rank_used);
    end
  end

  // One MRR in flight at a time, so each response belongs to the last MRR.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_wait_q <= 1'b0;
      mrr_rank_q <= 1'b0;
    end else if (ref_acc_mrr) begin
      mrr_wait_q <= 1'b1;
      mrr_rank_q <= ref_cmd_rank;
    end else if (dfi_mrr_valid) begin
      mrr_wait_q <= 1'b0;
    end
  end

  assign mrr_rank_s0 = !mr4_pending_q[0];
  assign mrr_cand_s0 = fsw_traffic_en && cfg_mr4_en && (|(mr4_pending_q & ref_rank_used)) &&
      !mrr_wait_q && tim_mrr_ready[mrr_rank_s0] && !mask_rank_s0[mrr_rank_s0] && !mask_bus_s0;

  // ===========================================================================
  // ZQ calibration
  // ===========================================================================
  reg  [PDM_NUM_RANKS-1:0] zq_pending_q;
  wire [PDM_NUM_RANKS-1:0] zq_due;
  reg                      zq_active_q;
  reg                      zq_rank_q;
  reg                      zq_latch_q;
  wire                     zq_cand_s0;
  wire                     ref_acc_zqstart;
  wire                     ref_acc_zqlatch;

  genvar zq_rank;
  generate
    for (zq_rank = 0; zq_rank < PDM_NUM_RANKS; zq_rank = zq_rank + 1) begin : g_zq
      reg  [PDM_INTERVAL_W-1:0] count_q;
      wire                      running;

      assign running = ref_started_q && cfg_zq_en && ref_rank_used[zq_rank];
      assign zq_due[zq_rank] = running && !fsw_tim_load && (count_q == {PDM_INTERVAL_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {PDM_INTERVAL_W{1'b0}};
        end else if (fsw_tim_load) begin
          count_q <= ref_zq_load_m1;
        end else if (running) begin
          count_q <= zq_due[zq_rank] ? ref_zq_m1_q : count_q - INTERVAL_ONE;
        end
      end
    end
  endgenerate

  assign ref_acc_zqstart = dfi_ref_accept && (ref_cmd == PDM_CMD_ZQSTART);
  assign ref_acc_zqlatch = dfi_ref_accept && (ref_cmd == PDM_CMD_ZQLATCH);

  wire zq_start_rank;
  wire zq_take;

  assign zq_start_rank = !zq_pending_q[0];
  assign zq_take = !zq_active_q && (|(zq_pending_q & ref_rank_used));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_pending_q <= {PDM_NUM_RANKS{1'b0}};
    end else begin
      zq_pending_q <= (zq_pending_q & ~({{(PDM_NUM_RANKS - 1) {1'b0}}, zq_take} << zq_start_rank)) |
          zq_due;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_active_q <= 1'b0;
      zq_rank_q   <= 1'b0;
      zq_latch_q  <= 1'b0;
    end else if (zq_take) begin
      zq_active_q <= 1'b1;
      zq_rank_q   <= zq_start_rank;
      zq_latch_q  <= 1'b0;
    end else if (ref_acc_zqstart) begin
      zq_latch_q <= 1'b1;
    end else if (ref_acc_zqlatch) begin
      zq_active_q <= 1'b0;
      zq_latch_q  <= 1'b0;
    end
  end

  assign zq_cand_s0 = fsw_traffic_en && cfg_zq_en && zq_active_q &&
      (zq_latch_q ? tim_zql_ready[zq_rank_q] : tim_mr_ready[zq_rank_q]) &&
      !mask_rank_s0[zq_rank_q];

  // ===========================================================================
  // Command pick, stage 0
  // ===========================================================================
  reg                   pick_valid_s0;
  reg                   pick_urgent_s0;
  reg  [ PDM_CMD_W-1:0] pick_cmd_s0;
  reg                   pick_rank_s0;
  reg  [PDM_BANK_W-1:0] pick_bank_s0;
  wire                  pick_first_s0;
  wire                  pick_second_s0;
  wire [PDM_BANK_W-1:0] pick_first_bank_s0;
  wire [PDM_BANK_W-1:0] pick_second_bank_s0;
  reg                   pick_valid_s1;
  reg                   pick_urgent_s1;
  reg  [ PDM_CMD_W-1:0] pick_cmd_s1;
  reg                   pick_rank_s1;
  reg  [PDM_BANK_W-1:0] pick_bank_s1;

  // Rank order
  // A rank whose REFPB is already in stage 1 goes second, so the other rank
  // fills the tPBR2PBR gap instead of a pick that the rank mask will drop.
  assign pick_first_s0 = pick_valid_s1 && (pick_cmd_s1 == PDM_CMD_REFPB) && !pick_rank_s1;
  assign pick_second_s0 = !pick_first_s0;
  assign pick_first_bank_s0 = pick_first_s0 ? rank_target[PDM_BANK_W+:PDM_BANK_W] :
      rank_target[0+:PDM_BANK_W];
  assign pick_second_bank_s0 = pick_first_s0 ? rank_target[0+:PDM_BANK_W] :
      rank_target[PDM_BANK_W+:PDM_BANK_W];

  always @(*) begin
    pick_valid_s0  = 1'b1;
    pick_urgent_s0 = 1'b0;
    pick_cmd_s0    = PDM_CMD_REFPB;
    pick_rank_s0   = pick_first_s0;
    pick_bank_s0   = pick_first_bank_s0;
    if (rank_cand_s0[pick_first_s0] && rank_urgent_s0[pick_first_s0]) begin
      pick_urgent_s0 = 1'b1;
    end else if (rank_cand_s0[pick_second_s0] && rank_urgent_s0[pick_second_s0]) begin
      pick_urgent_s0 = 1'b1;
      pick_rank_s0   = pick_second_s0;
      pick_bank_s0   = pick_second_bank_s0;
    end else if (zq_cand_s0) begin
      pick_cmd_s0  = zq_latch_q ? PDM_CMD_ZQLATCH : PDM_CMD_ZQSTART;
      pick_rank_s0 = zq_rank_q;
      pick_bank_s0 = {PDM_BANK_W{1'b0}};
    end else if (mrr_cand_s0) begin
      pick_cmd_s0  = PDM_CMD_MRR;
      pick_rank_s0 = mrr_rank_s0;
      pick_bank_s0 = {PDM_BANK_W{1'b0}};
    end else if (rank_cand_s0[pick_first_s0]) begin
      pick_rank_s0 = pick_first_s0;
    end else if (rank_cand_s0[pick_second_s0]) begin
      pick_rank_s0 = pick_second_s0;
      pick_bank_s0 = pick_second_bank_s0;
    end else begin
      pick_valid_s0 = 1'b0;
    end
  end

  // ===========================================================================
  // Stage 1 and presented command
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s1  <= 1'b0;
      pick_urgent_s1 <= 1'b0;
      pick_cmd_s1    <= PDM_CMD_NOP;
      pick_rank_s1   <= 1'b0;
      pick_bank_s1   <= {PDM_BANK_W{1'b0}};
    end else begin
      pick_valid_s1  <= pick_valid_s0;
      pick_urgent_s1 <= pick_urgent_s0;
      pick_cmd_s1    <= pick_cmd_s0;
      pick_rank_s1   <= pick_rank_s0;
      pick_bank_s1   <= pick_bank_s0;
    end
  end

  // Last mask: a conflicting accept in this cycle drops the pick, and stage 0
  // tries again from fresh ready bits.
  wire mask_s1;

  assign mask_s1 = dfi_acc_valid && (((dfi_acc_rank == pick_rank_s1) && (acc_rank_wide_now ||
      ((pick_cmd_s1 == PDM_CMD_REFPB) && (dfi_acc_bank == pick_bank_s1)))) ||
      ((pick_cmd_s1 == PDM_CMD_MRR) && acc_bus_now));

  reg                  ref_valid_s2;
  reg                  ref_urgent_s2;
  reg [ PDM_CMD_W-1:0] ref_cmd_s2;
  reg                  ref_rank_s2;
  reg [PDM_BANK_W-1:0] ref_bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_s2  <= 1'b0;
      ref_urgent_s2 <= 1'b0;
      ref_cmd_s2    <= PDM_CMD_NOP;
      ref_rank_s2   <= 1'b0;
      ref_bank_s2   <= {PDM_BANK_W{1'b0}};
    end else begin
      ref_valid_s2  <= pick_valid_s1 && !mask_s1 && fsw_traffic_en;
      ref_urgent_s2 <= pick_urgent_s1;
      ref_cmd_s2    <= pick_cmd_s1;
      ref_rank_s2   <= pick_rank_s1;
      ref_bank_s2   <= pick_bank_s1;
    end
  end

  // The valid is cut at once when traffic stops, because the sequencer owns
  // the command bus from that cycle on.
  assign ref_cmd_valid  = ref_valid_s2 && fsw_traffic_en;
  assign ref_cmd_urgent = ref_urgent_s2;
  assign ref_cmd        = ref_cmd_s2;
  assign ref_cmd_rank   = ref_rank_s2;
  assign ref_cmd_bank   = ref_bank_s2;
  assign ref_cmd_mrf    = (ref_cmd_s2 == PDM_CMD_MRR) ? PDM_MRF_REF_RATE : {PDM_MRF_W{1'b0}};

  // REFAB is not issued by this engine, and the port stays for the fixed
  // interface.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PDM_NUM_RANKS-1:0] ref_unused_refab = tim_refab_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
