// =============================================================================
// pdm_sched_checker.sv : scheduler entry and hazard assertions
// =============================================================================

module pdm_sched_checker #(
    // Service term of the starvation bound in the unit bench's form, at the
    // slowest timing a bench loads (every register twice the 3200 set point
    // plus one, derating 3) and a merge latency of 14
    parameter int STARVE_SERVICE = 960,
    // Longest head step, 2 (T_x + L) with T_x the longest spacing that one
    // command of the scheduler places on another's permit at that timing
    // (tFAW 33) and L 4
    parameter int HEAD_STEP = 74
) (
    input logic          clk,
    input logic          rst_n,
    input logic [  15:0] cfg_starve,
    input logic          fsw_traffic_en,
    input logic          arb_req_valid,
    input logic [   2:0] arb_req_kind,
    input logic          sched_ready_rd,
    input logic          sched_ready_wr,
    input logic          sched_ready_rmw,
    input logic          sched_ready_scrub,
    input logic          arb_scrub_aged,
    input logic [   4:0] sched_adm_entry,
    input logic [   2:0] sched_adm_line,
    input logic          adm_fill,
    input logic          adm_wb,
    input logic [   4:0] sched_adm_fill_entry,
    input logic [   4:0] sched_adm_wb_entry,
    input logic [   2:0] sched_adm_wb_merge,
    input logic          ecc_on,
    input logic          ecc_room,
    input logic          ecc_fill_done_valid,
    input logic [   4:0] ecc_fill_done_entry,
    input logic          ecc_copy_done_valid,
    input logic [   4:0] ecc_copy_done_entry,
    input logic          ecc_col_hold,
    input logic [  63:0] ecc_copy_lines,
    input logic [ 191:0] eline,
    input logic [  31:0] fill,
    input logic [  31:0] copied,
    input logic [  31:0] ecc,
    input logic [1023:0] older,
    input logic [  31:0] valid,
    input logic [ 511:0] wait_count,
    input logic [  63:0] phase,
    input logic [  31:0] data_ok,
    input logic [  31:0] write,
    input logic [  95:0] kind,
    input logic [  95:0] merge,
    input logic [ 799:0] addr,
    input logic [1023:0] blocker,
    input logic [  31:0] settling,
    input logic [  31:0] free,
    input logic [  31:0] head,
    input logic [   5:0] sched_count,
    input logic          sched_cmd_valid,
    input logic [   3:0] sched_cmd,
    input logic          sched_cmd_rank,
    input logic [   2:0] sched_cmd_bank,
    input logic [  15:0] sched_cmd_row,
    input logic [   4:0] sched_cmd_entry,
    input logic          sched_cmd_refresh,
    input logic          dfi_sched_accept,
    input logic          dfi_wr_done_valid,
    input logic [   4:0] dfi_wr_done_entry,
    input logic          dfi_merge_valid,
    input logic [   2:0] dfi_merge_line,
    input logic          dfi_merge_fixed,
    input logic [  15:0] tim_bank_open,
    input logic [ 255:0] tim_bank_row,
    input logic [  15:0] ref_block,
    input logic [   1:0] ref_urgent,
    input logic [  15:0] tim_act_ready,
    input logic [  15:0] tim_pre_ready,
    input logic [  15:0] tim_rd_ready,
    input logic [  15:0] tim_wr_ready,
    input logic          dfi_acc_valid,
    input logic [   3:0] dfi_acc_cmd,
    input logic          dfi_acc_rank,
    input logic [   2:0] dfi_acc_bank,
    input logic [   1:0] dfi_wr_hold,
    input logic [  31:0] pick_col_s1,
    input logic [  31:0] pick_act_s1,
    input logic [  31:0] pick_pre_s1,
    input logic [  31:0] pick_col_s2,
    input logic [  31:0] pick_row_s2,
    input logic [  31:0] pick_win_s2,
    input logic [  31:0] pick_urgent_q,
    input logic          pick_ref_any_s2
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  localparam logic [3:0] ACT = 4'd1;
  localparam logic [3:0] RD = 4'd2;
  localparam logic [3:0] WR = 4'd3;
  localparam logic [3:0] PRE = 4'd4;
  localparam logic [3:0] REFPB = 4'd6;
  localparam logic [3:0] MRR = 4'd9;
  localparam logic [1:0] PH_RD = 2'd0;
  localparam logic [1:0] PH_WR = 2'd2;
  localparam logic [1:0] PH_DONE = 2'd3;
  localparam logic [2:0] KIND_READ = 3'd0;
  localparam logic [2:0] KIND_WRITE = 3'd1;
  localparam logic [2:0] KIND_RMW = 3'd2;
  localparam logic [2:0] KIND_ECC_FILL = 3'd3;
  localparam logic [2:0] KIND_ECC_WB = 3'd4;
  localparam logic [2:0] KIND_SCRUB = 3'd5;
  localparam logic [1:0] PH_MERGE = 2'd1;
  localparam int HOST = 24;
  localparam int CHAN_FIRST = 24;

  // ===========================================================================
  // Reference occupancy
  // ===========================================================================

  int unsigned admitted;
  int unsigned freed;
  int unsigned held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted <= 0;
      freed    <= 0;
    end else begin
      admitted <= admitted + (arb_req_valid ? 1 : 0) + (adm_fill ? 1 : 0) + (adm_wb ? 1 : 0);
      freed    <= freed + $countones(free);
    end
  end

  int unsigned host_held;
  int unsigned chan_held;

  always_comb begin
    held      = $countones(valid);
    host_held = $countones(valid[CHAN_FIRST-1:0]);
    chan_held = $countones(valid[31:CHAN_FIRST]);
  end

  // ===========================================================================
  // Derived per-entry checks
  // ===========================================================================

  logic stale_blocker;
  logic idle_blocker;
  logic free_invalid;
  logic line_shared;
  logic pool_bad;
  logic fill_early_free;

  // A fill holds its blocker bits after its RD until its done
  always_comb begin
    stale_blocker   = 1'b0;
    idle_blocker    = 1'b0;
    free_invalid    = 1'b0;
    line_shared     = 1'b0;
    pool_bad        = 1'b0;
    fill_early_free = 1'b0;
    for (int e = 0; e < 32; e++) begin
      if (|blocker[32*e+:32] && !valid[e]) idle_blocker = 1'b1;
      if (free[e] && !valid[e]) free_invalid = 1'b1;
      if (free[e] && fill[e] && !(ecc_fill_done_valid && int'(ecc_fill_done_entry) == e)) begin
        fill_early_free = 1'b1;
      end
      if (valid[e] && ((e < CHAN_FIRST) != (kind[3*e+:3] <= KIND_RMW))) pool_bad = 1'b1;
      if (valid[e] && (fill[e] != (kind[3*e+:3] == KIND_ECC_FILL))) pool_bad = 1'b1;
      for (int j = 0; j < 32; j++) begin
        if (blocker[32*e+j] && !(valid[j] && (phase[2*j+:2] != PH_DONE || fill[j]))) begin
          stale_blocker = 1'b1;
        end
        if (j > e && valid[e] && valid[j] && kind[3*e+:3] inside {KIND_RMW, KIND_ECC_WB, KIND_SCRUB} &&
            kind[3*j+:3] inside {KIND_RMW, KIND_ECC_WB, KIND_SCRUB} &&
            merge[3*e+:3] == merge[3*j+:3]) begin
          line_shared = 1'b1;
        end
      end
    end
  end

  // Admissions of one cycle, checked for age order in the next
  logic        adm_line_q;
  logic        adm_fill_q;
  logic        adm_wb_q;
  logic [ 4:0] adm_line_entry_q;
  logic [ 4:0] adm_fill_entry_q;
  logic [ 4:0] adm_wb_entry_q;
  logic [31:0] adm_before_q;
  logic        fill_pair_q;
  logic [ 4:0] fill_pair_line_q;
  logic [ 4:0] fill_pair_fill_q;
  logic        age_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_line_q       <= 1'b0;
      adm_fill_q       <= 1'b0;
      adm_wb_q         <= 1'b0;
      adm_line_entry_q <= '0;
      adm_fill_entry_q <= '0;
      adm_wb_entry_q   <= '0;
      adm_before_q     <= '0;
      fill_pair_q      <= 1'b0;
      fill_pair_line_q <= '0;
      fill_pair_fill_q <= '0;
    end else begin
      adm_line_q       <= arb_req_valid;
      adm_fill_q       <= adm_fill;
      adm_wb_q         <= adm_wb;
      adm_line_entry_q <= sched_adm_entry;
      adm_fill_entry_q <= sched_adm_fill_entry;
      adm_wb_entry_q   <= sched_adm_wb_entry;
      adm_before_q     <= valid & ~free;
      fill_pair_q      <= adm_line_q && adm_fill_q;
      fill_pair_line_q <= adm_line_entry_q;
      fill_pair_fill_q <= adm_fill_entry_q;
    end
  end

  always_comb begin
    age_bad = 1'b0;
    if (adm_wb_q && adm_fill_q && !older[32*adm_wb_entry_q+adm_fill_entry_q]) age_bad = 1'b1;
    if (adm_wb_q && adm_line_q && !older[32*adm_wb_entry_q+adm_line_entry_q]) age_bad = 1'b1;
    if (adm_fill_q && adm_line_q && !older[32*adm_fill_entry_q+adm_line_entry_q]) age_bad = 1'b1;
    for (int j = 0; j < 32; j++) begin
      if (adm_before_q[j]) begin
        if (adm_wb_q && !older[32*j+int'(adm_wb_entry_q)]) age_bad = 1'b1;
        if (adm_fill_q && !older[32*j+int'(adm_fill_entry_q)]) age_bad = 1'b1;
        if (adm_line_q && !older[32*j+int'(adm_line_entry_q)]) age_bad = 1'b1;
      end
    end
  end

  // Presented command against its entry
  logic [4:0] ce;
  logic [3:0] cid;
  logic       entry_cmd;
  logic       cmd_state_bad;
  logic       cmd_blocked;
  logic       cmd_place_bad;

  always_comb begin
    ce = sched_cmd_entry;
    cid = {sched_cmd_rank, sched_cmd_bank};
    entry_cmd = sched_cmd_valid && !sched_cmd_refresh;
    cmd_blocked = entry_cmd && (|blocker[32*ce+:32] || settling[ce]);
    cmd_place_bad = entry_cmd && (addr[25*ce+21+:4] != cid);
    cmd_state_bad = 1'b0;
    if (entry_cmd) begin
      if (!valid[ce]) cmd_state_bad = 1'b1;
      case (sched_cmd)
        RD: if (phase[2*ce+:2] != PH_RD) cmd_state_bad = 1'b1;
        WR: if (phase[2*ce+:2] != PH_WR || !data_ok[ce]) cmd_state_bad = 1'b1;
        ACT, PRE: if (phase[2*ce+:2] == PH_DONE) cmd_state_bad = 1'b1;
        default: cmd_state_bad = 1'b1;
      endcase
    end
  end

  // Admission serial of each entry, kept for the two cycles of the pick
  logic [ 7:0] serial       [32];
  logic [ 7:0] serial_q1    [32];
  logic [ 7:0] serial_q2    [32];
  logic [31:0] valid_q1;
  logic [31:0] valid_q2;
  logic        issued;
  logic        issued_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 32; e++) begin
        serial[e]    <= '0;
        serial_q1[e] <= '0;
        serial_q2[e] <= '0;
      end
      valid_q1 <= '0;
      valid_q2 <= '0;
    end else begin
      for (int e = 0; e < 32; e++) begin
        if ((arb_req_valid && int'(sched_adm_entry) == e) ||
            (adm_fill && int'(sched_adm_fill_entry) == e) ||
            (adm_wb && int'(sched_adm_wb_entry) == e)) begin
          serial[e] <= serial[e] + 8'd1;
        end
        serial_q1[e] <= serial[e];
        serial_q2[e] <= serial_q1[e];
      end
      valid_q1 <= valid;
      valid_q2 <= valid_q1;
    end
  end

  // A command issued in cycle n was offered by its entry in stage 1 of cycle
  // n-2, so the entry must have been held since then under the same admission.
  assign issued = sched_cmd_valid && dfi_sched_accept && !sched_cmd_refresh;
  assign issued_stale = issued && !(valid[ce] && valid_q1[ce] && valid_q2[ce] &&
      serial[ce] == serial_q2[ce]);

  // Scrub entries
  logic        [31:0] scrub_valid;
  logic        [31:0] scrub_merge;
  logic        [31:0] scrub_fixed_q;
  logic               scrub_adm;
  logic               scrub_clean_kept;
  int unsigned        scrub_live;

  assign scrub_adm = arb_req_valid && arb_req_kind == KIND_SCRUB;

  always_comb begin
    scrub_clean_kept = 1'b0;
    for (int e = 0; e < 32; e++) begin
      scrub_valid[e] = valid[e] && kind[3*e+:3] == KIND_SCRUB;
      scrub_merge[e] = scrub_valid[e] && dfi_merge_valid && phase[2*e+:2] == PH_MERGE &&
          merge[3*e+:3] == dfi_merge_line;
      if (scrub_merge[e] && !dfi_merge_fixed && !free[e]) scrub_clean_kept = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_fixed_q <= '0;
      scrub_live    <= 0;
    end else begin
      for (int e = 0; e < 32; e++) begin
        if (scrub_adm && int'(sched_adm_entry) == e) scrub_fixed_q[e] <= 1'b0;
        else if (scrub_merge[e]) scrub_fixed_q[e] <= dfi_merge_fixed;
      end
      scrub_live <= scrub_live + (scrub_adm ? 1 : 0) - $countones(free & scrub_valid);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_scrub_one_entry :
  assert property (@(posedge clk) disable iff (!armed) $countones(scrub_valid) <= 1);

  a_scrub_admit_alone :
  assert property (@(posedge clk) disable iff (!armed) scrub_adm |-> scrub_valid == '0 && ecc_on);

  a_scrub_free_once :
  assert property (@(posedge clk) disable iff (!armed) scrub_live <= 1 && $countones(
      scrub_valid
  ) == scrub_live && $countones(
      free & scrub_valid
  ) <= scrub_live);

  a_scrub_clean_freed :
  assert property (@(posedge clk) disable iff (!armed) !scrub_clean_kept);

  a_scrub_wr_fixed :
  assert property (@(posedge clk) disable iff (!armed)
      entry_cmd && sched_cmd == WR && scrub_valid[ce] |-> scrub_fixed_q[ce]);

  a_scrub_credit :
  assert property (@(posedge clk) disable iff (!armed)
      sched_ready_scrub |-> ecc_on && ecc_room && scrub_valid == '0);

  a_scrub_aged_hold :
  assert property (@(posedge clk) disable iff (!armed)
      ecc_on && arb_scrub_aged |=> !sched_ready_rd && !sched_ready_wr && !sched_ready_rmw);

  a_blocker_live :
  assert property (@(posedge clk) disable iff (!armed) !stale_blocker);

  a_blocker_owner :
  assert property (@(posedge clk) disable iff (!armed) !idle_blocker);

  a_admit_free_entry :
  assert property (@(posedge clk) disable iff (!armed) arb_req_valid |-> !valid[sched_adm_entry]);

  a_free_once :
  assert property (@(posedge clk) disable iff (!armed) !free_invalid);

  a_wr_done_entry :
  assert property (@(posedge clk) disable iff (!armed)
      dfi_wr_done_valid |-> valid[dfi_wr_done_entry] && write[dfi_wr_done_entry] &&
      phase[2*dfi_wr_done_entry+:2] == PH_DONE);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!armed)
      held == admitted - freed && int'(sched_count) == held);

  a_host_limit :
  assert property (@(posedge clk) disable iff (!armed)
      host_held <= HOST && chan_held <= 32 - CHAN_FIRST);

  a_pool_kind :
  assert property (@(posedge clk) disable iff (!armed) !pool_bad);

  a_admit_pools :
  assert property (@(posedge clk) disable iff (!armed)
      (!arb_req_valid || ((int'(sched_adm_entry) < CHAN_FIRST) == !scrub_adm)) &&
      (!(scrub_adm && adm_fill) || sched_adm_entry != sched_adm_fill_entry) &&
      (!(scrub_adm && adm_wb) || sched_adm_entry != sched_adm_wb_entry) &&
      (!adm_fill || (!valid[sched_adm_fill_entry] && int'(sched_adm_fill_entry) >= CHAN_FIRST)) &&
      (!adm_wb || (!valid[sched_adm_wb_entry] && int'(sched_adm_wb_entry) >= CHAN_FIRST)) &&
      (!(adm_fill && adm_wb) || sched_adm_fill_entry != sched_adm_wb_entry));

  a_admit_merge_distinct :
  assert property (@(posedge clk) disable iff (!armed)
      arb_req_valid && arb_req_kind inside {KIND_RMW, KIND_SCRUB} && adm_wb |->
      sched_adm_line != sched_adm_wb_merge);

  a_admit_age_order :
  assert property (@(posedge clk) disable iff (!armed) !age_bad);

  a_fill_blocks_line :
  assert property (@(posedge clk) disable iff (!armed)
      fill_pair_q |-> blocker[32*fill_pair_line_q+fill_pair_fill_q]);

  a_fill_freed_at_done :
  assert property (@(posedge clk) disable iff (!armed) !fill_early_free);

  a_wb_copied :
  assert property (@(posedge clk) disable iff (!armed)
      entry_cmd && kind[3*ce+:3] == KIND_ECC_WB |-> copied[ce]);

  a_col_hold :
  assert property (@(posedge clk) disable iff (!armed)
      entry_cmd && sched_cmd == RD && ecc[ce] |-> !ecc_col_hold);

  a_copy_line_wr :
  assert property (@(posedge clk) disable iff (!armed)
      entry_cmd && sched_cmd == WR && ecc[ce] |-> !ecc_copy_lines[eline[6*ce+:6]]);

  a_ecc_credit :
  assert property (@(posedge clk) disable iff (!armed)
      ecc_on && !ecc_room |-> !sched_ready_rd && !sched_ready_wr && !sched_ready_rmw &&
      !sched_ready_scrub);

  // Environment: completions name entries that wait for them
  a_fill_done_entry :
  assert property (@(posedge clk) disable iff (!armed)
      ecc_fill_done_valid |-> valid[ecc_fill_done_entry] && fill[ecc_fill_done_entry] &&
      phase[2*ecc_fill_done_entry+:2] == PH_DONE);

  a_copy_done_entry :
  assert property (@(posedge clk) disable iff (!armed)
      ecc_copy_done_valid |-> valid[ecc_copy_done_entry] &&
      kind[3*ecc_copy_done_entry+:3] == KIND_ECC_WB && !copied[ecc_copy_done_entry]);

  a_merge_line_unique :
  assert property (@(posedge clk) disable iff (!armed) !line_shared);

  // Environment: the arbiter grants only against a credit shown high
  a_grant_credit :
  assert property (@(posedge clk) disable iff (!armed)
      arb_req_valid |->
      (arb_req_kind == KIND_READ && $past(
      sched_ready_rd
  )) || (arb_req_kind == KIND_WRITE && $past(
      sched_ready_wr
  )) || (arb_req_kind == KIND_RMW && $past(
      sched_ready_rmw
  )) || (arb_req_kind == KIND_SCRUB && $past(
      sched_ready_scrub
  )));

  a_cmd_unblocked :
  assert property (@(posedge clk) disable iff (!armed) !cmd_blocked);

  a_cmd_state :
  assert property (@(posedge clk) disable iff (!armed) !cmd_state_bad);

  a_cmd_place :
  assert property (@(posedge clk) disable iff (!armed) !cmd_place_bad);

  a_issue_same_admission :
  assert property (@(posedge clk) disable iff (!armed) !issued_stale);

  a_no_issue_stopped :
  assert property (@(posedge clk) disable iff (!armed) !fsw_traffic_en |-> !sched_cmd_valid);

  // A stop holds the starvation timer of every entry that stays queued
  logic         stopped_q;
  logic [ 31:0] valid_q;
  logic [511:0] wait_count_q;
  logic         wait_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q    <= 1'b0;
      valid_q      <= '0;
      wait_count_q <= '0;
    end else begin
      stopped_q    <= !fsw_traffic_en;
      valid_q      <= valid;
      wait_count_q <= wait_count;
    end
  end

  always_comb begin
    wait_moved = 1'b0;
    for (int e = 0; e < 32; e++) begin
      if (stopped_q && valid_q[e] && valid[e] && wait_count[16*e+:16] != wait_count_q[16*e+:16])
        wait_moved = 1'b1;
    end
  end

  a_wait_held_stopped :
  assert property (@(posedge clk) disable iff (!armed) !wait_moved);

  // Starvation bound, counted in cycles with traffic on from admission to
  // the final command
  localparam int QUEUE = 32;

  logic [31:0] starve_adm;
  logic [31:0] starve_due;
  logic [31:0] starve_wait  [QUEUE];
  logic [31:0] starve_count [QUEUE];
  logic [31:0] starve_limit;
  logic        starve_over;

  // Drift-limit WR hold of both channels, the DFI checker's stale_hold, written
  // by the channel's drift hold checker. The bound leaves its cycles out for
  // every entry, because an urgent held WR keeps the bus direction and its
  // bank, so reads wait too. The WR hold after a switch and the update window
  // hold stay counted.
  logic        starve_hold;

  initial starve_hold = 1'b0;

  // Full bound B of the running set point in counted cycles, written by the
  // testbench. While it is zero the per-entry service form applies.
  logic [31:0] starve_full  /*verilator public_flat_rw*/;

  initial starve_full = '0;

  always_comb begin
    for (int e = 0; e < QUEUE; e++) begin
      starve_adm[e] = (arb_req_valid && sched_adm_entry == 5'(e)) ||
          (adm_fill && sched_adm_fill_entry == 5'(e)) || (adm_wb && sched_adm_wb_entry == 5'(e));
      starve_due[e] = valid[e] && phase[2*e+:2] != PH_DONE;
    end
  end

  // An entry admitted before a change of SCHED_STARVE keeps its old load, so
  // it is left out of these checks.
  logic [15:0] starve_cfg_q;
  logic [31:0] starve_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_cfg_q <= '0;
      starve_known <= '0;
    end else begin
      starve_cfg_q <= cfg_starve;
      starve_known <= (cfg_starve != starve_cfg_q) ? starve_adm : (starve_known | starve_adm);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < QUEUE; e++) begin
        starve_wait[e]  <= '0;
        starve_count[e] <= '0;
      end
    end else begin
      for (int e = 0; e < QUEUE; e++) begin
        if (starve_adm[e]) begin
          starve_wait[e]  <= '0;
          starve_count[e] <= '0;
        end else if (starve_due[e] && fsw_traffic_en) begin
          starve_wait[e] <= starve_wait[e] + 1;
          if (!starve_hold) starve_count[e] <= starve_count[e] + 1;
        end
      end
    end
  end

  always_comb begin
    starve_limit = (starve_full != '0) ? starve_full : 32'(cfg_starve) + QUEUE * STARVE_SERVICE;
    starve_over  = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      if (starve_known[e] && starve_due[e] && starve_count[e] > starve_limit) starve_over = 1'b1;
    end
  end

  a_starve_bound :
  assert property (@(posedge clk) disable iff (!armed) !starve_over);

  // Countdowns stay within SCHED_STARVE, reach zero within SCHED_STARVE
  // cycles and keep the age order
  logic starve_load_bad;
  logic starve_late;
  logic starve_order_bad;

  always_comb begin
    starve_load_bad  = 1'b0;
    starve_late      = 1'b0;
    starve_order_bad = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      if (starve_known[e] && valid[e] && wait_count[16*e+:16] > cfg_starve) starve_load_bad = 1'b1;
      if (starve_known[e] && starve_due[e] && wait_count[16*e+:16] != 16'd0 &&
          32'(wait_count[16*e+:16]) + starve_wait[e] > 32'(cfg_starve)) begin
        starve_late = 1'b1;
      end
      for (int j = 0; j < QUEUE; j++) begin
        if (j != e && starve_known[e] && starve_known[j] && valid[e] && valid[j] &&
            older[QUEUE*j+e] &&
            wait_count[16*j+:16] > wait_count[16*e+:16]) begin
          starve_order_bad = 1'b1;
        end
      end
    end
  end

  a_starve_load :
  assert property (@(posedge clk) disable iff (!armed) !starve_load_bad);

  a_starve_urgent :
  assert property (@(posedge clk) disable iff (!armed) !starve_late);

  a_starve_older :
  assert property (@(posedge clk) disable iff (!armed) !starve_order_bad);

  // Blockers are older than the entry they block
  logic blocker_young;

  always_comb begin
    blocker_young = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      for (int j = 0; j < QUEUE; j++) begin
        if (valid[e] && blocker[QUEUE*e+j] && !older[QUEUE*j+e]) blocker_young = 1'b1;
      end
    end
  end

  a_blocker_older :
  assert property (@(posedge clk) disable iff (!armed) !blocker_young);

  // Head bank kept from other entries
  // A command is presented two cycles after its candidate is formed, so the
  // mask of a new head holds from its third cycle as head.
  logic [31:0] head_q;
  logic [31:0] head_qq;
  logic        head_bank_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      head_qq <= '0;
    end else begin
      head_q  <= head;
      head_qq <= head_q;
    end
  end

  always_comb begin
    head_bank_taken = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      if (head[e] && head_q[e] && head_qq[e] && sched_cmd_valid && dfi_sched_accept &&
          !sched_cmd_refresh && (sched_cmd_entry != e[4:0]) &&
          ({sched_cmd_rank, sched_cmd_bank} == addr[25*e+21+:4])) begin
        head_bank_taken = 1'b1;
      end
    end
  end

  a_head_bank :
  assert property (@(posedge clk) disable iff (!armed) !head_bank_taken);

  // Bus direction follows the head
  logic head_dir_bad;

  always_comb begin
    head_dir_bad = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      if (head[e] && head_q[e] && head_qq[e] && sched_cmd_valid && dfi_sched_accept &&
          ((sched_cmd == RD) || (sched_cmd == WR)) &&
          ((sched_cmd == WR) != (phase[2*e+:2] == PH_WR))) begin
        head_dir_bad = 1'b1;
      end
    end
  end

  a_head_dir :
  assert property (@(posedge clk) disable iff (!armed) !head_dir_bad);

  // Other rank kept off the bus while the head waits for its column command
  // A column candidate of the other rank is masked in the cycle after the
  // head hits its row, and reaches the slot two cycles later.
  logic [31:0] head_col_now;
  logic [31:0] head_col_q;
  logic [31:0] head_col_qq;
  logic [31:0] head_col_qqq;
  logic        head_rank_bad;

  always_comb begin
    for (int e = 0; e < QUEUE; e++) begin
      logic [3:0] id;
      id = addr[25*e+21+:4];
      head_col_now[e] = tim_bank_open[id] && (tim_bank_row[16*id+:16] == addr[25*e+5+:16]) &&
          !((phase[2*e+:2] == PH_WR) && dfi_wr_hold[id[3]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_col_q   <= '0;
      head_col_qq  <= '0;
      head_col_qqq <= '0;
    end else begin
      head_col_q   <= head_col_now;
      head_col_qq  <= head_col_q;
      head_col_qqq <= head_col_qq;
    end
  end

  always_comb begin
    head_rank_bad = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      if (head[e] && head_q[e] && head_qq[e] && head_col_qqq[e] && sched_cmd_valid &&
          dfi_sched_accept && !sched_cmd_refresh && (sched_cmd_entry != e[4:0]) &&
          ((sched_cmd == RD) || (sched_cmd == WR)) && (sched_cmd_rank != addr[25*e+24])) begin
        head_rank_bad = 1'b1;
      end
    end
  end

  a_head_rank :
  assert property (@(posedge clk) disable iff (!armed) !head_rank_bad);

  // Head is the oldest urgent entry that can issue, one cycle late
  logic [31:0] head_due;

  always_comb begin
    logic [31:0] ready;
    for (int e = 0; e < QUEUE; e++) begin
      ready[e] = valid[e] && (phase[2*e+:2] != PH_DONE) && !settling[e] &&
          (blocker[QUEUE*e+:QUEUE] == '0) && copied[e] &&
          ((phase[2*e+:2] == PH_RD) || ((phase[2*e+:2] == PH_WR) && data_ok[e])) &&
          (wait_count[16*e+:16] == '0);
    end
    for (int e = 0; e < QUEUE; e++) begin
      head_due[e] = ready[e];
      for (int j = 0; j < QUEUE; j++) begin
        if ((j != e) && ready[j] && older[QUEUE*j+e]) head_due[e] = 1'b0;
      end
    end
  end

  a_head_oldest :
  assert property (@(posedge clk) disable iff (!armed) head == $past(head_due));

  // Head candidate formed once its permit is up and no accept of this cycle
  // or the last masks its bank, its rank or, for a column command, the bus
  logic [15:0] acc_bank_now;
  logic [15:0] acc_bank_q;
  logic [ 1:0] acc_rank_now;
  logic [ 1:0] acc_rank_q;
  logic [ 1:0] acc_act_now;
  logic [ 1:0] acc_act_q;
  logic        acc_bus_now;
  logic        acc_bus_q;
  logic        head_cand_missing;

  always_comb begin
    acc_bank_now = '0;
    acc_rank_now = '0;
    acc_act_now  = '0;
    acc_bus_now  = 1'b0;
    if (dfi_acc_valid) begin
      acc_bank_now[{dfi_acc_rank, dfi_acc_bank}] = 1'b1;
      acc_bus_now = (dfi_acc_cmd == RD) || (dfi_acc_cmd == WR) || (dfi_acc_cmd == MRR);
      if ((dfi_acc_cmd == ACT) || (dfi_acc_cmd == REFPB)) acc_act_now[dfi_acc_rank] = 1'b1;
      else if ((dfi_acc_cmd != RD) && (dfi_acc_cmd != WR) && (dfi_acc_cmd != PRE)) begin
        acc_rank_now[dfi_acc_rank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_bank_q <= '0;
      acc_rank_q <= '0;
      acc_act_q  <= '0;
      acc_bus_q  <= 1'b0;
    end else begin
      acc_bank_q <= acc_bank_now;
      acc_rank_q <= acc_rank_now;
      acc_act_q  <= acc_act_now;
      acc_bus_q  <= acc_bus_now;
    end
  end

  always_comb begin
    head_cand_missing = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      logic [3:0] id;
      logic       open;
      logic       hit;
      id   = addr[25*e+21+:4];
      open = tim_bank_open[id];
      hit  = open && (tim_bank_row[16*id+:16] == addr[25*e+5+:16]);
      if (head[e] && head_q[e] && head_qq[e] && head_due[e] && !ref_block[id] &&
          !ref_urgent[id[3]] && !acc_bank_now[id] && !acc_bank_q[id] && !acc_rank_now[id[3]] &&
          !acc_rank_q[id[3]]) begin
        if (hit && ((phase[2*e+:2] == PH_WR) ? tim_wr_ready[id] && !dfi_wr_hold[id[3]] :
            tim_rd_ready[id]) && !acc_bus_now && !acc_bus_q && !pick_col_s1[e]) begin
          head_cand_missing = 1'b1;
        end
        if (!open && tim_act_ready[id] && !acc_act_now[id[3]] && !acc_act_q[id[3]] &&
            !pick_act_s1[e]) begin
          head_cand_missing = 1'b1;
        end
        if (open && !hit && tim_pre_ready[id] && !pick_pre_s1[e]) head_cand_missing = 1'b1;
      end
    end
  end

  a_head_cand :
  assert property (@(posedge clk) disable iff (!armed) !head_cand_missing);

  // No other entry forms a candidate for the head's bank
  logic head_mask_bad;

  always_comb begin
    head_mask_bad = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      for (int j = 0; j < QUEUE; j++) begin
        if (head[e] && (j != e) && (addr[25*j+21+:4] == addr[25*e+21+:4]) &&
            (pick_col_s1[j] || pick_act_s1[j] || pick_pre_s1[j])) begin
          head_mask_bad = 1'b1;
        end
      end
    end
  end

  a_head_mask :
  assert property (@(posedge clk) disable iff (!armed) !head_mask_bad);

  // Head candidate that survives stage 2 wins, except against a refresh PRE
  // and a row command of an older urgent entry
  logic head_win_lost;

  always_comb begin
    head_win_lost = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      logic older_row;
      older_row = 1'b0;
      for (int j = 0; j < QUEUE; j++) begin
        if ((j != e) && older[QUEUE*j+e] && pick_urgent_q[j] && pick_row_s2[j]) older_row = 1'b1;
      end
      if (head[e] && (pick_col_s2[e] || pick_row_s2[e]) && !pick_ref_any_s2 && !older_row &&
          !pick_win_s2[e]) begin
        head_win_lost = 1'b1;
      end
    end
  end

  a_head_win :
  assert property (@(posedge clk) disable iff (!armed) !head_win_lost);

  // Head step
  // From a cycle in which the head's needed permit is up, its command is
  // accepted within HEAD_STEP counted cycles. Every cycle that the bound
  // charges elsewhere ends the count: a refresh hold of the head's bank or
  // rank, a command of another source or a refresh PRE in the slot, a change
  // of any refresh hold in the last three cycles (a pick it withdraws), a
  // column hold, a write hold in the last three cycles, a command of an older
  // urgent entry and an uncounted cycle.
  logic [ 2:0] step_traffic_q;
  logic [ 2:0] step_wr_hold_q;
  logic [ 2:0] step_hold_moved_q;
  logic [15:0] step_block_q;
  logic [ 1:0] step_urgent_q;
  logic        step_slot_taken;
  logic        step_quiet;
  logic [31:0] step_on_q;
  int          step_count        [QUEUE];
  logic        step_over;

  assign step_slot_taken = dfi_acc_valid && !(sched_cmd_valid && dfi_sched_accept &&
                                              !sched_cmd_refresh);
  assign step_quiet = (step_traffic_q == 3'b111) && fsw_traffic_en && !step_slot_taken &&
      (step_hold_moved_q == '0) && (ref_block == step_block_q) && (ref_urgent == step_urgent_q) &&
      !ecc_col_hold && (ecc_copy_lines == '0) && (dfi_wr_hold == '0) && (step_wr_hold_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_traffic_q    <= '0;
      step_wr_hold_q    <= '0;
      step_hold_moved_q <= '0;
      step_block_q      <= '0;
      step_urgent_q     <= '0;
    end else begin
      step_traffic_q <= {step_traffic_q[1:0], fsw_traffic_en};
      step_wr_hold_q <= {step_wr_hold_q[1:0], |dfi_wr_hold};
      step_hold_moved_q <= {
        step_hold_moved_q[1:0], (ref_block != step_block_q) || (ref_urgent != step_urgent_q)
      };
      step_block_q <= ref_block;
      step_urgent_q <= ref_urgent;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_on_q <= '0;
      for (int e = 0; e < QUEUE; e++) step_count[e] <= 0;
    end else begin
      for (int e = 0; e < QUEUE; e++) begin
        logic [3:0] id;
        logic       open;
        logic       hit;
        logic       need_up;
        logic       named;
        logic       older_named;
        id = addr[25*e+21+:4];
        open = tim_bank_open[id];
        hit = open && (tim_bank_row[16*id+:16] == addr[25*e+5+:16]);
        need_up = hit ? ((phase[2*e+:2] == PH_WR) ? tim_wr_ready[id] : tim_rd_ready[id]) :
            open ? tim_pre_ready[id] : tim_act_ready[id];
        named = sched_cmd_valid && dfi_sched_accept && !sched_cmd_refresh &&
            (sched_cmd_entry == 5'(e));
        older_named = sched_cmd_valid && dfi_sched_accept && !sched_cmd_refresh &&
            (sched_cmd_entry != 5'(e)) && older[QUEUE*sched_cmd_entry+e] &&
            (wait_count[16*sched_cmd_entry+:16] == '0);
        if (!head[e] || named || older_named || ref_block[id] || ref_urgent[id[3]] ||
            !step_quiet) begin
          step_on_q[e]  <= 1'b0;
          step_count[e] <= 0;
        end else if (step_on_q[e] || (head_q[e] && head_qq[e] && need_up)) begin
          step_on_q[e]  <= 1'b1;
          step_count[e] <= step_count[e] + 1;
        end
      end
    end
  end

  always_comb begin
    step_over = 1'b0;
    for (int e = 0; e < QUEUE; e++) begin
      if (step_count[e] > HEAD_STEP) step_over = 1'b1;
    end
  end

  a_head_step :
  assert property (@(posedge clk) disable iff (!armed) !step_over);

  a_refresh_pre :
  assert property (@(posedge clk) disable iff (!armed)
      sched_cmd_valid && sched_cmd_refresh |-> sched_cmd == PRE);

  a_no_act_blocked_bank :
  assert property (@(posedge clk) disable iff (!armed)
      sched_cmd_valid && dfi_sched_accept && sched_cmd == ACT |-> !ref_block[cid] &&
      !tim_bank_open[cid]);

  a_no_act_urgent_rank :
  assert property (@(posedge clk) disable iff (!armed)
      issued && sched_cmd == ACT |-> !ref_urgent[sched_cmd_rank]);

  a_no_hit_held_urgent :
  assert property (@(posedge clk) disable iff (!armed)
      issued && (sched_cmd == RD || sched_cmd == WR) |-> !(ref_block[cid] &&
      ref_urgent[sched_cmd_rank]));

  a_column_open_row :
  assert property (@(posedge clk) disable iff (!armed)
      sched_cmd_valid && dfi_sched_accept && (sched_cmd == RD || sched_cmd == WR) |->
      tim_bank_open[cid] && tim_bank_row[16*cid+:16] == addr[25*ce+5+:16]);

  a_pre_open :
  assert property (@(posedge clk) disable iff (!armed)
      sched_cmd_valid && dfi_sched_accept && sched_cmd == PRE |-> tim_bank_open[cid]);

  // Write hold of the issue unit
  a_no_wr_held_rank :
  assert property (@(posedge clk) disable iff (!armed)
      sched_cmd_valid && sched_cmd == WR |-> !dfi_wr_hold[sched_cmd_rank]);

  a_act_row :
  assert property (@(posedge clk) disable iff (!armed)
      sched_cmd_valid && sched_cmd == ACT |-> sched_cmd_row == addr[25*ce+5+:16]);

  // ===========================================================================
  // Entry bookkeeping (twins of the formal harness)
  // ===========================================================================
  // The admissions and the accepted final commands alone give each entry's
  // shadow, against which the valid bits and every command are checked.
  logic [31:0] adm_line_vec;
  logic [31:0] adm_fill_vec;
  logic [31:0] adm_wb_vec;
  logic [31:0] shadow_live;
  logic [31:0] shadow_final;
  logic        entry_acc;
  logic [31:0] free_due;

  assign adm_line_vec = arb_req_valid ? (32'd1 << sched_adm_entry) : '0;
  assign adm_fill_vec = adm_fill ? (32'd1 << sched_adm_fill_entry) : '0;
  assign adm_wb_vec   = adm_wb ? (32'd1 << sched_adm_wb_entry) : '0;
  assign entry_acc    = sched_cmd_valid && dfi_sched_accept && !sched_cmd_refresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_live  <= '0;
      shadow_final <= '0;
    end else begin
      for (int e = 0; e < 32; e++) begin
        if (adm_line_vec[e] || adm_fill_vec[e] || adm_wb_vec[e]) begin
          shadow_live[e]  <= 1'b1;
          shadow_final[e] <= 1'b0;
        end else begin
          if (free[e]) begin
            shadow_live[e] <= 1'b0;
          end
          if (entry_acc && (int'(sched_cmd_entry) == e) &&
              ((sched_cmd == WR) || ((sched_cmd == RD) && ((kind[3*e+:3] == KIND_READ) ||
              (kind[3*e+:3] == KIND_ECC_FILL))))) begin
            shadow_final[e] <= 1'b1;
          end
        end
      end
    end
  end

  a_entry_adm_apart :
  assert property (@(posedge clk) disable iff (!armed)
      ((adm_line_vec & adm_fill_vec) | (adm_line_vec & adm_wb_vec) | (adm_fill_vec & adm_wb_vec)) == '0);

  a_entry_adm_not_held :
  assert property (@(posedge clk) disable iff (!armed)
      ((adm_line_vec | adm_fill_vec | adm_wb_vec) & shadow_live) == '0);

  a_entry_valid_shadow :
  assert property (@(posedge clk) disable iff (!armed) valid == shadow_live);

  a_entry_cmd_final_due :
  assert property (@(posedge clk) disable iff (!armed)
      entry_acc |-> shadow_live[sched_cmd_entry] && !shadow_final[sched_cmd_entry]);

  // A read frees at its own RD and a clean scrub at its merge report
  always_comb begin
    for (int e = 0; e < 32; e++) begin
      free_due[e] = shadow_final[e] || (scrub_merge[e] && !dfi_merge_fixed) ||
          (entry_acc && (int'(sched_cmd_entry) == e) && (sched_cmd == RD) &&
           (kind[3*e+:3] == KIND_READ));
    end
  end

  a_entry_free_after_final :
  assert property (@(posedge clk) disable iff (!armed) (free & ~(shadow_live & free_due)) == '0);

  // ===========================================================================
  // Cover points
  // ===========================================================================
  logic [7:0] cv_merge_used;
  logic       cv_line_hazard;
  logic       cv_fill_meets_wb;

  always_comb begin
    cv_merge_used    = '0;
    cv_line_hazard   = 1'b0;
    cv_fill_meets_wb = 1'b0;
    for (int e = 0; e < 32; e++) begin
      if (valid[e] && kind[3*e+:3] inside {KIND_RMW, KIND_ECC_WB, KIND_SCRUB}) begin
        cv_merge_used[merge[3*e+:3]] = 1'b1;
      end
      for (int j = 0; j < 32; j++) begin
        if (valid[e] && valid[j] && (j != e) && (addr[25*e+:25] == addr[25*j+:25])) begin
          if (blocker[32*e+j]) cv_line_hazard = 1'b1;
          if (kind[3*e+:3] == KIND_ECC_FILL && kind[3*j+:3] == KIND_ECC_WB) begin
            cv_fill_meets_wb = 1'b1;
          end
        end
      end
    end
  end

  c_full_with_line_hazard :
  cover property (@(posedge clk) disable iff (!armed) (&valid) && cv_line_hazard);

  c_every_merge_line :
  cover property (@(posedge clk) disable iff (!armed) &cv_merge_used);

  c_fill_meets_write_back :
  cover property (@(posedge clk) disable iff (!armed) cv_fill_meets_wb);

  c_scrub_corrects_word :
  cover property (@(posedge clk) disable iff (!armed) (|scrub_merge) && dfi_merge_fixed);

  c_stop_with_writes_queued :
  cover property (@(posedge clk) disable iff (!armed) !fsw_traffic_en && $past(
      fsw_traffic_en
  ) && (|(valid & write)));

endmodule

bind pdm_sched pdm_sched_checker u_pdm_sched_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_starve          (cfg_starve),
    .fsw_traffic_en      (fsw_traffic_en),
    .arb_req_valid       (arb_req_valid),
    .arb_req_kind        (arb_req_kind),
    .sched_ready_rd      (sched_ready_rd),
    .sched_ready_wr      (sched_ready_wr),
    .sched_ready_rmw     (sched_ready_rmw),
    .sched_ready_scrub   (sched_ready_scrub),
    .arb_scrub_aged      (arb_scrub_aged),
    .sched_adm_entry     (sched_adm_entry),
    .sched_adm_line      (sched_adm_line),
    .adm_fill            (sched_adm_fill),
    .adm_wb              (sched_adm_wb),
    .sched_adm_fill_entry(sched_adm_fill_entry),
    .sched_adm_wb_entry  (sched_adm_wb_entry),
    .sched_adm_wb_merge  (sched_adm_wb_merge),
    .ecc_on              (ecc_on),
    .ecc_room            (ecc_room),
    .ecc_fill_done_valid (ecc_fill_done_valid),
    .ecc_fill_done_entry (ecc_fill_done_entry),
    .ecc_copy_done_valid (ecc_copy_done_valid),
    .ecc_copy_done_entry (ecc_copy_done_entry),
    .ecc_col_hold        (ecc_col_hold),
    .ecc_copy_lines      (ecc_copy_lines),
    .eline               (sched_eline_q),
    .fill                (sched_fill_q),
    .copied              (sched_copied_q),
    .ecc                 (sched_ecc_q),
    .older               (sched_older),
    .valid               (sched_valid_q),
    .wait_count          (sched_wait_q),
    .phase               (sched_phase_q),
    .data_ok             (sched_data_ok_q),
    .write               (sched_write_q),
    .kind                (sched_kind_q),
    .merge               (sched_merge_q),
    .addr                (sched_addr_q),
    .blocker             (sched_blocker),
    .settling            (sched_settling),
    .free                (sched_free),
    .head                (sched_head),
    .sched_count         (sched_count),
    .sched_cmd_valid     (sched_cmd_valid),
    .sched_cmd           (sched_cmd),
    .sched_cmd_rank      (sched_cmd_rank),
    .sched_cmd_bank      (sched_cmd_bank),
    .sched_cmd_row       (sched_cmd_row),
    .sched_cmd_entry     (sched_cmd_entry),
    .sched_cmd_refresh   (sched_cmd_refresh),
    .dfi_sched_accept    (dfi_sched_accept),
    .dfi_wr_done_valid   (dfi_wr_done_valid),
    .dfi_wr_done_entry   (dfi_wr_done_entry),
    .dfi_merge_valid     (dfi_merge_valid),
    .dfi_merge_line      (dfi_merge_line),
    .dfi_merge_fixed     (dfi_merge_fixed),
    .tim_bank_open       (tim_bank_open),
    .tim_bank_row        (tim_bank_row),
    .ref_block           (ref_block),
    .ref_urgent          (ref_urgent),
    .tim_act_ready       (tim_act_ready),
    .tim_pre_ready       (tim_pre_ready),
    .tim_rd_ready        (tim_rd_ready),
    .tim_wr_ready        (tim_wr_ready),
    .dfi_acc_valid       (dfi_acc_valid),
    .dfi_acc_cmd         (dfi_acc_cmd),
    .dfi_acc_rank        (dfi_acc_rank),
    .dfi_acc_bank        (dfi_acc_bank),
    .dfi_wr_hold         (dfi_wr_hold),
    .pick_col_s1         (u_pick.pick_col_s1),
    .pick_act_s1         (u_pick.pick_act_s1),
    .pick_pre_s1         (u_pick.pick_pre_s1),
    .pick_col_s2         (u_pick.pick_col_s2),
    .pick_row_s2         (u_pick.pick_row_s2),
    .pick_win_s2         (u_pick.pick_win_s2),
    .pick_urgent_q       (u_pick.pick_urgent_q),
    .pick_ref_any_s2     (u_pick.pick_ref_any_s2)
);
