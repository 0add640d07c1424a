// =============================================================================
// pdm_formal_sched_head.sv : scheduler head service proof
// =============================================================================

module pdm_formal_sched_head #(
    parameter integer ENTRIES = 4,
    parameter integer CHAN_ENTRIES = 2,
    parameter integer INDEX_W = 2,
    parameter integer T_X = 2,
    parameter integer Q = 2,
    parameter integer LOOP = 4,
    parameter integer LAG = 3,
    parameter integer CHECK_PROGRESS = 1,
    parameter integer COVERS = 0,
    parameter integer LIMITS = 1,
    // Longest head step at these figures
    parameter integer STEP = 2 * (T_X + LOOP)
) (
    input wire               clk,
    input wire               rst_n,
    input wire [        5:0] cfg_wr_high,
    input wire [        5:0] cfg_wr_low,
    input wire [       15:0] cfg_starve,
    input wire [        3:0] cfg_high_qos,
    input wire               fsw_traffic_en,
    input wire               ecc_on,
    input wire               req_valid,
    input wire [        2:0] req_kind,
    input wire [        1:0] req_port,
    input wire [        3:0] req_slot,
    input wire [        3:0] req_qos,
    input wire               req_rank,
    input wire               req_bank,
    input wire               req_row,
    input wire               req_col,
    input wire               arb_scrub_aged,
    input wire               adm_use,
    input wire [        5:0] adm_line,
    input wire               adm_fill,
    input wire               adm_fill_bank,
    input wire               adm_fill_row,
    input wire               adm_wait,
    input wire [INDEX_W-1:0] adm_wait_entry,
    input wire               adm_wb,
    input wire               adm_wb_full,
    input wire               adm_wb_bank,
    input wire               adm_wb_row,
    input wire               ecc_room,
    input wire               fill_done_valid,
    input wire [INDEX_W-1:0] fill_done_entry,
    input wire               copy_done_valid,
    input wire [INDEX_W-1:0] copy_done_entry,
    input wire               ecc_col_hold,
    input wire [       63:0] ecc_copy_lines,
    input wire [       15:0] ref_block,
    input wire [        1:0] ref_urgent,
    input wire               dfi_sched_accept,
    input wire [        1:0] wr_hold,
    input wire               other_valid,
    input wire [        3:0] other_cmd,
    input wire               other_rank,
    input wire [        2:0] other_bank,
    input wire               wr_done_valid,
    input wire [INDEX_W-1:0] wr_done_entry,
    input wire               merge_valid,
    input wire [        2:0] merge_line,
    input wire               merge_fixed,
    input wire               flush,
    input wire [       15:0] act_free,
    input wire [       15:0] pre_free,
    input wire [       15:0] col_free
);

  `include "pdm_defs.vh"

  localparam [1:0] PH_RD = 2'd0;
  localparam [1:0] PH_WR = 2'd2;
  localparam [1:0] PH_DONE = 2'd3;
  localparam integer ADDR_W = 25;
  localparam integer ID_LSB = 21;
  localparam integer CNT_W = $clog2(STEP + 2) + 1;
  localparam [ADDR_W-1:0] ADDR_USED = {1'b1, 3'b001, 16'h0001, 5'h01};

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The starvation harness holds the unit, its protocol and every figure the
  // bound assumes. Its bound assertion stays off here.
  pdm_formal_sched_starve #(
      .ENTRIES     (ENTRIES),
      .CHAN_ENTRIES(CHAN_ENTRIES),
      .INDEX_W     (INDEX_W),
      .T_X         (T_X),
      .Q           (Q),
      .LOOP        (LOOP),
      .CHECK_BOUND (0),
      .LIMITS      (LIMITS)
  ) u_starve (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_wr_high     (cfg_wr_high),
      .cfg_wr_low      (cfg_wr_low),
      .cfg_starve      (cfg_starve),
      .cfg_high_qos    (cfg_high_qos),
      .fsw_traffic_en  (fsw_traffic_en),
      .ecc_on          (ecc_on),
      .req_valid       (req_valid),
      .req_kind        (req_kind),
      .req_port        (req_port),
      .req_slot        (req_slot),
      .req_qos         (req_qos),
      .req_rank        (req_rank),
      .req_bank        (req_bank),
      .req_row         (req_row),
      .req_col         (req_col),
      .arb_scrub_aged  (arb_scrub_aged),
      .adm_use         (adm_use),
      .adm_line        (adm_line),
      .adm_fill        (adm_fill),
      .adm_fill_bank   (adm_fill_bank),
      .adm_fill_row    (adm_fill_row),
      .adm_wait        (adm_wait),
      .adm_wait_entry  (adm_wait_entry),
      .adm_wb          (adm_wb),
      .adm_wb_full     (adm_wb_full),
      .adm_wb_bank     (adm_wb_bank),
      .adm_wb_row      (adm_wb_row),
      .ecc_room        (ecc_room),
      .fill_done_valid (fill_done_valid),
      .fill_done_entry (fill_done_entry),
      .copy_done_valid (copy_done_valid),
      .copy_done_entry (copy_done_entry),
      .ecc_col_hold    (ecc_col_hold),
      .ecc_copy_lines  (ecc_copy_lines),
      .ref_block       (ref_block),
      .ref_urgent      (ref_urgent),
      .dfi_sched_accept(dfi_sched_accept),
      .wr_hold         (wr_hold),
      .other_valid     (other_valid),
      .other_cmd       (other_cmd),
      .other_rank      (other_rank),
      .other_bank      (other_bank),
      .wr_done_valid   (wr_done_valid),
      .wr_done_entry   (wr_done_entry),
      .merge_valid     (merge_valid),
      .merge_line      (merge_line),
      .merge_fixed     (merge_fixed),
      .flush           (flush),
      .act_free        (act_free),
      .pre_free        (pre_free),
      .col_free        (col_free)
  );

  wire first = u_starve.u_env.first_q;
  wire [ENTRIES-1:0] head = u_starve.u_env.u_sched.sched_head;
  wire [ENTRIES-1:0] valid = u_starve.u_env.u_sched.sched_valid_q;
  wire [ENTRIES-1:0] settling = u_starve.u_env.u_sched.sched_settling;
  wire [ENTRIES-1:0] copied = u_starve.u_env.u_sched.sched_copied_q;
  wire [ENTRIES-1:0] data_ok = u_starve.u_env.u_sched.sched_data_ok_q;
  wire [ENTRIES*ENTRIES-1:0] blocker = u_starve.u_env.u_sched.sched_blocker;
  wire [ENTRIES*ENTRIES-1:0] older = u_starve.u_env.u_sched.sched_older;
  wire [ENTRIES-1:0] named = u_starve.u_env.named_vec;
  wire issue = u_starve.u_env.issue;
  wire [INDEX_W-1:0] cmd_entry = u_starve.u_env.cmd_entry;
  wire [3:0] cmd = u_starve.u_env.cmd;
  wire [3:0] cmd_id = {u_starve.u_env.cmd_rank, u_starve.u_env.cmd_bank};
  wire counted = u_starve.counted;
  wire cmd_valid_q = u_starve.u_env.u_sched.sched_cmd_valid_q;
  wire cmd_refresh = u_starve.u_env.sched_refresh;
  wire col_held = u_starve.u_env.u_sched.sched_cmd_col_held;

  // ===========================================================================
  // Cycles charged elsewhere
  // ===========================================================================
  // A refresh command in the slot, from the scheduler or the refresh engine,
  // a command withdrawn because refresh claimed its bank or rank after the
  // pick, and a column hold that withdraws the head's command are counted
  // once per head time by the description, so they end a step rather than
  // lengthen it.
  wire ref_slot = other_valid || (u_starve.u_env.sched_taken && cmd_refresh);
  wire             head_withdrawn = cmd_valid_q && fsw_traffic_en && !cmd_refresh && col_held &&
      head[cmd_entry];
  wire ref_withdrawn = cmd_valid_q && fsw_traffic_en && (u_starve.u_env.u_sched.sched_cmd_act_blocked ||
                                                          u_starve.u_env.u_sched.sched_cmd_ref_held);
  wire [ENTRIES-1:0] urgent = u_starve.u_env.u_sched.sched_urgent;

  // ===========================================================================
  // Head of the description
  // ===========================================================================
  // The oldest urgent entry that can issue: held, unblocked, settled, copied,
  // and in its RD phase or its WR phase with every beat in. The pick stage
  // registers it, so the unit's head is this one a cycle late.
  wire [ENTRIES-1:0] can_issue;
  wire [ENTRIES-1:0] urgent_ok;
  wire [ENTRIES-1:0] head_d;
  reg [ENTRIES-1:0] head_q;

  genvar e;
  genvar f;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_issue
      wire [1:0] phase = u_starve.u_env.u_sched.sched_phase_q[2*e+:2];
      wire [15:0] countdown = u_starve.u_env.u_sched.sched_wait_q[16*e+:16];
      wire [ENTRIES-1:0] ahead;

      assign can_issue[e] = valid[e] && (phase != PH_DONE) && !settling[e] &&
          (blocker[ENTRIES*e+:ENTRIES] == {ENTRIES{1'b0}}) && copied[e] &&
          ((phase == PH_RD) || ((phase == PH_WR) && data_ok[e]));
      assign urgent_ok[e] = can_issue[e] && (countdown == 16'd0);

      for (f = 0; f < ENTRIES; f = f + 1) begin : g_ahead
        assign ahead[f] = (f != e) && urgent_ok[f] && older[ENTRIES*f+e];
      end

      assign head_d[e] = urgent_ok[e] && (ahead == {ENTRIES{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= {ENTRIES{1'b0}};
    end else begin
      head_q <= head_d;
    end
  end

  always @(*) begin
    if (!first && rst_n) begin
      a_sched_head_def : assert (head == head_q);
      a_sched_head_one : assert ((head & (head - 1'b1)) == {ENTRIES{1'b0}});
    end
  end

  // ===========================================================================
  // Accepted command masks
  // ===========================================================================
  // Accepts of this cycle and the last, by bank, by rank for a command that
  // masks the whole rank, by rank for ACT and REFPB, and column commands
  wire acc_valid = u_starve.acc_valid;
  wire [3:0] acc_cmd = u_starve.acc_cmd;
  wire [3:0] acc_id = u_starve.acc_id;
  wire acc_bus_now = acc_valid && ((acc_cmd == PDM_CMD_RD) || (acc_cmd == PDM_CMD_WR));
  wire [15:0] acc_bank_now = acc_valid ? (16'd1 << acc_id) : 16'd0;
  wire        acc_rank_wide = acc_valid && (acc_cmd != PDM_CMD_ACT) && (acc_cmd != PDM_CMD_REFPB) &&
      (acc_cmd != PDM_CMD_RD) && (acc_cmd != PDM_CMD_WR) && (acc_cmd != PDM_CMD_PRE);
  wire [1:0] acc_rank_now = acc_rank_wide ? (2'd1 << acc_id[3]) : 2'd0;
  wire [ 1:0] acc_act_now = (acc_valid && ((acc_cmd == PDM_CMD_ACT) || (acc_cmd == PDM_CMD_REFPB))) ?
      (2'd1 << acc_id[3]) : 2'd0;
  reg acc_bus_q;
  reg [15:0] acc_bank_q;
  reg [1:0] acc_rank_q;
  reg [1:0] acc_act_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_bus_q  <= 1'b0;
      acc_bank_q <= 16'd0;
      acc_rank_q <= 2'd0;
      acc_act_q  <= 2'd0;
    end else begin
      acc_bus_q  <= acc_bus_now;
      acc_bank_q <= acc_bank_now;
      acc_rank_q <= acc_rank_now;
      acc_act_q  <= acc_act_now;
    end
  end

  // ===========================================================================
  // Head bank and bus direction
  // ===========================================================================
  // A command reaches the PHY two cycles after its candidate is formed, so
  // the masks of a new head hold from its LAG-th cycle on.
  reg [1:0] run_q[0:ENTRIES-1];
  wire [ENTRIES-1:0] prog_long_vec;
  wire [ENTRIES-1:0] miss_issue_vec;
  wire [ENTRIES-1:0] ref_step_vec;
  wire [ENTRIES-1:0] col_due_vec;
  wire [ENTRIES-1:0] same_bank_vec;
  wire [ENTRIES-1:0] act_due_vec;
  wire [ENTRIES-1:0] pre_due_vec;
  wire [ENTRIES-1:0] win_rival_vec;
  wire [ENTRIES-1:0] withdrawn_vec;
  wire [ENTRIES-1:0] rank_kept_vec;
  wire [ENTRIES-1:0] held_turn_vec;

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_head
      localparam [INDEX_W-1:0] INDEX = e;
      wire [       3:0] head_id = u_starve.u_env.u_sched.sched_addr_q[ADDR_W*e+ID_LSB+:4];
      wire              head_write = (u_starve.u_env.u_sched.sched_phase_q[2*e+:2] == PH_WR);
      wire              wr_held = head_write && wr_hold[head_id[3]];
      wire              settled = head[e] && (run_q[e] >= LAG - 1);
      wire [ADDR_W-1:0] addr = u_starve.u_env.u_sched.sched_addr_q[ADDR_W*e+:ADDR_W];
      wire              col = issue && ((cmd == PDM_CMD_RD) || (cmd == PDM_CMD_WR));
      wire              held = u_starve.ref_block[head_id] || u_starve.ref_urgent[head_id[3]];
      reg  [ CNT_W-1:0] step_q;
      reg               final_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run_q[e] <= 2'd0;
        end else if (!head[e]) begin
          run_q[e] <= 2'd0;
        end else if (run_q[e] != 2'd3) begin
          run_q[e] <= run_q[e] + 2'd1;
        end
      end

      // Entries hold only the rank, bank bit, row bit and column bit that
      // the environment drives
      always @(*) begin
        if (!first && rst_n) begin
          a_sched_head_addr : assert ((addr & ~ADDR_USED) == {ADDR_W{1'b0}});
        end
      end

      always @(*) begin
        if (!first && rst_n && settled) begin
          if (issue && (cmd_entry != INDEX)) begin
            a_sched_head_bank : assert (cmd_id != head_id);
          end
          if (col) begin
            a_sched_head_dir : assert ((cmd == PDM_CMD_WR) == head_write);
          end
        end
      end

      // Head rank: from the third cycle in which the settled head hits its row
      // with its WR not held, no other entry's column command to the other
      // rank is accepted
      reg [2:0] hit_run_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hit_run_q <= 3'd0;
        end else begin
          hit_run_q <= {
            hit_run_q[1:0],
            u_starve.bank_open_q[head_id] && (u_starve.bank_row_q[head_id] == addr[5]) && !wr_held
          };
        end
      end

      always @(*) begin
        if (!first && rst_n && settled && hit_run_q[2] && col && (cmd_entry != INDEX)) begin
          a_sched_head_rank : assert (cmd_id[3] == head_id[3]);
        end
      end

      // Step 4: the head gives way within two cycles of its final command,
      // and the next urgent entry takes over by a_sched_head_def
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          final_q <= 1'b0;
        end else begin
          final_q <= u_starve.final_seen[e];
        end
      end

      always @(*) begin
        if (!first && rst_n && u_starve.final_seen[e] && final_q) begin
          a_sched_head_final : assert (!head[e]);
        end
      end

      // Step 3: from a cycle in which the settled head's needed permit is up,
      // its command is accepted within STEP counted cycles. The count ends at
      // that accept and at every cycle charged elsewhere: a hold of its bank
      // or rank, a write hold of its rank while it needs its WR, a refresh
      // command in the slot, a withdrawal by refresh or by a column hold, a
      // command of an older urgent entry, and an uncounted cycle.
      wire [ENTRIES-1:0] older_named;

      for (f = 0; f < ENTRIES; f = f + 1) begin : g_older_named
        assign older_named[f] = (f != e) && named[f] && urgent[f] && older[ENTRIES*f+e];
      end

      wire open = u_starve.bank_open_q[head_id];
      wire hit = open && (u_starve.bank_row_q[head_id] == addr[5]);
      wire need_up = hit ? u_starve.col_ready[head_id] :
          open ? u_starve.pre_ready[head_id] : u_starve.act_ready[head_id];
      wire step_end = !head[e] || named[e] || held || (hit && wr_held) || ref_slot ||
          ref_withdrawn || head_withdrawn || (older_named != {ENTRIES{1'b0}}) || !counted;
      reg step_on_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          step_on_q <= 1'b0;
          step_q    <= {CNT_W{1'b0}};
        end else if (step_end) begin
          step_on_q <= 1'b0;
          step_q    <= {CNT_W{1'b0}};
        end else if (step_on_q || (settled && need_up)) begin
          step_on_q <= 1'b1;
          step_q    <= (step_q != {CNT_W{1'b1}}) ? step_q + 1'b1 : step_q;
        end
      end

      always @(*) begin
        if (!first && rst_n && CHECK_PROGRESS) begin
          a_sched_head_step : assert (step_q <= STEP);
        end
      end

      // Stage 1: a settled head forms the candidate of the command it needs
      // once that command's permit is up and no accept of this cycle or the
      // last masks its bank, its rank or, for a column command, the bus. A
      // held WR forms none.
      wire col_need = hit;
      wire act_need = !open;
      wire pre_need = open && !hit;
      wire bank_quiet = !(acc_bank_now[head_id] || acc_bank_q[head_id]);
      wire rank_quiet = !(acc_rank_now[head_id[3]] || acc_rank_q[head_id[3]]);
      wire act_quiet = !(acc_act_now[head_id[3]] || acc_act_q[head_id[3]]);
      wire bus_quiet = !(acc_bus_now || acc_bus_q);
      wire stays = head[e] && head_d[e] && settled && !held;
      wire col_cand = u_starve.u_env.u_sched.u_pick.pick_col_s1[e];
      wire act_cand = u_starve.u_env.u_sched.u_pick.pick_act_s1[e];
      wire pre_cand = u_starve.u_env.u_sched.u_pick.pick_pre_s1[e];

      wire quiet = !first && rst_n && stays && bank_quiet && rank_quiet;
      wire col_due = quiet && col_need && !wr_held && u_starve.col_ready[head_id] && bus_quiet;
      wire act_due = quiet && act_need && u_starve.act_ready[head_id] && act_quiet;
      wire pre_due = quiet && pre_need && u_starve.pre_ready[head_id];

      always @(*) begin
        if (col_due) begin
          a_sched_head_col_cand : assert (col_cand);
        end
        if (act_due) begin
          a_sched_head_act_cand : assert (act_cand);
        end
        if (pre_due) begin
          a_sched_head_pre_cand : assert (pre_cand);
        end
      end

      // Stage 2: the head's candidate that survives the late masks wins,
      // except against a refresh PRE and a row command of an older urgent
      // entry
      wire late = u_starve.u_env.u_sched.u_pick.pick_col_s2[e] ||
          u_starve.u_env.u_sched.u_pick.pick_row_s2[e];
      wire [ENTRIES-1:0] older_row;

      for (f = 0; f < ENTRIES; f = f + 1) begin : g_older_row
        assign older_row[f] = (f != e) && older[ENTRIES*f+e] &&
            u_starve.u_env.u_sched.u_pick.pick_urgent_q[f] &&
            u_starve.u_env.u_sched.u_pick.pick_row_s2[f];
      end

      wire win_due = !first && rst_n && head[e] && late &&
          !u_starve.u_env.u_sched.u_pick.pick_ref_any_s2 && (older_row == {ENTRIES{1'b0}});

      always @(*) begin
        if (win_due) begin
          a_sched_head_win : assert (u_starve.u_env.u_sched.u_pick.pick_win_s2[e]);
        end
      end

      // The head wins against another candidate of the urgent class or a
      // lower class
      wire [ENTRIES-1:0] rival;

      for (f = 0; f < ENTRIES; f = f + 1) begin : g_rival
        assign rival[f] = (f != e) && (u_starve.u_env.u_sched.u_pick.pick_col_s2[f] ||
                                       u_starve.u_env.u_sched.u_pick.pick_row_s2[f]);
      end

      // Stage 1 forms no candidate of another entry for the head's bank
      wire [ENTRIES-1:0] same_bank_cand;
      wire [ENTRIES-1:0] same_bank_active;

      for (f = 0; f < ENTRIES; f = f + 1) begin : g_same
        wire [3:0] other_id = u_starve.u_env.u_sched.sched_addr_q[ADDR_W*f+ID_LSB+:4];

        assign same_bank_active[f] = (f != e) && (other_id == head_id) &&
            u_starve.u_env.u_sched.sched_active[f];
        assign same_bank_cand[f] = (f != e) && (other_id == head_id) &&
            (u_starve.u_env.u_sched.u_pick.pick_col_s1[f] ||
             u_starve.u_env.u_sched.u_pick.pick_act_s1[f] ||
             u_starve.u_env.u_sched.u_pick.pick_pre_s1[f]);
      end

      always @(*) begin
        if (!first && rst_n && head[e]) begin
          a_sched_head_mask : assert (same_bank_cand == {ENTRIES{1'b0}});
        end
      end

      // Another entry hits an open row of the other rank while the head's
      // column command is accepted
      wire [ENTRIES-1:0] other_rank_hit;

      for (f = 0; f < ENTRIES; f = f + 1) begin : g_other_rank
        wire [3:0] other_id = u_starve.u_env.u_sched.sched_addr_q[ADDR_W*f+ID_LSB+:4];
        wire [ADDR_W-1:0] other_addr = u_starve.u_env.u_sched.sched_addr_q[ADDR_W*f+:ADDR_W];

        assign other_rank_hit[f] = (f != e) && (other_id[3] != head_id[3]) &&
            u_starve.u_env.u_sched.sched_active[f] && u_starve.bank_open_q[other_id] &&
            (u_starve.bank_row_q[other_id] == other_addr[5]);
      end

      assign same_bank_vec[e] = head[e] && (same_bank_active != {ENTRIES{1'b0}});
      assign rank_kept_vec[e] = settled && hit_run_q[2] && named[e] && col &&
          (other_rank_hit != {ENTRIES{1'b0}});
      assign col_due_vec[e] = col_due;
      assign act_due_vec[e] = act_due;
      assign pre_due_vec[e] = pre_due;
      assign win_rival_vec[e] = win_due && (rival != {ENTRIES{1'b0}});

      // Held WR that misses its row, turns the bus from reads with no other
      // write able to move, has its ACT accepted during the hold and its WR
      // after it
      wire entry_rank = addr[ID_LSB+3];
      wire dir_turn = !u_starve.u_env.u_sched.u_pick.pick_dir_write &&
          u_starve.u_env.u_sched.u_pick.pick_dir_d;
      wire turn = u_starve.u_env.u_sched.u_pick.pick_row_wait_s1[e] && dir_turn &&
          !u_starve.u_env.u_sched.u_pick.pick_any_wr &&
          (u_starve.u_env.u_sched.u_pick.pick_urgent_ok == {ENTRIES{1'b0}});
      reg turned_q;
      reg opened_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          turned_q <= 1'b0;
          opened_q <= 1'b0;
        end else if (u_starve.u_env.g_shadow[e].adm_here) begin
          turned_q <= 1'b0;
          opened_q <= 1'b0;
        end else begin
          if (turn) begin
            turned_q <= 1'b1;
          end
          if (turned_q && named[e] && (cmd == PDM_CMD_ACT) && wr_hold[entry_rank]) begin
            opened_q <= 1'b1;
          end
        end
      end

      assign held_turn_vec[e] = opened_q && named[e] && (cmd == PDM_CMD_WR);
      assign prog_long_vec[e] = head[e] && (step_q >= STEP / 3);
      assign miss_issue_vec[e] = head[e] && named[e] && (cmd == PDM_CMD_PRE);
      assign ref_step_vec[e] = head[e] && (step_q != {CNT_W{1'b0}}) && cmd_valid_q &&
          !cmd_refresh && (cmd_entry == INDEX) && other_valid;
      assign withdrawn_vec[e] = head[e] && head_withdrawn && (cmd_entry == INDEX);
    end
  endgenerate

  // ===========================================================================
  // Reach
  // ===========================================================================
  generate
    if (COVERS) begin : g_covers
      always @(*) begin
        if (!first && rst_n) begin
          c_sched_head_miss : cover (|miss_issue_vec);
          c_sched_head_third : cover (|prog_long_vec);
          c_sched_head_ref_slot : cover (|ref_step_vec);
          c_sched_head_withdrawn : cover (|withdrawn_vec);
          c_sched_head_col_due : cover (|col_due_vec);
          c_sched_head_act_due : cover (|act_due_vec);
          c_sched_head_pre_due : cover (|pre_due_vec);
          c_sched_head_win_rival : cover (|win_rival_vec);
          c_sched_head_same_bank : cover (|same_bank_vec);
          c_sched_head_rank_kept : cover (|rank_kept_vec);
          c_sched_held_wr_turn : cover (|held_turn_vec);
        end
      end
    end
  endgenerate

endmodule
