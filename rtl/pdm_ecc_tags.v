// =============================================================================
// pdm_ecc_tags.v : ECC cache tags, pins, fills and victim choice
// =============================================================================

module pdm_ecc_tags #(
    parameter integer LINES  = 64,
    parameter integer LINE_W = 6
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              ecc_on,
    input  wire              ecc_flush_req,
    input  wire              ecc_inval,
    input  wire [       1:0] cfg_row_bits,
    input  wire              arb_req_valid,
    input  wire [       2:0] arb_req_kind,
    input  wire              arb_req_rank,
    input  wire [       2:0] arb_req_bank,
    input  wire [      15:0] arb_req_row,
    input  wire [       4:0] arb_req_col,
    output wire              ecc_adm_use,
    output wire [LINE_W-1:0] ecc_adm_line,
    output wire              ecc_adm_fill,
    output wire              ecc_adm_fill_rank,
    output wire [       2:0] ecc_adm_fill_bank,
    output wire [      15:0] ecc_adm_fill_row,
    output wire [       4:0] ecc_adm_fill_col,
    output wire              ecc_adm_wait,
    output wire [       4:0] ecc_adm_wait_entry,
    output wire              ecc_adm_wb,
    output wire              ecc_adm_wb_full,
    output wire              ecc_adm_wb_rank,
    output wire [       2:0] ecc_adm_wb_bank,
    output wire [      15:0] ecc_adm_wb_row,
    output wire [       4:0] ecc_adm_wb_col,
    input  wire [       4:0] sched_adm_fill_entry,
    input  wire              sched_ready_ecc,
    output reg               ecc_room,
    output reg               ecc_fill_done_valid,
    output reg  [       4:0] ecc_fill_done_entry,
    output reg               ecc_flush_done,
    input  wire              dfi_ecc_rd_valid,
    input  wire [LINE_W-1:0] dfi_ecc_rd_line,
    input  wire              dfi_ecc_rd_unpin,
    input  wire              dfi_ecc_unpin_valid,
    input  wire [LINE_W-1:0] dfi_ecc_unpin_line,
    input  wire              dfi_ecc_wr_valid,
    input  wire [LINE_W-1:0] dfi_ecc_wr_line,
    input  wire [       2:0] dfi_ecc_wr_sector,
    input  wire              dfi_fill_valid,
    input  wire [LINE_W-1:0] dfi_fill_line,
    input  wire [       1:0] dfi_fill_beat,
    input  wire [       4:0] dfi_fill_entry,
    input  wire [ LINES-1:0] data_queue_lines,
    input  wire              data_copy_pending,
    input  wire              data_copy_wait,
    input  wire              data_idle,
    output wire [       1:0] tags_fill_write,
    output wire [       7:0] tags_wb_sectors,
    output wire              tags_fill_idle
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAG_W = PDM_ECC_TAG_W;
  localparam integer SECTORS = PDM_SECTORS;
  localparam integer PIN_W = PDM_PIN_W;
  localparam integer ENTRY_W = PDM_ENTRY_W;

  // Tag fields
  localparam integer TAG_COL_LSB = 0;
  localparam integer TAG_ROW_LSB = 2;
  localparam integer TAG_BANK_LSB = TAG_ROW_LSB + PDM_ROW_W;
  localparam integer TAG_RANK_BIT = TAG_BANK_LSB + PDM_BANK_W;

  localparam [PIN_W-1:0] PIN_ONE = {{(PIN_W - 1) {1'b0}}, 1'b1};

  // ===========================================================================
  // ECC line address
  // ===========================================================================

  // Row bits 2:0 of the data line go to the ECC column instead
  function [PDM_ROW_W-1:0] ecc_row;
    input [PDM_ROW_W-4:0] row_high;
    input [1:0] row_bits;
    begin
      case (row_bits)
        PDM_ROWS_14: ecc_row = {2'b00, PDM_ECC_ROW_TOP, row_high[10:0]};
        PDM_ROWS_15: ecc_row = {1'b0, PDM_ECC_ROW_TOP, row_high[11:0]};
        default:     ecc_row = {PDM_ECC_ROW_TOP, row_high};
      endcase
    end
  endfunction

  // ===========================================================================
  // Request lookup
  // ===========================================================================

  reg     [  LINES*TAG_W-1:0] tag_q;
  reg     [        LINES-1:0] line_valid_q;
  reg     [LINES*SECTORS-1:0] sector_valid_q;
  reg     [LINES*SECTORS-1:0] dirty_q;
  reg     [  LINES*PIN_W-1:0] pin_q;
  reg     [        LINES-1:0] pending_q;
  reg     [LINES*ENTRY_W-1:0] fill_entry_q;

  reg     [       LINE_W-1:0] victim_q;
  reg     [        LINES-1:0] victim_hot_q;
  reg                         victim_ok_q;
  reg                         victim_dirty_q;
  reg     [      SECTORS-1:0] victim_sectors_q;
  reg                         victim_rank_q;
  reg     [   PDM_BANK_W-1:0] victim_bank_q;
  reg     [    PDM_ROW_W-1:0] victim_row_q;
  reg     [    PDM_COL_W-1:0] victim_col_q;
  reg                         ready_ecc_q;

  wire    [        TAG_W-1:0] req_tag;
  wire                        req_data_kind;
  wire                        req_needs_fill_kind;
  reg     [        LINES-1:0] req_hit_vec;
  reg     [        LINES-1:0] req_sector_vec;
  reg     [      SECTORS-1:0] req_line_sectors;
  wire    [       LINE_W-1:0] req_hit_line;
  wire    [      ENTRY_W-1:0] req_wait_entry;
  wire                        req_hit;
  wire                        req_sector_valid;
  wire                        req_pending;
  integer                     i;

  assign req_tag = {arb_req_rank, arb_req_bank, arb_req_row, arb_req_col[4:3]};
  // A scrub is looked up like a read-modify-write
  assign req_data_kind = (arb_req_kind == PDM_KIND_READ) || (arb_req_kind == PDM_KIND_WRITE) ||
      (arb_req_kind == PDM_KIND_RMW) || (arb_req_kind == PDM_KIND_SCRUB);
  assign req_needs_fill_kind = (arb_req_kind == PDM_KIND_READ) ||
      (arb_req_kind == PDM_KIND_RMW) || (arb_req_kind == PDM_KIND_SCRUB);

  // Tag compare, encoded below with the other one-hot selects
  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      req_line_sectors = sector_valid_q[SECTORS*i+:SECTORS];
      req_hit_vec[i] = line_valid_q[i] && (tag_q[TAG_W*i+:TAG_W] == req_tag);
      req_sector_vec[i] = req_line_sectors[arb_req_col[2:0]];
    end
  end

  assign req_hit = |req_hit_vec;
  assign req_sector_valid = |(req_hit_vec & req_sector_vec);
  assign req_pending = |(req_hit_vec & pending_q);

  // ===========================================================================
  // Admission decisions
  // ===========================================================================

  wire              adm_use;
  wire              adm_hit;
  wire              adm_evict;
  wire              adm_fill;
  wire              adm_wait;
  wire              adm_host_wb;
  wire              adm_flush_wb;
  wire [LINE_W-1:0] adm_line;
  wire [ LINES-1:0] adm_line_hot;

  assign adm_use = ecc_on && arb_req_valid && req_data_kind;
  assign adm_hit = adm_use && req_hit;
  assign adm_evict = adm_use && !req_hit;
  assign adm_line = adm_hit ? req_hit_line : victim_q;
  assign adm_line_hot = req_hit ? req_hit_vec : victim_hot_q;

  assign adm_fill = adm_use && req_needs_fill_kind && !req_sector_valid && !(req_hit && req_pending);
  assign adm_wait = adm_hit && req_needs_fill_kind && !req_sector_valid && req_pending;

  // Flush write-backs go one per cycle, only when the scheduler has shown room
  // for one and the copy engine has a free waiting slot.
  assign adm_host_wb = adm_evict && victim_dirty_q;
  assign adm_flush_wb = ecc_flush_req && !ecc_flush_done && !arb_req_valid && ready_ecc_q &&
      victim_ok_q && victim_dirty_q && !data_copy_wait;

  assign ecc_adm_use = adm_use;
  assign ecc_adm_line = adm_line;
  assign ecc_adm_fill = adm_fill;
  assign ecc_adm_fill_rank = arb_req_rank;
  assign ecc_adm_fill_bank = arb_req_bank ^ PDM_ECC_BANK_FLIP;
  assign ecc_adm_fill_row = ecc_row(arb_req_row[15:3], cfg_row_bits);
  assign ecc_adm_fill_col = {arb_req_row[2:0], arb_req_col[4:3]};
  assign ecc_adm_wait = adm_wait;
  assign ecc_adm_wait_entry = req_wait_entry;
  assign ecc_adm_wb = adm_host_wb || adm_flush_wb;
  assign ecc_adm_wb_full = &victim_sectors_q;
  assign ecc_adm_wb_rank = victim_rank_q;
  assign ecc_adm_wb_bank = victim_bank_q;
  assign ecc_adm_wb_row = victim_row_q;
  assign ecc_adm_wb_col = victim_col_q;
  assign tags_wb_sectors = victim_sectors_q;

  // ===========================================================================
  // Line state
  // ===========================================================================

  wire                     flush_clear;
  wire                     clear_all;
  wire [        LINES-1:0] fill_last;
  wire [LINES*SECTORS-1:0] kept_valid_d;
  wire [      SECTORS-1:0] fill_line_sectors;
  wire [        LINES-1:0] line_dirty_d;

  // Fill beats write only sectors that are still invalid
  assign fill_line_sectors = sector_valid_q[SECTORS*dfi_fill_line+:SECTORS];
  assign tags_fill_write = ~{fill_line_sectors[{dfi_fill_beat, 1'b1}],
      fill_line_sectors[{dfi_fill_beat, 1'b0}]} & {2{dfi_fill_valid}};

  assign clear_all = ecc_inval || flush_clear;

  genvar g;
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_line
      wire               evict;
      wire               flush_clean;
      wire               pin_up;
      wire               pin_down_rd;
      wire               pin_down_wr;
      wire               pin_down_scrub;
      wire               fill_beat_here;
      wire               sector_write_here;
      wire [SECTORS-1:0] fill_set;
      wire [SECTORS-1:0] write_set;
      reg  [SECTORS-1:0] valid_kept;
      reg  [SECTORS-1:0] dirty_kept;

      assign evict = adm_evict && victim_hot_q[g];
      assign flush_clean = adm_flush_wb && victim_hot_q[g];
      assign pin_up = adm_use && adm_line_hot[g];
      assign pin_down_rd = dfi_ecc_rd_valid && dfi_ecc_rd_unpin && (dfi_ecc_rd_line == g);
      assign pin_down_wr = dfi_ecc_wr_valid && (dfi_ecc_wr_line == g);
      assign pin_down_scrub = dfi_ecc_unpin_valid && (dfi_ecc_unpin_line == g);
      assign fill_beat_here = dfi_fill_valid && (dfi_fill_line == g);
      assign sector_write_here = dfi_ecc_wr_valid && (dfi_ecc_wr_line == g);
      assign fill_set = fill_beat_here ? ({6'b0, tags_fill_write} << {dfi_fill_beat, 1'b0}) :
          {SECTORS{1'b0}};
      assign write_set = sector_write_here ? (8'b1 << dfi_ecc_wr_sector) : {SECTORS{1'b0}};
      assign fill_last[g] = fill_beat_here && (dfi_fill_beat == 2'd3);

      // Valid and dirty sectors unless the line is evicted. The victim choice
      // reads this view because an evicted line is pinned from now on, which
      // keeps the tag compare off its path.
      always @(*) begin
        if (clear_all) begin
          valid_kept = {SECTORS{1'b0}};
          dirty_kept = {SECTORS{1'b0}};
        end else begin
          valid_kept = sector_valid_q[SECTORS*g+:SECTORS] | fill_set | write_set;
          dirty_kept = (flush_clean ? {SECTORS{1'b0}} : dirty_q[SECTORS*g+:SECTORS]) | write_set;
        end
      end

      assign kept_valid_d[SECTORS*g+:SECTORS] = valid_kept;
      assign line_dirty_d[g] = |dirty_kept;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_q[TAG_W*g+:TAG_W]              <= {TAG_W{1'b0}};
          line_valid_q[g]                    <= 1'b0;
          sector_valid_q[SECTORS*g+:SECTORS] <= {SECTORS{1'b0}};
          dirty_q[SECTORS*g+:SECTORS]        <= {SECTORS{1'b0}};
          pin_q[PIN_W*g+:PIN_W]              <= {PIN_W{1'b0}};
          pending_q[g]                       <= 1'b0;
          fill_entry_q[ENTRY_W*g+:ENTRY_W]   <= {ENTRY_W{1'b0}};
        end else begin
          sector_valid_q[SECTORS*g+:SECTORS] <= evict ? {SECTORS{1'b0}} : valid_kept;
          dirty_q[SECTORS*g+:SECTORS] <= evict ? {SECTORS{1'b0}} : dirty_kept;
          pin_q[PIN_W*g+:PIN_W]              <= pin_q[PIN_W*g+:PIN_W] +
              (pin_up ? PIN_ONE : {PIN_W{1'b0}}) - (pin_down_rd ? PIN_ONE : {PIN_W{1'b0}}) -
              (pin_down_wr ? PIN_ONE : {PIN_W{1'b0}}) -
              (pin_down_scrub ? PIN_ONE : {PIN_W{1'b0}});

          // Tag and line valid
          if (clear_all) begin
            line_valid_q[g] <= 1'b0;
          end else if (evict) begin
            line_valid_q[g]       <= 1'b1;
            tag_q[TAG_W*g+:TAG_W] <= req_tag;
          end

          // Pending fill
          if (adm_fill && adm_line_hot[g]) begin
            pending_q[g]                     <= 1'b1;
            fill_entry_q[ENTRY_W*g+:ENTRY_W] <= sched_adm_fill_entry;
          end else if (fill_last[g]) begin
            pending_q[g] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign tags_fill_idle = ~|pending_q;

  // ===========================================================================
  // Victim choice for the next cycle
  // ===========================================================================

  reg     [  LINES-1:0] pinned_d;
  reg     [  LINES-1:0] candidate_d;
  reg     [  LINES-1:0] prefer_d;
  reg     [  LINES-1:0] upper_d;
  reg     [  LINES-1:0] pin_busy;
  reg     [ LINE_W-1:0] pointer_q;
  wire    [ LINE_W-1:0] victim_d;
  wire    [  LINES-1:0] prefer_upper_d;
  wire    [  LINES-1:0] pool_d;
  wire    [  LINES-1:0] victim_hot_d;
  wire    [  TAG_W-1:0] victim_tag_d;
  wire    [SECTORS-1:0] victim_sectors_d;
  reg     [  LINES-1:0] recent_q;
  wire    [  LINES-1:0] recent_d;
  wire    [  LINES-1:0] new_pin_d;
  wire    [  LINES-1:0] fresh_d;
  wire                  sweep_d;
  wire    [  LINES-1:0] clean_d;
  wire    [  LINES-1:0] dirty_cand_d;
  wire    [  LINES-1:0] fresh_clean_d;
  wire    [  LINES-1:0] fresh_dirty_d;
  wire                  two_free_d;
  integer               k;

  // Lines set below each line, as a prefix OR of depth log2(LINES)
  function [LINES-1:0] below;
    input [LINES-1:0] lines;
    integer step;
    begin
      below = lines << 1;
      for (step = 1; step < LINES; step = step * 2) begin
        below = below | (below << step);
      end
    end
  endfunction

  // A pin released in this cycle still counts, which keeps the unpin decode
  // off the victim path. The new pin is taken from the one-hot hit vector to
  // keep the encoded line off it as well.
  always @(*) begin
    for (k = 0; k < LINES; k = k + 1) begin
      pin_busy[k] = |pin_q[PIN_W*k+:PIN_W];
      pinned_d[k] = pin_busy[k] || new_pin_d[k];
      candidate_d[k] = !pinned_d[k] && !data_queue_lines[k];
      upper_d[k] = (k >= pointer_q);
    end
  end

  assign new_pin_d = ({LINES{adm_use}} & req_hit_vec) | ({LINES{adm_evict}} & victim_hot_q);

  // Lines pinned since the last sweep are kept while an older line is left,
  // because an unpinned line of a running stream is pinned again soon.
  assign fresh_d = candidate_d & ~recent_q;
  assign sweep_d = ~|fresh_d;
  assign recent_d = clear_all ? {LINES{1'b0}} :
      new_pin_d | (recent_q & ~({LINES{sweep_d}} & ~pin_busy));

  assign clean_d = candidate_d & ~line_dirty_d;
  assign dirty_cand_d = candidate_d & line_dirty_d;
  assign fresh_clean_d = fresh_d & ~line_dirty_d;
  assign fresh_dirty_d = fresh_d & line_dirty_d;

  // A dirty line that is not recent goes before a recent clean one, since its
  // write-back is due anyway.
  always @(*) begin
    if (ecc_flush_req) begin
      prefer_d = dirty_cand_d;
    end else if (|fresh_clean_d) begin
      prefer_d = fresh_clean_d;
    end else if (|fresh_dirty_d) begin
      prefer_d = fresh_dirty_d;
    end else if (|clean_d) begin
      prefer_d = clean_d;
    end else begin
      prefer_d = dirty_cand_d;
    end
  end

  // Round robin, lowest candidate at or above the pointer, else the lowest
  assign prefer_upper_d = prefer_d & upper_d;
  assign pool_d = (|prefer_upper_d) ? prefer_upper_d : prefer_d;
  assign victim_hot_d = pool_d & ~below(pool_d);

  // ===========================================================================
  // One-hot selects
  // ===========================================================================
  // Every bit is an AND-OR tree over the lines, so the encodes and the
  // victim's tag and sector selects stay at log depth and run in parallel.
  genvar sb;
  genvar sl;
  generate
    for (sb = 0; sb < LINE_W; sb = sb + 1) begin : g_index_bit
      wire [LINES-1:0] column;
      for (sl = 0; sl < LINES; sl = sl + 1) begin : g_column
        assign column[sl] = ((sl >> sb) & 1) != 0;
      end
      assign req_hit_line[sb] = |(req_hit_vec & column);
      assign victim_d[sb] = |(victim_hot_d & column);
    end

    for (sb = 0; sb < ENTRY_W; sb = sb + 1) begin : g_entry_bit
      wire [LINES-1:0] column;
      for (sl = 0; sl < LINES; sl = sl + 1) begin : g_column
        assign column[sl] = fill_entry_q[ENTRY_W*sl+sb];
      end
      assign req_wait_entry[sb] = |(req_hit_vec & column);
    end

    for (sb = 0; sb < TAG_W; sb = sb + 1) begin : g_tag_bit
      wire [LINES-1:0] column;
      for (sl = 0; sl < LINES; sl = sl + 1) begin : g_column
        assign column[sl] = tag_q[TAG_W*sl+sb];
      end
      assign victim_tag_d[sb] = |(victim_hot_d & column);
    end

    for (sb = 0; sb < SECTORS; sb = sb + 1) begin : g_sector_bit
      wire [LINES-1:0] column;
      for (sl = 0; sl < LINES; sl = sl + 1) begin : g_column
        assign column[sl] = kept_valid_d[SECTORS*sl+sb];
      end
      assign victim_sectors_d[sb] = |(victim_hot_d & column);
    end
  endgenerate

  assign two_free_d = |(candidate_d & below(candidate_d));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_q         <= {LINE_W{1'b0}};
      victim_hot_q     <= {LINES{1'b0}};
      victim_ok_q      <= 1'b0;
      victim_dirty_q   <= 1'b0;
      victim_sectors_q <= {SECTORS{1'b0}};
      victim_rank_q    <= 1'b0;
      victim_bank_q    <= {PDM_BANK_W{1'b0}};
      victim_row_q     <= {PDM_ROW_W{1'b0}};
      victim_col_q     <= {PDM_COL_W{1'b0}};
      pointer_q        <= {LINE_W{1'b0}};
      recent_q         <= {LINES{1'b0}};
      ecc_room         <= 1'b0;
      ready_ecc_q      <= 1'b0;
    end else begin
      victim_q         <= victim_d;
      victim_hot_q     <= victim_hot_d;
      victim_ok_q      <= |prefer_d;
      victim_dirty_q   <= |(victim_hot_d & line_dirty_d);
      victim_sectors_q <= victim_sectors_d;
      victim_rank_q    <= victim_tag_d[TAG_RANK_BIT];
      victim_bank_q    <= victim_tag_d[TAG_BANK_LSB+:PDM_BANK_W] ^ PDM_ECC_BANK_FLIP;
      victim_row_q     <= ecc_row(victim_tag_d[TAG_ROW_LSB+3+:PDM_ROW_W-3], cfg_row_bits);
      victim_col_q     <= {victim_tag_d[TAG_ROW_LSB+:3], victim_tag_d[TAG_COL_LSB+:2]};
      if (adm_evict || adm_flush_wb) begin
        pointer_q <= victim_q + {{(LINE_W - 1) {1'b0}}, 1'b1};
      end
      recent_q    <= recent_d;
      ecc_room    <= two_free_d && !data_copy_pending;
      ready_ecc_q <= sched_ready_ecc;
    end
  end

  // ===========================================================================
  // Fill completion and flush
  // ===========================================================================

  wire any_dirty;

  assign any_dirty = |dirty_q;

  // The cache is invalidated in the cycle the flush completes
  assign flush_clear = ecc_flush_req && !ecc_flush_done && !any_dirty && !victim_dirty_q &&
      !adm_flush_wb && data_idle && tags_fill_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_fill_done_valid <= 1'b0;
      ecc_fill_done_entry <= {ENTRY_W{1'b0}};
      ecc_flush_done      <= 1'b0;
    end else begin
      ecc_fill_done_valid <= |fill_last;
      if (dfi_fill_valid) begin
        ecc_fill_done_entry <= dfi_fill_entry;
      end
      ecc_flush_done <= ecc_flush_req && (ecc_flush_done || flush_clear);
    end
  end

endmodule
