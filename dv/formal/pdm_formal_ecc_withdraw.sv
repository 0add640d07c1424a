// =============================================================================
// pdm_formal_ecc_withdraw.sv : scheduler withdrawal of copied ECC lines
// =============================================================================

module pdm_formal_ecc_withdraw #(
    parameter integer ENTRIES      = 32,
    parameter integer CHAN_ENTRIES = 8,
    parameter integer INDEX_W      = 5
) (
    input wire               clk,
    input wire               rst_n,
    input wire [        5:0] cfg_wr_high,
    input wire [        5:0] cfg_wr_low,
    input wire [       15:0] cfg_starve,
    input wire [        3:0] cfg_high_qos,
    input wire               fsw_traffic_en,
    input wire               arb_req_valid,
    input wire [        2:0] arb_req_kind,
    input wire [        1:0] arb_req_port,
    input wire [        3:0] arb_req_slot,
    input wire [        3:0] arb_req_qos,
    input wire               arb_req_rank,
    input wire [        2:0] arb_req_bank,
    input wire [       15:0] arb_req_row,
    input wire [        4:0] arb_req_col,
    input wire               arb_beat_valid,
    input wire [        1:0] arb_beat_index,
    input wire               arb_scrub_aged,
    input wire               ecc_on,
    input wire               ecc_adm_use,
    input wire [        5:0] ecc_adm_line,
    input wire               ecc_adm_fill,
    input wire               ecc_adm_fill_rank,
    input wire [        2:0] ecc_adm_fill_bank,
    input wire [       15:0] ecc_adm_fill_row,
    input wire [        4:0] ecc_adm_fill_col,
    input wire               ecc_adm_wait,
    input wire [INDEX_W-1:0] ecc_adm_wait_entry,
    input wire               ecc_adm_wb,
    input wire               ecc_adm_wb_full,
    input wire               ecc_adm_wb_rank,
    input wire [        2:0] ecc_adm_wb_bank,
    input wire [       15:0] ecc_adm_wb_row,
    input wire [        4:0] ecc_adm_wb_col,
    input wire               ecc_room,
    input wire               ecc_fill_done_valid,
    input wire [INDEX_W-1:0] ecc_fill_done_entry,
    input wire               ecc_copy_done_valid,
    input wire [INDEX_W-1:0] ecc_copy_done_entry,
    input wire               ecc_col_hold,
    input wire [       63:0] ecc_copy_lines,
    input wire [       15:0] tim_act_ready,
    input wire [       15:0] tim_pre_ready,
    input wire [       15:0] tim_rd_ready,
    input wire [       15:0] tim_wr_ready,
    input wire [       15:0] tim_bank_open,
    input wire [      255:0] tim_bank_row,
    input wire [       15:0] ref_block,
    input wire [        1:0] ref_urgent,
    input wire               dfi_sched_accept,
    input wire               dfi_acc_valid,
    input wire [        3:0] dfi_acc_cmd,
    input wire               dfi_acc_rank,
    input wire [        2:0] dfi_acc_bank,
    input wire [        1:0] dfi_wr_hold,
    input wire               dfi_wr_done_valid,
    input wire [INDEX_W-1:0] dfi_wr_done_entry,
    input wire               dfi_merge_valid,
    input wire [        2:0] dfi_merge_line,
    input wire               dfi_merge_fixed
);

  `include "pdm_defs.vh"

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
  // Every input free. The withdrawal is a function of the
  // presented command and the ECC inputs of the same cycle, so no state of
  // the scheduler needs to be constrained.
  wire               sched_ready_rd;
  wire               sched_ready_wr;
  wire               sched_ready_rmw;
  wire               sched_ready_scrub;
  wire               sched_adm_valid;
  wire [INDEX_W-1:0] sched_adm_entry;
  wire               sched_adm_ecc;
  wire [INDEX_W-1:0] sched_adm_fill_entry;
  wire [INDEX_W-1:0] sched_adm_wb_entry;
  wire [        2:0] sched_adm_wb_merge;
  wire               sched_ready_ecc;
  wire [       15:0] sched_bank_busy;
  wire               sched_cmd_valid;
  wire [        3:0] sched_cmd;
  wire               sched_cmd_rank;
  wire [        2:0] sched_cmd_bank;
  wire [       15:0] sched_cmd_row;
  wire [        4:0] sched_cmd_col;
  wire [INDEX_W-1:0] sched_cmd_entry;
  wire [        2:0] sched_cmd_kind;
  wire [        1:0] sched_cmd_port;
  wire [        3:0] sched_cmd_slot;
  wire [        2:0] sched_cmd_merge;
  wire               sched_cmd_ecc;
  wire [        5:0] sched_cmd_eline;
  wire               sched_scrub_done;
  wire               sched_scrub_fixed;
  wire               sched_idle;
  wire [  INDEX_W:0] sched_count;

  pdm_sched #(
      .ENTRIES     (ENTRIES),
      .CHAN_ENTRIES(CHAN_ENTRIES),
      .INDEX_W     (INDEX_W)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_wr_high         (cfg_wr_high),
      .cfg_wr_low          (cfg_wr_low),
      .cfg_starve          (cfg_starve),
      .cfg_high_qos        (cfg_high_qos),
      .fsw_traffic_en      (fsw_traffic_en),
      .arb_req_valid       (arb_req_valid),
      .arb_req_kind        (arb_req_kind),
      .arb_req_port        (arb_req_port),
      .arb_req_slot        (arb_req_slot),
      .arb_req_qos         (arb_req_qos),
      .arb_req_rank        (arb_req_rank),
      .arb_req_bank        (arb_req_bank),
      .arb_req_row         (arb_req_row),
      .arb_req_col         (arb_req_col),
      .arb_beat_valid      (arb_beat_valid),
      .arb_beat_index      (arb_beat_index),
      .sched_ready_rd      (sched_ready_rd),
      .sched_ready_wr      (sched_ready_wr),
      .sched_ready_rmw     (sched_ready_rmw),
      .sched_ready_scrub   (sched_ready_scrub),
      .arb_scrub_aged      (arb_scrub_aged),
      .sched_adm_valid     (sched_adm_valid),
      .sched_adm_entry     (sched_adm_entry),
      .sched_adm_ecc       (sched_adm_ecc),
      .ecc_on              (ecc_on),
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
      .ecc_room            (ecc_room),
      .sched_adm_fill_entry(sched_adm_fill_entry),
      .sched_adm_wb_entry  (sched_adm_wb_entry),
      .sched_adm_wb_merge  (sched_adm_wb_merge),
      .sched_ready_ecc     (sched_ready_ecc),
      .ecc_fill_done_valid (ecc_fill_done_valid),
      .ecc_fill_done_entry (ecc_fill_done_entry),
      .ecc_copy_done_valid (ecc_copy_done_valid),
      .ecc_copy_done_entry (ecc_copy_done_entry),
      .ecc_col_hold        (ecc_col_hold),
      .ecc_copy_lines      (ecc_copy_lines),
      .tim_act_ready       (tim_act_ready),
      .tim_pre_ready       (tim_pre_ready),
      .tim_rd_ready        (tim_rd_ready),
      .tim_wr_ready        (tim_wr_ready),
      .tim_bank_open       (tim_bank_open),
      .tim_bank_row        (tim_bank_row),
      .ref_block           (ref_block),
      .ref_urgent          (ref_urgent),
      .sched_bank_busy     (sched_bank_busy),
      .sched_cmd_valid     (sched_cmd_valid),
      .sched_cmd           (sched_cmd),
      .sched_cmd_rank      (sched_cmd_rank),
      .sched_cmd_bank      (sched_cmd_bank),
      .sched_cmd_row       (sched_cmd_row),
      .sched_cmd_col       (sched_cmd_col),
      .sched_cmd_entry     (sched_cmd_entry),
      .sched_cmd_kind      (sched_cmd_kind),
      .sched_cmd_port      (sched_cmd_port),
      .sched_cmd_slot      (sched_cmd_slot),
      .sched_cmd_merge     (sched_cmd_merge),
      .sched_cmd_ecc       (sched_cmd_ecc),
      .sched_cmd_eline     (sched_cmd_eline),
      .dfi_sched_accept    (dfi_sched_accept),
      .dfi_acc_valid       (dfi_acc_valid),
      .dfi_acc_cmd         (dfi_acc_cmd),
      .dfi_acc_rank        (dfi_acc_rank),
      .dfi_acc_bank        (dfi_acc_bank),
      .dfi_wr_hold         (dfi_wr_hold),
      .dfi_wr_done_valid   (dfi_wr_done_valid),
      .dfi_wr_done_entry   (dfi_wr_done_entry),
      .dfi_merge_valid     (dfi_merge_valid),
      .dfi_merge_line      (dfi_merge_line),
      .dfi_merge_fixed     (dfi_merge_fixed),
      .sched_scrub_done    (sched_scrub_done),
      .sched_scrub_fixed   (sched_scrub_fixed),
      .sched_idle          (sched_idle),
      .sched_count         (sched_count)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A cache WR or a fill RD of a line in the copy engine is never presented,
  // nor any cache RD while a copy reads the banks.
  wire cmd_wr = sched_cmd_valid && (sched_cmd == PDM_CMD_WR);
  wire cmd_rd = sched_cmd_valid && (sched_cmd == PDM_CMD_RD);
  wire line_copied = ecc_copy_lines[sched_cmd_eline];

  always @(*) begin
    if (!first_q && rst_n) begin
      a_withdraw_wr : assert (!(cmd_wr && sched_cmd_ecc && line_copied));
      a_withdraw_fill : assert (!(cmd_rd && (sched_cmd_kind == PDM_KIND_ECC_FILL) && line_copied));
      a_withdraw_rd : assert (!(cmd_rd && sched_cmd_ecc && ecc_col_hold));
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // A cache WR and a fill RD are each withdrawn for a copied line, and a cache
  // WR goes while another line is copied.
  wire picked_wr = u_sched.sched_cmd_valid_q && (sched_cmd == PDM_CMD_WR) && sched_cmd_ecc;
  wire picked_fill = u_sched.sched_cmd_valid_q && (sched_cmd == PDM_CMD_RD) &&
      (sched_cmd_kind == PDM_KIND_ECC_FILL);

  always @(*) begin
    if (!first_q && rst_n) begin
      c_withdraw_wr : cover (picked_wr && line_copied);
      c_withdraw_fill : cover (picked_fill && line_copied);
      c_withdraw_wr_other : cover (cmd_wr && sched_cmd_ecc && (ecc_copy_lines != 64'd0));
    end
  end

endmodule
