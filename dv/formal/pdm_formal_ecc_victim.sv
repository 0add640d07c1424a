// =============================================================================
// pdm_formal_ecc_victim.sv : ECC line writes kept off a copied line
// =============================================================================

module pdm_formal_ecc_victim (
    input wire         clk,
    input wire         rst_n,
    input wire         use_valid,
    input wire [  3:0] use_line,
    input wire         use_fill,
    input wire         rd_valid,
    input wire [  3:0] rd_line,
    input wire [  2:0] rd_sector,
    input wire         rd_unpin,
    input wire         unpin_valid,
    input wire [  3:0] unpin_line,
    input wire         wr_want,
    input wire [  3:0] wr_want_line,
    input wire [  2:0] wr_want_sector,
    input wire [ 63:0] wr_want_bytes,
    input wire         fill_want,
    input wire [  3:0] fill_want_line,
    input wire         fill_valid,
    input wire [  3:0] fill_line,
    input wire [127:0] fill_data,
    input wire [  1:0] fill_write,
    input wire         copy_start,
    input wire [  3:0] copy_line,
    input wire [  7:0] copy_sectors,
    input wire [  2:0] copy_merge,
    input wire [  4:0] copy_entry
);

  // Proven at 16 lines, a quarter of the cache
  localparam integer LINES = 16;
  localparam integer LINE_W = 4;
  localparam integer QUEUE = 4;
  localparam integer PIN_W = 6;
  localparam [PIN_W-1:0] USERS_MAX = 6'd32;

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
  // Scheduler and DFI stage
  // ===========================================================================
  // A WR or fill RD of a copied line is withdrawn, as in pdm_sched, and an
  // accepted WR reaches the unit one cycle later, as in pdm_dfi.
  wire [LINES-1:0] copy_lines;
  wire             wr_hold;
  wire             wr_accept = wr_want && !copy_lines[wr_want_line] && !wr_hold;
  wire             fill_issue = fill_want && !copy_lines[fill_want_line];
  reg              wr_valid_q;
  reg  [      3:0] wr_line_q;
  reg  [      2:0] wr_sector_q;
  reg  [     63:0] wr_bytes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q  <= 1'b0;
      wr_line_q   <= 4'd0;
      wr_sector_q <= 3'd0;
      wr_bytes_q  <= 64'd0;
    end else begin
      wr_valid_q <= wr_accept;
      if (wr_accept) begin
        wr_line_q   <= wr_want_line;
        wr_sector_q <= wr_want_sector;
        wr_bytes_q  <= wr_want_bytes;
      end
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  reg  [      1:0] fill_beat_q;
  wire [LINES-1:0] queue_lines;
  wire             copy_wait;

  pdm_ecc_data #(
      .LINES (LINES),
      .LINE_W(LINE_W)
  ) u_data (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dfi_fill_valid       (fill_valid),
      .dfi_fill_line        (fill_line),
      .dfi_fill_beat        (fill_beat_q),
      .dfi_fill_data        (fill_data),
      .tags_fill_write      (fill_write),
      .dfi_ecc_wr_valid     (wr_valid_q),
      .dfi_ecc_wr_line      (wr_line_q),
      .dfi_ecc_wr_sector    (wr_sector_q),
      .dfi_ecc_wr_bytes     (wr_bytes_q),
      .dfi_ecc_rd_valid     (rd_valid),
      .dfi_ecc_rd_line      (rd_line),
      .dfi_ecc_rd_sector    (rd_sector),
      .ecc_rd_bytes         (),
      .copy_start           (copy_start),
      .copy_line            (copy_line),
      .copy_sectors         (copy_sectors),
      .copy_merge           (copy_merge),
      .copy_entry           (copy_entry),
      .ecc_copy_valid       (),
      .ecc_copy_merge       (),
      .ecc_copy_beat        (),
      .ecc_copy_data        (),
      .ecc_copy_sector_valid(),
      .ecc_copy_done_valid  (),
      .ecc_copy_done_entry  (),
      .ecc_col_hold         (),
      .ecc_wr_hold          (wr_hold),
      .ecc_copy_lines       (copy_lines),
      .data_queue_lines     (queue_lines),
      .data_copy_pending    (),
      .data_copy_wait       (copy_wait),
      .data_idle            ()
  );

  // ===========================================================================
  // Copy engine lines
  // ===========================================================================
  wire                act_valid = u_data.act_valid_q;
  wire                wait_valid = u_data.wait_valid_q;
  wire    [      3:0] act_line = u_data.act_line_q;
  wire    [      3:0] wait_line = u_data.wait_line_q;
  wire    [      1:0] act_beat = u_data.act_beat_q;
  wire    [      3:0] queue_head_line = u_data.queue_line_q[3:0];

  reg     [LINES-1:0] engine;
  integer             e;

  always @(*) begin
    for (e = 0; e < LINES; e = e + 1) begin
      engine[e] = (act_valid && (act_line == e)) || (wait_valid && (wait_line == e));
    end
  end

  // ===========================================================================
  // Shadow lines
  // ===========================================================================
  // Users are the admitted lines that still hold a pin, as counted by
  // pdm_ecc_tags. A fill is pending from its admission to its last beat and
  // issued once its RD has been accepted.
  reg  [PIN_W-1:0] users_q                                         [0:LINES-1];
  reg  [LINES-1:0] pending_q;
  reg  [LINES-1:0] issued_q;
  reg  [LINES-1:0] unpinned_q;
  reg  [LINES-1:0] queued_q;
  reg  [      3:0] beat_line_q;
  wire             fill_last = fill_valid && (fill_beat_q == 2'd3);

  genvar l;
  generate
    for (l = 0; l < LINES; l = l + 1) begin : g_line
      localparam [3:0] LINE = l;
      wire [1:0] drops = {1'b0, rd_valid && rd_unpin && (rd_line == LINE)} +
          {1'b0, wr_valid_q && (wr_line_q == LINE)} +
          {1'b0, unpin_valid && (unpin_line == LINE)};
      wire pin = use_valid && (use_line == LINE);
      wire [PIN_W-1:0] users_left = users_q[l] - {{(PIN_W - 2) {1'b0}}, drops};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          users_q[l]    <= {PIN_W{1'b0}};
          pending_q[l]  <= 1'b0;
          issued_q[l]   <= 1'b0;
          unpinned_q[l] <= 1'b0;
          queued_q[l]   <= 1'b0;
        end else begin
          users_q[l]    <= users_left + {{(PIN_W - 1) {1'b0}}, pin};
          unpinned_q[l] <= (drops != 2'd0);
          queued_q[l]   <= queue_lines[l];
          if (pin && use_fill) begin
            pending_q[l] <= 1'b1;
          end else if (fill_last && (fill_line == LINE)) begin
            pending_q[l] <= 1'b0;
          end
          if (fill_issue && (fill_want_line == LINE)) begin
            issued_q[l] <= 1'b1;
          end else if (fill_last && (fill_line == LINE)) begin
            issued_q[l] <= 1'b0;
          end
        end
      end

      // =======================================================================
      // Interface assumptions of one line
      // =======================================================================
      always @(*) begin
        if (!first_q) begin
          // Every user holds one of the 32 scheduler entries, and only a user
          // unpins.
          assume (!pin || (users_q[l] < USERS_MAX));
          assume ({{(PIN_W - 2) {1'b0}}, drops} <= users_q[l]);
          // A WR comes from an entry that holds its own pin of the line
          if (wr_want && (wr_want_line == LINE)) begin
            assume (users_left != {PIN_W{1'b0}});
          end
          // A fill is admitted with its first user, and only to a line
          // without a pending fill.
          if (pin && use_fill) begin
            assume (!pending_q[l]);
          end
          // Fill RDs are presented once per pending fill
          if (fill_want && (fill_want_line == LINE)) begin
            assume (pending_q[l] && !issued_q[l]);
          end
          // The tags evict or flush only a line without users, a
          // pending fill or a queued write, which the tag proof asserts as
          // a_tags_evict_free.
          if (copy_start && (copy_line == LINE)) begin
            assume ((users_q[l] == {PIN_W{1'b0}}) && !pending_q[l] && !queue_lines[l]);
          end
        end
      end

      // =======================================================================
      // Properties of one line
      // =======================================================================
      always @(*) begin
        if (!first_q && rst_n) begin
          // The tag proof assumes this of the sector-write queue
          a_victim_queue_pinned :
          assert (!queue_lines[l] || queued_q[l] || (users_q[l] != {PIN_W{1'b0}}) ||
                  unpinned_q[l] || pending_q[l]);
          a_victim_issued_pending : assert (!issued_q[l] || pending_q[l]);
          a_victim_issued_free : assert (!issued_q[l] || !engine[l]);
          a_victim_users_bound : assert (users_q[l] <= USERS_MAX);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Interface assumptions
  // ===========================================================================
  // A write-back is admitted only while the waiting slot is free or moves up,
  // which the bound ECC checker asserts as a_copy_no_overflow. Fill beats
  // come four to a line, in order, for an issued fill.
  wire engine_full = wait_valid && act_valid && (act_beat != 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_beat_q <= 2'd0;
      beat_line_q <= 4'd0;
    end else if (fill_valid) begin
      fill_beat_q <= fill_beat_q + 2'd1;
      beat_line_q <= fill_line;
    end
  end

  always @(*) begin
    if (!first_q) begin
      assume (!(copy_start && engine_full));
      assume (!fill_valid || issued_q[fill_line]);
      assume (!fill_valid || (fill_beat_q == 2'd0) || (fill_line == beat_line_q));
    end
  end

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================
  // The registered copy lines are the lines in the engine, and no write on
  // its way to the banks names one of them.
  always @(*) begin
    if (!first_q && rst_n) begin
      a_victim_lines_exact : assert (copy_lines == engine);
      a_victim_wait_behind : assert (!wait_valid || act_valid);
      a_victim_beat_line : assert ((fill_beat_q == 2'd0) || issued_q[beat_line_q]);
      if (wr_valid_q) begin
        a_victim_wr_free : assert (!engine[wr_line_q]);
        a_victim_wr_pinned : assert (users_q[wr_line_q] != {PIN_W{1'b0}});
      end
    end
  end

  genvar q;
  generate
    for (q = 0; q < QUEUE; q = q + 1) begin : g_queued
      always @(*) begin
        if (!first_q && rst_n && u_data.queue_valid_q[q]) begin
          a_victim_queued_free : assert (!engine[u_data.queue_line_q[4*q+:4]]);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Properties
  // ===========================================================================
  // No bank write names a line in the engine, neither a fill beat, a direct
  // sector write nor a queue drain. In the start cycle of a copy only a queued
  // write can still reach its line, which the banks take before the first
  // read.
  wire [1:0] bank_wr_en = u_data.bank_wr_en;
  wire [3:0] bank0_line = u_data.bank_wr_addr[0][5:2];
  wire [3:0] bank1_line = u_data.bank_wr_addr[1][5:2];
  wire       fill_writes = fill_valid && (fill_write != 2'b00);

  always @(*) begin
    if (!first_q && rst_n) begin
      a_victim_no_fill : assert (!fill_writes || !engine[fill_line]);
      a_victim_no_sector_write : assert (!wr_valid_q || !engine[wr_line_q]);
      a_victim_no_drain : assert (!u_data.head_drain || !engine[queue_head_line]);
      a_victim_bank0 : assert (!bank_wr_en[0] || !engine[bank0_line]);
      a_victim_bank1 : assert (!bank_wr_en[1] || !engine[bank1_line]);
      if (copy_start) begin
        a_victim_start_no_fill : assert (!fill_writes || (fill_line != copy_line));
        a_victim_start_no_sector_write : assert (!wr_valid_q || (wr_line_q != copy_line));
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // A write to another line lands during a copy, and a WR and a fill RD of
  // the copied line wait for three cycles or more and go once it is done.
  reg  [2:0] wr_held_q;
  reg  [3:0] wr_held_line_q;
  reg  [2:0] fill_held_q;
  reg  [3:0] fill_held_line_q;
  wire       wr_blocked = wr_want && copy_lines[wr_want_line];
  wire       fill_blocked = fill_want && copy_lines[fill_want_line];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_held_q        <= 3'd0;
      wr_held_line_q   <= 4'd0;
      fill_held_q      <= 3'd0;
      fill_held_line_q <= 4'd0;
    end else begin
      if (wr_blocked) begin
        wr_held_q      <= ((wr_want_line == wr_held_line_q) && (wr_held_q != 3'd7)) ?
            wr_held_q + 3'd1 : 3'd1;
        wr_held_line_q <= wr_want_line;
      end else begin
        wr_held_q <= 3'd0;
      end
      if (fill_blocked) begin
        fill_held_q      <= ((fill_want_line == fill_held_line_q) && (fill_held_q != 3'd7)) ?
            fill_held_q + 3'd1 : 3'd1;
        fill_held_line_q <= fill_want_line;
      end else begin
        fill_held_q <= 3'd0;
      end
    end
  end

  wire other_write = (bank_wr_en[0] && !engine[bank0_line]) ||
      (bank_wr_en[1] && !engine[bank1_line]);

  always @(*) begin
    if (!first_q && rst_n) begin
      c_victim_other_direct : cover (act_valid && wr_valid_q && u_data.write_direct);
      c_victim_other_fill : cover (act_valid && fill_writes);
      c_victim_other_both : cover (act_valid && wait_valid && other_write);
      c_victim_wr_held :
      cover (wr_accept && (wr_held_q >= 3'd3) && (wr_want_line == wr_held_line_q));
      c_victim_fill_held :
      cover (fill_issue && (fill_held_q >= 3'd3) && (fill_want_line == fill_held_line_q));
      c_victim_wait_held :
      cover (wr_blocked && wait_valid && (wr_want_line == wait_line) && (act_line != wait_line));
    end
  end

endmodule
