// =============================================================================
// pdm_refresh_rank.v : refresh tick, debt and bank plan of one rank
// =============================================================================

module pdm_refresh_rank #(
    parameter [0:0] RANK = 1'b0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rank_running,
    input  wire        rank_all_bank,
    input  wire        sched_head_valid,
    input  wire        sched_head_rank,
    input  wire        fsw_init_busy,
    input  wire        fsw_traffic_en,
    input  wire        fsw_tim_load,
    input  wire        fsw_pullin_req,
    input  wire        fsw_ref_hold,
    input  wire [17:0] ref_load_m1,
    input  wire [17:0] ref_interval_m1,
    input  wire        ref_restart,
    input  wire [17:0] ref_restart_m1,
    input  wire [ 7:0] ref_urgent_level,
    input  wire [ 7:0] ref_postpone_level,
    input  wire [ 7:0] ref_refab_level,
    input  wire        ref_burst_step,
    input  wire        ref_burst_free,
    input  wire [ 7:0] ref_burst_pending,
    input  wire        dfi_acc_valid,
    input  wire [ 3:0] dfi_acc_cmd,
    input  wire        dfi_acc_rank,
    input  wire [ 2:0] dfi_acc_bank,
    input  wire        acc_valid_q1,
    input  wire        acc_rank_q1,
    input  wire [ 2:0] acc_bank_q1,
    input  wire        mask_wide_s0,
    input  wire        mask_any_s0,
    input  wire [ 7:0] tim_refpb_ready,
    input  wire        tim_refab_ready,
    input  wire [ 7:0] tim_bank_open,
    input  wire [ 7:0] sched_bank_busy,
    output wire        rank_cand_s0,
    output wire        rank_refab_s0,
    output wire        rank_urgent_s0,
    output wire        rank_act_hold,
    output wire        rank_yield,
    output wire [ 2:0] rank_bank_s0,
    output wire        rank_settled,
    output wire [ 7:0] rank_debt,
    output wire [ 7:0] rank_block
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

  // Pull-in patience in ticks spent between the pull-in limit and zero. A
  // rank that nothing else addresses gains one refresh in five ticks at the
  // quarter rate of the slowest set point, so per-bank refresh settles it
  // within 40 ticks when it can.
  localparam integer PATIENCE = 48;
  localparam integer PATIENCE_W = 6;

  // Ticks ahead of its REFAB at which an escalated pull-in holds every bank
  localparam integer CLOSE_LEAD = 3;

  // The debt register holds the debt plus twice the pull-in limit, so a REFAB
  // at the limit still lands on a value that needs no sign.
  localparam [DEBT_W-1:0] DEBT_ZERO = DEBT_BIAS[DEBT_W-1:0];
  localparam [DEBT_W-1:0] DEBT_SETTLED = DEBT_ZERO - PULLIN_BANKS[DEBT_W-1:0];
  localparam [DEBT_W-1:0] DEBT_LEAD = DEBT_SETTLED - CLOSE_LEAD[DEBT_W-1:0];
  localparam [DEBT_W-1:0] DEBT_REFAB = PDM_NUM_BANKS[DEBT_W-1:0];
  localparam [DEBT_W-1:0] DEBT_ALL_BANK = DEBT_ZERO + DEBT_REFAB;
  localparam [DEBT_W-1:0] DEBT_ONE = {{(DEBT_W - 1) {1'b0}}, 1'b1};
  localparam [PATIENCE_W-1:0] PATIENCE_ONE = {{(PATIENCE_W - 1) {1'b0}}, 1'b1};
  localparam [PATIENCE_W-1:0] PATIENCE_FULL = PATIENCE[PATIENCE_W-1:0];
  localparam [TICK_W-1:0] TICK_ONE = {{(TICK_W - 1) {1'b0}}, 1'b1};
  localparam [PDM_NUM_BANKS-1:0] BANK_ONE = {{(PDM_NUM_BANKS - 1) {1'b0}}, 1'b1};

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

  // ===========================================================================
  // Tick timer
  // ===========================================================================
  reg  [TICK_W-1:0] tick_count_q;
  wire              tick;

  // A restart ticks at once, because the count left was made in edges of a
  // faster clock and could lag if the slower clock now runs. A shorter
  // interval after a rate change cuts the count instead. A timing load keeps
  // the count of a running rank, since the interval already follows the new
  // clock from its ready on.
  assign tick = rank_running && (ref_restart || (tick_count_q == {TICK_W{1'b0}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= {TICK_W{1'b0}};
    end else if (fsw_tim_load && !rank_running) begin
      tick_count_q <= ref_load_m1;
    end else if (rank_running) begin
      if (ref_restart) begin
        tick_count_q <= ref_restart_m1;
      end else if (tick) begin
        tick_count_q <= ref_interval_m1;
      end else if (tick_count_q > ref_interval_m1) begin
        tick_count_q <= ref_interval_m1;
      end else begin
        tick_count_q <= tick_count_q - TICK_ONE;
      end
    end
  end

  // ===========================================================================
  // Debt
  // ===========================================================================
  reg  [DEBT_W-1:0] debt_q;
  reg  [DEBT_W-1:0] debt_d;
  wire [DEBT_W-1:0] debt_ticked;
  wire [DEBT_W-1:0] debt_refpb;
  wire [DEBT_W-1:0] debt_refab;
  wire              acc_own;
  wire              acc_own_refpb;
  wire              acc_own_refab;

  assign acc_own       = dfi_acc_valid && (dfi_acc_rank == RANK);
  assign acc_own_refpb = acc_own && (dfi_acc_cmd == PDM_CMD_REFPB);
  assign acc_own_refab = acc_own && (dfi_acc_cmd == PDM_CMD_REFAB);

  // Debts left by a tick alone, with a REFPB and with a REFAB, for the ACT
  // hold. One accept is never both.
  assign debt_ticked   = tick ? debt_q + DEBT_ONE : debt_q;
  assign debt_refpb    = debt_ticked - DEBT_ONE;
  assign debt_refab    = debt_ticked - DEBT_REFAB;

  always @(*) begin
    debt_d = debt_q;
    if (tick) begin
      debt_d = debt_d + DEBT_ONE;
    end
    if (acc_own_refpb) begin
      debt_d = debt_d - DEBT_ONE;
    end
    if (acc_own_refab) begin
      debt_d = debt_d - DEBT_REFAB;
    end
  end

  // The DRAM reset of an initialization voids the refresh owed so far.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q <= DEBT_ZERO;
    end else if (fsw_init_busy) begin
      debt_q <= DEBT_ZERO;
    end else begin
      debt_q <= debt_d;
    end
  end

  // ===========================================================================
  // ACT hold level
  // ===========================================================================
  // The URGENT compare of the ACT hold is made on the next debt and
  // registered, so the hold leaves the rank from a flop. Each of the three
  // debts an accept can leave is compared before the accept is known, because
  // the DFI accept comes late in the cycle and should only select the result.
  // The hold therefore sees a REF_CFG.URGENT write one cycle late.
  reg  hold_level_q;
  reg  hold_level_d;
  wire hold_ticked;
  wire hold_refpb;
  wire hold_refab;

  assign hold_ticked = (debt_ticked > DEBT_ZERO) && (debt_ticked >= ref_urgent_level);
  assign hold_refpb  = (debt_refpb > DEBT_ZERO) && (debt_refpb >= ref_urgent_level);
  assign hold_refab  = (debt_refab > DEBT_ZERO) && (debt_refab >= ref_urgent_level);

  always @(*) begin
    if (acc_own_refab) begin
      hold_level_d = hold_refab;
    end else if (acc_own_refpb) begin
      hold_level_d = hold_refpb;
    end else begin
      hold_level_d = hold_ticked;
    end
  end

  // Cleared with the debt, which an initialization sets to zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_level_q <= 1'b0;
    end else if (fsw_init_busy) begin
      hold_level_q <= 1'b0;
    end else begin
      hold_level_q <= hold_level_d;
    end
  end

  // ===========================================================================
  // Burst credit
  // ===========================================================================
  // Every window step adds PDM_BURST_GAIN to the rank's credit, up to
  // PDM_BURST_CREDIT, and every refresh takes its weight. A window of 16 steps
  // holds at most 16 step ends, so with the credit kept at zero or more it
  // sees at most PDM_BURST_CREDIT + 16 PDM_BURST_GAIN = 128 per-bank
  // refreshes. While the channel runs in a way that cannot reach the limit
  // the credit may go below zero, and it is not consulted.
  localparam integer CREDIT_W = PDM_BURST_W + 2;
  localparam [CREDIT_W-1:0] CREDIT_MAX = PDM_BURST_CREDIT[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_STEP = PDM_BURST_GAIN[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_FLOOR = {2'b11, {(CREDIT_W - 2) {1'b0}}};
  localparam [CREDIT_W-1:0] CREDIT_REFPB = {{(CREDIT_W - 1) {1'b0}}, 1'b1};
  localparam [CREDIT_W-1:0] CREDIT_REFAB = PDM_NUM_BANKS[CREDIT_W-1:0];

  reg  [CREDIT_W-1:0] credit_q;
  reg  [CREDIT_W-1:0] credit_d;
  wire [CREDIT_W-1:0] credit_spent;
  wire [CREDIT_W-1:0] credit_left;
  wire                burst_room_refpb;
  wire                burst_room_refab;

  // The credit is kept in two's complement. It goes below zero only where it
  // is not consulted, and by less than the debt's range, so the floor of -256
  // is out of reach and only guards the sign.
  assign credit_spent = acc_own_refab ? CREDIT_REFAB : acc_own_refpb ? CREDIT_REFPB :
      {CREDIT_W{1'b0}};

  always @(*) begin
    credit_d = ($signed(credit_q) < $signed(CREDIT_FLOOR + CREDIT_REFAB)) ? CREDIT_FLOOR :
        credit_q - credit_spent;
    if (ref_burst_step) begin
      credit_d = ($signed(credit_d) >= $signed(CREDIT_MAX - CREDIT_STEP)) ? CREDIT_MAX :
          credit_d + CREDIT_STEP;
    end
  end

  // A DRAM reset clears the device's own count as well.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_MAX;
    end else if (fsw_init_busy) begin
      credit_q <= CREDIT_MAX;
    end else begin
      credit_q <= credit_d;
    end
  end

  // Refreshes still in the pick are taken off first
  assign credit_left = credit_q - {2'b00, ref_burst_pending};
  assign burst_room_refpb = ref_burst_free || ($signed(credit_left) >= $signed(CREDIT_REFPB));
  assign burst_room_refab = ref_burst_free || ($signed(credit_left) >= $signed(CREDIT_REFAB));

  // ===========================================================================
  // Round
  // ===========================================================================
  reg  [PDM_NUM_BANKS-1:0] round_done_q;
  wire [PDM_NUM_BANKS-1:0] round_done_now;

  assign round_done_now = round_done_q | ({{(PDM_NUM_BANKS - 1) {1'b0}}, acc_own_refpb} <<
                                          dfi_acc_bank);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_done_q <= {PDM_NUM_BANKS{1'b0}};
    end else if (fsw_init_busy || acc_own_refab || (&round_done_now)) begin
      round_done_q <= {PDM_NUM_BANKS{1'b0}};
    end else begin
      round_done_q <= round_done_now;
    end
  end

  // ===========================================================================
  // Pull-in escalation
  // ===========================================================================
  // At the quarter rate of the slowest set point per-bank refresh under
  // traffic only keeps pace with the ticks, so a pull-in that has spent
  // PATIENCE ticks below zero goes over to REFAB for the rest of the request.
  // The debt goes below the pull-in limit only then, because the deeper
  // pull-in adds to the refresh burst of the paydown.
  //
  // A tick is counted on the debt it leaves, so a tick that lifts the rank off
  // the pull-in limit counts. A rank that REFPB returns to the limit after
  // every tick is pulled in for only part of each interval and must escalate
  // as well, or the ranks of the two channels may never be pulled in at once.
  //
  // The tick is counted one cycle late, on the registered debt, which is the
  // debt it left. This keeps the timing-load fanout and the debt adder off
  // the patience counter.
  reg  [PATIENCE_W-1:0] patience_q;
  reg                   patience_tick_q;
  wire                  escalated;
  wire                  patience_tick;

  // In all-bank mode REFAB is the only refresh, and a REFAB from zero leaves
  // the rank pulled in for one tick only, so the pull-in escalates at once.
  assign escalated = rank_all_bank || (patience_q == PATIENCE_FULL);
  assign patience_tick = patience_tick_q && !escalated && (debt_q > DEBT_SETTLED) &&
      (debt_q <= DEBT_ZERO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patience_tick_q <= 1'b0;
    end else begin
      patience_tick_q <= tick && fsw_pullin_req && rank_running;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patience_q <= {PATIENCE_W{1'b0}};
    end else if (!fsw_pullin_req || !rank_running) begin
      patience_q <= {PATIENCE_W{1'b0}};
    end else if (patience_tick) begin
      patience_q <= patience_q + PATIENCE_ONE;
    end
  end

  // ===========================================================================
  // All-bank fallback
  // ===========================================================================
  // Per-bank refresh falls behind when tPBR2PBR fills nearly the whole
  // per-bank interval or traffic keeps the rank busy. Once the debt comes
  // within the margin of POSTPONE every bank is held, and the next refresh is
  // one REFAB. A pull-in pays down by REFAB from a debt of zero. An escalated
  // pull-in holds every bank from CLOSE_LEAD ticks below the pull-in limit and
  // issues its REFAB at the limit, so the rank stays pulled in from then on
  // and every rank of both channels is pulled in at once.
  //
  // In all-bank mode the rank is refreshed only in REFAB bursts. A burst
  // starts at URGENT and holds every bank until a REFAB leaves the debt below
  // eight, so the rank is then free for about URGENT per-bank intervals.
  reg  refab_mode_q;
  wire refab_keep;
  wire refab_allowed;
  wire refab_want;
  wire refab_burst;

  assign refab_keep = (debt_q >= DEBT_ZERO) ||
      (fsw_pullin_req && escalated && (debt_q >= DEBT_LEAD));
  assign refab_allowed = (debt_q >= DEBT_ZERO) ||
      (fsw_pullin_req && escalated && (debt_q >= DEBT_SETTLED));
  assign refab_want = rank_running && !fsw_ref_hold && refab_keep &&
      ((debt_q >= ref_refab_level) || fsw_pullin_req ||
       (rank_all_bank && (debt_q >= ref_urgent_level)));
  assign refab_burst = rank_all_bank && (debt_d >= DEBT_ALL_BANK);

  // A REFPB still in the pick pipeline when the state is entered can take the
  // debt below the entry level, so the state also ends there and the REFAB
  // candidate checks the debt again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refab_mode_q <= 1'b0;
    end else if (!rank_running || fsw_ref_hold || (acc_own_refab && !refab_burst) ||
                 !refab_keep) begin
      refab_mode_q <= 1'b0;
    end else if (refab_want) begin
      refab_mode_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Yield to a waiting head
  // ===========================================================================
  // While the scheduler's head waits on this rank, refresh that the debt does
  // not force holds no bank and issues no REFPB, because a REFPB would restart
  // the rank's ACT spacing under the head. The debt then rises to URGENT, and
  // forced refresh goes on as before.
  reg rank_yield_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_yield_q <= 1'b0;
    end else begin
      rank_yield_q <= sched_head_valid && (sched_head_rank == RANK) && !rank_urgent_s0;
    end
  end

  // ===========================================================================
  // Target and ahead banks
  // ===========================================================================
  reg                      target_valid_q;
  reg  [   PDM_BANK_W-1:0] target_q;
  reg                      ahead_valid_q;
  reg                      ahead_next_q;
  reg  [   PDM_BANK_W-1:0] ahead_q;
  wire                     need;
  wire                     behind;
  wire                     planning;
  wire                     target_refreshed;
  wire                     ahead_refreshed;
  wire [PDM_NUM_BANKS-1:0] target_bit;
  wire [PDM_NUM_BANKS-1:0] ahead_bit;
  wire [PDM_NUM_BANKS-1:0] bank_left;
  wire [PDM_NUM_BANKS-1:0] bank_free;
  wire [PDM_NUM_BANKS-1:0] bank_idle;
  wire [PDM_NUM_BANKS-1:0] bank_closed;
  wire [   PDM_BANK_W-1:0] first_closed;
  wire [   PDM_BANK_W-1:0] first_idle;
  wire [   PDM_BANK_W-1:0] first_free;
  wire [   PDM_BANK_W-1:0] choice;

  assign need = rank_running && !rank_all_bank &&
      ((debt_q > DEBT_ZERO) || (fsw_pullin_req && (debt_q > DEBT_SETTLED)));
  assign behind = rank_running && (debt_q > ref_urgent_level);
  assign planning = !refab_mode_q && !fsw_ref_hold && !rank_yield_q;
  assign target_bit = {{(PDM_NUM_BANKS - 1) {1'b0}}, target_valid_q} << target_q;
  assign ahead_bit = {{(PDM_NUM_BANKS - 1) {1'b0}}, ahead_valid_q} << ahead_q;

  // When the target is the last bank of the round, the ahead bank is taken
  // from the next round. It stays out of the candidates until it becomes the
  // target, which happens at the REFPB that ends the round.
  assign bank_left = ~round_done_q & ~target_bit;
  assign bank_free = target_valid_q ? ((|bank_left) ? bank_left : ~target_bit) : ~round_done_q;
  assign bank_idle = bank_free & ~sched_bank_busy;
  assign bank_closed = bank_idle & ~tim_bank_open;

  // Prefer idle closed banks, then idle banks, then any bank left in the round
  assign first_closed = first_bank(bank_closed);
  assign first_idle = first_bank(bank_idle);
  assign first_free = first_bank(bank_free);
  assign choice = (|bank_closed) ? first_closed : (|bank_idle) ? first_idle : first_free;

  assign target_refreshed = acc_own_refpb && (dfi_acc_bank == target_q);
  assign ahead_refreshed = acc_own_refpb && (dfi_acc_bank == ahead_q);

  // A second bank is held only while the debt is above URGENT, so the
  // scheduler can close it while the first waits out tPBR2PBR. Below that
  // level a second held bank would keep its traffic off for a whole interval.
  // Either bank may be refreshed first, and the ahead bank moves up at the
  // target's REFPB. The hold-off and a yield release both banks to traffic,
  // and the banks are chosen again afterwards from the bank use of then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_valid_q <= 1'b0;
      target_q       <= {PDM_BANK_W{1'b0}};
      ahead_valid_q  <= 1'b0;
      ahead_next_q   <= 1'b0;
      ahead_q        <= {PDM_BANK_W{1'b0}};
    end else if (!rank_running || fsw_ref_hold || acc_own_refab || rank_yield_q) begin
      target_valid_q <= 1'b0;
      ahead_valid_q  <= 1'b0;
    end else if (target_valid_q && target_refreshed) begin
      target_valid_q <= ahead_valid_q;
      target_q       <= ahead_q;
      ahead_valid_q  <= 1'b0;
    end else if (ahead_valid_q && ahead_refreshed) begin
      ahead_valid_q <= 1'b0;
    end else if (!target_valid_q && need && planning) begin
      target_valid_q <= 1'b1;
      target_q       <= choice;
    end else if (target_valid_q && !ahead_valid_q && behind && planning) begin
      ahead_valid_q <= 1'b1;
      ahead_next_q  <= ~|bank_left;
      ahead_q       <= choice;
    end
  end

  // ===========================================================================
  // Candidate
  // ===========================================================================
  wire [PDM_NUM_BANKS-1:0] bank_masked;
  wire [PDM_NUM_BANKS-1:0] bank_cand;
  wire                     refpb_cand;
  wire                     refab_cand;

  assign bank_masked = ({PDM_NUM_BANKS{acc_valid_q1 && (acc_rank_q1 == RANK)}} &
                        (BANK_ONE << acc_bank_q1)) | ({PDM_NUM_BANKS{acc_own}} &
                                                      (BANK_ONE << dfi_acc_bank));
  assign bank_cand = (target_bit | (ahead_next_q ? {PDM_NUM_BANKS{1'b0}} : ahead_bit)) &
      tim_refpb_ready & ~bank_masked;
  assign refpb_cand = !refab_mode_q && need && (|bank_cand) && !mask_wide_s0 && burst_room_refpb;

  // The timing engine's REFAB ready covers the rank's closed banks and rank
  // timers only, so every bank's REFPB ready is required as well for tRPpb
  // and tRFCpb of each bank.
  assign refab_cand = refab_mode_q && refab_allowed && tim_refab_ready &&
      (&tim_refpb_ready) && !mask_any_s0 && burst_room_refab;

  assign rank_cand_s0 = fsw_traffic_en && !fsw_ref_hold && !rank_yield_q &&
      (refpb_cand || refab_cand);
  assign rank_refab_s0 = refab_mode_q;
  assign rank_urgent_s0 = refab_mode_q || fsw_pullin_req || (debt_q >= ref_urgent_level) ||
      (debt_q >= ref_postpone_level);
  // From URGENT on the scheduler issues no ACT to the rank and no column
  // command to its held banks, so the REFPB cannot be put off for good.
  assign rank_act_hold = rank_running && !fsw_ref_hold && hold_level_q;
  assign rank_bank_s0 = bank_cand[target_q] ? target_q : ahead_q;
  assign rank_settled = !rank_running || (debt_q <= DEBT_SETTLED);
  assign rank_debt = debt_q;
  assign rank_yield = rank_yield_q;
  assign rank_block = refab_mode_q ? {PDM_NUM_BANKS{1'b1}} :
      rank_yield_q ? {PDM_NUM_BANKS{1'b0}} : (target_bit | ahead_bit);

endmodule
