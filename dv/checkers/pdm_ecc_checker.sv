// =============================================================================
// pdm_ecc_checker.sv : ECC line cache assertions
// =============================================================================

module pdm_ecc_checker #(
    parameter int LINES  = 64,
    parameter int LINE_W = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ecc_adm_use,
    input logic [  LINE_W-1:0] ecc_adm_line,
    input logic                ecc_adm_fill,
    input logic                ecc_adm_wb,
    input logic [         4:0] sched_adm_fill_entry,
    input logic                dfi_ecc_rd_valid,
    input logic [  LINE_W-1:0] dfi_ecc_rd_line,
    input logic                dfi_ecc_rd_unpin,
    input logic                dfi_ecc_unpin_valid,
    input logic [  LINE_W-1:0] dfi_ecc_unpin_line,
    input logic                dfi_ecc_wr_valid,
    input logic [  LINE_W-1:0] dfi_ecc_wr_line,
    input logic                dfi_fill_valid,
    input logic [  LINE_W-1:0] dfi_fill_line,
    input logic [         4:0] dfi_fill_entry,
    input logic [         1:0] fill_write,
    input logic [         1:0] bank_wr_en,
    input logic [ 6*LINES-1:0] pin,
    input logic [   LINES-1:0] pending,
    input logic [ 5*LINES-1:0] fill_entry,
    input logic                hit,
    input logic                victim_ok,
    input logic                act_valid,
    input logic [         1:0] act_beat,
    input logic [  LINE_W-1:0] act_line,
    input logic                wait_valid,
    input logic [  LINE_W-1:0] wait_line,
    input logic [         3:0] queue_valid,
    input logic [4*LINE_W-1:0] queue_line,
    input logic [        11:0] queue_sector,
    input logic                ecc_wr_hold,
    input logic                write_enqueue,
    input logic                head_drain,
    input logic [22*LINES-1:0] tag,
    input logic [   LINES-1:0] line_valid,
    input logic [  LINE_W-1:0] victim,
    input logic [   LINES-1:0] victim_hot,
    input logic [   LINES-1:0] queue_lines,
    input logic                ecc_adm_wait,
    input logic [         4:0] ecc_adm_wait_entry,
    input logic [         4:0] sched_adm_wb_entry,
    input logic                ecc_copy_done_valid,
    input logic [         4:0] ecc_copy_done_entry,
    input logic [   LINES-1:0] ecc_copy_lines,
    input logic [  LINE_W+1:0] bank0_wr_addr,
    input logic [  LINE_W+1:0] bank1_wr_addr,
    input logic                tags_evict,
    input logic                tags_flush_wb,
    input logic                tags_clear_all
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PIN_W = 6;
  localparam int PIN_MAX = (1 << PIN_W) - 1;

  // ===========================================================================
  // Pin counts
  // ===========================================================================

  logic [LINES-1:0] pin_up;
  int unsigned pin_downs[LINES];

  // Unpins by a read, a sector write and a scrub that ends unwritten
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      pin_up[l] = ecc_adm_use && (int'(ecc_adm_line) == l);
      pin_downs[l] = ((dfi_ecc_rd_valid && dfi_ecc_rd_unpin && (int'(dfi_ecc_rd_line) == l)) ? 1 : 0) +
          ((dfi_ecc_wr_valid && (int'(dfi_ecc_wr_line) == l)) ? 1 : 0) +
          ((dfi_ecc_unpin_valid && (int'(dfi_ecc_unpin_line) == l)) ? 1 : 0);
    end
  end

  for (genvar g = 0; g < LINES; g++) begin : g_line
    wire [PIN_W-1:0] count = pin[PIN_W*g+:PIN_W];

    a_pin_no_wrap :
    assert property (@(posedge clk) disable iff (!armed)
        !(pin_up[g] && pin_downs[g] == 0 && (int'(count) == PIN_MAX)));

    a_pin_not_negative :
    assert property (@(posedge clk) disable iff (!armed)
        !(pin_downs[g] != 0 && ((int'(count) + (pin_up[g] ? 1 : 0)) < pin_downs[g])));

    // A pending fill keeps its line pinned
    a_pending_pinned :
    assert property (@(posedge clk) disable iff (!armed) pending[g] |-> (count != 0));
  end

  // ===========================================================================
  // Victims and fills
  // ===========================================================================

  wire [PIN_W-1:0] adm_line_pin = pin[PIN_W*ecc_adm_line+:PIN_W];

  a_victim_exists :
  assert property (@(posedge clk) disable iff (!armed) (ecc_adm_use && !hit) |-> victim_ok);

  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (!armed) (ecc_adm_use && !hit) |-> (adm_line_pin == 0));

  a_flush_victim_unpinned :
  assert property (@(posedge clk) disable iff (!armed) (ecc_adm_wb && !ecc_adm_use) |->
      (adm_line_pin == 0));

  a_one_fill_per_line :
  assert property (@(posedge clk) disable iff (!armed) ecc_adm_fill |-> !pending[ecc_adm_line]);

  a_fill_entry_pool :
  assert property (@(posedge clk) disable iff (!armed) ecc_adm_fill |-> (sched_adm_fill_entry >= 24));

  // Every fill beat belongs to the pending fill of its line and its invalid
  // sectors reach the banks in the same cycle.
  a_fill_beat_expected :
  assert property (@(posedge clk) disable iff (!armed) dfi_fill_valid |->
      (pending[dfi_fill_line] && (fill_entry[5*dfi_fill_line+:5] == dfi_fill_entry)));

  a_fill_beat_written :
  assert property (@(posedge clk) disable iff (!armed) ((fill_write & ~bank_wr_en) == 2'b00));

  // ===========================================================================
  // Sector-write queue
  // ===========================================================================

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!armed)
      !(write_enqueue && (&queue_valid) && !head_drain));

  a_queue_packed :
  assert property (@(posedge clk) disable iff (!armed) ((queue_valid + 4'd1) & queue_valid) == 4'd0);

  // The scheduler and the DFI unit send no sector write for a cycle of the
  // hold, and the hold ends after two cycles without a fill write.
  a_wr_hold_obeyed :
  assert property (@(posedge clk) disable iff (!armed) dfi_ecc_wr_valid |-> !$past(ecc_wr_hold));

  a_wr_hold_bound :
  assert property (@(posedge clk) disable iff (!armed)
      ((fill_write == 2'b00) ##1 (fill_write == 2'b00)) |=> !ecc_wr_hold);

  // Hold length
  // The hold rises at QUEUE - 1 entries, the sector write of a WR accepted in
  // the cycle before it took effect adds one more, and it falls at QUEUE - 2,
  // so it lasts at most HOLD_DRAINS cycles more than the cycles in which a fill
  // beat writes the bank of the queue head.
  localparam int QUEUE = PDM_ECC_QUEUE;
  localparam int HOLD_DRAINS = QUEUE - (QUEUE - 2);

  logic        head_blocked;
  logic [15:0] hold_cycles;
  logic [15:0] hold_blocked;

  assign head_blocked = queue_valid[0] && fill_write[queue_sector[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cycles  <= '0;
      hold_blocked <= '0;
    end else if (!ecc_wr_hold) begin
      hold_cycles  <= '0;
      hold_blocked <= '0;
    end else begin
      if (hold_cycles != '1) hold_cycles <= hold_cycles + 16'd1;
      if (head_blocked && (hold_blocked != '1)) hold_blocked <= hold_blocked + 16'd1;
    end
  end

  a_wr_hold_length :
  assert property (@(posedge clk) disable iff (!armed)
      ecc_wr_hold |-> (32'(hold_cycles) < 32'(hold_blocked) + HOLD_DRAINS));

  // ===========================================================================
  // Copies
  // ===========================================================================

  wire [LINE_W-1:0] queue_head_line = queue_line[LINE_W-1:0];

  a_copy_no_overflow :
  assert property (@(posedge clk) disable iff (!armed)
      !(ecc_adm_wb && wait_valid && act_valid && (act_beat != 2'd3)));

  a_copy_not_during_capture :
  assert property (@(posedge clk) disable iff (!armed) !(act_valid && dfi_ecc_rd_valid));

  // Neither the copy in progress nor the waiting one may see its line written
  a_copy_no_fill :
  assert property (@(posedge clk) disable iff (!armed) (dfi_fill_valid && (fill_write != 2'b00)) |->
      !((act_valid && (dfi_fill_line == act_line)) || (wait_valid && (dfi_fill_line == wait_line))));

  a_copy_no_sector_write :
  assert property (@(posedge clk) disable iff (!armed) dfi_ecc_wr_valid |->
      !((act_valid && (dfi_ecc_wr_line == act_line)) ||
        (wait_valid && (dfi_ecc_wr_line == wait_line))));

  a_copy_no_drain :
  assert property (@(posedge clk) disable iff (!armed) head_drain |->
      !((act_valid && (queue_head_line == act_line)) ||
        (wait_valid && (queue_head_line == wait_line))));

  // ===========================================================================
  // Line ownership (twins of the formal harness)
  // ===========================================================================
  // Users are counted from the admissions and unpins alone
  logic [PIN_W-1:0] users[LINES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LINES; l++) begin
        users[l] <= '0;
      end
    end else begin
      for (int l = 0; l < LINES; l++) begin
        users[l] <= users[l] + PIN_W'(pin_up[l]) - PIN_W'(pin_downs[l]);
      end
    end
  end

  for (genvar g = 0; g < LINES; g++) begin : g_owner
    a_pin_users :
    assert property (@(posedge clk) disable iff (!armed) pin[PIN_W*g+:PIN_W] == users[g]);

    for (genvar h = g + 1; h < LINES; h++) begin : g_other
      a_tag_unique :
      assert property (@(posedge clk) disable iff (!armed)
          !(line_valid[g] && line_valid[h] && (tag[22*g+:22] == tag[22*h+:22])));
    end
  end

  a_victim_free :
  assert property (@(posedge clk) disable iff (!armed) victim_ok |->
      ((pin[PIN_W*victim+:PIN_W] == 0) && !pending[victim] && !queue_lines[victim]));

  // The one-hot victim is the encoded one, or none without a victim
  a_victim_hot :
  assert property (@(posedge clk) disable iff (!armed) victim_hot == (LINES'(victim_ok) << victim));

  a_wait_names_fill :
  assert property (@(posedge clk) disable iff (!armed) ecc_adm_wait |->
      (pending[ecc_adm_line] && (fill_entry[5*ecc_adm_line+:5] == ecc_adm_wait_entry)));

  // ===========================================================================
  // Copy count (twin of the formal harness)
  // ===========================================================================
  // A line owes a copy from a sector write until its write-back, eviction or
  // invalidation, and every write-back is owed, so the copies started in any
  // window are at most the lines owing at its start plus the sector writes
  // within it.
  logic [LINES-1:0] owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed <= '0;
    else begin
      for (int l = 0; l < LINES; l++) begin
        owed[l] <= !(tags_clear_all || (tags_evict && victim_ok && (victim == LINE_W'(l)))) &&
            ((dfi_ecc_wr_valid && (dfi_ecc_wr_line == LINE_W'(l))) ||
             (owed[l] && !(tags_flush_wb && (victim == LINE_W'(l)))));
      end
    end
  end

  a_copy_owed :
  assert property (@(posedge clk) disable iff (!armed) ecc_adm_wb |-> owed[victim]);

  // ===========================================================================
  // Victim copies (twins of the formal harness)
  // ===========================================================================
  // Copies are done once each, in the order of their write-backs, and the
  // line of every copy in the engine is held.
  logic [4:0] copy_shadow[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_shadow.delete();
    end else begin
      if (ecc_copy_done_valid && (copy_shadow.size() != 0)) begin
        void'(copy_shadow.pop_front());
      end
      if (ecc_adm_wb) begin
        copy_shadow.push_back(sched_adm_wb_entry);
      end
    end
  end

  a_copy_done_order :
  assert property (@(posedge clk) disable iff (!armed) ecc_copy_done_valid |->
      (copy_shadow.size() != 0) && (ecc_copy_done_entry == copy_shadow[0]));

  a_copy_in_flight :
  assert property (@(posedge clk) disable iff (!armed) copy_shadow.size() <= 3);

  a_copy_line_held :
  assert property (@(posedge clk) disable iff (!armed)
      (!act_valid || ecc_copy_lines[act_line]) && (!wait_valid || ecc_copy_lines[wait_line]));

  // ===========================================================================
  // Writes off copied lines (twins of the formal harness)
  // ===========================================================================
  // The registered copy lines name exactly the lines in the engine. A cache
  // write follows a WR accepted while its line was out of the engine and
  // pinned by its own entry, a copy starts only on a free line, and a queued
  // line was pinned or queued a cycle earlier.
  logic [LINES-1:0] engine_lines;
  logic [LINES-1:0] copy_lines_last;
  logic [LINES-1:0] held_last;
  logic [LINES-1:0] queued_last;
  logic [LINES-1:0] unpinned_last;
  logic [LINES-1:0] line_held;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      engine_lines[l] = (act_valid && (int'(act_line) == l)) ||
          (wait_valid && (int'(wait_line) == l));
      line_held[l] = int'(pin[PIN_W*l+:PIN_W]) > pin_downs[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_lines_last <= '0;
      held_last       <= '0;
      queued_last     <= '0;
      unpinned_last   <= '0;
    end else begin
      copy_lines_last <= ecc_copy_lines;
      held_last       <= line_held;
      queued_last     <= queue_lines;
      for (int l = 0; l < LINES; l++) begin
        unpinned_last[l] <= (pin_downs[l] != 0);
      end
    end
  end

  a_copy_lines_exact :
  assert property (@(posedge clk) disable iff (!armed) ecc_copy_lines == engine_lines);

  a_wr_line_out_before :
  assert property (@(posedge clk) disable iff (!armed) dfi_ecc_wr_valid |->
      !copy_lines_last[dfi_ecc_wr_line]);

  a_wr_pinned_before :
  assert property (@(posedge clk) disable iff (!armed) dfi_ecc_wr_valid |->
      held_last[dfi_ecc_wr_line]);

  a_copy_start_free :
  assert property (@(posedge clk) disable iff (!armed) ecc_adm_wb |->
      ((adm_line_pin == 0) && !pending[ecc_adm_line] && !queue_lines[ecc_adm_line]));

  for (genvar g = 0; g < LINES; g++) begin : g_queued
    a_queue_line_pinned :
    assert property (@(posedge clk) disable iff (!armed) queue_lines[g] |->
        (queued_last[g] || (pin[PIN_W*g+:PIN_W] != 0) || unpinned_last[g] || pending[g]));
  end

  a_copy_no_bank0_write :
  assert property (@(posedge clk) disable iff (!armed) bank_wr_en[0] |->
      !engine_lines[bank0_wr_addr[LINE_W+1:2]]);

  a_copy_no_bank1_write :
  assert property (@(posedge clk) disable iff (!armed) bank_wr_en[1] |->
      !engine_lines[bank1_wr_addr[LINE_W+1:2]]);

endmodule

bind pdm_ecc pdm_ecc_checker #(
    .LINES (PDM_ECC_LINES),
    .LINE_W(PDM_ECC_LINE_W)
) u_pdm_ecc_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ecc_adm_use         (ecc_adm_use),
    .ecc_adm_line        (ecc_adm_line),
    .ecc_adm_fill        (ecc_adm_fill),
    .ecc_adm_wb          (ecc_adm_wb),
    .sched_adm_fill_entry(sched_adm_fill_entry),
    .dfi_ecc_rd_valid    (dfi_ecc_rd_valid),
    .dfi_ecc_rd_line     (dfi_ecc_rd_line),
    .dfi_ecc_rd_unpin    (dfi_ecc_rd_unpin),
    .dfi_ecc_unpin_valid (dfi_ecc_unpin_valid),
    .dfi_ecc_unpin_line  (dfi_ecc_unpin_line),
    .dfi_ecc_wr_valid    (dfi_ecc_wr_valid),
    .dfi_ecc_wr_line     (dfi_ecc_wr_line),
    .dfi_fill_valid      (dfi_fill_valid),
    .dfi_fill_line       (dfi_fill_line),
    .dfi_fill_entry      (dfi_fill_entry),
    .fill_write          (u_data.fill_write),
    .bank_wr_en          (u_data.bank_wr_en),
    .pin                 (u_tags.pin_q),
    .pending             (u_tags.pending_q),
    .fill_entry          (u_tags.fill_entry_q),
    .hit                 (u_tags.req_hit),
    .victim_ok           (u_tags.victim_ok_q),
    .act_valid           (u_data.act_valid_q),
    .act_beat            (u_data.act_beat_q),
    .act_line            (u_data.act_line_q),
    .wait_valid          (u_data.wait_valid_q),
    .wait_line           (u_data.wait_line_q),
    .queue_valid         (u_data.queue_valid_q),
    .queue_line          (u_data.queue_line_q),
    .queue_sector        (u_data.queue_sector_q),
    .ecc_wr_hold         (ecc_wr_hold),
    .write_enqueue       (u_data.write_enqueue),
    .head_drain          (u_data.head_drain),
    .tag                 (u_tags.tag_q),
    .line_valid          (u_tags.line_valid_q),
    .victim              (u_tags.victim_q),
    .victim_hot          (u_tags.victim_hot_q),
    .queue_lines         (u_tags.data_queue_lines),
    .ecc_adm_wait        (ecc_adm_wait),
    .ecc_adm_wait_entry  (ecc_adm_wait_entry),
    .sched_adm_wb_entry  (sched_adm_wb_entry),
    .ecc_copy_done_valid (ecc_copy_done_valid),
    .ecc_copy_done_entry (ecc_copy_done_entry),
    .ecc_copy_lines      (ecc_copy_lines),
    .bank0_wr_addr       (u_data.bank_wr_addr[0]),
    .bank1_wr_addr       (u_data.bank_wr_addr[1]),
    .tags_evict          (u_tags.adm_evict),
    .tags_flush_wb       (u_tags.adm_flush_wb),
    .tags_clear_all      (u_tags.clear_all)
);
