// =============================================================================
// pdm_dfi_rdret.v : read tracking, decode and read data return
// =============================================================================

module pdm_dfi_rdret #(
    parameter integer INDEX_W = 5,
    parameter integer MERGE_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               dfi_rd_acc_valid,
    input  wire [        2:0] dfi_rd_acc_kind,
    input  wire [        1:0] dfi_rd_acc_port,
    input  wire [        3:0] dfi_rd_acc_slot,
    input  wire [MERGE_W-1:0] dfi_rd_acc_merge,
    input  wire [INDEX_W-1:0] dfi_rd_acc_entry,
    input  wire [        5:0] dfi_rd_acc_eline,
    input  wire               dfi_rd_acc_ecc,
    input  wire               dfi_rd_acc_rank,
    input  wire [        2:0] dfi_rd_acc_bank,
    input  wire [       15:0] dfi_rd_acc_row,
    input  wire [        4:0] dfi_rd_acc_col,
    input  wire [       63:0] ecc_rd_bytes,
    input  wire               dfi_mrr_acc_valid,
    input  wire               dfi_mrr_acc_src,
    input  wire               phy_rd_valid,
    input  wire [      127:0] phy_rd_data,
    input  wire               phy_mrr_valid,
    input  wire [        7:0] phy_mrr_value,
    output wire               chan_ret_valid,
    output wire [        1:0] chan_ret_port,
    output wire [        3:0] chan_ret_slot,
    output wire [        1:0] chan_ret_beat,
    output wire [      127:0] chan_ret_data,
    output wire               chan_ret_err,
    output wire               dfi_fill_valid,
    output wire [        5:0] dfi_fill_line,
    output wire [        1:0] dfi_fill_beat,
    output wire [INDEX_W-1:0] dfi_fill_entry,
    output wire [      127:0] dfi_fill_data,
    output wire               merge_ret_valid,
    output wire [MERGE_W-1:0] merge_ret_line,
    output wire [        1:0] merge_ret_beat,
    output wire [        1:0] merge_ret_sectors,
    output wire [      127:0] merge_ret_data,
    output wire [MERGE_W-1:0] merge_sv_line,
    input  wire [        7:0] merge_sv_bits,
    output wire               chk_rmw_valid_s1,
    output wire               chk_rmw_scrub_s1,
    output wire [INDEX_W-1:0] chk_rmw_entry_s1,
    output wire [        1:0] chk_rmw_beat_s1,
    output wire [      127:0] chk_rmw_data_s2,
    output wire [        1:0] chk_rmw_ue_s2,
    output wire               dfi_merge_valid,
    output wire [MERGE_W-1:0] dfi_merge_line,
    output wire               dfi_merge_fixed,
    output wire               dfi_merge_uncorr,
    output wire               dfi_merge_scrub,
    output wire               dfi_ce_valid,
    output wire [        1:0] dfi_ce_count,
    output wire [       24:0] dfi_ce_addr,
    output wire [        7:0] dfi_ce_synd,
    output wire [        2:0] dfi_ce_word,
    output wire               dfi_ce_rmw,
    output wire               dfi_ce_scrub,
    output wire               dfi_ue_valid,
    output wire [        1:0] dfi_ue_count,
    output wire [       24:0] dfi_ue_addr,
    output wire [        7:0] dfi_ue_synd,
    output wire [        2:0] dfi_ue_word,
    output wire               dfi_ue_rmw,
    output wire               dfi_ue_scrub,
    output wire               dfi_mrr_valid,
    output wire [        7:0] dfi_mrr_value,
    output wire               dfi_mrr_src,
    output wire               dfi_train_rd_valid,
    output wire [      127:0] dfi_train_rd_data,
    output wire               dfi_rdret_busy
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer TRACK_AW = $clog2(PDM_RD_TRACK_DEPTH);
  localparam integer ADDR_W = 1 + PDM_BANK_W + PDM_ROW_W + PDM_COL_W;
  localparam integer TRACK_W = PDM_KIND_W + PDM_PORT_W + PDM_SLOT_W + MERGE_W +
      INDEX_W + PDM_ECC_LINE_W + 1 + ADDR_W + PDM_LINE_CHECK_W;
  localparam integer MRR_COUNT_W = TRACK_AW + 1;
  localparam integer BEAT_WORDS = 2;
  localparam integer BEAT_CHECK_W = BEAT_WORDS * PDM_CHECK_W;

  localparam integer BEAT_LAST_INT = PDM_BEATS - 1;
  localparam [PDM_BEAT_W-1:0] BEAT_LAST = BEAT_LAST_INT[PDM_BEAT_W-1:0];
  localparam [PDM_BEAT_W-1:0] BEAT_ONE = {{(PDM_BEAT_W - 1) {1'b0}}, 1'b1};
  localparam [MRR_COUNT_W-1:0] MRR_ONE = {{(MRR_COUNT_W - 1) {1'b0}}, 1'b1};

  // ===========================================================================
  // Tracking FIFO
  // ===========================================================================
  // Records are pushed in the PHY command cycle, one cycle after the accept,
  // which is still ahead of the earliest read data. The cache returns the
  // check bytes in that same cycle, so they join the record at the push.
  reg                                 track_push_s1;
  reg  [TRACK_W-PDM_LINE_CHECK_W-1:0] track_fields_s1;
  reg                                 track_ecc_s1;
  wire [                 TRACK_W-1:0] track_data_s1;
  wire                                track_pop;
  wire [                 TRACK_W-1:0] track_head;
  wire                                track_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                track_full;
  wire [                  TRACK_AW:0] track_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_push_s1   <= 1'b0;
      track_ecc_s1    <= 1'b0;
      track_fields_s1 <= {(TRACK_W - PDM_LINE_CHECK_W) {1'b0}};
    end else begin
      track_push_s1 <= dfi_rd_acc_valid;
      track_ecc_s1 <= dfi_rd_acc_valid && dfi_rd_acc_ecc;
      track_fields_s1 <= {
        dfi_rd_acc_kind,
        dfi_rd_acc_port,
        dfi_rd_acc_slot,
        dfi_rd_acc_merge,
        dfi_rd_acc_entry,
        dfi_rd_acc_eline,
        dfi_rd_acc_ecc,
        dfi_rd_acc_rank,
        dfi_rd_acc_bank,
        dfi_rd_acc_row,
        dfi_rd_acc_col
      };
    end
  end

  assign track_data_s1 = {track_fields_s1, track_ecc_s1 ? ecc_rd_bytes : {PDM_LINE_CHECK_W{1'b0}}};

  pdm_fifo #(
      .WIDTH (TRACK_W),
      .DEPTH (PDM_RD_TRACK_DEPTH),
      .ADDR_W(TRACK_AW)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (track_push_s1),
      .push_data(track_data_s1),
      .pop      (track_pop),
      .pop_data (track_head),
      .empty    (track_empty),
      .full     (track_full),
      .count    (track_count)
  );

  wire [      PDM_KIND_W-1:0] head_kind;
  wire [      PDM_PORT_W-1:0] head_port;
  wire [      PDM_SLOT_W-1:0] head_slot;
  wire [         MERGE_W-1:0] head_merge;
  wire [         INDEX_W-1:0] head_entry;
  wire [  PDM_ECC_LINE_W-1:0] head_eline;
  wire                        head_ecc;
  wire [          ADDR_W-1:0] head_addr;
  wire [PDM_LINE_CHECK_W-1:0] head_check;
  wire                        head_read;
  wire                        head_fill;
  wire                        head_wb;
  wire                        head_rmw;
  wire                        head_scrub;
  wire                        head_train;

  assign {head_kind, head_port, head_slot, head_merge, head_entry, head_eline, head_ecc, head_addr,
          head_check} = track_head;

  assign head_read = (head_kind == PDM_KIND_READ);
  assign head_fill = (head_kind == PDM_KIND_ECC_FILL);
  assign head_wb = (head_kind == PDM_KIND_ECC_WB);
  assign head_rmw = (head_kind == PDM_KIND_RMW) || (head_kind == PDM_KIND_SCRUB);
  assign head_scrub = (head_kind == PDM_KIND_SCRUB);
  assign head_train = (head_kind == PDM_KIND_TRAIN);

  // ===========================================================================
  // Beat count and routes
  // ===========================================================================
  // Records without ECC keep the one-cycle return of the plain channel. ECC
  // reads and merges, and every write-back, take the two decode stages. Both
  // kinds never meet, because ECC changes only while the channel is idle.
  reg  [  PDM_BEAT_W-1:0] rd_beat_q;
  wire                    rd_plain_port;
  wire                    rd_plain_merge;
  wire                    rd_fill;
  wire                    rd_dec_port;
  wire                    rd_dec_merge;
  wire                    rd_wb;
  wire                    rd_train;
  wire [BEAT_CHECK_W-1:0] rd_check;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q <= {PDM_BEAT_W{1'b0}};
    end else if (phy_rd_valid) begin
      rd_beat_q <= rd_beat_q + BEAT_ONE;
    end
  end

  assign track_pop      = phy_rd_valid && (rd_beat_q == BEAT_LAST);

  assign rd_plain_port  = phy_rd_valid && head_read && !head_ecc;
  assign rd_plain_merge = phy_rd_valid && head_rmw && !head_ecc;
  assign rd_fill        = phy_rd_valid && head_fill;
  assign rd_dec_port    = phy_rd_valid && head_read && head_ecc;
  assign rd_dec_merge   = phy_rd_valid && head_rmw && head_ecc;
  assign rd_wb          = phy_rd_valid && head_wb;
  assign rd_train       = phy_rd_valid && head_train;
  assign rd_check       = head_check[rd_beat_q*BEAT_CHECK_W+:BEAT_CHECK_W];

  // ===========================================================================
  // Plain return stage
  // ===========================================================================
  reg                      ret_port_valid_q;
  reg                      ret_merge_valid_q;
  reg                      ret_fill_valid_q;
  reg                      ret_train_valid_q;
  reg [    PDM_PORT_W-1:0] ret_port_q;
  reg [    PDM_SLOT_W-1:0] ret_slot_q;
  reg [    PDM_BEAT_W-1:0] ret_beat_q;
  reg [       MERGE_W-1:0] ret_merge_q;
  reg [       INDEX_W-1:0] ret_entry_q;
  reg [PDM_ECC_LINE_W-1:0] ret_eline_q;
  reg [    PDM_DATA_W-1:0] ret_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_port_valid_q  <= 1'b0;
      ret_merge_valid_q <= 1'b0;
      ret_fill_valid_q  <= 1'b0;
      ret_train_valid_q <= 1'b0;
      ret_port_q        <= {PDM_PORT_W{1'b0}};
      ret_slot_q        <= {PDM_SLOT_W{1'b0}};
      ret_beat_q        <= {PDM_BEAT_W{1'b0}};
      ret_merge_q       <= {MERGE_W{1'b0}};
      ret_entry_q       <= {INDEX_W{1'b0}};
      ret_eline_q       <= {PDM_ECC_LINE_W{1'b0}};
      ret_data_q        <= {PDM_DATA_W{1'b0}};
    end else begin
      ret_port_valid_q  <= rd_plain_port;
      ret_merge_valid_q <= rd_plain_merge;
      ret_fill_valid_q  <= rd_fill;
      ret_train_valid_q <= rd_train;
      if (phy_rd_valid) begin
        ret_port_q  <= head_port;
        ret_slot_q  <= head_slot;
        ret_beat_q  <= rd_beat_q;
        ret_merge_q <= head_merge;
        ret_entry_q <= head_entry;
        ret_eline_q <= head_eline;
        ret_data_q  <= phy_rd_data;
      end
    end
  end

  assign dfi_fill_valid = ret_fill_valid_q;
  assign dfi_fill_line = ret_eline_q;
  assign dfi_fill_beat = ret_beat_q;
  assign dfi_fill_entry = ret_entry_q;
  assign dfi_fill_data = ret_data_q;

  // Trainer reads leave here, ahead of the decoder, the reports and the ports
  assign dfi_train_rd_valid = ret_train_valid_q;
  assign dfi_train_rd_data = ret_data_q;

  // ===========================================================================
  // Decode stage 1
  // ===========================================================================
  wire [  PDM_DATA_W-1:0] dec_data_s1;
  wire [  BEAT_WORDS-1:0] dec_ce_s1;
  wire [  BEAT_WORDS-1:0] dec_ue_s1;
  wire [BEAT_CHECK_W-1:0] dec_synd_s1;

  pdm_ecc_dec u_dec (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec_valid  (phy_rd_valid && !head_train),
      .dec_enable (head_ecc),
      .dec_data   (phy_rd_data),
      .dec_check  (rd_check),
      .dec_data_s1(dec_data_s1),
      .dec_ce_s1  (dec_ce_s1),
      .dec_ue_s1  (dec_ue_s1),
      .dec_synd_s1(dec_synd_s1)
  );

  reg                  dec_port_s1;
  reg                  dec_merge_s1;
  reg                  dec_wb_s1;
  reg                  dec_scrub_s1;
  reg [PDM_PORT_W-1:0] dec_port_id_s1;
  reg [PDM_SLOT_W-1:0] dec_slot_s1;
  reg [PDM_BEAT_W-1:0] dec_beat_s1;
  reg [   MERGE_W-1:0] dec_merge_line_s1;
  reg [   INDEX_W-1:0] dec_entry_s1;
  reg [    ADDR_W-1:0] dec_addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_port_s1       <= 1'b0;
      dec_merge_s1      <= 1'b0;
      dec_wb_s1         <= 1'b0;
      dec_scrub_s1      <= 1'b0;
      dec_port_id_s1    <= {PDM_PORT_W{1'b0}};
      dec_slot_s1       <= {PDM_SLOT_W{1'b0}};
      dec_beat_s1       <= {PDM_BEAT_W{1'b0}};
      dec_merge_line_s1 <= {MERGE_W{1'b0}};
      dec_entry_s1      <= {INDEX_W{1'b0}};
      dec_addr_s1       <= {ADDR_W{1'b0}};
    end else begin
      dec_port_s1  <= rd_dec_port;
      dec_merge_s1 <= rd_dec_merge;
      dec_wb_s1    <= rd_wb;
      dec_scrub_s1 <= rd_dec_merge && head_scrub;
      if (phy_rd_valid) begin
        dec_port_id_s1    <= head_port;
        dec_slot_s1       <= head_slot;
        dec_beat_s1       <= rd_beat_q;
        dec_merge_line_s1 <= head_merge;
        dec_entry_s1      <= head_entry;
        dec_addr_s1       <= head_addr;
      end
    end
  end

  // Sectors of a write-back that were valid at copy time keep the cache data.
  wire [1:0] dec_sectors_s1;

  assign merge_sv_line    = dec_merge_line_s1;
  assign dec_sectors_s1   = dec_wb_s1 ? ~merge_sv_bits[dec_beat_s1*BEAT_WORDS+:BEAT_WORDS] : 2'b11;

  assign chk_rmw_valid_s1 = dec_merge_s1;
  assign chk_rmw_scrub_s1 = dec_scrub_s1;
  assign chk_rmw_entry_s1 = dec_entry_s1;
  assign chk_rmw_beat_s1  = dec_beat_s1;

  // ===========================================================================
  // Decode stage 2
  // ===========================================================================
  reg                    dec_port_s2;
  reg                    dec_merge_s2;
  reg                    dec_wb_s2;
  reg                    dec_scrub_s2;
  reg [  PDM_PORT_W-1:0] dec_port_id_s2;
  reg [  PDM_SLOT_W-1:0] dec_slot_s2;
  reg [  PDM_BEAT_W-1:0] dec_beat_s2;
  reg [     MERGE_W-1:0] dec_merge_line_s2;
  reg [             1:0] dec_sectors_s2;
  reg [  PDM_DATA_W-1:0] dec_data_s2;
  reg [  BEAT_WORDS-1:0] dec_ce_s2;
  reg [  BEAT_WORDS-1:0] dec_ue_s2;
  reg [BEAT_CHECK_W-1:0] dec_synd_s2;
  reg [      ADDR_W-1:0] dec_addr_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_port_s2       <= 1'b0;
      dec_merge_s2      <= 1'b0;
      dec_wb_s2         <= 1'b0;
      dec_scrub_s2      <= 1'b0;
      dec_port_id_s2    <= {PDM_PORT_W{1'b0}};
      dec_slot_s2       <= {PDM_SLOT_W{1'b0}};
      dec_beat_s2       <= {PDM_BEAT_W{1'b0}};
      dec_merge_line_s2 <= {MERGE_W{1'b0}};
      dec_sectors_s2    <= 2'b00;
      dec_ce_s2         <= {BEAT_WORDS{1'b0}};
      dec_ue_s2         <= {BEAT_WORDS{1'b0}};
      dec_synd_s2       <= {BEAT_CHECK_W{1'b0}};
      dec_addr_s2       <= {ADDR_W{1'b0}};
    end else begin
      dec_port_s2  <= dec_port_s1;
      dec_merge_s2 <= dec_merge_s1;
      dec_wb_s2    <= dec_wb_s1;
      dec_scrub_s2 <= dec_scrub_s1;
      dec_ce_s2    <= (dec_port_s1 || dec_merge_s1) ? dec_ce_s1 : {BEAT_WORDS{1'b0}};
      dec_ue_s2    <= (dec_port_s1 || dec_merge_s1) ? dec_ue_s1 : {BEAT_WORDS{1'b0}};
      if (dec_port_s1 || dec_merge_s1 || dec_wb_s1) begin
        dec_port_id_s2    <= dec_port_id_s1;
        dec_slot_s2       <= dec_slot_s1;
        dec_beat_s2       <= dec_beat_s1;
        dec_merge_line_s2 <= dec_merge_line_s1;
        dec_sectors_s2    <= dec_sectors_s1;
        dec_synd_s2       <= dec_synd_s1;
        dec_addr_s2       <= dec_addr_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (dec_port_s1 || dec_merge_s1 || dec_wb_s1) begin
      dec_data_s2 <= dec_data_s1;
    end
  end

  assign chk_rmw_data_s2 = dec_data_s2;
  assign chk_rmw_ue_s2   = dec_ue_s2;

  // ===========================================================================
  // Host return and merge line writes
  // ===========================================================================
  assign chan_ret_valid  = ret_port_valid_q || dec_port_s2;
  assign chan_ret_port   = dec_port_s2 ? dec_port_id_s2 : ret_port_q;
  assign chan_ret_slot   = dec_port_s2 ? dec_slot_s2 : ret_slot_q;
  assign chan_ret_beat   = dec_port_s2 ? dec_beat_s2 : ret_beat_q;
  assign chan_ret_data   = dec_port_s2 ? dec_data_s2 : ret_data_q;
  assign chan_ret_err    = dec_port_s2 && (dec_ue_s2 != {BEAT_WORDS{1'b0}});

  wire merge_dec_valid;

  assign merge_dec_valid   = dec_merge_s2 || dec_wb_s2;
  assign merge_ret_valid   = ret_merge_valid_q || merge_dec_valid;
  assign merge_ret_line    = merge_dec_valid ? dec_merge_line_s2 : ret_merge_q;
  assign merge_ret_beat    = merge_dec_valid ? dec_beat_s2 : ret_beat_q;
  assign merge_ret_sectors = merge_dec_valid ? dec_sectors_s2 : 2'b11;
  assign merge_ret_data    = merge_dec_valid ? dec_data_s2 : ret_data_q;

  // The merge line and the check bytes are both complete in the cycle after
  // the last beat is written.
  reg                merge_done_q;
  reg  [MERGE_W-1:0] merge_done_line_q;
  reg                merge_done_fixed_q;
  reg                merge_done_uncorr_q;
  reg                merge_done_scrub_q;
  reg                line_ce_q;
  reg                line_ue_q;
  wire               merge_last;
  wire               line_ce_d;
  wire               line_ue_d;

  // Corrected and uncorrectable words of the line, gathered over its beats
  assign merge_last = merge_ret_valid && (merge_ret_beat == BEAT_LAST);
  assign line_ce_d  = (dec_merge_s2 && (dec_ce_s2 != {BEAT_WORDS{1'b0}})) ||
      (line_ce_q && (merge_ret_beat != {PDM_BEAT_W{1'b0}}));
  assign line_ue_d  = (dec_merge_s2 && (dec_ue_s2 != {BEAT_WORDS{1'b0}})) ||
      (line_ue_q && (merge_ret_beat != {PDM_BEAT_W{1'b0}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_done_q        <= 1'b0;
      merge_done_line_q   <= {MERGE_W{1'b0}};
      merge_done_fixed_q  <= 1'b0;
      merge_done_uncorr_q <= 1'b0;
      merge_done_scrub_q  <= 1'b0;
      line_ce_q           <= 1'b0;
      line_ue_q           <= 1'b0;
    end else begin
      merge_done_q        <= merge_last;
      merge_done_line_q   <= merge_ret_line;
      merge_done_fixed_q  <= merge_last && line_ce_d;
      merge_done_uncorr_q <= merge_last && line_ue_d;
      merge_done_scrub_q  <= merge_last && dec_scrub_s2;
      if (merge_ret_valid) begin
        line_ce_q <= line_ce_d;
        line_ue_q <= line_ue_d;
      end
    end
  end

  assign dfi_merge_valid  = merge_done_q;
  assign dfi_merge_line   = merge_done_line_q;
  assign dfi_merge_fixed  = merge_done_fixed_q;
  assign dfi_merge_uncorr = merge_done_uncorr_q;
  assign dfi_merge_scrub  = merge_done_scrub_q;

  // ===========================================================================
  // Error reports
  // ===========================================================================
  // Each report names the higher-numbered word of its kind in the beat.
  wire                       report_rmw;
  wire                       report_scrub;
  wire [PDM_LINE_ADDR_W-1:0] report_addr;

  assign report_rmw = dec_merge_s2 && !dec_scrub_s2;
  assign report_scrub = dec_scrub_s2;
  assign report_addr = dec_addr_s2;

  assign dfi_ce_valid = dec_ce_s2 != {BEAT_WORDS{1'b0}};
  assign dfi_ce_count = {1'b0, dec_ce_s2[0]} + {1'b0, dec_ce_s2[1]};
  assign dfi_ce_addr = report_addr;
  assign dfi_ce_synd  = dec_ce_s2[1] ? dec_synd_s2[PDM_CHECK_W+:PDM_CHECK_W] :
      dec_synd_s2[0+:PDM_CHECK_W];
  assign dfi_ce_word = {dec_beat_s2, dec_ce_s2[1]};
  assign dfi_ce_rmw = report_rmw;
  assign dfi_ce_scrub = report_scrub;

  assign dfi_ue_valid = dec_ue_s2 != {BEAT_WORDS{1'b0}};
  assign dfi_ue_count = {1'b0, dec_ue_s2[0]} + {1'b0, dec_ue_s2[1]};
  assign dfi_ue_addr = report_addr;
  assign dfi_ue_synd  = dec_ue_s2[1] ? dec_synd_s2[PDM_CHECK_W+:PDM_CHECK_W] :
      dec_synd_s2[0+:PDM_CHECK_W];
  assign dfi_ue_word = {dec_beat_s2, dec_ue_s2[1]};
  assign dfi_ue_rmw = report_rmw;
  assign dfi_ue_scrub = report_scrub;

  // ===========================================================================
  // MRR responses
  // ===========================================================================
  // MRR answers come back on their own strobe in MRR order, unordered against
  // read data, so they are counted here and never enter the tracking FIFO.
  reg                   mrr_push_s1;
  reg [MRR_COUNT_W-1:0] mrr_pending_q;
  reg                   mrr_valid_q;
  reg [  PDM_MRV_W-1:0] mrr_value_q;
  reg                   mrr_src_s1;
  reg                   mrr_src_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_push_s1 <= 1'b0;
      mrr_src_s1  <= PDM_MRR_SRC_REF;
    end else begin
      mrr_push_s1 <= dfi_mrr_acc_valid;
      mrr_src_s1  <= dfi_mrr_acc_src;
    end
  end

  // Source of each MRR still owed a response, in MRR order, as deep as the
  // count of MRRs owed
  localparam integer MRR_SRC_DEPTH = 1 << MRR_COUNT_W;

  wire                 mrr_src_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 mrr_src_empty;
  wire                 mrr_src_full;
  wire [MRR_COUNT_W:0] mrr_src_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pdm_fifo #(
      .WIDTH (PDM_MRR_SRC_W),
      .DEPTH (MRR_SRC_DEPTH),
      .ADDR_W(MRR_COUNT_W)
  ) u_mrr_src_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mrr_push_s1),
      .push_data(mrr_src_s1),
      .pop      (phy_mrr_valid),
      .pop_data (mrr_src_head),
      .empty    (mrr_src_empty),
      .full     (mrr_src_full),
      .count    (mrr_src_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_pending_q <= {MRR_COUNT_W{1'b0}};
    end else if (mrr_push_s1 && !phy_mrr_valid) begin
      mrr_pending_q <= mrr_pending_q + MRR_ONE;
    end else if (phy_mrr_valid && !mrr_push_s1) begin
      mrr_pending_q <= mrr_pending_q - MRR_ONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_valid_q <= 1'b0;
      mrr_value_q <= {PDM_MRV_W{1'b0}};
      mrr_src_q   <= PDM_MRR_SRC_REF;
    end else begin
      mrr_valid_q <= phy_mrr_valid;
      if (phy_mrr_valid) begin
        mrr_value_q <= phy_mrr_value;
        mrr_src_q   <= mrr_src_head;
      end
    end
  end

  assign dfi_mrr_valid = mrr_valid_q;
  assign dfi_mrr_value = mrr_value_q;
  assign dfi_mrr_src = mrr_src_q;

  assign dfi_rdret_busy = track_push_s1 || !track_empty || mrr_push_s1 ||
      (mrr_pending_q != {MRR_COUNT_W{1'b0}}) || ret_port_valid_q || ret_merge_valid_q ||
      ret_fill_valid_q || dec_port_s1 || dec_merge_s1 || dec_wb_s1 || dec_port_s2 ||
      dec_merge_s2 || dec_wb_s2 || merge_done_q || mrr_valid_q || ret_train_valid_q;

endmodule
