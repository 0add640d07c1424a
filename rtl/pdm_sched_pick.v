// =============================================================================
// pdm_sched_pick.v : scheduler candidates, classes and oldest pick
// =============================================================================

module pdm_sched_pick #(
    parameter integer ENTRIES = 32,
    parameter integer INDEX_W = 5,
    parameter integer ADDR_W  = 25
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [                5:0] cfg_wr_high,
    input  wire [                5:0] cfg_wr_low,
    input  wire [                3:0] cfg_high_qos,
    input  wire                       fsw_traffic_en,
    input  wire [        ENTRIES-1:0] pick_active,
    input  wire [        ENTRIES-1:0] pick_row_ok,
    input  wire [        ENTRIES-1:0] pick_row_use,
    input  wire [        ENTRIES-1:0] pick_wr_phase,
    input  wire [        ENTRIES-1:0] pick_row_write,
    input  wire [        ENTRIES-1:0] pick_urgent,
    input  wire [      4*ENTRIES-1:0] pick_qos,
    input  wire [ ADDR_W*ENTRIES-1:0] pick_addr,
    input  wire [      3*ENTRIES-1:0] pick_kind,
    input  wire [      2*ENTRIES-1:0] pick_port,
    input  wire [      4*ENTRIES-1:0] pick_slot,
    input  wire [      3*ENTRIES-1:0] pick_merge,
    input  wire [                5:0] pick_wr_count,
    input  wire [ENTRIES*ENTRIES-1:0] pick_older,
    input  wire [        ENTRIES-1:0] pick_gone,
    input  wire [               15:0] tim_act_ready,
    input  wire [               15:0] tim_pre_ready,
    input  wire [               15:0] tim_rd_ready,
    input  wire [               15:0] tim_wr_ready,
    input  wire [               15:0] tim_bank_open,
    input  wire [              255:0] tim_bank_row,
    input  wire [               15:0] ref_block,
    input  wire [                1:0] ref_urgent,
    input  wire                       dfi_acc_valid,
    input  wire [                3:0] dfi_acc_cmd,
    input  wire                       dfi_acc_rank,
    input  wire [                2:0] dfi_acc_bank,
    input  wire [                1:0] dfi_wr_hold,
    input  wire                       pick_cmd_taken,
    output reg                        pick_cmd_valid,
    output reg  [                3:0] pick_cmd,
    output reg                        pick_cmd_rank,
    output reg  [                2:0] pick_cmd_bank,
    output reg  [               15:0] pick_cmd_row,
    output reg  [                4:0] pick_cmd_col,
    output reg  [        INDEX_W-1:0] pick_cmd_entry,
    output reg  [                2:0] pick_cmd_kind,
    output reg  [                1:0] pick_cmd_port,
    output reg  [                3:0] pick_cmd_slot,
    output reg  [                2:0] pick_cmd_merge,
    output reg                        pick_cmd_refresh,
    output reg                        pick_dir_write,
    output reg  [        ENTRIES-1:0] pick_head,
    output wire                       pick_head_valid,
    output wire                       pick_head_rank
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = PDM_RANK_BANKS;
  localparam integer BANK_ID_W = PDM_RANK_BANK_W;
  localparam integer ROW_W = PDM_ROW_W;
  localparam integer COL_W = PDM_COL_W;
  localparam integer ROW_LSB = COL_W;
  localparam integer ID_LSB = COL_W + ROW_W;

  // ===========================================================================
  // Accepted command masks
  // ===========================================================================

  reg  [    BANKS-1:0] pick_kill_bank_now;
  reg  [          1:0] pick_kill_rank_now;
  reg  [          1:0] pick_kill_act_now;
  reg                  pick_kill_bus_now;
  reg  [    BANKS-1:0] pick_kill_bank_q;
  reg  [          1:0] pick_kill_rank_q;
  reg  [          1:0] pick_kill_act_q;
  reg                  pick_kill_bus_q;
  wire [    BANKS-1:0] pick_kill_bank_s1;
  wire [          1:0] pick_kill_rank_s1;
  wire [          1:0] pick_kill_act_s1;
  wire                 pick_kill_bus_s1;
  wire [BANK_ID_W-1:0] pick_acc_id;

  assign pick_acc_id = {dfi_acc_rank, dfi_acc_bank};

  // Same bank for every bank command, whole rank where a rank-wide spacing or
  // a bank state change follows, ACT of the rank after ACT or REFPB, and the
  // data bus after a column command or MRR.
  always @(*) begin
    pick_kill_bank_now = {BANKS{1'b0}};
    pick_kill_rank_now = 2'b00;
    pick_kill_act_now  = 2'b00;
    pick_kill_bus_now  = 1'b0;
    if (dfi_acc_valid) begin
      case (dfi_acc_cmd)
        PDM_CMD_ACT: begin
          pick_kill_bank_now[pick_acc_id] = 1'b1;
          pick_kill_act_now[dfi_acc_rank] = 1'b1;
        end
        PDM_CMD_REFPB: begin
          pick_kill_bank_now[pick_acc_id] = 1'b1;
          pick_kill_act_now[dfi_acc_rank] = 1'b1;
        end
        PDM_CMD_RD, PDM_CMD_WR: begin
          pick_kill_bank_now[pick_acc_id] = 1'b1;
          pick_kill_bus_now               = 1'b1;
        end
        PDM_CMD_PRE: begin
          pick_kill_bank_now[pick_acc_id] = 1'b1;
        end
        PDM_CMD_MRR: begin
          pick_kill_rank_now[dfi_acc_rank] = 1'b1;
          pick_kill_bus_now                = 1'b1;
        end
        default: begin
          pick_kill_rank_now[dfi_acc_rank] = 1'b1;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_kill_bank_q <= {BANKS{1'b0}};
      pick_kill_rank_q <= 2'b00;
      pick_kill_act_q  <= 2'b00;
      pick_kill_bus_q  <= 1'b0;
    end else begin
      pick_kill_bank_q <= pick_kill_bank_now;
      pick_kill_rank_q <= pick_kill_rank_now;
      pick_kill_act_q  <= pick_kill_act_now;
      pick_kill_bus_q  <= pick_kill_bus_now;
    end
  end

  assign pick_kill_bank_s1 = pick_kill_bank_now | pick_kill_bank_q;
  assign pick_kill_rank_s1 = pick_kill_rank_now | pick_kill_rank_q;
  assign pick_kill_act_s1  = pick_kill_act_now | pick_kill_act_q;
  assign pick_kill_bus_s1  = pick_kill_bus_now | pick_kill_bus_q;

  // ===========================================================================
  // Stage 1 row match and bank use
  // ===========================================================================

  reg                     pick_head_any_q;
  reg     [BANK_ID_W-1:0] pick_head_id_q;
  reg                     pick_head_col_q;
  wire    [  ENTRIES-1:0] pick_hit_s1;
  wire    [  ENTRIES-1:0] pick_open_s1;
  reg     [    BANKS-1:0] pick_used_rd_s1;
  reg     [    BANKS-1:0] pick_used_wr_s1;
  wire    [    BANKS-1:0] pick_bank_used_s1;
  integer                 e;
  integer                 f;
  integer                 h;
  integer                 k;

  genvar g;
  genvar j;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_hit
      wire [BANK_ID_W-1:0] hit_id;
      wire [    ROW_W-1:0] hit_row;

      assign hit_id = pick_addr[ADDR_W*g+ID_LSB+:BANK_ID_W];
      assign hit_row = pick_addr[ADDR_W*g+ROW_LSB+:ROW_W];
      assign pick_open_s1[g] = tim_bank_open[hit_id];
      assign pick_hit_s1[g] = tim_bank_open[hit_id] && (tim_bank_row[ROW_W*hit_id+:ROW_W] == hit_row);
    end
  endgenerate

  // Open rows in use, split by the direction of the entries that hit them.
  // A blocked entry does not hold its row. A read waiting for its ECC fill
  // would otherwise keep the bank of another port's fill closed to it, and two
  // such reads wait for each other until refresh or starvation.
  always @(*) begin
    pick_used_rd_s1 = {BANKS{1'b0}};
    pick_used_wr_s1 = {BANKS{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (pick_row_use[e] && pick_hit_s1[e] && !pick_row_write[e]) begin
        pick_used_rd_s1[pick_addr[ADDR_W*e+ID_LSB+:BANK_ID_W]] = 1'b1;
      end
      if (pick_row_use[e] && pick_hit_s1[e] && pick_row_write[e]) begin
        pick_used_wr_s1[pick_addr[ADDR_W*e+ID_LSB+:BANK_ID_W]] = 1'b1;
      end
    end
  end

  assign pick_bank_used_s1 = pick_dir_write ? pick_used_wr_s1 : pick_used_rd_s1;

  // ===========================================================================
  // Stage 1 candidates
  // ===========================================================================

  wire [ENTRIES-1:0] pick_col_s1;
  wire [ENTRIES-1:0] pick_progress_s1;
  wire [ENTRIES-1:0] pick_act_s1;
  wire [ENTRIES-1:0] pick_pre_s1;
  wire [ENTRIES-1:0] pick_high_s1;
  wire [ENTRIES-1:0] pick_wr_held_s1;
  wire [ENTRIES-1:0] pick_row_wait_s1;
  wire [BANKS-1:0] pick_ref_pre_s1;

  // A rank with every bank held waits for a REFAB, and hits on its open rows
  // would keep their banks from closing, so its column commands stop too.
  wire [1:0] pick_rank_held = {&ref_block[15:8], &ref_block[7:0]};

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_cand
      wire [BANK_ID_W-1:0] cand_id;
      wire                 cand_rank;
      wire                 cand_free;
      wire                 cand_held;
      wire                 cand_col_ready;
      wire                 cand_dir_ok;
      wire                 cand_row_dir_ok;
      wire                 cand_wr_held;
      wire                 cand_rank_held;

      assign cand_id = pick_addr[ADDR_W*g+ID_LSB+:BANK_ID_W];
      assign cand_rank = cand_id[BANK_ID_W-1];
      assign cand_free = !pick_kill_bank_s1[cand_id] && !pick_kill_rank_s1[cand_rank];
      assign cand_held = pick_head_any_q && (pick_head_id_q == cand_id) && !pick_head[g];
      assign cand_col_ready = pick_wr_phase[g] ? tim_wr_ready[cand_id] : tim_rd_ready[cand_id];
      assign cand_dir_ok = (pick_wr_phase[g] == pick_dir_write);
      assign cand_row_dir_ok = (pick_row_write[g] == pick_dir_write);
      assign cand_wr_held = pick_wr_phase[g] && dfi_wr_hold[cand_rank];
      assign pick_wr_held_s1[g] = cand_wr_held;

      // A head that waits for its column command keeps the other rank off the
      // bus, unless a write hold stops the head's WR. Each column command there
      // restarts the head's tRTRS, and with tCCD below tRTRS the next one is
      // formed before the head's candidate.
      assign cand_rank_held = pick_head_col_q && (pick_head_id_q[BANK_ID_W-1] != cand_rank);

      assign pick_col_s1[g] = pick_active[g] && pick_hit_s1[g] && cand_col_ready && cand_dir_ok &&
          cand_free && !pick_kill_bus_s1 && !cand_held && !cand_rank_held &&
          !pick_rank_held[cand_rank] && !(ref_block[cand_id] && ref_urgent[cand_rank]) &&
          !cand_wr_held;

      // Rows are opened and closed for the current direction only, because a row
      // opened for the other direction would hold its bank against this one. A
      // rank whose refresh is urgent opens no row until its REFPB.
      assign pick_act_s1[g] = pick_row_ok[g] && cand_row_dir_ok && !pick_open_s1[g] &&
          tim_act_ready[cand_id] && !ref_block[cand_id] && !ref_urgent[cand_rank] && cand_free &&
          !pick_kill_act_s1[cand_rank] && !cand_held;

      // The oldest urgent entry may close a row that younger entries still hit
      assign pick_pre_s1[g] = pick_row_ok[g] && cand_row_dir_ok && pick_open_s1[g] && !pick_hit_s1[g] &&
          tim_pre_ready[cand_id] && (!pick_bank_used_s1[cand_id] || pick_head[g]) &&
          cand_free && !cand_held;

      // Work that can move now, ignoring spacing. A write whose beats are still
      // arriving counts, so the bus does not turn for the few cycles it waits.
      // A write of a held rank does not.
      assign pick_progress_s1[g] = (pick_active[g] || (pick_row_ok[g] && pick_wr_phase[g])) &&
          !cand_wr_held &&
          (pick_hit_s1[g] || !pick_open_s1[g] ||
           !(pick_row_write[g] ? pick_used_wr_s1[cand_id] : pick_used_rd_s1[cand_id]));

      // Held write still without its row
      assign pick_row_wait_s1[g] = pick_row_ok[g] && cand_wr_held && !pick_hit_s1[g];

      assign pick_high_s1[g] = (pick_qos[4*g+:4] >= cfg_high_qos);
    end

    for (g = 0; g < BANKS; g = g + 1) begin : g_ref
      assign pick_ref_pre_s1[g] = ref_block[g] && tim_pre_ready[g] && !pick_kill_bank_s1[g] &&
          !pick_kill_rank_s1[g>>PDM_BANK_W];
    end
  endgenerate

  // ===========================================================================
  // Stage 1 oldest urgent entry
  // ===========================================================================

  wire [  ENTRIES-1:0] pick_urgent_ok;
  wire [  ENTRIES-1:0] pick_head_s1;
  reg  [BANK_ID_W-1:0] pick_head_id_s1;
  reg                  pick_head_write_s1;
  wire                 pick_head_col_s1;

  assign pick_urgent_ok = pick_active & pick_urgent;

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_head
      wire [ENTRIES-1:0] head_older;

      for (j = 0; j < ENTRIES; j = j + 1) begin : g_older
        assign head_older[j] = pick_older[ENTRIES*j+g];
      end

      assign pick_head_s1[g] = pick_urgent_ok[g] && !(|(pick_urgent_ok & head_older));
    end
  endgenerate

  always @(*) begin
    pick_head_id_s1    = {BANK_ID_W{1'b0}};
    pick_head_write_s1 = 1'b0;
    for (h = 0; h < ENTRIES; h = h + 1) begin
      pick_head_id_s1 = pick_head_id_s1 |
          ({BANK_ID_W{pick_head_s1[h]}} & pick_addr[ADDR_W*h+ID_LSB+:BANK_ID_W]);
      pick_head_write_s1 = pick_head_write_s1 | (pick_head_s1[h] & pick_wr_phase[h]);
    end
  end

  assign pick_head_col_s1 = |(pick_head_s1 & pick_hit_s1 & ~pick_wr_held_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_head       <= {ENTRIES{1'b0}};
      pick_head_any_q <= 1'b0;
      pick_head_id_q  <= {BANK_ID_W{1'b0}};
      pick_head_col_q <= 1'b0;
    end else begin
      pick_head       <= pick_head_s1;
      pick_head_any_q <= |pick_urgent_ok;
      pick_head_id_q  <= pick_head_id_s1;
      pick_head_col_q <= pick_head_col_s1;
    end
  end

  assign pick_head_valid = pick_head_any_q;
  assign pick_head_rank  = pick_head_id_q[BANK_ID_W-1];

  // ===========================================================================
  // Bus direction
  // ===========================================================================

  wire pick_any_rd;
  wire pick_any_wr;
  wire pick_row_wait;
  wire pick_prio_rd;
  wire pick_prio_wr;
  wire pick_wr_full;
  wire pick_wr_drained;
  wire pick_to_write;
  wire pick_to_read;
  wire pick_dir_d;

  assign pick_any_rd = |(pick_progress_s1 & ~pick_wr_phase);
  assign pick_any_wr = |(pick_progress_s1 & pick_wr_phase);
  assign pick_row_wait = |pick_row_wait_s1;
  assign pick_prio_rd = |(pick_progress_s1 & ~pick_wr_phase & (pick_high_s1 | pick_urgent));
  assign pick_prio_wr = |(pick_progress_s1 & pick_wr_phase & (pick_high_s1 | pick_urgent));
  assign pick_wr_full = (pick_wr_count >= cfg_wr_high);
  assign pick_wr_drained = (pick_wr_count <= cfg_wr_low);

  // Held writes turn the bus only when no read can move, so that their rows
  // are open when the hold ends. A read that can move turns it back at once,
  // because held writes do not count as write work.
  assign pick_to_write = (pick_prio_wr && !pick_prio_rd) ||
      (!pick_prio_rd && pick_wr_full && pick_any_wr) ||
      (!pick_any_rd && (pick_any_wr || pick_row_wait));
  assign pick_to_read = (pick_prio_rd && !pick_prio_wr) ||
      (!pick_prio_wr && pick_wr_drained && pick_any_rd) || (!pick_any_wr && pick_any_rd);

  // An urgent entry owns the direction until it issues
  assign pick_dir_d = (|pick_urgent_ok) ? pick_head_write_s1 :
      pick_dir_write ? !pick_to_read : pick_to_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_dir_write <= 1'b0;
    end else begin
      pick_dir_write <= pick_dir_d;
    end
  end

  // ===========================================================================
  // Stage 1 registers
  // ===========================================================================

  reg [ENTRIES-1:0] pick_col_q;
  reg [ENTRIES-1:0] pick_act_q;
  reg [ENTRIES-1:0] pick_pre_q;
  reg [ENTRIES-1:0] pick_urgent_q;
  reg [ENTRIES-1:0] pick_high_q;
  reg [ENTRIES-1:0] pick_wr_phase_q;
  reg [  BANKS-1:0] pick_ref_pre_q;
  reg [ENTRIES-1:0] pick_gone_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_gone_q     <= {ENTRIES{1'b0}};
      pick_col_q      <= {ENTRIES{1'b0}};
      pick_act_q      <= {ENTRIES{1'b0}};
      pick_pre_q      <= {ENTRIES{1'b0}};
      pick_urgent_q   <= {ENTRIES{1'b0}};
      pick_high_q     <= {ENTRIES{1'b0}};
      pick_wr_phase_q <= {ENTRIES{1'b0}};
      pick_ref_pre_q  <= {BANKS{1'b0}};
    end else begin
      pick_gone_q     <= pick_gone;
      pick_col_q      <= fsw_traffic_en ? pick_col_s1 : {ENTRIES{1'b0}};
      pick_act_q      <= fsw_traffic_en ? pick_act_s1 : {ENTRIES{1'b0}};
      pick_pre_q      <= fsw_traffic_en ? pick_pre_s1 : {ENTRIES{1'b0}};
      pick_urgent_q   <= pick_urgent;
      pick_high_q     <= pick_high_s1;
      pick_wr_phase_q <= pick_wr_phase;
      pick_ref_pre_q  <= fsw_traffic_en ? pick_ref_pre_s1 : {BANKS{1'b0}};
    end
  end

  // ===========================================================================
  // Stage 2 late masks and classes
  // ===========================================================================

  wire [ENTRIES-1:0] pick_col_s2;
  wire [ENTRIES-1:0] pick_row_s2;
  wire [  BANKS-1:0] pick_ref_s2;
  wire [ENTRIES-1:0] pick_class_urgent;
  wire [ENTRIES-1:0] pick_class_high_col;
  wire [ENTRIES-1:0] pick_class_high_row;
  wire [ENTRIES-1:0] pick_class_norm_col;
  wire [ENTRIES-1:0] pick_class_norm_row;
  wire [ENTRIES-1:0] pick_select_s2;
  wire [ENTRIES-1:0] pick_win_s2;

  // The candidate of an entry freed in the cycle it registered or in this
  // one is dropped, because the entry may already hold another request. The
  // free of this cycle comes off the accept beside the bank masks, so it
  // adds no depth to the late path.
  wire [ENTRIES-1:0] pick_live_s2;

  assign pick_live_s2 = ~pick_gone_q & ~pick_gone;

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_late
      wire [BANK_ID_W-1:0] late_id;
      wire                 late_free;

      assign late_id = pick_addr[ADDR_W*g+ID_LSB+:BANK_ID_W];
      assign late_free = pick_live_s2[g] && !pick_kill_bank_now[late_id] &&
          !pick_kill_rank_now[late_id[BANK_ID_W-1]];

      assign pick_col_s2[g] = pick_col_q[g] && late_free && !pick_kill_bus_now &&
          !(pick_wr_phase_q[g] && dfi_wr_hold[late_id[BANK_ID_W-1]]);
      assign pick_row_s2[g] = late_free && (pick_pre_q[g] ||
          (pick_act_q[g] && !pick_kill_act_now[late_id[BANK_ID_W-1]]));
    end

    for (g = 0; g < BANKS; g = g + 1) begin : g_ref_late
      assign pick_ref_s2[g] = pick_ref_pre_q[g] && !pick_kill_bank_now[g] &&
          !pick_kill_rank_now[g>>PDM_BANK_W];
    end
  endgenerate

  assign pick_class_urgent = (pick_col_s2 | pick_row_s2) & pick_urgent_q;
  assign pick_class_high_col = pick_col_s2 & pick_high_q & ~pick_urgent_q;
  assign pick_class_high_row = pick_row_s2 & pick_high_q & ~pick_urgent_q;
  assign pick_class_norm_col = pick_col_s2 & ~pick_high_q & ~pick_urgent_q;
  assign pick_class_norm_row = pick_row_s2 & ~pick_high_q & ~pick_urgent_q;

  assign pick_select_s2 = (|pick_class_urgent) ? pick_class_urgent :
      (|pick_class_high_col) ? pick_class_high_col :
      (|pick_class_high_row) ? pick_class_high_row :
      (|pick_class_norm_col) ? pick_class_norm_col : pick_class_norm_row;

  // ===========================================================================
  // Stage 2 oldest of the class
  // ===========================================================================

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_win
      wire [ENTRIES-1:0] win_older;

      for (j = 0; j < ENTRIES; j = j + 1) begin : g_older
        assign win_older[j] = pick_older[ENTRIES*j+g];
      end

      assign pick_win_s2[g] = pick_select_s2[g] && !(|(pick_select_s2 & win_older));
    end
  endgenerate

  // ===========================================================================
  // Stage 2 held head command
  // ===========================================================================

  // A head command that lost its slot to another source stays presented, so
  // the slot costs it one cycle and not a pass of the loop. It goes on only
  // while its own stage 2 candidate survives the accept masks, because its
  // registered permit cannot yet show the command that took the slot.
  wire [ENTRIES-1:0] pick_hold_s2;
  wire [ENTRIES-1:0] pick_take_s2;
  wire               pick_held_s2;

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_hold
      assign pick_hold_s2[g] = pick_cmd_valid && !pick_cmd_refresh && !pick_cmd_taken &&
          (pick_cmd_entry == g) && pick_head[g] && (pick_col_s2[g] || pick_row_s2[g]);
    end
  endgenerate

  assign pick_held_s2 = |pick_hold_s2;
  assign pick_take_s2 = pick_held_s2 ? pick_hold_s2 : pick_win_s2;

  // ===========================================================================
  // Stage 2 command fields
  // ===========================================================================

  reg  [   ADDR_W-1:0] pick_addr_s2;
  reg  [          2:0] pick_kind_s2;
  reg  [          1:0] pick_port_s2;
  reg  [          3:0] pick_slot_s2;
  reg  [          2:0] pick_merge_s2;
  reg  [  INDEX_W-1:0] pick_entry_s2;
  reg                  pick_is_col_s2;
  reg                  pick_is_act_s2;
  reg                  pick_is_wr_s2;
  reg  [BANK_ID_W-1:0] pick_ref_id_s2;
  wire                 pick_ref_any_s2;
  wire                 pick_ref_win_s2;
  reg  [PDM_CMD_W-1:0] pick_cmd_s2;

  always @(*) begin
    pick_addr_s2   = {ADDR_W{1'b0}};
    pick_kind_s2   = 3'd0;
    pick_port_s2   = 2'd0;
    pick_slot_s2   = 4'd0;
    pick_merge_s2  = 3'd0;
    pick_entry_s2  = {INDEX_W{1'b0}};
    pick_is_col_s2 = 1'b0;
    pick_is_act_s2 = 1'b0;
    pick_is_wr_s2  = 1'b0;
    for (f = 0; f < ENTRIES; f = f + 1) begin
      pick_addr_s2   = pick_addr_s2 | ({ADDR_W{pick_take_s2[f]}} & pick_addr[ADDR_W*f+:ADDR_W]);
      pick_kind_s2   = pick_kind_s2 | ({3{pick_take_s2[f]}} & pick_kind[3*f+:3]);
      pick_port_s2   = pick_port_s2 | ({2{pick_take_s2[f]}} & pick_port[2*f+:2]);
      pick_slot_s2   = pick_slot_s2 | ({4{pick_take_s2[f]}} & pick_slot[4*f+:4]);
      pick_merge_s2  = pick_merge_s2 | ({3{pick_take_s2[f]}} & pick_merge[3*f+:3]);
      pick_entry_s2  = pick_entry_s2 | ({INDEX_W{pick_take_s2[f]}} & f[INDEX_W-1:0]);
      pick_is_col_s2 = pick_is_col_s2 | (pick_take_s2[f] & pick_col_s2[f]);
      pick_is_act_s2 = pick_is_act_s2 | (pick_take_s2[f] & pick_act_q[f]);
      pick_is_wr_s2  = pick_is_wr_s2 | (pick_take_s2[f] & pick_wr_phase_q[f]);
    end
  end

  always @(*) begin
    pick_ref_id_s2 = {BANK_ID_W{1'b0}};
    for (k = BANKS - 1; k >= 0; k = k - 1) begin
      if (pick_ref_s2[k]) begin
        pick_ref_id_s2 = k[BANK_ID_W-1:0];
      end
    end
  end

  assign pick_ref_any_s2 = |pick_ref_s2;
  assign pick_ref_win_s2 = pick_ref_any_s2 && !pick_held_s2;

  always @(*) begin
    if (pick_ref_win_s2) begin
      pick_cmd_s2 = PDM_CMD_PRE;
    end else if (pick_is_col_s2) begin
      pick_cmd_s2 = pick_is_wr_s2 ? PDM_CMD_WR : PDM_CMD_RD;
    end else if (pick_is_act_s2) begin
      pick_cmd_s2 = PDM_CMD_ACT;
    end else begin
      pick_cmd_s2 = PDM_CMD_PRE;
    end
  end

  // ===========================================================================
  // Stage 2 registers
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_cmd_valid   <= 1'b0;
      pick_cmd         <= PDM_CMD_NOP;
      pick_cmd_rank    <= 1'b0;
      pick_cmd_bank    <= 3'd0;
      pick_cmd_row     <= 16'd0;
      pick_cmd_col     <= 5'd0;
      pick_cmd_entry   <= {INDEX_W{1'b0}};
      pick_cmd_kind    <= 3'd0;
      pick_cmd_port    <= 2'd0;
      pick_cmd_slot    <= 4'd0;
      pick_cmd_merge   <= 3'd0;
      pick_cmd_refresh <= 1'b0;
    end else begin
      pick_cmd_valid <= fsw_traffic_en && (pick_ref_any_s2 || (|pick_select_s2));
      pick_cmd <= pick_cmd_s2;
      pick_cmd_rank <= pick_ref_win_s2 ? pick_ref_id_s2[BANK_ID_W-1] : pick_addr_s2[ADDR_W-1];
      pick_cmd_bank    <= pick_ref_win_s2 ? pick_ref_id_s2[BANK_ID_W-2:0] :
          pick_addr_s2[ID_LSB+:PDM_BANK_W];
      pick_cmd_row <= pick_addr_s2[ROW_LSB+:ROW_W];
      pick_cmd_col <= pick_addr_s2[0+:COL_W];
      pick_cmd_entry <= pick_entry_s2;
      pick_cmd_kind <= pick_kind_s2;
      pick_cmd_port <= pick_port_s2;
      pick_cmd_slot <= pick_slot_s2;
      pick_cmd_merge <= pick_merge_s2;
      pick_cmd_refresh <= pick_ref_win_s2;
    end
  end

endmodule
