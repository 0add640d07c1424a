// =============================================================================
// pdm_formal_ecc_tags.sv : ECC cache line pin and fill ownership proof
// =============================================================================

module pdm_formal_ecc_tags (
    input wire        clk,
    input wire        rst_n,
    input wire        ecc_on,
    input wire        flush_req,
    input wire        inval,
    input wire [ 1:0] row_bits,
    input wire        req_valid,
    input wire [ 2:0] req_kind,
    input wire        req_rank,
    input wire        req_bank,
    input wire        req_row,
    input wire [ 1:0] req_col,
    input wire [ 4:0] fill_entry,
    input wire        ready_ecc,
    input wire        rd_valid,
    input wire [ 3:0] rd_line,
    input wire        rd_unpin,
    input wire        unpin_valid,
    input wire [ 3:0] unpin_line,
    input wire        wr_valid,
    input wire [ 3:0] wr_line,
    input wire [ 2:0] wr_sector,
    input wire        fill_valid,
    input wire [ 3:0] fill_line,
    input wire [ 4:0] fill_done_entry,
    input wire [15:0] queue_lines,
    input wire        copy_pending,
    input wire        copy_wait,
    input wire        data_idle
);

  `include "pdm_defs.vh"

  // Proven at 16 lines, a quarter of the cache
  localparam integer LINES = 16;
  localparam integer LINE_W = 4;
  localparam integer PIN_W = 6;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================
  reg first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !first_q);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire       adm_use;
  wire [3:0] adm_line;
  wire       adm_fill;
  wire       adm_wait;
  wire [4:0] adm_wait_entry;
  wire       adm_wb;
  wire       room;
  wire [1:0] fill_beat;

  pdm_ecc_tags #(
      .LINES (LINES),
      .LINE_W(LINE_W)
  ) u_tags (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ecc_on              (ecc_on),
      .ecc_flush_req       (flush_req),
      .ecc_inval           (inval),
      .cfg_row_bits        (row_bits),
      .arb_req_valid       (req_valid),
      .arb_req_kind        (req_kind),
      .arb_req_rank        (req_rank),
      .arb_req_bank        ({2'b00, req_bank}),
      .arb_req_row         ({12'd0, req_row, 3'd0}),
      .arb_req_col         ({req_col, 3'd0}),
      .ecc_adm_use         (adm_use),
      .ecc_adm_line        (adm_line),
      .ecc_adm_fill        (adm_fill),
      .ecc_adm_fill_rank   (),
      .ecc_adm_fill_bank   (),
      .ecc_adm_fill_row    (),
      .ecc_adm_fill_col    (),
      .ecc_adm_wait        (adm_wait),
      .ecc_adm_wait_entry  (adm_wait_entry),
      .ecc_adm_wb          (adm_wb),
      .ecc_adm_wb_full     (),
      .ecc_adm_wb_rank     (),
      .ecc_adm_wb_bank     (),
      .ecc_adm_wb_row      (),
      .ecc_adm_wb_col      (),
      .sched_adm_fill_entry(fill_entry),
      .sched_ready_ecc     (ready_ecc),
      .ecc_room            (room),
      .ecc_fill_done_valid (),
      .ecc_fill_done_entry (),
      .ecc_flush_done      (),
      .dfi_ecc_rd_valid    (rd_valid),
      .dfi_ecc_rd_line     (rd_line),
      .dfi_ecc_rd_unpin    (rd_unpin),
      .dfi_ecc_unpin_valid (unpin_valid),
      .dfi_ecc_unpin_line  (unpin_line),
      .dfi_ecc_wr_valid    (wr_valid),
      .dfi_ecc_wr_line     (wr_line),
      .dfi_ecc_wr_sector   (wr_sector),
      .dfi_fill_valid      (fill_valid),
      .dfi_fill_line       (fill_line),
      .dfi_fill_beat       (fill_beat),
      .dfi_fill_entry      (fill_done_entry),
      .data_queue_lines    (queue_lines),
      .data_copy_pending   (copy_pending),
      .data_copy_wait      (copy_wait),
      .data_idle           (data_idle),
      .tags_fill_write     (),
      .tags_wb_sectors     (),
      .tags_fill_idle      ()
  );

  // ===========================================================================
  // Shadow lines
  // ===========================================================================
  // Users are the admitted lines that still hold a pin. Waiters are the users
  // that wait for the pending fill, which the scheduler's blocker keeps from
  // issuing, so they cannot unpin before the fill is done.
  reg [PIN_W-1:0] users_q[0:LINES-1];
  reg [PIN_W-1:0] waiters_q[0:LINES-1];
  reg [4:0] owner_q[0:LINES-1];
  reg [LINES-1:0] pending_q;
  reg [LINES-1:0] unpinned_q;
  reg [LINES-1:0] queued_q;
  reg [1:0] beat_q;
  reg [3:0] beat_line_q;
  reg room_q;
  reg flush_q;
  reg ecc_on_q;
  reg [1:0] row_bits_q;
  wire [LINES-1:0] unpinned;
  wire adm_evict = u_tags.adm_evict;
  wire adm_flush = u_tags.adm_flush_wb;
  wire fill_last = fill_valid && (beat_q == 2'd3);
  wire             line_kind = (req_kind == PDM_KIND_READ) || (req_kind == PDM_KIND_WRITE) ||
      (req_kind == PDM_KIND_RMW) || (req_kind == PDM_KIND_SCRUB);

  assign fill_beat = beat_q;

  genvar l;
  generate
    for (l = 0; l < LINES; l = l + 1) begin : g_line
      localparam [3:0] LINE = l;
      wire [1:0] drops = {1'b0, rd_valid && rd_unpin && (rd_line == LINE)} +
          {1'b0, wr_valid && (wr_line == LINE)} + {1'b0, unpin_valid && (unpin_line == LINE)};
      wire pin = adm_use && (adm_line == LINE);
      wire [PIN_W-1:0] pins = u_tags.pin_q[PIN_W*l+:PIN_W];
      wire line_pending = u_tags.pending_q[l];
      wire [4:0] line_entry = u_tags.fill_entry_q[5*l+:5];

      assign unpinned[l] = (drops != 2'd0);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          users_q[l]    <= {PIN_W{1'b0}};
          waiters_q[l]  <= {PIN_W{1'b0}};
          owner_q[l]    <= 5'd0;
          pending_q[l]  <= 1'b0;
          unpinned_q[l] <= 1'b0;
          queued_q[l]   <= 1'b0;
        end else begin
          users_q[l]    <= users_q[l] + {{(PIN_W - 1) {1'b0}}, pin} - {{(PIN_W - 2) {1'b0}}, drops};
          unpinned_q[l] <= unpinned[l];
          queued_q[l]   <= queue_lines[l];
          if (pin && adm_fill) begin
            pending_q[l] <= 1'b1;
            owner_q[l]   <= fill_entry;
          end else if (fill_last && (beat_line_q == LINE)) begin
            pending_q[l] <= 1'b0;
          end
          if (fill_last && (beat_line_q == LINE)) begin
            waiters_q[l] <= {PIN_W{1'b0}};
          end else if (pin && (adm_fill || adm_wait)) begin
            waiters_q[l] <= waiters_q[l] + 1'b1;
          end
        end
      end

      // =======================================================================
      // Interface assumptions of one line
      // =======================================================================
      always @(*) begin
        if (!first_q) begin
          // Every user holds one of the 32 scheduler entries
          assume (!pin || (users_q[l] < 6'd32));
          // Only a user unpins, and a waiter only after the fill
          assume ({{(PIN_W - 2) {1'b0}}, drops} + waiters_q[l] <= users_q[l]);
          // A line enters the sector-write queue while it is pinned or in the
          // cycle after its last unpin, and leaves it at will.
          assume (!queue_lines[l] || queued_q[l] || (users_q[l] != {PIN_W{1'b0}}) ||
                  unpinned_q[l] || pending_q[l]);
        end
      end

      // =======================================================================
      // Properties of one line
      // =======================================================================
      always @(*) begin
        if (!first_q && rst_n) begin
          // No pin is lost or counted twice
          a_tags_pin_count : assert (pins == users_q[l]);
          // A pending fill is the unit's own, and its line stays pinned
          a_tags_pending : assert (line_pending == pending_q[l]);
          a_tags_pending_pinned : assert (!pending_q[l] || (users_q[l] != {PIN_W{1'b0}}));
          a_tags_users_bound : assert (users_q[l] <= 6'd32);
          a_tags_waiters :
          assert ((waiters_q[l] <= users_q[l]) &&
                                   (pending_q[l] == (waiters_q[l] != {PIN_W{1'b0}})));
          a_tags_fill_owner : assert (!pending_q[l] || (line_entry == owner_q[l]));
          // A line is evicted or flushed only when no one holds it
          if ((adm_evict || adm_flush) && (u_tags.victim_q == LINE)) begin
            a_tags_evict_free :
            assert ((users_q[l] == {PIN_W{1'b0}}) && !pending_q[l] && !queue_lines[l]);
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Interface assumptions
  // ===========================================================================
  // A line is granted against a credit that included ecc_room one cycle
  // earlier. A flush runs with the ports held and ends with ECC off, so no
  // line follows it in the next cycle either. Fill beats of one line
  // come in order, for a line whose fill is pending. Invalidation and mode
  // changes happen only with the channel idle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= 2'd0;
      beat_line_q <= 4'd0;
      room_q      <= 1'b0;
      flush_q     <= 1'b0;
    end else begin
      room_q  <= room;
      flush_q <= flush_req;
      if (fill_valid) begin
        beat_q      <= beat_q + 2'd1;
        beat_line_q <= fill_line;
      end
    end
  end

  always @(posedge clk) begin
    ecc_on_q   <= ecc_on;
    row_bits_q <= row_bits;
  end

  integer k;
  reg idle;

  always @(*) begin
    idle = 1'b1;
    for (k = 0; k < LINES; k = k + 1) begin
      if ((users_q[k] != {PIN_W{1'b0}}) || pending_q[k]) begin
        idle = 1'b0;
      end
    end
  end

  always @(*) begin
    if (!first_q) begin
      assume (ecc_on == ecc_on_q);
      assume (row_bits == row_bits_q);
      assume (!req_valid || (line_kind && room_q && !flush_req && !flush_q));
      assume (!inval || idle);
      assume (!fill_valid || pending_q[fill_line]);
      assume (!fill_valid || (beat_q == 2'd0) || (fill_line == beat_line_q));
    end
  end

  genvar a;
  genvar b;

  // Tags hold only the address bits the harness drives, which keeps the
  // induction step within the reachable tags.
  localparam [21:0] TAG_FREE = {1'b1, 3'b001, 16'h0008, 2'b11};

  generate
    for (a = 0; a < LINES; a = a + 1) begin : g_tag_bits
      always @(*) begin
        if (!first_q && rst_n) begin
          a_tags_reachable : assert ((u_tags.tag_q[22*a+:22] & ~TAG_FREE) == 22'd0);
        end
      end
    end
  endgenerate

  // A memory line is held by one cache line at most
  generate
    for (a = 0; a < LINES; a = a + 1) begin : g_tag_a
      for (b = a + 1; b < LINES; b = b + 1) begin : g_tag_b
        always @(*) begin
          if (!first_q && rst_n && u_tags.line_valid_q[a] && u_tags.line_valid_q[b]) begin
            a_tags_unique : assert (u_tags.tag_q[22*a+:22] != u_tags.tag_q[22*b+:22]);
          end
        end
      end
    end
  endgenerate

  // The registered victim is free of users, fills and queued writes
  wire [3:0] victim = u_tags.victim_q;

  always @(*) begin
    if (!first_q && rst_n && u_tags.victim_ok_q) begin
      a_tags_victim_free :
      assert ((users_q[victim] == {PIN_W{1'b0}}) && !pending_q[victim] && !queue_lines[victim]);
    end
  end

  // The one-hot victim is the encoded one, or none without a victim
  wire [LINES-1:0] victim_hot = {{(LINES - 1) {1'b0}}, u_tags.victim_ok_q} << victim;

  always @(*) begin
    if (!first_q && rst_n) begin
      a_tags_victim_hot : assert (u_tags.victim_hot_q == victim_hot);
    end
  end

  // The admission's wait names the pending fill's entry
  always @(*) begin
    if (!first_q && rst_n && adm_wait) begin
      a_tags_wait_entry : assert (pending_q[adm_line] && (adm_wait_entry == owner_q[adm_line]));
    end
    if (!first_q && rst_n && adm_fill) begin
      a_tags_one_fill : assert (!pending_q[adm_line]);
    end
  end

  // ===========================================================================
  // Copy count
  // ===========================================================================
  // A line owes a copy from a sector write until its write-back, eviction or
  // invalidation. Every write-back must be owed, so the copies started in any
  // window are at most the lines owing at its start plus the sector writes
  // within it.
  reg  [LINES-1:0] owed_q;
  wire             clear_all = inval || u_tags.flush_clear;

  generate
    for (l = 0; l < LINES; l = l + 1) begin : g_owed
      localparam [3:0] LINE = l;
      wire written = wr_valid && (wr_line == LINE);
      wire gone = clear_all || (adm_evict && u_tags.victim_ok_q && (victim == LINE));
      wire copied = adm_flush && (victim == LINE);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_q[l] <= 1'b0;
        end else begin
          owed_q[l] <= !gone && (written || (owed_q[l] && !copied));
        end
      end

      always @(*) begin
        if (!first_q && rst_n) begin
          a_tags_owed_dirty : assert (owed_q[l] == (u_tags.dirty_q[8*l+:8] != 8'd0));
        end
      end
    end
  endgenerate

  always @(*) begin
    if (!first_q && rst_n && adm_wb) begin
      a_tags_copy_owed : assert (owed_q[victim]);
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // Covers of shared pins, fill waits, eviction beside a shared line and flush
  reg [LINES-1:0] shared;
  reg [LINES-1:0] released;
  integer r;

  always @(*) begin
    for (r = 0; r < LINES; r = r + 1) begin
      shared[r]   = (users_q[r] >= 6'd2);
      released[r] = unpinned_q[r] && (users_q[r] == {PIN_W{1'b0}});
    end
  end

  always @(*) begin
    if (!first_q && rst_n) begin
      c_tags_shared : cover (|shared);
      c_tags_wait : cover (adm_wait);
      c_tags_fill_done : cover (fill_last && (waiters_q[beat_line_q] >= 6'd2));
      c_tags_released : cover (|released);
      c_tags_evict_shared : cover (adm_evict && (|shared));
      c_tags_flush : cover (adm_flush);
      c_tags_copy_owed : cover (adm_wb && (owed_q != {LINES{1'b0}}));
    end
  end

endmodule
