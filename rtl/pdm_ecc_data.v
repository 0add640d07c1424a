// =============================================================================
// pdm_ecc_data.v : ECC cache banks, sector-write queue and copy
// =============================================================================

module pdm_ecc_data #(
    parameter integer LINES  = 64,
    parameter integer LINE_W = 6
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              dfi_fill_valid,
    input  wire [LINE_W-1:0] dfi_fill_line,
    input  wire [       1:0] dfi_fill_beat,
    input  wire [     127:0] dfi_fill_data,
    input  wire [       1:0] tags_fill_write,
    input  wire              dfi_ecc_wr_valid,
    input  wire [LINE_W-1:0] dfi_ecc_wr_line,
    input  wire [       2:0] dfi_ecc_wr_sector,
    input  wire [      63:0] dfi_ecc_wr_bytes,
    input  wire              dfi_ecc_rd_valid,
    input  wire [LINE_W-1:0] dfi_ecc_rd_line,
    input  wire [       2:0] dfi_ecc_rd_sector,
    output wire [      63:0] ecc_rd_bytes,
    input  wire              copy_start,
    input  wire [LINE_W-1:0] copy_line,
    input  wire [       7:0] copy_sectors,
    input  wire [       2:0] copy_merge,
    input  wire [       4:0] copy_entry,
    output reg               ecc_copy_valid,
    output reg  [       2:0] ecc_copy_merge,
    output reg  [       1:0] ecc_copy_beat,
    output wire [     127:0] ecc_copy_data,
    output reg  [       1:0] ecc_copy_sector_valid,
    output reg               ecc_copy_done_valid,
    output reg  [       4:0] ecc_copy_done_entry,
    output wire              ecc_col_hold,
    output wire              ecc_wr_hold,
    output reg  [ LINES-1:0] ecc_copy_lines,
    output wire [ LINES-1:0] data_queue_lines,
    output wire              data_copy_pending,
    output wire              data_copy_wait,
    output wire              data_idle
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SECTORS = PDM_SECTORS;
  localparam integer SECTOR_W = PDM_SECTOR_W;
  localparam integer BYTES_W = PDM_LINE_CHECK_W;
  localparam integer ENTRY_W = PDM_ENTRY_W;
  localparam integer MERGE_W = PDM_MERGE_W;
  localparam integer BANK_AW = LINE_W + 2;
  localparam integer BANK_DEPTH = LINES * 4;
  localparam integer QUEUE = PDM_ECC_QUEUE;

  // ===========================================================================
  // Copy engine
  // ===========================================================================

  reg                act_valid_q;
  reg  [        1:0] act_beat_q;
  reg  [ LINE_W-1:0] act_line_q;
  reg  [SECTORS-1:0] act_sectors_q;
  reg  [MERGE_W-1:0] act_merge_q;
  reg  [ENTRY_W-1:0] act_entry_q;
  reg                wait_valid_q;
  reg  [ LINE_W-1:0] wait_line_q;
  reg  [SECTORS-1:0] wait_sectors_q;
  reg  [MERGE_W-1:0] wait_merge_q;
  reg  [ENTRY_W-1:0] wait_entry_q;
  wire               act_last;
  wire               act_stays;
  wire               act_valid_d;
  wire               wait_valid_d;
  wire [ LINE_W-1:0] act_line_d;
  wire [ LINE_W-1:0] wait_line_d;
  wire [  LINES-1:0] copy_lines_d;

  assign act_last = act_valid_q && (act_beat_q == 2'd3);
  assign act_stays = act_valid_q && !act_last;
  assign act_valid_d = act_stays || wait_valid_q || copy_start;
  assign wait_valid_d = act_stays ? (wait_valid_q || copy_start) : (wait_valid_q && copy_start);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_q    <= 1'b0;
      act_beat_q     <= 2'd0;
      act_line_q     <= {LINE_W{1'b0}};
      act_sectors_q  <= {SECTORS{1'b0}};
      act_merge_q    <= {MERGE_W{1'b0}};
      act_entry_q    <= {ENTRY_W{1'b0}};
      wait_valid_q   <= 1'b0;
      wait_line_q    <= {LINE_W{1'b0}};
      wait_sectors_q <= {SECTORS{1'b0}};
      wait_merge_q   <= {MERGE_W{1'b0}};
      wait_entry_q   <= {ENTRY_W{1'b0}};
    end else begin
      act_valid_q  <= act_valid_d;
      wait_valid_q <= wait_valid_d;

      // Active copy
      if (act_stays) begin
        act_beat_q <= act_beat_q + 2'd1;
      end else if (wait_valid_q) begin
        act_beat_q    <= 2'd0;
        act_line_q    <= wait_line_q;
        act_sectors_q <= wait_sectors_q;
        act_merge_q   <= wait_merge_q;
        act_entry_q   <= wait_entry_q;
      end else if (copy_start) begin
        act_beat_q    <= 2'd0;
        act_line_q    <= copy_line;
        act_sectors_q <= copy_sectors;
        act_merge_q   <= copy_merge;
        act_entry_q   <= copy_entry;
      end

      // Waiting copy
      if (copy_start && (act_stays || wait_valid_q)) begin
        wait_line_q    <= copy_line;
        wait_sectors_q <= copy_sectors;
        wait_merge_q   <= copy_merge;
        wait_entry_q   <= copy_entry;
      end
    end
  end

  // The hold covers every cycle in which a copy reads the banks
  assign ecc_col_hold = act_valid_q;

  // Lines of both copies, registered for the WR withdrawal
  assign act_line_d = act_stays ? act_line_q : wait_valid_q ? wait_line_q : copy_line;
  assign wait_line_d = (copy_start && (act_stays || wait_valid_q)) ? copy_line : wait_line_q;
  assign copy_lines_d = ({LINES{act_valid_d}} & ({{(LINES - 1) {1'b0}}, 1'b1} << act_line_d)) |
      ({LINES{wait_valid_d}} & ({{(LINES - 1) {1'b0}}, 1'b1} << wait_line_d));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_copy_lines <= {LINES{1'b0}};
    end else begin
      ecc_copy_lines <= copy_lines_d;
    end
  end
  assign data_copy_pending = act_valid_d;
  assign data_copy_wait = wait_valid_q;

  // ===========================================================================
  // Sector-write queue
  // ===========================================================================

  reg     [         QUEUE-1:0] queue_valid_q;
  reg     [  LINE_W*QUEUE-1:0] queue_line_q;
  reg     [SECTOR_W*QUEUE-1:0] queue_sector_q;
  reg     [ BYTES_W*QUEUE-1:0] queue_bytes_q;
  reg                          wr_hold_q;
  wire    [               1:0] fill_write;
  reg     [               1:0] queue_bank_busy;
  wire                         head_bank;
  wire                         write_bank;
  wire                         write_direct;
  wire                         write_enqueue;
  wire                         head_drain;
  reg     [         QUEUE-1:0] queue_valid_d;
  reg     [  LINE_W*QUEUE-1:0] queue_line_d;
  reg     [SECTOR_W*QUEUE-1:0] queue_sector_d;
  reg     [ BYTES_W*QUEUE-1:0] queue_bytes_d;
  reg     [         QUEUE-1:0] queue_push;
  reg     [         LINES-1:0] queue_lines_d;
  integer                      j;
  integer                      k;
  integer                      q;

  assign fill_write = tags_fill_write & {2{dfi_fill_valid}};
  assign head_bank  = queue_sector_q[0];
  assign write_bank = dfi_ecc_wr_sector[0];

  always @(*) begin
    queue_bank_busy = 2'b00;
    for (k = 0; k < QUEUE; k = k + 1) begin
      if (queue_valid_q[k]) begin
        queue_bank_busy[queue_sector_q[SECTOR_W*k]] = 1'b1;
      end
    end
  end

  // A sector write that meets a fill beat on its bank, or an older queued
  // write to that bank, waits so the bank sees its writes in order.
  assign write_direct = dfi_ecc_wr_valid && !fill_write[write_bank] && !queue_bank_busy[write_bank];
  assign write_enqueue = dfi_ecc_wr_valid && !write_direct;
  assign head_drain = queue_valid_q[0] && !fill_write[head_bank];

  always @(*) begin
    queue_valid_d  = queue_valid_q;
    queue_line_d   = queue_line_q;
    queue_sector_d = queue_sector_q;
    queue_bytes_d  = queue_bytes_q;

    // Pop the head
    if (head_drain) begin
      queue_valid_d  = queue_valid_q >> 1;
      queue_line_d   = queue_line_q >> LINE_W;
      queue_sector_d = queue_sector_q >> SECTOR_W;
      queue_bytes_d  = queue_bytes_q >> BYTES_W;
    end

    // Push at the first free slot
    queue_push[0] = write_enqueue && !queue_valid_d[0];
    for (j = 1; j < QUEUE; j = j + 1) begin
      queue_push[j] = write_enqueue && !queue_valid_d[j] && queue_valid_d[j-1];
    end
    for (j = 0; j < QUEUE; j = j + 1) begin
      if (queue_push[j]) begin
        queue_valid_d[j]                     = 1'b1;
        queue_line_d[LINE_W*j+:LINE_W]       = dfi_ecc_wr_line;
        queue_sector_d[SECTOR_W*j+:SECTOR_W] = dfi_ecc_wr_sector;
        queue_bytes_d[BYTES_W*j+:BYTES_W]    = dfi_ecc_wr_bytes;
      end
    end

    // Lines with a queued write after this cycle
    queue_lines_d = {LINES{1'b0}};
    for (j = 0; j < QUEUE; j = j + 1) begin
      if (queue_valid_d[j]) begin
        queue_lines_d[queue_line_d[LINE_W*j+:LINE_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q  <= {QUEUE{1'b0}};
      queue_line_q   <= {(LINE_W * QUEUE) {1'b0}};
      queue_sector_q <= {(SECTOR_W * QUEUE) {1'b0}};
      queue_bytes_q  <= {(BYTES_W * QUEUE) {1'b0}};
      wr_hold_q      <= 1'b0;
    end else begin
      queue_valid_q  <= queue_valid_d;
      queue_line_q   <= queue_line_d;
      queue_sector_q <= queue_sector_d;
      queue_bytes_q  <= queue_bytes_d;
      wr_hold_q      <= queue_valid_d[QUEUE-2];
    end
  end

  // A WR accepted in a cycle writes its sector in the next one. The hold is
  // raised while at most one slot is free, so the sector write of a WR
  // accepted in the cycle before the hold took effect still finds room.
  assign ecc_wr_hold = wr_hold_q;
  assign data_queue_lines = queue_lines_d;

  // ===========================================================================
  // Bank ports
  // ===========================================================================

  wire [  BANK_AW-1:0] bank_wr_addr  [0:1];
  wire [  BYTES_W-1:0] bank_wr_data  [0:1];
  wire [          1:0] bank_wr_en;
  wire [  BANK_AW-1:0] bank_rd_addr  [0:1];
  wire [          1:0] bank_rd_want;
  wire [          1:0] bank_bypass;
  wire [  BYTES_W-1:0] bank_ram_data [0:1];
  wire [  BYTES_W-1:0] bank_out      [0:1];
  reg  [          1:0] bypass_q;
  reg  [BYTES_W*2-1:0] bypass_data_q;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire direct_here;
      wire drain_here;

      assign direct_here = write_direct && (write_bank == b);
      assign drain_here = head_drain && (head_bank == b);

      // Write port, fill beat first
      assign bank_wr_en[b] = fill_write[b] || direct_here || drain_here;
      assign bank_wr_addr[b] = fill_write[b] ? {dfi_fill_line, dfi_fill_beat} :
          direct_here ? {dfi_ecc_wr_line, dfi_ecc_wr_sector[2:1]} :
          {queue_line_q[0+:LINE_W], queue_sector_q[2:1]};
      assign bank_wr_data[b] = fill_write[b] ? dfi_fill_data[BYTES_W*b+:BYTES_W] :
          direct_here ? dfi_ecc_wr_bytes : queue_bytes_q[0+:BYTES_W];

      // Read port, copy first
      assign bank_rd_want[b] = act_valid_q || (dfi_ecc_rd_valid && (dfi_ecc_rd_sector[0] == b));
      assign bank_rd_addr[b] = act_valid_q ? {act_line_q, act_beat_q} :
          {dfi_ecc_rd_line, dfi_ecc_rd_sector[2:1]};

      // A read of the word being written takes the write data instead, because
      // the RAM returns an undefined word in that case.
      assign bank_bypass[b] = bank_rd_want[b] && bank_wr_en[b] &&
          (bank_rd_addr[b] == bank_wr_addr[b]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bypass_q[b]                       <= 1'b0;
          bypass_data_q[BYTES_W*b+:BYTES_W] <= {BYTES_W{1'b0}};
        end else if (bank_rd_want[b]) begin
          bypass_q[b] <= bank_bypass[b];
          if (bank_bypass[b]) begin
            bypass_data_q[BYTES_W*b+:BYTES_W] <= bank_wr_data[b];
          end
        end
      end

      pdm_ram_1r1w #(
          .WIDTH (BYTES_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_AW)
      ) u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (bank_wr_en[b]),
          .wr_addr(bank_wr_addr[b]),
          .wr_data(bank_wr_data[b]),
          .rd_en  (bank_rd_want[b] && !bank_bypass[b]),
          .rd_addr(bank_rd_addr[b]),
          .rd_data(bank_ram_data[b])
      );

      assign bank_out[b] = bypass_q[b] ? bypass_data_q[BYTES_W*b+:BYTES_W] : bank_ram_data[b];
    end
  endgenerate

  // ===========================================================================
  // Capture read with queue forwarding
  // ===========================================================================

  reg               rd_bank_s1;
  reg               rd_forward_s1;
  reg [BYTES_W-1:0] rd_forward_data_s1;
  reg [  QUEUE-1:0] queue_match;
  reg               forward_hit;
  reg [BYTES_W-1:0] forward_data;

  // The youngest matching entry wins
  always @(*) begin
    forward_hit  = 1'b0;
    forward_data = {BYTES_W{1'b0}};
    for (q = 0; q < QUEUE; q = q + 1) begin
      queue_match[q] = queue_valid_q[q] &&
          (queue_line_q[LINE_W*q+:LINE_W] == dfi_ecc_rd_line) &&
          (queue_sector_q[SECTOR_W*q+:SECTOR_W] == dfi_ecc_rd_sector);
      if (queue_match[q]) begin
        forward_hit  = 1'b1;
        forward_data = queue_bytes_q[BYTES_W*q+:BYTES_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_s1         <= 1'b0;
      rd_forward_s1      <= 1'b0;
      rd_forward_data_s1 <= {BYTES_W{1'b0}};
    end else if (dfi_ecc_rd_valid) begin
      rd_bank_s1    <= dfi_ecc_rd_sector[0];
      rd_forward_s1 <= forward_hit;
      if (forward_hit) begin
        rd_forward_data_s1 <= forward_data;
      end
    end
  end

  assign ecc_rd_bytes = rd_forward_s1 ? rd_forward_data_s1 : bank_out[rd_bank_s1];

  // ===========================================================================
  // Copy beats and completion
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_copy_valid        <= 1'b0;
      ecc_copy_merge        <= {MERGE_W{1'b0}};
      ecc_copy_beat         <= 2'd0;
      ecc_copy_sector_valid <= 2'b00;
      ecc_copy_done_valid   <= 1'b0;
      ecc_copy_done_entry   <= {ENTRY_W{1'b0}};
    end else begin
      ecc_copy_valid      <= act_valid_q;
      ecc_copy_done_valid <= ecc_copy_valid && (ecc_copy_beat == 2'd3);
      if (act_valid_q) begin
        ecc_copy_merge        <= act_merge_q;
        ecc_copy_beat         <= act_beat_q;
        ecc_copy_sector_valid <= act_sectors_q[{act_beat_q, 1'b0}+:2];
      end
      if (act_last) begin
        ecc_copy_done_entry <= act_entry_q;
      end
    end
  end

  assign ecc_copy_data = {bank_out[1], bank_out[0]};

  assign data_idle = !queue_valid_q[0] && !act_valid_q && !wait_valid_q && !ecc_copy_valid &&
      !ecc_copy_done_valid;

endmodule
