// =============================================================================
// pdm_formal_sched_starve.sv : scheduler starvation bound proof
// =============================================================================

module pdm_formal_sched_starve #(
    parameter integer ENTRIES = 4,
    parameter integer CHAN_ENTRIES = 2,
    parameter integer INDEX_W = 2,
    parameter integer T_X = 2,
    parameter integer M = 2,
    parameter integer F = 2,
    parameter integer Q = 2,
    parameter integer T_REF = 4,
    parameter integer U = 4,
    parameter integer STARVE = 3,
    parameter integer LOOP = 4,
    // Starvation bound of the scheduler description at these figures
    parameter integer HEAD         = 4 * (2 * T_X + 2 * T_X + 2 * (T_X + Q) + 6 * LOOP) +
        (M > F ? M : F) + Q + T_REF + U,
    parameter integer BOUND = STARVE + ENTRIES * HEAD,
    parameter integer CHECK_BOUND = 1,
    parameter integer REACH_WAIT = 24,
    parameter integer LIMITS = 1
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

  // ===========================================================================
  // Environment figures
  // ===========================================================================
  // Each figure is small but nonzero, so every input it limits can still
  // stall the head. A bank or rank is held again only after a gap longer
  // than the bound, so an entry sees at most one hold of each, as in one
  // refresh round.
  localparam integer ROUND = BOUND + 1;
  localparam [1:0] PH_MERGE = 2'd1;
  localparam [1:0] PH_DONE = 2'd3;
  localparam integer CNT_W = $clog2(BOUND + 2) + 1;

  // ===========================================================================
  // Bank state
  // ===========================================================================
  // The timing engine's open rows follow the accepted commands, so they are
  // modelled here rather than left free.
  reg  [15:0] bank_open_q;
  reg  [15:0] bank_row_q;
  wire        acc_valid = u_env.acc_valid;
  wire [ 3:0] acc_cmd = u_env.acc_cmd;
  wire [ 3:0] acc_id = {u_env.acc_rank, u_env.acc_bank};
  wire        acc_row = u_env.u_sched.sched_cmd_row[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q <= 16'd0;
      bank_row_q  <= 16'd0;
    end else if (acc_valid && (acc_cmd == PDM_CMD_ACT)) begin
      bank_open_q[acc_id] <= 1'b1;
      bank_row_q[acc_id]  <= acc_row;
    end else if (acc_valid && (acc_cmd == PDM_CMD_PRE)) begin
      bank_open_q[acc_id] <= 1'b0;
    end
  end

  // ===========================================================================
  // Timing permits
  // ===========================================================================
  // The permits are free under the contract that the timing engine is proven
  // to keep, with a count of 1 for every rule. A permit is then low for at
  // most T_X cycles after a command that clears it, and up from then on
  // until the next one. A permit that could rise early for one bank and late
  // for another might let a stream of commands to other banks keep the head
  // waiting, so the contract bounds the rise from both sides. Only refresh
  // commands share the slot here, so the MPC operation is tied off.
  localparam [3:0] SPAN = T_X - 1;

  wire [15:0] act_ready = act_free;
  wire [15:0] pre_ready = pre_free;
  wire [15:0] col_ready = col_free;

  pdm_formal_permit #(
      .ASSUME (1),
      .SINCE_W(4),
      .BANKS  (16'h0303)
  ) u_permit (
      .clk      (clk),
      .rst_n    (rst_n),
      .armed    (!u_env.first_q),
      .acc_valid(acc_valid),
      .acc_cmd  (acc_cmd),
      .acc_rank (u_env.acc_rank),
      .acc_bank (u_env.acc_bank),
      .acc_mrf  (PDM_MPC_RDDQ_CAL),
      .bank_open(bank_open_q),
      .act_ready(act_free),
      .pre_ready(pre_free),
      .rd_ready (col_free),
      .wr_ready (col_free),
      .act_lo   (SPAN),
      .act_hi   (SPAN),
      .pre_lo   (SPAN),
      .pre_hi   (SPAN),
      .col_lo   (SPAN),
      .col_hi   (SPAN)
  );

  // ===========================================================================
  // Unit and its protocol environment
  // ===========================================================================
  pdm_formal_sched #(
      .ENTRIES     (ENTRIES),
      .CHAN_ENTRIES(CHAN_ENTRIES),
      .INDEX_W     (INDEX_W),
      .COVERS      (0)
  ) u_env (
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
      .tim_act_ready   (act_ready),
      .tim_pre_ready   (pre_ready),
      .tim_rd_ready    (col_ready),
      .tim_wr_ready    (col_ready),
      .tim_bank_open   (bank_open_q),
      .tim_bank_row_low(bank_row_q),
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
      .flush           (flush)
  );

  wire               first = u_env.first_q;
  wire [ENTRIES-1:0] live = u_env.live_q;
  wire [ENTRIES-1:0] final_seen = u_env.final_q;
  wire [ENTRIES-1:0] merge_wait = u_env.merge_wait_q;
  wire [ENTRIES-1:0] fill_wait = u_env.fill_wait_q;
  wire [ENTRIES-1:0] copy_wait = u_env.copy_wait_q;
  wire               sched_taken = u_env.sched_taken;
  wire [ENTRIES-1:0] head = u_env.u_sched.sched_head;
  wire [ENTRIES-1:0] urgent = u_env.u_sched.sched_urgent;

  // ===========================================================================
  // Starvation register
  // ===========================================================================
  always @(*) begin
    assume (cfg_starve <= STARVE);
  end

  // ===========================================================================
  // Traffic enable
  // ===========================================================================
  // A pick needs traffic on in the two cycles of the loop and in the cycle it
  // is presented, so a rise costs two more cycles than the stop itself.
  // Those cycles are not counted either.
  reg [1:0] traffic_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic_q <= 2'b00;
    end else begin
      traffic_q <= {traffic_q[0], fsw_traffic_en};
    end
  end

  wire        counted = fsw_traffic_en && (traffic_q == 2'b11);

  // ===========================================================================
  // PHY accept and refresh commands
  // ===========================================================================
  // Only refresh commands take a slot from the scheduler, and only while the
  // refresh engine holds their bank or rank.
  wire [15:0] used_banks = 16'h0303;
  wire [ 3:0] other_id = {other_rank, other_bank};
  wire        rank_closed = (other_rank ? bank_open_q[15:8] : bank_open_q[7:0]) == 8'd0;

  always @(*) begin
    assume (dfi_sched_accept == !other_valid);
    assume ((ref_block & ~used_banks) == 16'd0);
    if (other_valid) begin
      assume (((other_cmd == PDM_CMD_PRE) && ref_block[other_id]) ||
              ((other_cmd == PDM_CMD_REFPB) && ref_block[other_id] && !bank_open_q[other_id]) ||
              ((other_cmd == PDM_CMD_REFAB) && ref_urgent[other_rank] && rank_closed));
    end
  end

  // ===========================================================================
  // Refresh holds
  // ===========================================================================
  // LIMITS 0 drops the limits on holds, completions and column holds, for the
  // head step proof, which charges every cycle they govern elsewhere.
  // A bank hold lasts at most T_REF cycles and an urgent rank at most U. A
  // hold may start again only ROUND cycles after the last one ended.
  genvar b;
  generate
    for (b = 0; b < 18; b = b + 1) begin : g_hold
      wire held = (b < 16) ? ref_block[b] : ref_urgent[b-16];
      localparam integer LIMIT = (b < 16) ? T_REF : U;
      reg [CNT_W-1:0] run_q;
      reg [CNT_W-1:0] gap_q;
      reg held_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run_q  <= {CNT_W{1'b0}};
          gap_q  <= ROUND[CNT_W-1:0];
          held_q <= 1'b0;
        end else begin
          held_q <= held;
          run_q  <= held ? run_q + 1'b1 : {CNT_W{1'b0}};
          gap_q  <= held ? {CNT_W{1'b0}} : (gap_q < ROUND) ? gap_q + 1'b1 : gap_q;
        end
      end

      always @(*) begin
        if (!first && LIMITS) begin
          assume (!held || (run_q < LIMIT));
          assume (!held || held_q || (gap_q >= ROUND));
        end
      end
    end
  endgenerate

  // ===========================================================================
  // ECC and merge completions
  // ===========================================================================
  // A merge report comes within M of its RD, a fill done within F of its RD
  // and a copy done within Q of its write-back's admission. A column hold
  // lasts at most Q cycles at a time.
  reg [CNT_W-1:0] hold_run_q;
  wire col_hold = ecc_col_hold || (ecc_copy_lines != 64'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_run_q <= {CNT_W{1'b0}};
    end else begin
      hold_run_q <= col_hold ? hold_run_q + 1'b1 : {CNT_W{1'b0}};
    end
  end

  always @(*) begin
    if (LIMITS) begin
      assume (!col_hold || (hold_run_q < Q));
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_done
      localparam [INDEX_W-1:0] INDEX = e;
      reg [CNT_W-1:0] merge_age_q;
      reg [CNT_W-1:0] fill_age_q;
      reg [CNT_W-1:0] copy_age_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          merge_age_q <= {CNT_W{1'b0}};
          fill_age_q  <= {CNT_W{1'b0}};
          copy_age_q  <= {CNT_W{1'b0}};
        end else begin
          merge_age_q <= merge_wait[e] ? merge_age_q + 1'b1 : {CNT_W{1'b0}};
          fill_age_q  <= fill_wait[e] ? fill_age_q + 1'b1 : {CNT_W{1'b0}};
          copy_age_q  <= copy_wait[e] ? copy_age_q + 1'b1 : {CNT_W{1'b0}};
        end
      end

      always @(*) begin
        if (!first && LIMITS) begin
          if (merge_wait[e] && (merge_age_q >= M - 1)) begin
            assume (u_env.merge_here[e]);
          end
          if (fill_wait[e] && (fill_age_q >= F - 1)) begin
            assume (fill_done_valid && (fill_done_entry == INDEX));
          end
          if (copy_wait[e] && (copy_age_q >= Q - 1)) begin
            assume (copy_done_valid && (copy_done_entry == INDEX));
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Wait counters and bound
  // ===========================================================================
  reg [CNT_W-1:0] wait_q[0:ENTRIES-1];
  wire [ENTRIES-1:0] long_vec;
  wire [ENTRIES-1:0] urgent_head_vec;

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_wait
      wire due = live[e] && !final_seen[e];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q[e] <= {CNT_W{1'b0}};
        end else if (u_env.g_shadow[e].adm_here) begin
          wait_q[e] <= {CNT_W{1'b0}};
        end else if (due && counted && (wait_q[e] != {CNT_W{1'b1}})) begin
          wait_q[e] <= wait_q[e] + 1'b1;
        end
      end

      wire [15:0] countdown = u_env.u_sched.sched_wait_q[16*e+:16];
      wire        valid = u_env.u_sched.sched_valid_q[e];
      wire [ 1:0] phase = u_env.u_sched.sched_phase_q[2*e+:2];
      reg         issued_q;

      // Any command of the entry seen since its admission
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          issued_q <= 1'b0;
        end else if (u_env.g_shadow[e].adm_here) begin
          issued_q <= 1'b0;
        end else if (u_env.named_vec[e]) begin
          issued_q <= 1'b1;
        end
      end

      // An entry that has issued a command has no blocker left, because
      // blockers are loaded only at admission
      always @(*) begin
        if (!first && rst_n && valid) begin
          a_sched_starve_issued_seen :
          assert (issued_q || !(final_seen[e] || merge_wait[e] || (phase == PH_MERGE) ||
                                (phase == PH_DONE)));
          a_sched_starve_issued_free :
          assert (!issued_q || (u_env.u_sched.sched_blocker[ENTRIES*e+:ENTRIES] == {ENTRIES{1'b0}}));
        end
      end

      // BOUND has no term for a WR hold, and wr_hold is free, so this check
      // needs wr_hold tied low
      always @(*) begin
        if (!first && rst_n && due && CHECK_BOUND) begin
          a_sched_starve : assert (wait_q[e] <= BOUND);
        end
      end

      // Step 1 of the bound: a held entry's countdown never exceeds
      // SCHED_STARVE, an entry is urgent once it has waited SCHED_STARVE
      // counted cycles, and an older entry is urgent no later.
      always @(*) begin
        if (!first && rst_n) begin
          if (valid) begin
            a_sched_starve_load : assert (countdown <= cfg_starve);
          end
          if (due && !urgent[e]) begin
            a_sched_starve_urgent :
            assert ({1'b0, countdown} + {{(17 - CNT_W) {1'b0}}, wait_q[e]} <= {1'b0, cfg_starve});
          end
        end
      end

      genvar f;
      for (f = 0; f < ENTRIES; f = f + 1) begin : g_order
        if (f != e) begin : g_pair
          wire [15:0] other = u_env.u_sched.sched_wait_q[16*f+:16];
          wire older = u_env.u_sched.sched_older[ENTRIES*f+e];

          always @(*) begin
            if (!first && rst_n && valid && u_env.u_sched.sched_valid_q[f] && older) begin
              a_sched_starve_older : assert (other <= countdown);
            end
          end

          // Step 2: a blocker is a held entry older than the one it blocks,
          // so the oldest urgent entry has none
          wire blocker = u_env.u_sched.sched_blocker[ENTRIES*e+f];
          wire blocker_open = (u_env.u_sched.sched_phase_q[2*f+:2] != PH_DONE) || u_env.fill_q[f];

          always @(*) begin
            if (!first && rst_n && !valid) begin
              a_sched_starve_blocker_idle : assert (!blocker);
            end
            if (!first && rst_n && valid && blocker) begin
              a_sched_starve_blocker_held : assert (u_env.u_sched.sched_valid_q[f] && blocker_open);
              a_sched_starve_blocker : assert (u_env.u_sched.sched_older[ENTRIES*f+e]);
            end
          end
        end
      end

      assign long_vec[e] = due && (wait_q[e] >= REACH_WAIT);
      assign urgent_head_vec[e] = head[e] && urgent[e];
    end
  endgenerate

  // ===========================================================================
  // Reach
  // ===========================================================================
  // Half the bound lies far past any depth a cover run reaches, so the long
  // wait cover asks for REACH_WAIT counted cycles instead.
  always @(*) begin
    if (!first && rst_n) begin
      c_sched_urgent_head : cover (|urgent_head_vec);
      c_sched_long_wait : cover (|long_vec);
    end
  end

endmodule
