// =============================================================================
// pdm_formal_ecc_queue.sv : ECC sector-write queue room and forwarding
// =============================================================================

module pdm_formal_ecc_queue (
    input wire         clk,
    input wire         rst_n,
    input wire         fill_valid,
    input wire [  3:0] fill_line,
    input wire [  1:0] fill_beat,
    input wire [127:0] fill_data,
    input wire [  1:0] fill_write,
    input wire         wr_want,
    input wire [  3:0] wr_want_line,
    input wire [  2:0] wr_want_sector,
    input wire [ 63:0] wr_want_bytes,
    input wire         rd_valid,
    input wire [  3:0] rd_line,
    input wire [  2:0] rd_sector,
    input wire [  3:0] watch_line,
    input wire [  2:0] watch_sector
);

  localparam integer QUEUE = 4;

  // Proven at 16 lines, a quarter of the cache
  localparam integer LINES = 16;
  localparam integer LINE_W = 4;

  // The hold rises at QUEUE - 1 entries, a WR accepted in the cycle before it
  // took effect adds one more, and it falls at QUEUE - 2 entries.
  localparam integer HOLD_DRAINS = QUEUE - (QUEUE - 2);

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
  // DFI stage
  // ===========================================================================
  // A WR is accepted only without the hold and reaches the unit one cycle
  // later, as in pdm_dfi.
  wire        wr_hold;
  wire        wr_accept = wr_want && !wr_hold;
  reg         wr_valid_q;
  reg  [ 3:0] wr_line_q;
  reg  [ 2:0] wr_sector_q;
  reg  [63:0] wr_bytes_q;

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
  wire [63:0] rd_bytes;

  pdm_ecc_data #(
      .LINES (LINES),
      .LINE_W(LINE_W)
  ) u_data (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dfi_fill_valid       (fill_valid),
      .dfi_fill_line        (fill_line),
      .dfi_fill_beat        (fill_beat),
      .dfi_fill_data        (fill_data),
      .tags_fill_write      (fill_write),
      .dfi_ecc_wr_valid     (wr_valid_q),
      .dfi_ecc_wr_line      (wr_line_q),
      .dfi_ecc_wr_sector    (wr_sector_q),
      .dfi_ecc_wr_bytes     (wr_bytes_q),
      .dfi_ecc_rd_valid     (rd_valid),
      .dfi_ecc_rd_line      (rd_line),
      .dfi_ecc_rd_sector    (rd_sector),
      .ecc_rd_bytes         (rd_bytes),
      .copy_start           (1'b0),
      .copy_line            (4'd0),
      .copy_sectors         (8'd0),
      .copy_merge           (3'd0),
      .copy_entry           (5'd0),
      .ecc_copy_valid       (),
      .ecc_copy_merge       (),
      .ecc_copy_beat        (),
      .ecc_copy_data        (),
      .ecc_copy_sector_valid(),
      .ecc_copy_done_valid  (),
      .ecc_copy_done_entry  (),
      .ecc_col_hold         (),
      .ecc_wr_hold          (wr_hold),
      .ecc_copy_lines       (),
      .data_queue_lines     (),
      .data_copy_pending    (),
      .data_copy_wait       (),
      .data_idle            ()
  );

  // ===========================================================================
  // Watched word
  // ===========================================================================
  // One sector, fixed for the whole trace, with the last value written to it
  // by a sector write or a fill beat. A sector write is newer than a fill beat
  // of the same cycle, because the fill's data was read before the WR issued.
  reg [3:0] watch_line_q;
  reg [2:0] watch_sector_q;
  reg known_q;
  reg [63:0] shadow_q;
  wire watch_bank = watch_sector[0];
  wire [5:0] watch_addr = {watch_line, watch_sector[2:1]};
  wire        fill_hits = fill_valid && fill_write[watch_bank] && (fill_line == watch_line) &&
      (fill_beat == watch_sector[2:1]);
  wire wr_hits = wr_valid_q && (wr_line_q == watch_line) && (wr_sector_q == watch_sector);
  wire [63:0] fill_word = fill_data[64*watch_bank+:64];
  wire rd_hits = rd_valid && (rd_line == watch_line) && (rd_sector == watch_sector);
  reg rd_check_q;
  reg [63:0] rd_expect_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_line_q   <= 4'd0;
      watch_sector_q <= 3'd0;
      known_q        <= 1'b0;
      shadow_q       <= 64'd0;
      rd_check_q     <= 1'b0;
      rd_expect_q    <= 64'd0;
    end else begin
      watch_line_q   <= watch_line;
      watch_sector_q <= watch_sector;
      if (wr_hits) begin
        known_q  <= 1'b1;
        shadow_q <= wr_bytes_q;
      end else if (fill_hits) begin
        known_q  <= 1'b1;
        shadow_q <= fill_word;
      end
      rd_check_q  <= rd_hits && known_q && !wr_hits && !fill_hits;
      rd_expect_q <= shadow_q;
    end
  end

  // Queue entries of the watched word, the youngest last
  reg     [QUEUE-1:0] watch_match;
  reg                 watch_queued;
  reg     [     63:0] watch_youngest;
  integer             q;

  always @(*) begin
    watch_queued   = 1'b0;
    watch_youngest = 64'd0;
    for (q = 0; q < QUEUE; q = q + 1) begin
      watch_match[q] = u_data.queue_valid_q[q] &&
          (u_data.queue_line_q[4*q+:4] == watch_line) &&
          (u_data.queue_sector_q[3*q+:3] == watch_sector);
      if (watch_match[q]) begin
        watch_queued   = 1'b1;
        watch_youngest = u_data.queue_bytes_q[64*q+:64];
      end
    end
  end

  wire [63:0] ram_word = watch_bank ?
      u_data.g_bank[1].u_bank.g_macro.g_row[0].g_col[0].g_64.u_tile.model_array[watch_addr] :
      u_data.g_bank[0].u_bank.g_macro.g_row[0].g_col[0].g_64.u_tile.model_array[watch_addr];

  // ===========================================================================
  // Interface assumptions
  // ===========================================================================
  // The watch is fixed. A fill beat writes only sectors that are invalid at
  // the start of its cycle, and a sector write makes its sector valid, so no
  // fill beat writes a sector whose write still waits in the queue.
  always @(*) begin
    if (!first_q) begin
      assume ((watch_line == watch_line_q) && (watch_sector == watch_sector_q));
      assume (!(fill_hits && watch_queued));
    end
  end

  // ===========================================================================
  // Hold length
  // ===========================================================================
  // Cycles of the present hold before this one, and those of them in which the
  // queue could drain because no fill beat wrote the bank of its head
  wire [QUEUE-1:0] queue_valid = u_data.queue_valid_q;
  wire head_blocked = fill_valid && fill_write[u_data.queue_sector_q[0]];
  reg hold_last_q;
  reg [1:0] hold_open_q;
  reg [4:0] hold_cycles_q;
  reg [4:0] hold_blocked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_last_q    <= 1'b0;
      hold_open_q    <= 2'd0;
      hold_cycles_q  <= 5'd0;
      hold_blocked_q <= 5'd0;
    end else begin
      hold_last_q <= wr_hold;
      if (!wr_hold) begin
        hold_open_q    <= 2'd0;
        hold_cycles_q  <= 5'd0;
        hold_blocked_q <= 5'd0;
      end else begin
        if (!head_blocked && (hold_open_q != 2'd3)) hold_open_q <= hold_open_q + 2'd1;
        if (hold_cycles_q != 5'd31) hold_cycles_q <= hold_cycles_q + 5'd1;
        if (head_blocked && (hold_blocked_q != 5'd31)) hold_blocked_q <= hold_blocked_q + 5'd1;
      end
    end
  end

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================

  always @(*) begin
    if (!first_q && rst_n) begin
      a_queue_no_copy : assert (!u_data.act_valid_q && !u_data.wait_valid_q);
      a_queue_hold_level : assert (wr_hold == queue_valid[QUEUE-2]);
      a_queue_watch_known : assert (!watch_queued || known_q);
      a_queue_watch_youngest : assert (!watch_queued || (watch_youngest == shadow_q));
      a_queue_watch_ram : assert (!known_q || watch_queued || (ram_word == shadow_q));
      a_queue_write_unheld : assert (!wr_valid_q || !hold_last_q);
      a_queue_rise_room : assert (!wr_hold || hold_last_q || !queue_valid[QUEUE-1]);
      a_queue_drained_room : assert (!wr_hold || (hold_open_q == 2'd0) || !queue_valid[QUEUE-1]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // No sector write is dropped, the hold ends after two cycles without a fill
  // write and lasts at most HOLD_DRAINS cycles more than the fill beats on the
  // bank of the queue head within it, and a read of the watched word returns
  // its last value.
  reg [1:0] quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 2'b00;
    end else begin
      quiet_q <= {quiet_q[0], !(fill_valid && (fill_write != 2'b00))};
    end
  end

  always @(*) begin
    if (!first_q && rst_n) begin
      a_queue_no_overflow :
      assert (!(u_data.write_enqueue && (&queue_valid) && !u_data.head_drain));
      a_queue_packed : assert (((queue_valid + 1'b1) & queue_valid) == {QUEUE{1'b0}});
      a_queue_hold_bound : assert (!(&quiet_q) || !wr_hold);
      a_queue_hold_length : assert (!wr_hold || (hold_open_q < HOLD_DRAINS));
      a_queue_forward : assert (!rd_check_q || (rd_bytes == rd_expect_q));
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  always @(*) begin
    if (!first_q && rst_n) begin
      c_queue_full : cover (&queue_valid);
      c_queue_held_write : cover (wr_want && wr_hold && (&queue_valid));
      c_queue_forward_youngest :
      cover (rd_hits && known_q && watch_match[QUEUE-1] && watch_match[0]);
      c_queue_ram_read : cover (rd_check_q && !u_data.rd_forward_s1);
      c_queue_hold_longest :
      cover (hold_last_q && !wr_hold && (hold_blocked_q >= 5'd4) &&
             (hold_cycles_q == hold_blocked_q + HOLD_DRAINS));
    end
  end

endmodule
