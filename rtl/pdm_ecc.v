// =============================================================================
// pdm_ecc.v : ECC line cache of one channel
// =============================================================================

module pdm_ecc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ecc_on,
    input  wire         ecc_flush_req,
    input  wire         ecc_inval,
    output wire         ecc_flush_done,
    input  wire [  1:0] cfg_row_bits,
    input  wire         arb_req_valid,
    input  wire [  2:0] arb_req_kind,
    input  wire         arb_req_rank,
    input  wire [  2:0] arb_req_bank,
    input  wire [ 15:0] arb_req_row,
    input  wire [  4:0] arb_req_col,
    output wire         ecc_adm_use,
    output wire [  5:0] ecc_adm_line,
    output wire         ecc_adm_fill,
    output wire         ecc_adm_fill_rank,
    output wire [  2:0] ecc_adm_fill_bank,
    output wire [ 15:0] ecc_adm_fill_row,
    output wire [  4:0] ecc_adm_fill_col,
    output wire         ecc_adm_wait,
    output wire [  4:0] ecc_adm_wait_entry,
    output wire         ecc_adm_wb,
    output wire         ecc_adm_wb_full,
    output wire         ecc_adm_wb_rank,
    output wire [  2:0] ecc_adm_wb_bank,
    output wire [ 15:0] ecc_adm_wb_row,
    output wire [  4:0] ecc_adm_wb_col,
    input  wire [  4:0] sched_adm_fill_entry,
    input  wire [  4:0] sched_adm_wb_entry,
    input  wire [  2:0] sched_adm_wb_merge,
    input  wire         sched_ready_ecc,
    output wire         ecc_room,
    output wire         ecc_fill_done_valid,
    output wire [  4:0] ecc_fill_done_entry,
    output wire         ecc_copy_done_valid,
    output wire [  4:0] ecc_copy_done_entry,
    output wire         ecc_col_hold,
    output wire         ecc_wr_hold,
    output wire [ 63:0] ecc_copy_lines,
    output wire         ecc_idle,
    input  wire         dfi_ecc_rd_valid,
    input  wire [  5:0] dfi_ecc_rd_line,
    input  wire [  2:0] dfi_ecc_rd_sector,
    input  wire         dfi_ecc_rd_unpin,
    input  wire         dfi_ecc_unpin_valid,
    input  wire [  5:0] dfi_ecc_unpin_line,
    output wire [ 63:0] ecc_rd_bytes,
    input  wire         dfi_ecc_wr_valid,
    input  wire [  5:0] dfi_ecc_wr_line,
    input  wire [  2:0] dfi_ecc_wr_sector,
    input  wire [ 63:0] dfi_ecc_wr_bytes,
    input  wire         dfi_fill_valid,
    input  wire [  5:0] dfi_fill_line,
    input  wire [  1:0] dfi_fill_beat,
    input  wire [  4:0] dfi_fill_entry,
    input  wire [127:0] dfi_fill_data,
    output wire         ecc_copy_valid,
    output wire [  2:0] ecc_copy_merge,
    output wire [  1:0] ecc_copy_beat,
    output wire [127:0] ecc_copy_data,
    output wire [  1:0] ecc_copy_sector_valid
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [PDM_ECC_LINES-1:0] data_queue_lines;
  wire                     data_copy_pending;
  wire                     data_copy_wait;
  wire                     data_idle;
  wire [              1:0] tags_fill_write;
  wire [              7:0] tags_wb_sectors;
  wire                     tags_fill_idle;

  // ===========================================================================
  // Tags, pins and victim
  // ===========================================================================

  pdm_ecc_tags #(
      .LINES (PDM_ECC_LINES),
      .LINE_W(PDM_ECC_LINE_W)
  ) u_tags (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ecc_on              (ecc_on),
      .ecc_flush_req       (ecc_flush_req),
      .ecc_inval           (ecc_inval),
      .cfg_row_bits        (cfg_row_bits),
      .arb_req_valid       (arb_req_valid),
      .arb_req_kind        (arb_req_kind),
      .arb_req_rank        (arb_req_rank),
      .arb_req_bank        (arb_req_bank),
      .arb_req_row         (arb_req_row),
      .arb_req_col         (arb_req_col),
      .ecc_adm_use         (ecc_adm_use),
      .ecc_adm_line        (ecc_adm_line),
      .ecc_adm_fill        (ecc_adm_fill),
      .ecc_adm_fill_rank   (ecc_adm_fill_rank),
      .ecc_adm_fill_bank   (ecc_adm_fill_bank),
      .ecc_adm_fill_row    (ecc_adm_fill_row),
      .ecc_adm_fill_col    (ecc_adm_fill_col),
      .ecc_adm_wait        (ecc_adm_wait),
      .ecc_adm_wait_entry  (ecc_adm_wait_entry),
      .ecc_adm_wb          (ecc_adm_wb),
      .ecc_adm_wb_full     (ecc_adm_wb_full),
      .ecc_adm_wb_rank     (ecc_adm_wb_rank),
      .ecc_adm_wb_bank     (ecc_adm_wb_bank),
      .ecc_adm_wb_row      (ecc_adm_wb_row),
      .ecc_adm_wb_col      (ecc_adm_wb_col),
      .sched_adm_fill_entry(sched_adm_fill_entry),
      .sched_ready_ecc     (sched_ready_ecc),
      .ecc_room            (ecc_room),
      .ecc_fill_done_valid (ecc_fill_done_valid),
      .ecc_fill_done_entry (ecc_fill_done_entry),
      .ecc_flush_done      (ecc_flush_done),
      .dfi_ecc_rd_valid    (dfi_ecc_rd_valid),
      .dfi_ecc_rd_line     (dfi_ecc_rd_line),
      .dfi_ecc_rd_unpin    (dfi_ecc_rd_unpin),
      .dfi_ecc_unpin_valid (dfi_ecc_unpin_valid),
      .dfi_ecc_unpin_line  (dfi_ecc_unpin_line),
      .dfi_ecc_wr_valid    (dfi_ecc_wr_valid),
      .dfi_ecc_wr_line     (dfi_ecc_wr_line),
      .dfi_ecc_wr_sector   (dfi_ecc_wr_sector),
      .dfi_fill_valid      (dfi_fill_valid),
      .dfi_fill_line       (dfi_fill_line),
      .dfi_fill_beat       (dfi_fill_beat),
      .dfi_fill_entry      (dfi_fill_entry),
      .data_queue_lines    (data_queue_lines),
      .data_copy_pending   (data_copy_pending),
      .data_copy_wait      (data_copy_wait),
      .data_idle           (data_idle),
      .tags_fill_write     (tags_fill_write),
      .tags_wb_sectors     (tags_wb_sectors),
      .tags_fill_idle      (tags_fill_idle)
  );

  // ===========================================================================
  // Banks, queue and copy
  // ===========================================================================

  pdm_ecc_data #(
      .LINES (PDM_ECC_LINES),
      .LINE_W(PDM_ECC_LINE_W)
  ) u_data (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dfi_fill_valid       (dfi_fill_valid),
      .dfi_fill_line        (dfi_fill_line),
      .dfi_fill_beat        (dfi_fill_beat),
      .dfi_fill_data        (dfi_fill_data),
      .tags_fill_write      (tags_fill_write),
      .dfi_ecc_wr_valid     (dfi_ecc_wr_valid),
      .dfi_ecc_wr_line      (dfi_ecc_wr_line),
      .dfi_ecc_wr_sector    (dfi_ecc_wr_sector),
      .dfi_ecc_wr_bytes     (dfi_ecc_wr_bytes),
      .dfi_ecc_rd_valid     (dfi_ecc_rd_valid),
      .dfi_ecc_rd_line      (dfi_ecc_rd_line),
      .dfi_ecc_rd_sector    (dfi_ecc_rd_sector),
      .ecc_rd_bytes         (ecc_rd_bytes),
      .copy_start           (ecc_adm_wb),
      .copy_line            (ecc_adm_line),
      .copy_sectors         (tags_wb_sectors),
      .copy_merge           (sched_adm_wb_merge),
      .copy_entry           (sched_adm_wb_entry),
      .ecc_copy_valid       (ecc_copy_valid),
      .ecc_copy_merge       (ecc_copy_merge),
      .ecc_copy_beat        (ecc_copy_beat),
      .ecc_copy_data        (ecc_copy_data),
      .ecc_copy_sector_valid(ecc_copy_sector_valid),
      .ecc_copy_done_valid  (ecc_copy_done_valid),
      .ecc_copy_done_entry  (ecc_copy_done_entry),
      .ecc_col_hold         (ecc_col_hold),
      .ecc_wr_hold          (ecc_wr_hold),
      .ecc_copy_lines       (ecc_copy_lines),
      .data_queue_lines     (data_queue_lines),
      .data_copy_pending    (data_copy_pending),
      .data_copy_wait       (data_copy_wait),
      .data_idle            (data_idle)
  );

  assign ecc_idle = data_idle && tags_fill_idle && !ecc_fill_done_valid;

endmodule
