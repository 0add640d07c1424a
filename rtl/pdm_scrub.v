// =============================================================================
// pdm_scrub.v : ECC scrub walk of one channel
// =============================================================================

module pdm_scrub (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cfg_scrub_en,
    input  wire [23:0] cfg_scrub_interval,
    input  wire [24:0] cfg_scrub_start,
    input  wire [24:0] cfg_scrub_end,
    input  wire        cfg_two_ranks,
    input  wire [ 1:0] cfg_row_bits,
    input  wire        ecc_on,
    input  wire        scrub_pause,
    input  wire        arb_scrub_ready,
    input  wire        chan_scrub_done_valid,
    output wire        scrub_req_valid,
    output wire        scrub_req_rank,
    output wire [ 2:0] scrub_req_bank,
    output wire [15:0] scrub_req_row,
    output wire [ 4:0] scrub_req_col,
    output wire [24:0] scrub_pos,
    output reg         scrub_pass_done,
    output reg         scrub_on
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Line fields
  // ---------------------------------------------------------------------------
  localparam integer LINE_W = PDM_LINE_ADDR_W;
  localparam integer LINE_COL_LSB = 0;
  localparam integer LINE_ROW_LSB = LINE_COL_LSB + PDM_COL_W;
  localparam integer LINE_BANK_LSB = LINE_ROW_LSB + PDM_ROW_W;
  localparam integer LINE_RANK_BIT = LINE_BANK_LSB + PDM_BANK_W;
  localparam integer RANK_BANK_W = PDM_BANK_W + 1;
  localparam integer WAIT_W = PDM_INTERVAL_W;

  localparam [PDM_COL_W-1:0] COL_LAST = {PDM_COL_W{1'b1}};
  localparam [PDM_BANK_W-1:0] BANK_LAST = {PDM_BANK_W{1'b1}};
  localparam [WAIT_W-1:0] WAIT_ONE = {{(WAIT_W - 1) {1'b0}}, 1'b1};

  // A row is usable when it lies within ROW_BITS and below the carve-out.
  // Only the five top row bits take part.
  localparam integer ROW_TOP_LSB = PDM_ROW_W - 5;

  function row_usable;
    input [PDM_ROW_W-1:ROW_TOP_LSB] row;
    input [1:0] row_bits;
    begin
      case (row_bits)
        PDM_ROWS_14: row_usable = (row[15:14] == 2'b00) && (row[13:11] != PDM_ECC_ROW_TOP);
        PDM_ROWS_15: row_usable = !row[15] && (row[14:12] != PDM_ECC_ROW_TOP);
        default:     row_usable = (row[15:13] != PDM_ECC_ROW_TOP);
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg  [    LINE_W-1:0] scrub_pos_q;
  reg                   scrub_req_q;
  reg                   scrub_busy_q;
  reg                   scrub_last_q;
  reg                   scrub_en_q;
  reg  [    WAIT_W-1:0] scrub_wait_q;

  wire                  scrub_active = cfg_scrub_en && ecc_on && !scrub_pause;

  wire                  pos_rank = scrub_pos_q[LINE_RANK_BIT];
  wire [PDM_BANK_W-1:0] pos_bank = scrub_pos_q[LINE_BANK_LSB+:PDM_BANK_W];
  wire [ PDM_ROW_W-1:0] pos_row = scrub_pos_q[LINE_ROW_LSB+:PDM_ROW_W];
  wire [ PDM_COL_W-1:0] pos_col = scrub_pos_q[LINE_COL_LSB+:PDM_COL_W];

  // The request is masked in the first cycle of a pause, before the flop
  // drops it, so no scrub is granted once STATUS shows a switch, an ECC mode
  // change or an initialization under way.
  assign scrub_req_valid = scrub_req_q && scrub_active;
  assign scrub_req_rank  = pos_rank;
  assign scrub_req_bank  = pos_bank;
  assign scrub_req_row   = pos_row;
  assign scrub_req_col   = pos_col;
  assign scrub_pos       = scrub_pos_q;

  // ---------------------------------------------------------------------------
  // First line of a pass
  // ---------------------------------------------------------------------------
  // A START in the carve-out moves on to row 0 of the next bank. Past the
  // last bank it falls back to line 0, so the walk always has a line to read.
  wire start_rank = cfg_scrub_start[LINE_RANK_BIT] && cfg_two_ranks;
  wire [PDM_BANK_W-1:0] start_bank = cfg_scrub_start[LINE_BANK_LSB+:PDM_BANK_W];
  wire [PDM_ROW_W-1:0] start_row = cfg_scrub_start[LINE_ROW_LSB+:PDM_ROW_W];
  wire [PDM_COL_W-1:0] start_col = cfg_scrub_start[LINE_COL_LSB+:PDM_COL_W];
  wire [RANK_BANK_W-1:0] start_next_bank = {start_rank, start_bank} + 1'b1;
  wire start_bank_end = (start_bank == BANK_LAST) && (start_rank || !cfg_two_ranks);
  reg [LINE_W-1:0] start_line;

  always @(*) begin
    if (row_usable(start_row[PDM_ROW_W-1:ROW_TOP_LSB], cfg_row_bits)) begin
      start_line = {start_rank, start_bank, start_row, start_col};
    end else if (start_bank_end) begin
      start_line = {LINE_W{1'b0}};
    end else begin
      start_line = {start_next_bank, {PDM_ROW_W{1'b0}}, {PDM_COL_W{1'b0}}};
    end
  end

  // ---------------------------------------------------------------------------
  // Next line of the walk
  // ---------------------------------------------------------------------------
  wire [PDM_ROW_W-1:0] walk_row_next = pos_row + 1'b1;
  wire [RANK_BANK_W-1:0] walk_bank_next = {pos_rank, pos_bank} + 1'b1;
  wire walk_col_last = (pos_col == COL_LAST);
  wire walk_row_ok = row_usable(walk_row_next[PDM_ROW_W-1:ROW_TOP_LSB], cfg_row_bits);
  wire walk_rank_ok = !pos_rank || cfg_two_ranks;
  wire walk_bank_end = (pos_bank == BANK_LAST) && (pos_rank || !cfg_two_ranks);
  wire walk_pos_ok = row_usable(pos_row[PDM_ROW_W-1:ROW_TOP_LSB], cfg_row_bits) && walk_rank_ok;
  wire walk_device_end = walk_col_last && !walk_row_ok && walk_bank_end;
  reg [LINE_W-1:0] walk_step;

  always @(*) begin
    if (!walk_col_last) begin
      walk_step = {pos_rank, pos_bank, pos_row, pos_col + 1'b1};
    end else if (walk_row_ok) begin
      walk_step = {pos_rank, pos_bank, walk_row_next, {PDM_COL_W{1'b0}}};
    end else begin
      walk_step = {walk_bank_next, {PDM_ROW_W{1'b0}}, {PDM_COL_W{1'b0}}};
    end
  end

  // The pass ends once the walk would step past END, so an END in the
  // carve-out still closes the pass at its own bank.
  wire walk_wrap = walk_device_end ||
      ((scrub_pos_q <= cfg_scrub_end) && (walk_step > cfg_scrub_end));
  wire [LINE_W-1:0] walk_next = walk_wrap ? start_line : walk_step;

  // A position made unusable by a change of ROW_BITS or TWO_RANKS moves on
  // before it is requested.
  wire [LINE_W-1:0] walk_fixed = (walk_bank_end || !walk_rank_ok) ? start_line :
      {walk_bank_next, {PDM_ROW_W{1'b0}}, {PDM_COL_W{1'b0}}};

  // ---------------------------------------------------------------------------
  // Request, interval and pass
  // ---------------------------------------------------------------------------
  wire scrub_en_rise = cfg_scrub_en && !scrub_en_q;
  wire scrub_grant = scrub_req_valid && arb_scrub_ready;
  wire scrub_done = scrub_busy_q && chan_scrub_done_valid;
  wire scrub_wait_end = (scrub_wait_q == {WAIT_W{1'b0}}) || (scrub_wait_q == WAIT_ONE);
  wire scrub_no_wait = (cfg_scrub_interval == {WAIT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pos_q     <= {LINE_W{1'b0}};
      scrub_req_q     <= 1'b0;
      scrub_busy_q    <= 1'b0;
      scrub_last_q    <= 1'b0;
      scrub_en_q      <= 1'b0;
      scrub_wait_q    <= {WAIT_W{1'b0}};
      scrub_pass_done <= 1'b0;
      scrub_on        <= 1'b0;
    end else begin
      scrub_en_q      <= cfg_scrub_en;
      scrub_on        <= scrub_active;
      scrub_pass_done <= scrub_done && scrub_last_q;

      if (scrub_en_rise) begin
        scrub_pos_q <= start_line;
      end else if (scrub_grant) begin
        scrub_pos_q <= walk_next;
      end else if (!scrub_busy_q && scrub_active && !walk_pos_ok) begin
        scrub_pos_q <= walk_fixed;
      end

      if (scrub_grant) begin
        scrub_last_q <= walk_wrap;
      end else if (scrub_done) begin
        scrub_last_q <= 1'b0;
      end

      // EN rising and a completed scrub both restart the interval. A request
      // is raised once it has run out, and withdrawn by a pause.
      if (scrub_grant) begin
        scrub_req_q  <= 1'b0;
        scrub_busy_q <= 1'b1;
      end else if (scrub_busy_q) begin
        if (scrub_done) begin
          scrub_busy_q <= 1'b0;
          scrub_wait_q <= cfg_scrub_interval;
          scrub_req_q  <= scrub_no_wait && scrub_active && (walk_pos_ok || scrub_en_rise);
        end
      end else if (scrub_en_rise) begin
        scrub_wait_q <= cfg_scrub_interval;
        scrub_req_q  <= scrub_no_wait && scrub_active;
      end else if (!scrub_active || !walk_pos_ok) begin
        scrub_req_q <= 1'b0;
      end else if (!scrub_req_q) begin
        if (scrub_wait_end) begin
          scrub_wait_q <= {WAIT_W{1'b0}};
          scrub_req_q  <= 1'b1;
        end else begin
          scrub_wait_q <= scrub_wait_q - 1'b1;
        end
      end
    end
  end

endmodule
