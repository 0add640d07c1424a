// =============================================================================
// pdm_dfi.v : command issue, write data and read return
// =============================================================================

module pdm_dfi (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         fsw_tim_load,
    input  wire [  7:0] cfg_wl,
    input  wire         seq_cmd_valid,
    input  wire [  3:0] seq_cmd,
    input  wire         seq_cmd_rank,
    input  wire [  3:0] seq_cmd_mrf,
    input  wire [  7:0] seq_cmd_mrv,
    input  wire         ref_cmd_valid,
    input  wire         ref_cmd_urgent,
    input  wire [  3:0] ref_cmd,
    input  wire         ref_cmd_rank,
    input  wire [  2:0] ref_cmd_bank,
    input  wire [  3:0] ref_cmd_mrf,
    output wire         dfi_ref_accept,
    input  wire         sched_cmd_valid,
    input  wire [  3:0] sched_cmd,
    input  wire         sched_cmd_rank,
    input  wire [  2:0] sched_cmd_bank,
    input  wire [ 15:0] sched_cmd_row,
    input  wire [  4:0] sched_cmd_col,
    input  wire [  4:0] sched_cmd_entry,
    input  wire [  2:0] sched_cmd_kind,
    input  wire [  1:0] sched_cmd_port,
    input  wire [  3:0] sched_cmd_slot,
    input  wire [  2:0] sched_cmd_merge,
    output wire         dfi_sched_accept,
    output wire         dfi_acc_valid,
    output wire [  3:0] dfi_acc_cmd,
    output wire         dfi_acc_rank,
    output wire [  2:0] dfi_acc_bank,
    output wire [ 15:0] dfi_acc_row,
    input  wire         sched_adm_valid,
    input  wire [  4:0] sched_adm_entry,
    input  wire         arb_beat_valid,
    input  wire [  1:0] arb_beat_index,
    input  wire [127:0] arb_beat_data,
    input  wire [ 15:0] arb_beat_strb,
    output wire         dfi_wr_done_valid,
    output wire [  4:0] dfi_wr_done_entry,
    output wire         dfi_merge_valid,
    output wire [  2:0] dfi_merge_line,
    output wire         chan_ret_valid,
    output wire [  1:0] chan_ret_port,
    output wire [  3:0] chan_ret_slot,
    output wire [  1:0] chan_ret_beat,
    output wire [127:0] chan_ret_data,
    output wire         chan_ret_err,
    output wire         dfi_mrr_valid,
    output wire [  7:0] dfi_mrr_value,
    output wire         dfi_idle,
    output wire         phy_cmd_valid,
    output wire [  3:0] phy_cmd,
    output wire         phy_cmd_rank,
    output wire [  2:0] phy_cmd_bank,
    output wire [ 15:0] phy_cmd_row,
    output wire [  4:0] phy_cmd_col,
    output wire [  3:0] phy_cmd_mrf,
    output wire [  7:0] phy_cmd_mrv,
    output wire         phy_wr_valid,
    output wire [127:0] phy_wr_data,
    input  wire         phy_rd_valid,
    input  wire [127:0] phy_rd_data,
    input  wire         phy_mrr_valid,
    input  wire [  7:0] phy_mrr_value
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Source select
  // ===========================================================================
  wire dfi_take_seq;
  wire dfi_take_ref;
  wire dfi_take_sched;
  wire dfi_ref_first;

  assign dfi_take_seq     = seq_cmd_valid;
  assign dfi_ref_first    = ref_cmd_valid && ref_cmd_urgent;
  assign dfi_take_sched   = !seq_cmd_valid && !dfi_ref_first && sched_cmd_valid;
  assign dfi_take_ref     = !seq_cmd_valid && ref_cmd_valid && (ref_cmd_urgent || !sched_cmd_valid);

  assign dfi_ref_accept   = dfi_take_ref;
  assign dfi_sched_accept = dfi_take_sched;

  reg [ PDM_CMD_W-1:0] acc_cmd;
  reg                  acc_rank;
  reg [PDM_BANK_W-1:0] acc_bank;
  reg [ PDM_ROW_W-1:0] acc_row;
  reg [ PDM_COL_W-1:0] acc_col;
  reg [ PDM_MRF_W-1:0] acc_mrf;
  reg [ PDM_MRV_W-1:0] acc_mrv;

  always @(*) begin
    acc_cmd  = PDM_CMD_NOP;
    acc_rank = 1'b0;
    acc_bank = {PDM_BANK_W{1'b0}};
    acc_row  = {PDM_ROW_W{1'b0}};
    acc_col  = {PDM_COL_W{1'b0}};
    acc_mrf  = {PDM_MRF_W{1'b0}};
    acc_mrv  = {PDM_MRV_W{1'b0}};
    if (dfi_take_seq) begin
      acc_cmd  = seq_cmd;
      acc_rank = seq_cmd_rank;
      acc_mrf  = seq_cmd_mrf;
      acc_mrv  = seq_cmd_mrv;
    end else if (dfi_take_ref) begin
      acc_cmd  = ref_cmd;
      acc_rank = ref_cmd_rank;
      acc_bank = ref_cmd_bank;
      acc_mrf  = ref_cmd_mrf;
    end else if (dfi_take_sched) begin
      acc_cmd  = sched_cmd;
      acc_rank = sched_cmd_rank;
      acc_bank = sched_cmd_bank;
      acc_row  = sched_cmd_row;
      acc_col  = sched_cmd_col;
    end
  end

  assign dfi_acc_valid = dfi_take_seq || dfi_take_ref || dfi_take_sched;
  assign dfi_acc_cmd   = acc_cmd;
  assign dfi_acc_rank  = acc_rank;
  assign dfi_acc_bank  = acc_bank;
  assign dfi_acc_row   = acc_row;

  // ===========================================================================
  // PHY command register
  // ===========================================================================
  reg                  phy_cmd_valid_q;
  reg [ PDM_CMD_W-1:0] phy_cmd_q;
  reg                  phy_cmd_rank_q;
  reg [PDM_BANK_W-1:0] phy_cmd_bank_q;
  reg [ PDM_ROW_W-1:0] phy_cmd_row_q;
  reg [ PDM_COL_W-1:0] phy_cmd_col_q;
  reg [ PDM_MRF_W-1:0] phy_cmd_mrf_q;
  reg [ PDM_MRV_W-1:0] phy_cmd_mrv_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_cmd_valid_q <= 1'b0;
      phy_cmd_q       <= PDM_CMD_NOP;
      phy_cmd_rank_q  <= 1'b0;
      phy_cmd_bank_q  <= {PDM_BANK_W{1'b0}};
      phy_cmd_row_q   <= {PDM_ROW_W{1'b0}};
      phy_cmd_col_q   <= {PDM_COL_W{1'b0}};
      phy_cmd_mrf_q   <= {PDM_MRF_W{1'b0}};
      phy_cmd_mrv_q   <= {PDM_MRV_W{1'b0}};
    end else begin
      phy_cmd_valid_q <= dfi_acc_valid;
      phy_cmd_q       <= acc_cmd;
      phy_cmd_rank_q  <= acc_rank;
      phy_cmd_bank_q  <= acc_bank;
      phy_cmd_row_q   <= acc_row;
      phy_cmd_col_q   <= acc_col;
      phy_cmd_mrf_q   <= acc_mrf;
      phy_cmd_mrv_q   <= acc_mrv;
    end
  end

  assign phy_cmd_valid = phy_cmd_valid_q;
  assign phy_cmd       = phy_cmd_q;
  assign phy_cmd_rank  = phy_cmd_rank_q;
  assign phy_cmd_bank  = phy_cmd_bank_q;
  assign phy_cmd_row   = phy_cmd_row_q;
  assign phy_cmd_col   = phy_cmd_col_q;
  assign phy_cmd_mrf   = phy_cmd_mrf_q;
  assign phy_cmd_mrv   = phy_cmd_mrv_q;

  // ===========================================================================
  // Write data
  // ===========================================================================
  wire dfi_wr_acc_valid;
  wire dfi_wdata_busy;
  wire dfi_merge_wr_valid;
  wire [PDM_MERGE_W-1:0] dfi_merge_wr_line;
  wire [PDM_BEAT_W-1:0] dfi_merge_wr_beat;
  wire [PDM_DATA_W-1:0] dfi_merge_wr_data;

  assign dfi_wr_acc_valid = dfi_take_sched && (sched_cmd == PDM_CMD_WR);

  pdm_dfi_wdata u_wdata (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsw_tim_load      (fsw_tim_load),
      .cfg_wl            (cfg_wl),
      .sched_adm_valid   (sched_adm_valid),
      .sched_adm_entry   (sched_adm_entry),
      .arb_beat_valid    (arb_beat_valid),
      .arb_beat_index    (arb_beat_index),
      .arb_beat_data     (arb_beat_data),
      .arb_beat_strb     (arb_beat_strb),
      .dfi_wr_acc_valid  (dfi_wr_acc_valid),
      .dfi_wr_acc_entry  (sched_cmd_entry),
      .dfi_wr_acc_rmw    (sched_cmd_kind == PDM_KIND_RMW),
      .dfi_wr_acc_merge  (sched_cmd_merge),
      .dfi_merge_wr_valid(dfi_merge_wr_valid),
      .dfi_merge_wr_line (dfi_merge_wr_line),
      .dfi_merge_wr_beat (dfi_merge_wr_beat),
      .dfi_merge_wr_data (dfi_merge_wr_data),
      .dfi_wr_done_valid (dfi_wr_done_valid),
      .dfi_wr_done_entry (dfi_wr_done_entry),
      .dfi_wdata_busy    (dfi_wdata_busy),
      .phy_wr_valid      (phy_wr_valid),
      .phy_wr_data       (phy_wr_data)
  );

  // ===========================================================================
  // Read return
  // ===========================================================================
  wire dfi_rd_acc_valid;
  wire dfi_mrr_acc_valid;
  wire dfi_rdret_busy;

  assign dfi_rd_acc_valid  = dfi_take_sched && (sched_cmd == PDM_CMD_RD);
  assign dfi_mrr_acc_valid = dfi_acc_valid && (acc_cmd == PDM_CMD_MRR);

  pdm_dfi_rdret u_rdret (
      .clk               (clk),
      .rst_n             (rst_n),
      .dfi_rd_acc_valid  (dfi_rd_acc_valid),
      .dfi_rd_acc_kind   (sched_cmd_kind),
      .dfi_rd_acc_port   (sched_cmd_port),
      .dfi_rd_acc_slot   (sched_cmd_slot),
      .dfi_rd_acc_merge  (sched_cmd_merge),
      .dfi_mrr_acc_valid (dfi_mrr_acc_valid),
      .phy_rd_valid      (phy_rd_valid),
      .phy_rd_data       (phy_rd_data),
      .phy_mrr_valid     (phy_mrr_valid),
      .phy_mrr_value     (phy_mrr_value),
      .chan_ret_valid    (chan_ret_valid),
      .chan_ret_port     (chan_ret_port),
      .chan_ret_slot     (chan_ret_slot),
      .chan_ret_beat     (chan_ret_beat),
      .chan_ret_data     (chan_ret_data),
      .chan_ret_err      (chan_ret_err),
      .dfi_merge_wr_valid(dfi_merge_wr_valid),
      .dfi_merge_wr_line (dfi_merge_wr_line),
      .dfi_merge_wr_beat (dfi_merge_wr_beat),
      .dfi_merge_wr_data (dfi_merge_wr_data),
      .dfi_merge_valid   (dfi_merge_valid),
      .dfi_merge_line    (dfi_merge_line),
      .dfi_mrr_valid     (dfi_mrr_valid),
      .dfi_mrr_value     (dfi_mrr_value),
      .dfi_rdret_busy    (dfi_rdret_busy)
  );

  // ===========================================================================
  // Idle
  // ===========================================================================
  assign dfi_idle = !phy_cmd_valid_q && !dfi_wdata_busy && !dfi_rdret_busy;

endmodule
