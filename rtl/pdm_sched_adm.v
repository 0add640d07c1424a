// =============================================================================
// pdm_sched_adm.v : scheduler admission, credits and hazard vectors
// =============================================================================

module pdm_sched_adm #(
    parameter integer ENTRIES = 32,
    parameter integer INDEX_W = 5,
    parameter integer ADDR_W  = 25,
    parameter integer LINES   = 4,
    parameter integer LINE_W  = 2,
    parameter integer HOST    = 24
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       adm_req_valid,
    input  wire                       adm_req_write,
    input  wire                       adm_req_merge,
    input  wire [         ADDR_W-1:0] adm_req_addr,
    input  wire [        ENTRIES-1:0] adm_valid,
    input  wire [        ENTRIES-1:0] adm_open,
    input  wire [        ENTRIES-1:0] adm_write,
    input  wire [ ENTRIES*ADDR_W-1:0] adm_addr,
    input  wire [        ENTRIES-1:0] adm_clear,
    input  wire [                1:0] adm_free_count,
    input  wire [          LINES-1:0] adm_line_free,
    output reg                        adm_ready_rd,
    output reg                        adm_ready_wr,
    output reg                        adm_ready_rmw,
    output reg  [        INDEX_W-1:0] adm_entry,
    output reg  [         LINE_W-1:0] adm_line,
    output reg  [          INDEX_W:0] adm_used,
    output wire [        ENTRIES-1:0] adm_settling,
    output wire [ENTRIES*ENTRIES-1:0] adm_blocker,
    output wire [        ENTRIES-1:0] adm_blocked
);

  // ===========================================================================
  // Same-line compare, stage A
  // ===========================================================================

  reg     [ENTRIES-1:0] adm_match_a;
  integer               e;

  // Entries still in stage B were written in the previous cycle, so the array
  // compare also covers the line ahead in the admission pipeline.
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      adm_match_a[e] = adm_open[e] && (adm_addr[ADDR_W*e+:ADDR_W] == adm_req_addr) &&
          (adm_req_write || adm_write[e]);
    end
  end

  // ===========================================================================
  // Stage B registers
  // ===========================================================================

  reg                adm_b_valid_q;
  reg  [INDEX_W-1:0] adm_b_entry_q;
  reg  [ENTRIES-1:0] adm_b_match_q;
  reg  [ENTRIES-1:0] adm_b_clear_q;
  wire [ENTRIES-1:0] adm_b_vector;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_b_valid_q <= 1'b0;
      adm_b_entry_q <= {INDEX_W{1'b0}};
      adm_b_match_q <= {ENTRIES{1'b0}};
      adm_b_clear_q <= {ENTRIES{1'b0}};
    end else begin
      adm_b_valid_q <= adm_req_valid;
      adm_b_entry_q <= adm_entry;
      adm_b_match_q <= adm_req_valid ? adm_match_a : {ENTRIES{1'b0}};
      adm_b_clear_q <= adm_clear;
    end
  end

  // Clears of both compare cycles are removed before the vector is stored
  assign adm_b_vector = adm_b_match_q & ~adm_b_clear_q & ~adm_clear;

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_settle
      assign adm_settling[g] = adm_b_valid_q && (adm_b_entry_q == g);
    end
  endgenerate

  // ===========================================================================
  // Blocker vectors
  // ===========================================================================

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_blocker
      reg [ENTRIES-1:0] blocker_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          blocker_q <= {ENTRIES{1'b0}};
        end else if (adm_settling[g]) begin
          blocker_q <= adm_b_vector;
        end else begin
          blocker_q <= blocker_q & ~adm_clear;
        end
      end

      assign adm_blocker[ENTRIES*g+:ENTRIES] = blocker_q;
      assign adm_blocked[g] = |blocker_q;
    end
  endgenerate

  // ===========================================================================
  // Entry and merge line allocation
  // ===========================================================================

  reg     [ENTRIES-1:0] adm_taken;
  reg     [INDEX_W-1:0] adm_entry_d;
  reg     [  LINES-1:0] adm_line_busy_q;
  reg     [  LINES-1:0] adm_line_taken;
  reg     [ LINE_W-1:0] adm_line_d;
  wire    [  LINES-1:0] adm_line_busy_d;
  integer               n;
  integer               k;
  integer               m;

  // Frees of this cycle are left out of the next index, which keeps the free
  // path off the priority encoder.
  always @(*) begin
    adm_taken = adm_valid;
    if (adm_req_valid) begin
      adm_taken[adm_entry] = 1'b1;
    end
    adm_entry_d = {INDEX_W{1'b0}};
    for (n = ENTRIES - 1; n >= 0; n = n - 1) begin
      if (!adm_taken[n]) begin
        adm_entry_d = n[INDEX_W-1:0];
      end
    end
  end

  always @(*) begin
    adm_line_taken = adm_line_busy_q;
    if (adm_req_valid && adm_req_merge) begin
      adm_line_taken[adm_line] = 1'b1;
    end
    adm_line_d = {LINE_W{1'b0}};
    for (k = LINES - 1; k >= 0; k = k - 1) begin
      if (!adm_line_taken[k]) begin
        adm_line_d = k[LINE_W-1:0];
      end
    end
  end

  assign adm_line_busy_d = adm_line_taken & ~adm_line_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_entry       <= {INDEX_W{1'b0}};
      adm_line        <= {LINE_W{1'b0}};
      adm_line_busy_q <= {LINES{1'b0}};
    end else begin
      adm_entry       <= adm_entry_d;
      adm_line        <= adm_line_d;
      adm_line_busy_q <= adm_line_busy_d;
    end
  end

  // ===========================================================================
  // Admission credits
  // ===========================================================================

  localparam [INDEX_W:0] ADM_HOST = HOST[INDEX_W:0];
  localparam [LINE_W:0] ADM_LINES = LINES[LINE_W:0];

  wire [INDEX_W:0] adm_used_d;
  wire [INDEX_W:0] adm_used_ahead;
  reg  [ LINE_W:0] adm_line_count;
  wire [ LINE_W:0] adm_line_ahead;
  wire             adm_entry_ok;
  wire             adm_line_ok;

  assign adm_used_d = adm_used + {{INDEX_W{1'b0}}, adm_req_valid} - {{(INDEX_W - 1) {1'b0}}, adm_free_count};

  always @(*) begin
    adm_line_count = {(LINE_W + 1) {1'b0}};
    for (m = 0; m < LINES; m = m + 1) begin
      adm_line_count = adm_line_count + {{LINE_W{1'b0}}, adm_line_busy_d[m]};
    end
  end

  // A line granted while the credit was last shown high may still arrive in
  // the next cycle, so it is counted as if it had been admitted.
  assign adm_used_ahead = adm_used_d + {{INDEX_W{1'b0}}, adm_ready_rd || adm_ready_wr || adm_ready_rmw};
  assign adm_line_ahead = adm_line_count + {{LINE_W{1'b0}}, adm_ready_rmw};
  assign adm_entry_ok = (adm_used_ahead < ADM_HOST);
  assign adm_line_ok = (adm_line_ahead < ADM_LINES);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_used      <= {(INDEX_W + 1) {1'b0}};
      adm_ready_rd  <= 1'b0;
      adm_ready_wr  <= 1'b0;
      adm_ready_rmw <= 1'b0;
    end else begin
      adm_used      <= adm_used_d;
      adm_ready_rd  <= adm_entry_ok;
      adm_ready_wr  <= adm_entry_ok;
      adm_ready_rmw <= adm_entry_ok && adm_line_ok;
    end
  end

endmodule
