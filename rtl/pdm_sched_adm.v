// =============================================================================
// pdm_sched_adm.v : scheduler admission, credits and hazard vectors
// =============================================================================

module pdm_sched_adm #(
    parameter integer ENTRIES    = 32,
    parameter integer INDEX_W    = 5,
    parameter integer ADDR_W     = 25,
    parameter integer LINES      = 8,
    parameter integer LINE_W     = 3,
    parameter integer HOST       = 24,
    parameter integer CHAN_FIRST = 24
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       adm_ecc_on,
    input  wire                       adm_ecc_room,
    input  wire                       adm_req_valid,
    input  wire                       adm_req_write,
    input  wire                       adm_req_merge,
    input  wire                       adm_req_scrub,
    input  wire [         ADDR_W-1:0] adm_req_addr,
    input  wire                       adm_fill_valid,
    input  wire [         ADDR_W-1:0] adm_fill_addr,
    input  wire                       adm_wait_valid,
    input  wire [        INDEX_W-1:0] adm_wait_entry,
    input  wire                       adm_wb_valid,
    input  wire [         ADDR_W-1:0] adm_wb_addr,
    input  wire [        ENTRIES-1:0] adm_valid,
    input  wire [        ENTRIES-1:0] adm_open,
    input  wire [        ENTRIES-1:0] adm_write,
    input  wire [ ENTRIES*ADDR_W-1:0] adm_addr,
    input  wire [        ENTRIES-1:0] adm_clear,
    input  wire [        ENTRIES-1:0] adm_free,
    input  wire [                1:0] adm_host_free_count,
    input  wire [          LINES-1:0] adm_line_free,
    input  wire                       adm_scrub_held,
    input  wire                       adm_scrub_aged,
    output wire                       adm_ready_rd,
    output wire                       adm_ready_wr,
    output wire                       adm_ready_rmw,
    output reg                        adm_ready_ecc,
    output wire                       adm_ready_scrub,
    output reg  [        INDEX_W-1:0] adm_entry,
    output reg  [        INDEX_W-1:0] adm_scrub_entry,
    output reg  [         LINE_W-1:0] adm_line,
    output reg  [        INDEX_W-1:0] adm_fill_entry,
    output reg  [        INDEX_W-1:0] adm_wb_entry,
    output reg  [         LINE_W-1:0] adm_wb_line,
    output wire [          INDEX_W:0] adm_used,
    output wire [        ENTRIES-1:0] adm_settling,
    output wire [ENTRIES*ENTRIES-1:0] adm_blocker,
    output wire [        ENTRIES-1:0] adm_blocked
);

  localparam integer CHAN = ENTRIES - CHAN_FIRST;

  // A scrub is a line of the channel pool, every other line a host line
  wire               adm_req_host;
  wire [INDEX_W-1:0] adm_line_entry;

  assign adm_req_host   = adm_req_valid && !adm_req_scrub;
  assign adm_line_entry = adm_req_scrub ? adm_scrub_entry : adm_entry;

  // ===========================================================================
  // Address compare, stage A
  // ===========================================================================

  reg     [ENTRIES-1:0] adm_match_a;
  reg     [ENTRIES-1:0] adm_fill_match_a;
  reg     [ENTRIES-1:0] adm_wb_match_a;
  integer               e;
  integer               c;

  // Entries still in stage B were written in the previous cycle, so the array
  // compare also covers the lines ahead in the admission pipeline. The line
  // also waits on the fill admitted with it and on the pending fill it names.
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      adm_match_a[e] = (adm_open[e] && (adm_addr[ADDR_W*e+:ADDR_W] == adm_req_addr) &&
          (adm_req_write || adm_write[e])) ||
          (adm_fill_valid && (adm_fill_entry == e[INDEX_W-1:0])) ||
          (adm_wait_valid && (adm_wait_entry == e[INDEX_W-1:0]));
    end
  end

  // Only the channel pool holds ECC line addresses. A fill is a read and a
  // write-back a write of its address.
  always @(*) begin
    adm_fill_match_a = {ENTRIES{1'b0}};
    adm_wb_match_a   = {ENTRIES{1'b0}};
    for (c = CHAN_FIRST; c < ENTRIES; c = c + 1) begin
      adm_fill_match_a[c] = (adm_open[c] && adm_write[c] &&
          (adm_addr[ADDR_W*c+:ADDR_W] == adm_fill_addr)) ||
          (adm_wb_valid && (adm_wb_entry == c[INDEX_W-1:0]) && (adm_wb_addr == adm_fill_addr));
      adm_wb_match_a[c] = adm_open[c] && (adm_addr[ADDR_W*c+:ADDR_W] == adm_wb_addr);
    end
  end

  // ===========================================================================
  // Stage B registers
  // ===========================================================================

  reg                adm_b_valid_q;
  reg  [INDEX_W-1:0] adm_b_entry_q;
  reg  [ENTRIES-1:0] adm_b_match_q;
  reg                adm_b_fill_valid_q;
  reg  [INDEX_W-1:0] adm_b_fill_entry_q;
  reg  [ENTRIES-1:0] adm_b_fill_match_q;
  reg                adm_b_wb_valid_q;
  reg  [INDEX_W-1:0] adm_b_wb_entry_q;
  reg  [ENTRIES-1:0] adm_b_wb_match_q;
  reg  [ENTRIES-1:0] adm_b_clear_q;
  wire [ENTRIES-1:0] adm_b_vector;
  wire [ENTRIES-1:0] adm_b_fill_vector;
  wire [ENTRIES-1:0] adm_b_wb_vector;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_b_valid_q      <= 1'b0;
      adm_b_entry_q      <= {INDEX_W{1'b0}};
      adm_b_match_q      <= {ENTRIES{1'b0}};
      adm_b_fill_valid_q <= 1'b0;
      adm_b_fill_entry_q <= {INDEX_W{1'b0}};
      adm_b_fill_match_q <= {ENTRIES{1'b0}};
      adm_b_wb_valid_q   <= 1'b0;
      adm_b_wb_entry_q   <= {INDEX_W{1'b0}};
      adm_b_wb_match_q   <= {ENTRIES{1'b0}};
      adm_b_clear_q      <= {ENTRIES{1'b0}};
    end else begin
      adm_b_valid_q      <= adm_req_valid;
      adm_b_entry_q      <= adm_line_entry;
      adm_b_match_q      <= adm_req_valid ? adm_match_a : {ENTRIES{1'b0}};
      adm_b_fill_valid_q <= adm_fill_valid;
      adm_b_fill_entry_q <= adm_fill_entry;
      adm_b_fill_match_q <= adm_fill_valid ? adm_fill_match_a : {ENTRIES{1'b0}};
      adm_b_wb_valid_q   <= adm_wb_valid;
      adm_b_wb_entry_q   <= adm_wb_entry;
      adm_b_wb_match_q   <= adm_wb_valid ? adm_wb_match_a : {ENTRIES{1'b0}};
      adm_b_clear_q      <= adm_clear;
    end
  end

  // Clears of both compare cycles are removed before the vector is stored
  assign adm_b_vector      = adm_b_match_q & ~adm_b_clear_q & ~adm_clear;
  assign adm_b_fill_vector = adm_b_fill_match_q & ~adm_b_clear_q & ~adm_clear;
  assign adm_b_wb_vector   = adm_b_wb_match_q & ~adm_b_clear_q & ~adm_clear;

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_settle
      assign adm_settling[g] = (adm_b_valid_q && (adm_b_entry_q == g)) ||
          (adm_b_fill_valid_q && (adm_b_fill_entry_q == g)) ||
          (adm_b_wb_valid_q && (adm_b_wb_entry_q == g));
    end
  endgenerate

  // ===========================================================================
  // Blocker vectors
  // ===========================================================================

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_blocker
      reg  [ENTRIES-1:0] blocker_q;
      wire [ENTRIES-1:0] blocker_load;

      if (g < CHAN_FIRST) begin : g_host
        assign blocker_load = adm_b_vector;
      end else begin : g_chan
        assign blocker_load = (adm_b_valid_q && (adm_b_entry_q == g)) ? adm_b_vector :
            (adm_b_fill_valid_q && (adm_b_fill_entry_q == g)) ? adm_b_fill_vector :
            adm_b_wb_vector;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          blocker_q <= {ENTRIES{1'b0}};
        end else if (adm_settling[g]) begin
          blocker_q <= blocker_load;
        end else begin
          blocker_q <= blocker_q & ~adm_clear;
        end
      end

      assign adm_blocker[ENTRIES*g+:ENTRIES] = blocker_q;
      assign adm_blocked[g] = |blocker_q;
    end
  endgenerate

  // ===========================================================================
  // Free slot encoders
  // ===========================================================================
  // Entries and merge lines share the encoders on a slot vector wide enough
  // for either, with the slots above the used ones taken.
  localparam integer SLOTS = ENTRIES + LINES;
  localparam integer SLOT_W = INDEX_W + LINE_W;
  localparam [ENTRIES-1:0] ALL_ENTRIES = {ENTRIES{1'b1}};
  localparam [ENTRIES-1:0] NOT_HOST = ~(ALL_ENTRIES >> (ENTRIES - HOST));
  localparam [ENTRIES-1:0] NOT_CHAN = ALL_ENTRIES >> (ENTRIES - CHAN_FIRST);
  localparam [SLOT_W-1:0] SLOT_NONE = {SLOT_W{1'b0}};
  localparam [SLOT_W-1:0] SLOT_CHAN = CHAN_FIRST[SLOT_W-1:0];

  // Slot of an admission marked taken
  function automatic [SLOTS-1:0] f_take;
    input [SLOTS-1:0] taken;
    input take;
    input [SLOT_W-1:0] index;
    begin
      f_take = taken | ({{(SLOTS - 1) {1'b0}}, take} << index);
    end
  endfunction

  // Lowest or highest clear bit, or the default when every bit is set
  function automatic [SLOT_W-1:0] f_free;
    input [SLOTS-1:0] taken;
    input [SLOT_W-1:0] none;
    input highest;
    integer i;
    reg found;
    begin
      f_free = none;
      found  = 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (!taken[i] && (highest || !found)) begin
          f_free = i[SLOT_W-1:0];
          found  = 1'b1;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Entry allocation
  // ===========================================================================

  reg  [  SLOTS-1:0] adm_taken;
  reg  [  SLOTS-1:0] adm_scrub_taken;
  // Only the low bits of a slot name an entry or a line
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ SLOT_W-1:0] adm_entry_slot;
  reg  [ SLOT_W-1:0] adm_fill_slot;
  reg  [ SLOT_W-1:0] adm_wb_slot;
  reg  [ SLOT_W-1:0] adm_scrub_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] adm_entry_d;
  wire [INDEX_W-1:0] adm_fill_entry_d;
  wire [INDEX_W-1:0] adm_wb_entry_d;
  wire [INDEX_W-1:0] adm_scrub_entry_d;

  // Frees of this cycle are left out of the next indices, which keeps the
  // free path off the priority encoders. The fill takes the lowest and the
  // write-back the highest free channel entry, and a scrub the lowest one
  // above the fill's.
  always @(*) begin
    adm_taken = f_take({{LINES{1'b1}}, adm_valid}, adm_req_valid, {{LINE_W{1'b0}}, adm_line_entry});
    adm_taken = f_take(adm_taken, adm_fill_valid, {{LINE_W{1'b0}}, adm_fill_entry});
    adm_taken = f_take(adm_taken, adm_wb_valid, {{LINE_W{1'b0}}, adm_wb_entry});
    adm_entry_slot = f_free(adm_taken | {{LINES{1'b1}}, NOT_HOST}, SLOT_NONE, 1'b0);
    adm_fill_slot = f_free(adm_taken | {{LINES{1'b1}}, NOT_CHAN}, SLOT_CHAN, 1'b0);
    adm_wb_slot = f_free(adm_taken | {{LINES{1'b1}}, NOT_CHAN}, SLOT_CHAN, 1'b1);
    adm_scrub_taken = f_take(adm_taken, 1'b1, adm_fill_slot);
    adm_scrub_slot = f_free(adm_scrub_taken | {{LINES{1'b1}}, NOT_CHAN}, SLOT_CHAN, 1'b0);
  end

  assign adm_entry_d       = adm_entry_slot[INDEX_W-1:0];
  assign adm_fill_entry_d  = adm_fill_slot[INDEX_W-1:0];
  assign adm_wb_entry_d    = adm_wb_slot[INDEX_W-1:0];
  assign adm_scrub_entry_d = adm_scrub_slot[INDEX_W-1:0];

  // ===========================================================================
  // Merge line allocation
  // ===========================================================================

  reg  [ LINES-1:0] adm_line_busy_q;
  wire [ LINES-1:0] adm_line_taken;
  wire [ SLOTS-1:0] adm_line_slots;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W-1:0] adm_line_slot;
  wire [SLOT_W-1:0] adm_wb_line_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_W-1:0] adm_line_d;
  wire [LINE_W-1:0] adm_wb_line_d;
  wire [ LINES-1:0] adm_line_busy_d;

  // The RMW takes the lowest and the write-back the highest free line
  assign adm_line_slots = f_take(
      f_take(
          {
            {ENTRIES{1'b1}}, adm_line_busy_q
          },
          adm_req_valid && adm_req_merge,
          {
            {INDEX_W{1'b0}}, adm_line
          }
      ),
      adm_wb_valid,
      {
        {INDEX_W{1'b0}}, adm_wb_line
      }
  );
  assign adm_line_taken = adm_line_slots[LINES-1:0];
  assign adm_line_slot = f_free(adm_line_slots, SLOT_NONE, 1'b0);
  assign adm_wb_line_slot = f_free(adm_line_slots, SLOT_NONE, 1'b1);
  assign adm_line_d = adm_line_slot[LINE_W-1:0];
  assign adm_wb_line_d = adm_wb_line_slot[LINE_W-1:0];

  assign adm_line_busy_d = adm_line_taken & ~adm_line_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_entry       <= {INDEX_W{1'b0}};
      adm_scrub_entry <= CHAN_FIRST[INDEX_W-1:0];
      adm_fill_entry  <= CHAN_FIRST[INDEX_W-1:0];
      adm_wb_entry    <= CHAN_FIRST[INDEX_W-1:0];
      adm_line        <= {LINE_W{1'b0}};
      adm_wb_line     <= {LINE_W{1'b0}};
      adm_line_busy_q <= {LINES{1'b0}};
    end else begin
      adm_entry       <= adm_entry_d;
      adm_scrub_entry <= adm_scrub_entry_d;
      adm_fill_entry  <= adm_fill_entry_d;
      adm_wb_entry    <= adm_wb_entry_d;
      adm_line        <= adm_line_d;
      adm_wb_line     <= adm_wb_line_d;
      adm_line_busy_q <= adm_line_busy_d;
    end
  end

  // ===========================================================================
  // Admission credits
  // ===========================================================================

  // Limits are one bit wider than the counts, so a pool too small for a need
  // gives a negative limit rather than a wrapped one.
  localparam integer LIMIT_W = INDEX_W + 2;
  localparam integer MLIMIT_W = LINE_W + 2;
  localparam integer ECC_ENTRIES = 4;
  localparam integer ECC_LINES = 4;
  localparam integer ENTRY_SCRUB = 3;
  localparam integer LINE_SCRUB = 2;

  localparam [INDEX_W:0] ADM_HOST = HOST[INDEX_W:0];
  localparam [LINE_W:0] ADM_LINES = LINES[LINE_W:0];
  localparam [LIMIT_W-1:0] ADM_CHAN = CHAN[LIMIT_W-1:0];
  localparam [MLIMIT_W-1:0] ADM_LINES_WIDE = LINES[MLIMIT_W-1:0];
  // Fill and write-back entries, or write-back and RMW merge lines, of two lines
  localparam [LIMIT_W-1:0] ADM_ECC_ENTRIES = ECC_ENTRIES[LIMIT_W-1:0];
  localparam [MLIMIT_W-1:0] ADM_ECC_LINES = ECC_LINES[MLIMIT_W-1:0];
  // Pool needs of one line, by kind
  localparam [LIMIT_W-1:0] ADM_ENTRY_ONE = 1;
  localparam [LIMIT_W-1:0] ADM_ENTRY_TWO = 2;
  localparam [MLIMIT_W-1:0] ADM_LINE_ONE = 1;
  localparam [MLIMIT_W-1:0] ADM_LINE_TWO = 2;
  // A scrub with its fill and write-back, and its own and the write-back's line
  localparam [LIMIT_W-1:0] ADM_ENTRY_SCRUB = ENTRY_SCRUB[LIMIT_W-1:0];
  localparam [MLIMIT_W-1:0] ADM_LINE_SCRUB = LINE_SCRUB[MLIMIT_W-1:0];

  // Channel entries and merge lines each within a limit that may be negative
  function automatic f_pool_fits;
    input [LIMIT_W-1:0] count;
    input [LIMIT_W-1:0] limit;
    input [MLIMIT_W-1:0] line_count;
    input [MLIMIT_W-1:0] line_limit;
    begin
      f_pool_fits = !limit[LIMIT_W-1] && (count <= limit) && !line_limit[MLIMIT_W-1] &&
          (line_count <= line_limit);
    end
  endfunction

  reg     [   INDEX_W:0] adm_host_used_q;
  reg     [   INDEX_W:0] adm_chan_used_q;
  wire    [   INDEX_W:0] adm_host_used_d;
  reg     [   INDEX_W:0] adm_chan_used_d;
  wire    [   INDEX_W:0] adm_used_ahead;
  reg     [    LINE_W:0] adm_line_count;
  wire    [    LINE_W:0] adm_line_ahead;
  wire    [ ENTRIES-1:0] adm_held_d;
  wire                   adm_entry_ok;
  wire                   adm_line_ok;
  wire                   adm_pool_ok;
  wire    [ LIMIT_W-1:0] adm_entry_ahead;
  wire    [MLIMIT_W-1:0] adm_merge_ahead;
  wire    [ LIMIT_W-1:0] adm_chan_one_limit;
  wire    [ LIMIT_W-1:0] adm_chan_two_limit;
  wire    [MLIMIT_W-1:0] adm_merge_one_limit;
  wire    [MLIMIT_W-1:0] adm_merge_two_limit;
  wire    [ LIMIT_W-1:0] adm_chan_used_wide;
  wire    [MLIMIT_W-1:0] adm_line_count_wide;
  wire                   adm_pool_rd_ok;
  wire                   adm_pool_wr_ok;
  wire                   adm_pool_rmw_ok;
  wire                   adm_ecc_rd_ok;
  wire                   adm_ecc_wr_ok;
  wire                   adm_ecc_rmw_ok;
  reg                    adm_credit_rd_q;
  reg                    adm_credit_wr_q;
  reg                    adm_credit_rmw_q;
  reg                    adm_credit_scrub_q;
  wire                   adm_pool_scrub_ok;
  wire    [ LIMIT_W-1:0] adm_chan_scrub_limit;
  wire    [MLIMIT_W-1:0] adm_merge_scrub_limit;
  wire                   adm_room_ok;
  wire                   adm_host_hold;
  integer                m;
  integer                l;

  assign adm_host_used_d = adm_host_used_q + {{INDEX_W{1'b0}}, adm_req_host} -
      {{(INDEX_W - 1) {1'b0}}, adm_host_free_count};

  assign adm_held_d = adm_taken[ENTRIES-1:0] & ~adm_free;

  always @(*) begin
    adm_chan_used_d = {(INDEX_W + 1) {1'b0}};
    for (m = CHAN_FIRST; m < ENTRIES; m = m + 1) begin
      adm_chan_used_d = adm_chan_used_d + {{INDEX_W{1'b0}}, adm_held_d[m]};
    end
  end

  always @(*) begin
    adm_line_count = {(LINE_W + 1) {1'b0}};
    for (l = 0; l < LINES; l = l + 1) begin
      adm_line_count = adm_line_count + {{LINE_W{1'b0}}, adm_line_busy_d[l]};
    end
  end

  // A line granted while the credit was last shown high may still arrive in
  // the next cycle, so it is counted as if it had been admitted. A scrub
  // takes no host entry.
  assign adm_used_ahead = adm_host_used_d +
      {{INDEX_W{1'b0}}, adm_ready_rd || adm_ready_wr || adm_ready_rmw};
  assign adm_line_ahead = adm_line_count + {{LINE_W{1'b0}}, adm_ready_rmw || adm_ready_scrub};
  assign adm_entry_ok = (adm_used_ahead < ADM_HOST);
  assign adm_line_ok = (adm_line_ahead < ADM_LINES);

  // With ECC on the pool must also hold the needs of two more lines, the one
  // that may still arrive and the next one granted. A full write needs at most
  // a write-back, a read a fill and a write-back, and an RMW both and its own
  // merge line. The line that may still arrive is known only by the credits
  // shown in this cycle, and the limits are taken from those registers so the
  // compares follow the counts directly.
  assign adm_entry_ahead = adm_ready_scrub ? ADM_ENTRY_SCRUB :
      (adm_ready_rd || adm_ready_rmw) ? ADM_ENTRY_TWO :
      adm_ready_wr ? ADM_ENTRY_ONE : {LIMIT_W{1'b0}};
  assign adm_merge_ahead = (adm_ready_rmw || adm_ready_scrub) ? ADM_LINE_TWO :
      (adm_ready_rd || adm_ready_wr) ? ADM_LINE_ONE : {MLIMIT_W{1'b0}};
  assign adm_chan_one_limit = ADM_CHAN - ADM_ENTRY_ONE - adm_entry_ahead;
  assign adm_chan_two_limit = ADM_CHAN - ADM_ENTRY_TWO - adm_entry_ahead;
  assign adm_merge_one_limit = ADM_LINES_WIDE - ADM_LINE_ONE - adm_merge_ahead;
  assign adm_merge_two_limit = ADM_LINES_WIDE - ADM_LINE_TWO - adm_merge_ahead;
  // The scrub also leaves room for one host line of the largest need, so the
  // host credits of the next cycle lose nothing by counting it as ahead.
  assign adm_chan_scrub_limit = ADM_CHAN - ADM_ENTRY_SCRUB - ADM_ENTRY_TWO - adm_entry_ahead;
  assign adm_merge_scrub_limit = ADM_LINES - ADM_LINE_SCRUB - ADM_LINE_TWO - adm_merge_ahead;

  assign adm_chan_used_wide = {1'b0, adm_chan_used_d};
  assign adm_line_count_wide = {1'b0, adm_line_count};

  assign adm_pool_rd_ok = f_pool_fits(
      adm_chan_used_wide, adm_chan_two_limit, adm_line_count_wide, adm_merge_one_limit
  );
  assign adm_pool_wr_ok = f_pool_fits(
      adm_chan_used_wide, adm_chan_one_limit, adm_line_count_wide, adm_merge_one_limit
  );
  assign adm_pool_rmw_ok = f_pool_fits(
      adm_chan_used_wide, adm_chan_two_limit, adm_line_count_wide, adm_merge_two_limit
  );
  assign adm_pool_scrub_ok = f_pool_fits(
      adm_chan_used_wide, adm_chan_scrub_limit, adm_line_count_wide, adm_merge_scrub_limit
  );
  assign adm_ecc_rd_ok = !adm_ecc_on || adm_pool_rd_ok;
  assign adm_ecc_wr_ok = !adm_ecc_on || adm_pool_wr_ok;
  assign adm_ecc_rmw_ok = !adm_ecc_on || adm_pool_rmw_ok;

  // An aged scrub holds the host credits low until the pool has drained
  // enough for its own credit. The hold acts on the registered credits, so a
  // line granted against a credit already shown still arrives.
  assign adm_host_hold = adm_ecc_on && adm_scrub_aged;

  // A write-back alone, as in a flush, keeps the two-line reserve
  assign adm_pool_ok = (adm_chan_used_wide + ADM_ECC_ENTRIES <= ADM_CHAN) &&
      (adm_line_count_wide + ADM_ECC_LINES <= ADM_LINES_WIDE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_host_used_q <= {(INDEX_W + 1) {1'b0}};
      adm_chan_used_q <= {(INDEX_W + 1) {1'b0}};
      adm_credit_rd_q <= 1'b0;
      adm_credit_wr_q <= 1'b0;
      adm_credit_rmw_q <= 1'b0;
      adm_credit_scrub_q <= 1'b0;
      adm_ready_ecc <= 1'b0;
    end else begin
      adm_host_used_q <= adm_host_used_d;
      adm_chan_used_q <= adm_chan_used_d;
      adm_credit_rd_q <= adm_entry_ok && adm_ecc_rd_ok && !adm_host_hold;
      adm_credit_wr_q <= adm_entry_ok && adm_ecc_wr_ok && !adm_host_hold;
      adm_credit_rmw_q <= adm_entry_ok && adm_line_ok && adm_ecc_rmw_ok && !adm_host_hold;
      adm_ready_ecc <= adm_ecc_on && adm_pool_ok;
      // One scrub at a time. A scrub granted in this cycle arrives only in the
      // next, so a credit shown now keeps the next one low.
      adm_credit_scrub_q <= adm_ecc_on && adm_pool_scrub_ok && !adm_scrub_held &&
          !(adm_req_valid && adm_req_scrub) && !adm_ready_scrub;
    end
  end

  assign adm_used = adm_host_used_q + adm_chan_used_q;

  // The cache's room flag is already registered for the next two cycles, so
  // it gates the registered credits directly. Registering it once more would
  // let a third line arrive before a victim is known to be free.
  assign adm_room_ok = !adm_ecc_on || adm_ecc_room;
  assign adm_ready_rd = adm_credit_rd_q && adm_room_ok;
  assign adm_ready_wr = adm_credit_wr_q && adm_room_ok;
  assign adm_ready_rmw = adm_credit_rmw_q && adm_room_ok;
  // The scrub credit was computed with ECC on, and it drops with ECC at once
  assign adm_ready_scrub = adm_credit_scrub_q && adm_ecc_on && adm_ecc_room;

endmodule
