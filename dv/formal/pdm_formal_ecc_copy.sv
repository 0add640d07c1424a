// =============================================================================
// pdm_formal_ecc_copy.sv : ECC victim copy order and line hold proof
// =============================================================================

module pdm_formal_ecc_copy (
    input wire         clk,
    input wire         rst_n,
    input wire         fill_valid,
    input wire [  3:0] fill_line,
    input wire [  1:0] fill_beat,
    input wire [127:0] fill_data,
    input wire [  1:0] fill_write,
    input wire         wr_valid,
    input wire [  3:0] wr_line,
    input wire [  2:0] wr_sector,
    input wire [ 63:0] wr_bytes,
    input wire         rd_valid,
    input wire [  3:0] rd_line,
    input wire [  2:0] rd_sector,
    input wire         copy_start,
    input wire [  3:0] copy_line,
    input wire [  7:0] copy_sectors,
    input wire [  2:0] copy_merge
);

  localparam integer SEQ_W = 5;

  // Proven at 16 lines, a quarter of the cache
  localparam integer LINES = 16;
  localparam integer LINE_W = 4;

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
  // Every copy carries the next sequence number as its entry, so the done
  // names show order, loss and repeats. Fewer than four copies are ever in
  // flight, so five bits cannot wrap between a start and its done.
  reg  [SEQ_W-1:0] start_seq_q;
  wire             beat_valid;
  wire [      2:0] beat_merge;
  wire [      1:0] beat_index;
  wire [      1:0] beat_sectors;
  wire             done_valid;
  wire [SEQ_W-1:0] done_entry;
  wire [     15:0] copy_lines;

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
      .dfi_ecc_wr_valid     (wr_valid),
      .dfi_ecc_wr_line      (wr_line),
      .dfi_ecc_wr_sector    (wr_sector),
      .dfi_ecc_wr_bytes     (wr_bytes),
      .dfi_ecc_rd_valid     (rd_valid),
      .dfi_ecc_rd_line      (rd_line),
      .dfi_ecc_rd_sector    (rd_sector),
      .ecc_rd_bytes         (),
      .copy_start           (copy_start),
      .copy_line            (copy_line),
      .copy_sectors         (copy_sectors),
      .copy_merge           (copy_merge),
      .copy_entry           (start_seq_q),
      .ecc_copy_valid       (beat_valid),
      .ecc_copy_merge       (beat_merge),
      .ecc_copy_beat        (beat_index),
      .ecc_copy_data        (),
      .ecc_copy_sector_valid(beat_sectors),
      .ecc_copy_done_valid  (done_valid),
      .ecc_copy_done_entry  (done_entry),
      .ecc_col_hold         (),
      .ecc_copy_lines       (copy_lines),
      .data_queue_lines     (),
      .data_copy_pending    (),
      .data_copy_wait       (),
      .data_idle            ()
  );

  // ===========================================================================
  // Shadow copies
  // ===========================================================================
  // Fields of the last four copies by sequence number, the copy whose beats
  // come out next with its beat count, and the next copy to be done.
  reg     [      3:0] line_q                                          [0:3];
  reg     [      7:0] sectors_q                                       [0:3];
  reg     [      2:0] merge_q                                         [0:3];
  reg     [SEQ_W-1:0] emit_seq_q;
  reg     [      1:0] emit_beat_q;
  reg     [SEQ_W-1:0] done_seq_q;
  wire    [      1:0] emit_slot = emit_seq_q[1:0];
  wire                emit_last = beat_valid && (emit_beat_q == 2'd3);
  integer             s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seq_q <= {SEQ_W{1'b0}};
      emit_seq_q  <= {SEQ_W{1'b0}};
      emit_beat_q <= 2'd0;
      done_seq_q  <= {SEQ_W{1'b0}};
      for (s = 0; s < 4; s = s + 1) begin
        line_q[s]    <= 4'd0;
        sectors_q[s] <= 8'd0;
        merge_q[s]   <= 3'd0;
      end
    end else begin
      if (copy_start) begin
        start_seq_q                 <= start_seq_q + 1'b1;
        line_q[start_seq_q[1:0]]    <= copy_line;
        sectors_q[start_seq_q[1:0]] <= copy_sectors;
        merge_q[start_seq_q[1:0]]   <= copy_merge;
      end
      if (beat_valid) begin
        emit_beat_q <= emit_beat_q + 2'd1;
      end
      if (emit_last) begin
        emit_seq_q <= emit_seq_q + 1'b1;
      end
      if (done_valid) begin
        done_seq_q <= done_seq_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Interface assumptions
  // ===========================================================================
  // A write-back is admitted only while the waiting slot is free or moves up
  // in this cycle, which the bound ECC checker asserts as a_copy_no_overflow.
  wire engine_full = u_data.wait_valid_q && u_data.act_valid_q && (u_data.act_beat_q != 2'd3);

  always @(*) begin
    if (!first_q) begin
      assume (!(copy_start && engine_full));
    end
  end

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================
  // The two engine slots and the beat and done registers hold the shadow's
  // copies in order.
  wire [SEQ_W-1:0] in_flight = start_seq_q - done_seq_q;
  wire [SEQ_W-1:0] act_entry = u_data.act_entry_q;
  wire [SEQ_W-1:0] wait_entry = u_data.wait_entry_q;
  wire [      1:0] act_beat = u_data.act_beat_q;
  wire             act_valid = u_data.act_valid_q;
  wire             wait_valid = u_data.wait_valid_q;
  wire [SEQ_W-1:0] read_seq = emit_seq_q + {{(SEQ_W - 1) {1'b0}}, emit_last};
  wire [      1:0] read_beat = beat_valid ? emit_beat_q + 2'd1 : emit_beat_q;

  always @(*) begin
    if (!first_q && rst_n) begin
      a_copy_in_flight : assert (in_flight <= 5'd3);
      a_copy_emit_order : assert ((emit_seq_q - done_seq_q) <= 5'd1);
      a_copy_emit_started : assert ((start_seq_q - emit_seq_q) <= 5'd2 + {4'd0, emit_last});
      a_copy_wait_behind : assert (!wait_valid || act_valid);
      a_copy_done_due : assert ((emit_seq_q != done_seq_q) == done_valid);
      a_copy_done_register : assert (!emit_last || (u_data.ecc_copy_done_entry == emit_seq_q));
      if (act_valid) begin
        a_copy_act_entry : assert (act_entry == read_seq);
        a_copy_act_beat : assert (act_beat == read_beat);
        a_copy_act_line : assert (u_data.act_line_q == line_q[act_entry[1:0]]);
        a_copy_act_sectors : assert (u_data.act_sectors_q == sectors_q[act_entry[1:0]]);
        a_copy_act_merge : assert (u_data.act_merge_q == merge_q[act_entry[1:0]]);
      end
      if (wait_valid) begin
        a_copy_wait_entry : assert (wait_entry == act_entry + 1'b1);
        a_copy_wait_last : assert (start_seq_q == wait_entry + 1'b1);
        a_copy_wait_line : assert (u_data.wait_line_q == line_q[wait_entry[1:0]]);
        a_copy_wait_sectors : assert (u_data.wait_sectors_q == sectors_q[wait_entry[1:0]]);
        a_copy_wait_merge : assert (u_data.wait_merge_q == merge_q[wait_entry[1:0]]);
      end
      if (act_valid && !wait_valid) begin
        a_copy_act_last : assert (start_seq_q == act_entry + 1'b1);
      end
      if (!act_valid) begin
        a_copy_idle_read : assert ((start_seq_q == read_seq) && (read_beat == 2'd0));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Beats come out in start order, four per copy, with the copy's merge line
  // and sectors, and each copy is done once, after its last beat.
  always @(*) begin
    if (!first_q && rst_n) begin
      if (beat_valid) begin
        a_copy_beat_started : assert (emit_seq_q != start_seq_q);
        a_copy_beat_index : assert (beat_index == emit_beat_q);
        a_copy_beat_merge : assert (beat_merge == merge_q[emit_slot]);
        a_copy_beat_sectors : assert (beat_sectors == sectors_q[emit_slot][{emit_beat_q, 1'b0}+:2]);
      end
      if (done_valid) begin
        a_copy_done_entry : assert (done_entry == done_seq_q);
        a_copy_done_after_beats : assert (done_seq_q != emit_seq_q);
      end
    end
  end

  // The line of a copy is held from the cycle after its start until its last
  // beat has been read from the banks.
  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_hold
      wire [SEQ_W-1:0] seq = read_seq + c[SEQ_W-1:0];
      wire             reading = ((start_seq_q - read_seq) > c[SEQ_W-1:0]);

      always @(*) begin
        if (!first_q && rst_n && reading) begin
          a_copy_line_held : assert (copy_lines[line_q[seq[1:0]]]);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Reach
  // ===========================================================================
  always @(*) begin
    if (!first_q && rst_n) begin
      c_copy_three : cover (in_flight == 5'd3);
      c_copy_start_at_last : cover (copy_start && u_data.wait_valid_q && (act_beat == 2'd3));
      c_copy_fifth_done : cover (done_valid && (done_seq_q == 5'd4));
    end
  end

endmodule
