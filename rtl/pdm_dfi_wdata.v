// =============================================================================
// pdm_dfi_wdata.v : write data RAM, byte merge and WL timing
// =============================================================================

module pdm_dfi_wdata #(
    parameter integer ENTRIES = 32,
    parameter integer INDEX_W = $clog2(ENTRIES),
    parameter integer MERGE_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               fsw_tim_load,
    input  wire [        7:0] cfg_wl,
    input  wire               sched_adm_valid,
    input  wire [INDEX_W-1:0] sched_adm_entry,
    input  wire               arb_beat_valid,
    input  wire [        1:0] arb_beat_index,
    input  wire [      127:0] arb_beat_data,
    input  wire [       15:0] arb_beat_strb,
    input  wire               dfi_wr_acc_valid,
    input  wire [INDEX_W-1:0] dfi_wr_acc_entry,
    input  wire               dfi_wr_acc_rmw,
    input  wire               dfi_wr_acc_wb,
    input  wire [MERGE_W-1:0] dfi_wr_acc_merge,
    input  wire               dfi_wr_acc_fifo,
    input  wire [        7:0] dfi_wr_acc_seed,
    output wire               merge_rd_valid,
    output wire [MERGE_W-1:0] merge_rd_line,
    output wire [        1:0] merge_rd_beat,
    input  wire [      127:0] merge_rd_data,
    output wire               dfi_wr_done_valid,
    output wire [INDEX_W-1:0] dfi_wr_done_entry,
    output wire               dfi_wdata_busy,
    output wire               phy_wr_valid,
    output wire [      127:0] phy_wr_data
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer SLOT_W = INDEX_W + PDM_BEAT_W;
  localparam integer SLOTS = ENTRIES * PDM_BEATS;
  localparam integer TIME_W = PDM_TIM_W;
  localparam integer BYTE_W = 8;

  // Every pending WR holds its own scheduler entry until its last beat is read,
  // so the queue can never hold more WRs than there are entries. WR_FIFO holds
  // none, but it comes only with traffic stopped and tCCD apart, so far fewer
  // than ENTRIES of them can wait.
  localparam integer PEND_DEPTH = ENTRIES;
  localparam integer PEND_AW = INDEX_W;
  localparam integer SEED_W = PDM_MRV_W;
  localparam integer WORD_W = 16;
  localparam integer BEAT_WORDS = PDM_DATA_W / WORD_W;
  localparam integer PEND_W = TIME_W + INDEX_W + 2 + MERGE_W + 1 + SEED_W;

  localparam [TIME_W-1:0] WL_MIN = 8'd2;
  localparam integer BEAT_LAST_INT = PDM_BEATS - 1;
  localparam [PDM_BEAT_W-1:0] BEAT_LAST = BEAT_LAST_INT[PDM_BEAT_W-1:0];
  localparam [PDM_BEAT_W-1:0] BEAT_ONE = {{(PDM_BEAT_W - 1) {1'b0}}, 1'b1};
  localparam [TIME_W-1:0] TIME_ONE = {{(TIME_W - 1) {1'b0}}, 1'b1};

  // ===========================================================================
  // FIFO pattern
  // ===========================================================================
  function automatic [WORD_W-1:0] f_fifo_step;
    input [WORD_W-1:0] word;
    begin
      f_fifo_step = (word >> 1) ^ (word[0] ? PDM_FIFO_LFSR_TAPS : {WORD_W{1'b0}});
    end
  endfunction

  // First word of the next beat
  function automatic [WORD_W-1:0] f_fifo_next_beat;
    input [WORD_W-1:0] word;
    integer step;
    begin
      f_fifo_next_beat = word;
      for (step = 0; step < BEAT_WORDS; step = step + 1) begin
        f_fifo_next_beat = f_fifo_step(f_fifo_next_beat);
      end
    end
  endfunction

  function automatic [PDM_DATA_W-1:0] f_fifo_beat;
    input [WORD_W-1:0] word;
    reg [WORD_W-1:0] next;
    integer index;
    begin
      next = word;
      for (index = 0; index < BEAT_WORDS; index = index + 1) begin
        f_fifo_beat[index*WORD_W+:WORD_W] = next;
        next = f_fifo_step(next);
      end
    end
  endfunction

  // ===========================================================================
  // Data and strobe RAM writes
  // ===========================================================================
  reg  [INDEX_W-1:0] adm_entry_q;
  wire [INDEX_W-1:0] adm_entry;
  wire [ SLOT_W-1:0] ram_wr_slot;

  // Beat 0 arrives with the admission, so its entry is taken straight from
  // the scheduler and held for beats 1 to 3.
  assign adm_entry   = (arb_beat_index == {PDM_BEAT_W{1'b0}}) ? sched_adm_entry : adm_entry_q;
  assign ram_wr_slot = {adm_entry, arb_beat_index};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_entry_q <= {INDEX_W{1'b0}};
    end else if (arb_beat_valid && (arb_beat_index == {PDM_BEAT_W{1'b0}})) begin
      adm_entry_q <= sched_adm_entry;
    end
  end

  // Read admissions take an entry without beats and need no action here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              wdata_unused_adm_valid = sched_adm_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // WL copy and time base
  // ===========================================================================
  reg  [TIME_W-1:0] wl_m2_q;
  reg               wl_two_q;
  reg  [TIME_W-1:0] time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_m2_q  <= {TIME_W{1'b0}};
      wl_two_q <= 1'b1;
    end else if (fsw_tim_load) begin
      wl_m2_q  <= (cfg_wl > WL_MIN) ? cfg_wl - WL_MIN : {TIME_W{1'b0}};
      wl_two_q <= (cfg_wl <= WL_MIN);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= {TIME_W{1'b0}};
    end else begin
      time_q <= time_q + TIME_ONE;
    end
  end

  // ===========================================================================
  // Accepted WR, stage 1
  // ===========================================================================
  reg               wr_valid_s1;
  reg [INDEX_W-1:0] wr_entry_s1;
  reg               wr_rmw_s1;
  reg               wr_wb_s1;
  reg [MERGE_W-1:0] wr_merge_s1;
  reg               wr_fifo_s1;
  reg [ SEED_W-1:0] wr_seed_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1 <= 1'b0;
      wr_entry_s1 <= {INDEX_W{1'b0}};
      wr_rmw_s1   <= 1'b0;
      wr_wb_s1    <= 1'b0;
      wr_merge_s1 <= {MERGE_W{1'b0}};
      wr_fifo_s1  <= 1'b0;
      wr_seed_s1  <= {SEED_W{1'b0}};
    end else begin
      wr_valid_s1 <= dfi_wr_acc_valid;
      wr_entry_s1 <= dfi_wr_acc_entry;
      wr_rmw_s1   <= dfi_wr_acc_rmw;
      wr_wb_s1    <= dfi_wr_acc_wb;
      wr_merge_s1 <= dfi_wr_acc_merge;
      wr_fifo_s1  <= dfi_wr_acc_fifo;
      wr_seed_s1  <= dfi_wr_acc_seed;
    end
  end

  // ===========================================================================
  // Pending WR queue
  // ===========================================================================
  // Stage 1 is the PHY command cycle. Beat 0 is read from the RAM WL - 1 cycles
  // after the accept, so at stage 1 itself when WL is 2 and from the queue
  // when its time stamp comes up otherwise.
  wire [TIME_W-1:0] pend_due_s1;
  wire              pend_push;
  wire [PEND_W-1:0] pend_push_data;
  wire              pend_pop;
  wire [PEND_W-1:0] pend_head;
  wire              pend_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              pend_full;
  wire [ PEND_AW:0] pend_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pend_due_s1 = time_q + wl_m2_q;
  assign pend_push = wr_valid_s1 && !wl_two_q;
  assign pend_push_data = {
    pend_due_s1, wr_entry_s1, wr_rmw_s1, wr_wb_s1, wr_merge_s1, wr_fifo_s1, wr_seed_s1
  };

  pdm_fifo #(
      .WIDTH (PEND_W),
      .DEPTH (PEND_DEPTH),
      .ADDR_W(PEND_AW)
  ) u_pend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pend_push),
      .push_data(pend_push_data),
      .pop      (pend_pop),
      .pop_data (pend_head),
      .empty    (pend_empty),
      .full     (pend_full),
      .count    (pend_count)
  );

  wire [ TIME_W-1:0] head_due;
  wire [INDEX_W-1:0] head_entry;
  wire               head_rmw;
  wire               head_wb;
  wire [MERGE_W-1:0] head_merge;
  wire               head_fifo;
  wire [ SEED_W-1:0] head_seed;

  assign {head_due, head_entry, head_rmw, head_wb, head_merge, head_fifo, head_seed} = pend_head;
  assign pend_pop = !pend_empty && (head_due == time_q);

  // ===========================================================================
  // Burst read
  // ===========================================================================
  wire                  burst_start;
  wire [   INDEX_W-1:0] burst_start_entry;
  wire                  burst_start_rmw;
  wire                  burst_start_wb;
  wire [   MERGE_W-1:0] burst_start_merge;
  wire                  burst_start_fifo;
  wire [    WORD_W-1:0] burst_start_word;
  reg                   burst_active_q;
  reg  [PDM_BEAT_W-1:0] burst_beat_q;
  reg  [   INDEX_W-1:0] burst_entry_q;
  reg                   burst_rmw_q;
  reg                   burst_wb_q;
  reg  [   MERGE_W-1:0] burst_merge_q;
  reg                   burst_fifo_q;
  reg  [    WORD_W-1:0] burst_word_q;
  wire [    SEED_W-1:0] burst_start_seed;

  assign burst_start = (wr_valid_s1 && wl_two_q) || pend_pop;
  assign burst_start_entry = wl_two_q ? wr_entry_s1 : head_entry;
  assign burst_start_rmw = wl_two_q ? wr_rmw_s1 : head_rmw;
  assign burst_start_wb = wl_two_q ? wr_wb_s1 : head_wb;
  assign burst_start_merge = wl_two_q ? wr_merge_s1 : head_merge;
  assign burst_start_fifo = wl_two_q ? wr_fifo_s1 : head_fifo;
  assign burst_start_seed = wl_two_q ? wr_seed_s1 : head_seed;
  assign burst_start_word = {burst_start_seed, ~burst_start_seed};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_active_q <= 1'b0;
      burst_beat_q   <= {PDM_BEAT_W{1'b0}};
      burst_entry_q  <= {INDEX_W{1'b0}};
      burst_rmw_q    <= 1'b0;
      burst_wb_q     <= 1'b0;
      burst_merge_q  <= {MERGE_W{1'b0}};
      burst_fifo_q   <= 1'b0;
      burst_word_q   <= {WORD_W{1'b0}};
    end else if (burst_start) begin
      burst_active_q <= 1'b1;
      burst_beat_q   <= BEAT_ONE;
      burst_entry_q  <= burst_start_entry;
      burst_rmw_q    <= burst_start_rmw;
      burst_wb_q     <= burst_start_wb;
      burst_merge_q  <= burst_start_merge;
      burst_fifo_q   <= burst_start_fifo;
      burst_word_q   <= f_fifo_next_beat(burst_start_word);
    end else if (burst_active_q) begin
      burst_active_q <= (burst_beat_q != BEAT_LAST);
      burst_beat_q   <= burst_beat_q + BEAT_ONE;
      burst_word_q   <= f_fifo_next_beat(burst_word_q);
    end
  end

  wire                  read_valid;
  wire [   INDEX_W-1:0] read_entry;
  wire [PDM_BEAT_W-1:0] read_beat;
  wire                  read_rmw;
  wire                  read_wb;
  wire [   MERGE_W-1:0] read_merge;
  wire                  read_fifo;
  wire [    WORD_W-1:0] read_word;
  wire [    SLOT_W-1:0] read_slot;
  wire                  read_ram;

  assign read_valid = burst_start || burst_active_q;
  assign read_entry = burst_start ? burst_start_entry : burst_entry_q;
  assign read_beat  = burst_start ? {PDM_BEAT_W{1'b0}} : burst_beat_q;
  assign read_rmw   = burst_start ? burst_start_rmw : burst_rmw_q;
  assign read_wb    = burst_start ? burst_start_wb : burst_wb_q;
  assign read_merge = burst_start ? burst_start_merge : burst_merge_q;
  assign read_fifo  = burst_start ? burst_start_fifo : burst_fifo_q;
  assign read_word  = burst_start ? burst_start_word : burst_word_q;
  assign read_slot  = {read_entry, read_beat};

  // A write-back entry has no host beats, and a WR_FIFO line is made from
  // its seed, so neither reads the RAM.
  assign read_ram   = read_valid && !read_wb && !read_fifo;

  // ===========================================================================
  // Data and strobe RAMs
  // ===========================================================================
  wire [PDM_DATA_W-1:0] ram_rd_data;
  wire [PDM_STRB_W-1:0] strb_rd_data;

  pdm_ram_1r1w #(
      .WIDTH (PDM_DATA_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_data_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (arb_beat_valid),
      .wr_addr(ram_wr_slot),
      .wr_data(arb_beat_data),
      .rd_en  (read_ram),
      .rd_addr(read_slot),
      .rd_data(ram_rd_data)
  );

  pdm_ram_1r1w #(
      .WIDTH (PDM_STRB_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_strb_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (arb_beat_valid),
      .wr_addr(ram_wr_slot),
      .wr_data(arb_beat_strb),
      .rd_en  (read_ram),
      .rd_addr(read_slot),
      .rd_data(strb_rd_data)
  );

  // ===========================================================================
  // Merge line read
  // ===========================================================================
  assign merge_rd_valid = read_valid && !read_fifo && (read_rmw || read_wb);
  assign merge_rd_line  = read_merge;
  assign merge_rd_beat  = read_beat;

  // ===========================================================================
  // Beat pipeline, RAM output stage
  // ===========================================================================
  reg               beat_valid_s2;
  reg               beat_rmw_s2;
  reg               beat_wb_s2;
  reg               beat_last_s2;
  reg [INDEX_W-1:0] beat_entry_s2;
  reg               beat_fifo_s2;
  reg [ WORD_W-1:0] beat_word_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
      beat_rmw_s2   <= 1'b0;
      beat_wb_s2    <= 1'b0;
      beat_last_s2  <= 1'b0;
      beat_entry_s2 <= {INDEX_W{1'b0}};
      beat_fifo_s2  <= 1'b0;
      beat_word_s2  <= {WORD_W{1'b0}};
    end else begin
      beat_valid_s2 <= read_valid;
      beat_rmw_s2   <= read_rmw;
      beat_wb_s2    <= read_wb;
      beat_last_s2  <= read_valid && (read_beat == BEAT_LAST);
      beat_entry_s2 <= read_entry;
      beat_fifo_s2  <= read_valid && read_fifo;
      beat_word_s2  <= read_word;
    end
  end

  // Byte merge
  wire [PDM_STRB_W-1:0] beat_take_ram;
  reg [PDM_DATA_W-1:0] beat_merged;
  integer byte_index;

  assign beat_take_ram = beat_wb_s2 ? {PDM_STRB_W{1'b0}} :
      (strb_rd_data | {PDM_STRB_W{!beat_rmw_s2}});

  always @(*) begin
    for (byte_index = 0; byte_index < PDM_STRB_W; byte_index = byte_index + 1) begin
      beat_merged[byte_index*BYTE_W+:BYTE_W] = beat_take_ram[byte_index] ?
          ram_rd_data[byte_index*BYTE_W+:BYTE_W] : merge_rd_data[byte_index*BYTE_W+:BYTE_W];
    end
  end

  // ===========================================================================
  // PHY write data
  // ===========================================================================
  reg                  phy_wr_valid_q;
  reg [PDM_DATA_W-1:0] phy_wr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_wr_valid_q <= 1'b0;
      phy_wr_data_q  <= {PDM_DATA_W{1'b0}};
    end else begin
      phy_wr_valid_q <= beat_valid_s2;
      if (beat_valid_s2) begin
        phy_wr_data_q <= beat_fifo_s2 ? f_fifo_beat(beat_word_s2) : beat_merged;
      end
    end
  end

  assign phy_wr_valid = phy_wr_valid_q;
  assign phy_wr_data = phy_wr_data_q;

  // The entry is released once its last beat has left the RAM. A WR_FIFO holds
  // no entry.
  assign dfi_wr_done_valid = beat_last_s2 && !beat_fifo_s2;
  assign dfi_wr_done_entry = beat_entry_s2;

  assign dfi_wdata_busy    = wr_valid_s1 || !pend_empty || burst_active_q || beat_valid_s2 ||
      phy_wr_valid_q;

endmodule
