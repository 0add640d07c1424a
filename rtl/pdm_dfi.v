// =============================================================================
// pdm_dfi.v : command issue, write data and read return
// =============================================================================

// Sizes below the defaults are for layout of the unit alone. Each must be a
// power of two no larger than its default, and the scheduler then never gives
// the higher entry or merge line numbers.
module pdm_dfi #(
    parameter integer ENTRIES     = 32,
    parameter integer MERGE_LINES = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         fsw_tim_load,
    input  wire [  7:0] cfg_wl,
    input  wire [ 11:0] cfg_ca_delay,
    input  wire         fsw_cat_rank,
    input  wire         cat_delay_valid,
    input  wire [  5:0] cat_delay,
    input  wire         cfg_drift_en,
    input  wire [ 23:0] cfg_lane_wl,
    input  wire [ 23:0] cfg_lane_wr,
    input  wire [ 23:0] cfg_lane_rd,
    input  wire [ 27:0] cfg_lane_rd_vref,
    input  wire         fsw_dqt_rank,
    input  wire         dqt_lane_valid,
    input  wire [ 11:0] dqt_lane_wl_delay,
    input  wire [ 11:0] dqt_lane_wr_delay,
    input  wire [ 11:0] dqt_lane_rd_delay,
    input  wire [ 13:0] dqt_lane_rd_vref,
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
    input  wire [  7:0] ref_cmd_mrv,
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
    input  wire         sched_cmd_ecc,
    input  wire [  5:0] sched_cmd_eline,
    output wire         dfi_sched_accept,
    input  wire         drift_cmd_valid,
    input  wire [  3:0] drift_cmd,
    input  wire         drift_cmd_rank,
    input  wire [  3:0] drift_cmd_mrf,
    output wire         dfi_drift_accept,
    input  wire         drift_upd_req,
    input  wire         drift_upd_rank,
    input  wire [ 11:0] drift_upd_delay,
    input  wire [  1:0] drift_measured,
    input  wire         drift_limit,
    input  wire         chan_peer_limit,
    input  wire         cfg_dq_stale,
    output wire         dfi_upd_done,
    output wire [  1:0] dfi_wr_hold,
    output wire         dfi_acc_valid,
    output wire [  3:0] dfi_acc_cmd,
    output wire         dfi_acc_rank,
    output wire [  2:0] dfi_acc_bank,
    output wire [ 15:0] dfi_acc_row,
    output wire [  3:0] dfi_acc_mrf,
    input  wire         sched_adm_valid,
    input  wire [  4:0] sched_adm_entry,
    input  wire         sched_adm_ecc,
    input  wire         sched_scrub_done,
    input  wire         sched_scrub_fixed,
    input  wire         arb_beat_valid,
    input  wire [  1:0] arb_beat_index,
    input  wire [127:0] arb_beat_data,
    input  wire [ 15:0] arb_beat_strb,
    output wire         dfi_wr_done_valid,
    output wire [  4:0] dfi_wr_done_entry,
    output wire         dfi_merge_valid,
    output wire [  2:0] dfi_merge_line,
    output wire         dfi_merge_fixed,
    output wire         chan_ret_valid,
    output wire [  1:0] chan_ret_port,
    output wire [  3:0] chan_ret_slot,
    output wire [  1:0] chan_ret_beat,
    output wire [127:0] chan_ret_data,
    output wire         chan_ret_err,
    output wire         dfi_ecc_rd_valid,
    output wire [  5:0] dfi_ecc_rd_line,
    output wire [  2:0] dfi_ecc_rd_sector,
    output wire         dfi_ecc_rd_unpin,
    output wire         dfi_ecc_unpin_valid,
    output wire [  5:0] dfi_ecc_unpin_line,
    input  wire [ 63:0] ecc_rd_bytes,
    input  wire         ecc_wr_hold,
    output wire         dfi_ecc_wr_valid,
    output wire [  5:0] dfi_ecc_wr_line,
    output wire [  2:0] dfi_ecc_wr_sector,
    output wire [ 63:0] dfi_ecc_wr_bytes,
    output wire         dfi_fill_valid,
    output wire [  5:0] dfi_fill_line,
    output wire [  1:0] dfi_fill_beat,
    output wire [  4:0] dfi_fill_entry,
    output wire [127:0] dfi_fill_data,
    input  wire         ecc_copy_valid,
    input  wire [  2:0] ecc_copy_merge,
    input  wire [  1:0] ecc_copy_beat,
    input  wire [127:0] ecc_copy_data,
    input  wire [  1:0] ecc_copy_sector_valid,
    output wire         dfi_ce_valid,
    output wire [  1:0] dfi_ce_count,
    output wire [ 24:0] dfi_ce_addr,
    output wire [  7:0] dfi_ce_synd,
    output wire [  2:0] dfi_ce_word,
    output wire         dfi_ce_rmw,
    output wire         dfi_ce_scrub,
    output wire         dfi_ue_valid,
    output wire [  1:0] dfi_ue_count,
    output wire [ 24:0] dfi_ue_addr,
    output wire [  7:0] dfi_ue_synd,
    output wire [  2:0] dfi_ue_word,
    output wire         dfi_ue_rmw,
    output wire         dfi_ue_scrub,
    output wire         dfi_poison_valid,
    output wire [  1:0] dfi_poison_count,
    output wire         dfi_scrub_done_valid,
    output wire         dfi_scrub_done_fixed,
    output wire         dfi_scrub_done_uncorr,
    output wire         dfi_mrr_valid,
    output wire [  7:0] dfi_mrr_value,
    output wire         dfi_mrr_src,
    output wire         dfi_train_rd_valid,
    output wire [127:0] dfi_train_rd_data,
    output wire         dfi_idle,
    output wire         dfi_data_busy,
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
    input  wire [  7:0] phy_mrr_value,
    output wire [  5:0] phy_ca_delay0,
    output wire [  5:0] phy_ca_delay1,
    output wire [ 23:0] phy_lane_wl_delay,
    output wire [ 23:0] phy_lane_wr_delay,
    output wire [ 23:0] phy_lane_rd_delay,
    output wire [ 27:0] phy_lane_rd_vref
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer INDEX_W = $clog2(ENTRIES);
  localparam integer MERGE_W = $clog2(MERGE_LINES);

  wire [INDEX_W-1:0] cmd_index;
  wire [INDEX_W-1:0] adm_index;
  wire [INDEX_W-1:0] wr_done_index;
  wire [INDEX_W-1:0] fill_index;
  wire [MERGE_W-1:0] cmd_merge;
  wire [MERGE_W-1:0] copy_merge;
  wire [MERGE_W-1:0] merge_done_line;

  assign cmd_index  = sched_cmd_entry[INDEX_W-1:0];
  assign adm_index  = sched_adm_entry[INDEX_W-1:0];
  assign cmd_merge  = sched_cmd_merge[MERGE_W-1:0];
  assign copy_merge = ecc_copy_merge[MERGE_W-1:0];

  generate
    if (INDEX_W < PDM_ENTRY_W) begin : g_entry_pad
      assign dfi_wr_done_entry = {{(PDM_ENTRY_W - INDEX_W) {1'b0}}, wr_done_index};
      assign dfi_fill_entry    = {{(PDM_ENTRY_W - INDEX_W) {1'b0}}, fill_index};

      /* verilator lint_off UNUSEDSIGNAL */
      wire dfi_unused_entry = ^{sched_cmd_entry[PDM_ENTRY_W-1:INDEX_W],
                                sched_adm_entry[PDM_ENTRY_W-1:INDEX_W]};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_entry_full
      assign dfi_wr_done_entry = wr_done_index;
      assign dfi_fill_entry    = fill_index;
    end

    if (MERGE_W < PDM_MERGE_W) begin : g_merge_pad
      assign dfi_merge_line = {{(PDM_MERGE_W - MERGE_W) {1'b0}}, merge_done_line};

      /* verilator lint_off UNUSEDSIGNAL */
      wire dfi_unused_merge = ^{sched_cmd_merge[PDM_MERGE_W-1:MERGE_W],
                                ecc_copy_merge[PDM_MERGE_W-1:MERGE_W]};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_merge_full
      assign dfi_merge_line = merge_done_line;
    end
  endgenerate

  // ===========================================================================
  // Source select
  // ===========================================================================
  wire       dfi_take_seq;
  wire       dfi_take_ref;
  wire       dfi_take_sched;
  wire       dfi_take_drift;
  wire       dfi_ref_first;
  wire       dfi_ref_spare;
  wire       dfi_sched_held;
  wire       dfi_sched_offer;
  wire [1:0] lane_wr_hold;

  // The scheduler withdraws a WR of a held rank itself. The issue unit still
  // refuses one, because a WR written during a window would be sent with the
  // old delay. A nearly full ECC sector-write queue holds both ranks.
  assign dfi_sched_held   = (sched_cmd == PDM_CMD_WR) && dfi_wr_hold[sched_cmd_rank];
  assign dfi_sched_offer  = sched_cmd_valid && !dfi_sched_held;

  // The tracker goes ahead of the scheduler and of refresh that is not
  // urgent, so its OSC_STOP meets the run and traffic cannot keep its other
  // commands out. It presents four commands per rank in an interval, and two
  // more for each stop that came late.
  assign dfi_take_seq     = seq_cmd_valid;
  assign dfi_ref_first    = ref_cmd_valid && ref_cmd_urgent;
  assign dfi_ref_spare    = !dfi_sched_offer && !drift_cmd_valid;
  assign dfi_take_drift   = !seq_cmd_valid && !dfi_ref_first && drift_cmd_valid;
  assign dfi_take_sched   = !seq_cmd_valid && !dfi_ref_first && !drift_cmd_valid && dfi_sched_offer;
  assign dfi_take_ref     = !seq_cmd_valid && ref_cmd_valid && (ref_cmd_urgent || dfi_ref_spare);

  assign dfi_ref_accept   = dfi_take_ref;
  assign dfi_sched_accept = dfi_take_sched;
  assign dfi_drift_accept = dfi_take_drift;
  assign dfi_wr_hold      = lane_wr_hold | {2{ecc_wr_hold}};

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
      acc_mrv  = ref_cmd_mrv;
    end else if (dfi_take_sched) begin
      acc_cmd  = sched_cmd;
      acc_rank = sched_cmd_rank;
      acc_bank = sched_cmd_bank;
      acc_row  = sched_cmd_row;
      acc_col  = sched_cmd_col;
    end else if (dfi_take_drift) begin
      acc_cmd  = drift_cmd;
      acc_rank = drift_cmd_rank;
      acc_mrf  = drift_cmd_mrf;
    end
  end

  assign dfi_acc_valid = dfi_take_seq || dfi_take_ref || dfi_take_sched || dfi_take_drift;
  assign dfi_acc_mrf   = acc_mrf;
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
  // Command kinds
  // ===========================================================================
  wire dfi_cmd_fill;
  wire dfi_cmd_wb;
  wire dfi_cmd_scrub;
  wire dfi_cmd_ecc;
  wire dfi_wr_acc_valid;
  wire dfi_rd_acc_valid;

  assign dfi_cmd_fill     = (sched_cmd_kind == PDM_KIND_ECC_FILL);
  assign dfi_cmd_wb       = (sched_cmd_kind == PDM_KIND_ECC_WB);
  assign dfi_cmd_scrub    = (sched_cmd_kind == PDM_KIND_SCRUB);
  assign dfi_cmd_ecc      = sched_cmd_ecc && !dfi_cmd_fill && !dfi_cmd_wb;
  assign dfi_wr_acc_valid = dfi_take_sched && (sched_cmd == PDM_CMD_WR);
  assign dfi_rd_acc_valid = dfi_take_sched && (sched_cmd == PDM_CMD_RD);

  // MPC reads and writes
  wire dfi_acc_mpc;
  wire dfi_mpc_rd_acc;
  wire dfi_mpc_wr_acc;
  wire dfi_rec_valid;
  wire dfi_burst_valid;

  assign dfi_acc_mpc = dfi_acc_valid && (acc_cmd == PDM_CMD_MPC);
  assign dfi_mpc_rd_acc  = dfi_acc_mpc &&
      ((acc_mrf == PDM_MPC_RDDQ_CAL) || (acc_mrf == PDM_MPC_RD_FIFO));
  assign dfi_mpc_wr_acc = dfi_acc_mpc && (acc_mrf == PDM_MPC_WR_FIFO);
  assign dfi_rec_valid = dfi_rd_acc_valid || dfi_mpc_rd_acc;
  assign dfi_burst_valid = dfi_wr_acc_valid || dfi_mpc_wr_acc;

  // ===========================================================================
  // Check bytes
  // ===========================================================================
  // Beats 1 to 3 of a line follow its admission, so the entry and the ECC flag
  // of beat 0 are held for them.
  reg                adm_ecc_q;
  reg  [INDEX_W-1:0] adm_entry_q;
  wire               adm_first;
  wire               adm_ecc;
  wire [INDEX_W-1:0] adm_entry;

  assign adm_first = (arb_beat_index == {PDM_BEAT_W{1'b0}});
  assign adm_ecc   = adm_first ? sched_adm_ecc : adm_ecc_q;
  assign adm_entry = adm_first ? adm_index : adm_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_ecc_q   <= 1'b0;
      adm_entry_q <= {INDEX_W{1'b0}};
    end else if (arb_beat_valid && adm_first) begin
      adm_ecc_q   <= sched_adm_ecc;
      adm_entry_q <= adm_index;
    end
  end

  wire                        chk_rmw_valid_s1;
  wire                        chk_rmw_scrub_s1;
  wire [                 1:0] chk_rmw_poison_s2;
  wire [         INDEX_W-1:0] chk_rmw_entry_s1;
  wire [      PDM_BEAT_W-1:0] chk_rmw_beat_s1;
  wire [      PDM_DATA_W-1:0] chk_rmw_data_s2;
  wire [                 1:0] chk_rmw_ue_s2;
  wire                        chk_wr_valid;
  wire [PDM_LINE_CHECK_W-1:0] chk_wr_bytes_s1;

  assign chk_wr_valid = dfi_wr_acc_valid && dfi_cmd_ecc;

  pdm_dfi_check #(
      .ENTRIES(ENTRIES)
  ) u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .chk_adm_valid    (arb_beat_valid && adm_ecc),
      .chk_adm_entry    (adm_entry),
      .chk_adm_beat     (arb_beat_index),
      .chk_adm_data     (arb_beat_data),
      .chk_adm_strb     (arb_beat_strb),
      .chk_rmw_valid_s1 (chk_rmw_valid_s1),
      .chk_rmw_scrub_s1 (chk_rmw_scrub_s1),
      .chk_rmw_entry_s1 (chk_rmw_entry_s1),
      .chk_rmw_beat_s1  (chk_rmw_beat_s1),
      .chk_rmw_data_s2  (chk_rmw_data_s2),
      .chk_rmw_ue_s2    (chk_rmw_ue_s2),
      .chk_rmw_poison_s2(chk_rmw_poison_s2),
      .chk_wr_valid     (chk_wr_valid),
      .chk_wr_entry     (cmd_index),
      .chk_wr_bytes_s1  (chk_wr_bytes_s1)
  );

  // Cache sector write
  reg                      ecc_wr_valid_s1;
  reg [PDM_ECC_LINE_W-1:0] ecc_wr_line_s1;
  reg [  PDM_SECTOR_W-1:0] ecc_wr_sector_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_wr_valid_s1  <= 1'b0;
      ecc_wr_line_s1   <= {PDM_ECC_LINE_W{1'b0}};
      ecc_wr_sector_s1 <= {PDM_SECTOR_W{1'b0}};
    end else begin
      ecc_wr_valid_s1 <= chk_wr_valid;
      if (chk_wr_valid) begin
        ecc_wr_line_s1   <= sched_cmd_eline;
        ecc_wr_sector_s1 <= sched_cmd_col[PDM_SECTOR_W-1:0];
      end
    end
  end

  assign dfi_ecc_wr_valid  = ecc_wr_valid_s1;
  assign dfi_ecc_wr_line   = ecc_wr_line_s1;
  assign dfi_ecc_wr_sector = ecc_wr_sector_s1;
  assign dfi_ecc_wr_bytes  = chk_wr_bytes_s1;

  // Cache sector read
  assign dfi_ecc_rd_valid  = dfi_rd_acc_valid && dfi_cmd_ecc;
  assign dfi_ecc_rd_line   = sched_cmd_eline;
  assign dfi_ecc_rd_sector = sched_cmd_col[PDM_SECTOR_W-1:0];
  assign dfi_ecc_rd_unpin  = (sched_cmd_kind == PDM_KIND_READ);

  // ===========================================================================
  // Merge lines
  // ===========================================================================
  wire                   merge_ret_valid;
  wire [    MERGE_W-1:0] merge_ret_line;
  wire [ PDM_BEAT_W-1:0] merge_ret_beat;
  wire [            1:0] merge_ret_sectors;
  wire [ PDM_DATA_W-1:0] merge_ret_data;
  wire [    MERGE_W-1:0] merge_sv_line;
  wire [PDM_SECTORS-1:0] merge_sv_bits;
  wire                   merge_rd_valid;
  wire [    MERGE_W-1:0] merge_rd_line;
  wire [ PDM_BEAT_W-1:0] merge_rd_beat;
  wire [ PDM_DATA_W-1:0] merge_rd_data;
  wire                   merge_rd_poison_valid;
  wire [            1:0] merge_rd_poison;

  pdm_dfi_merge #(
      .MERGE_LINES(MERGE_LINES)
  ) u_merge (
      .clk                  (clk),
      .rst_n                (rst_n),
      .merge_ret_valid      (merge_ret_valid),
      .merge_ret_line       (merge_ret_line),
      .merge_ret_beat       (merge_ret_beat),
      .merge_ret_sectors    (merge_ret_sectors),
      .merge_ret_data       (merge_ret_data),
      .merge_ret_poison     (chk_rmw_poison_s2),
      .ecc_copy_valid       (ecc_copy_valid),
      .ecc_copy_merge       (copy_merge),
      .ecc_copy_beat        (ecc_copy_beat),
      .ecc_copy_data        (ecc_copy_data),
      .ecc_copy_sector_valid(ecc_copy_sector_valid),
      .merge_sv_line        (merge_sv_line),
      .merge_sv_bits        (merge_sv_bits),
      .merge_rd_valid       (merge_rd_valid),
      .merge_rd_line        (merge_rd_line),
      .merge_rd_beat        (merge_rd_beat),
      .merge_rd_data        (merge_rd_data),
      .merge_rd_poison_valid(merge_rd_poison_valid),
      .merge_rd_poison      (merge_rd_poison)
  );

  // ===========================================================================
  // Write data
  // ===========================================================================
  wire dfi_wdata_busy;

  pdm_dfi_wdata #(
      .ENTRIES(ENTRIES),
      .MERGE_W(MERGE_W)
  ) u_wdata (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsw_tim_load     (fsw_tim_load),
      .cfg_wl           (cfg_wl),
      .sched_adm_valid  (sched_adm_valid),
      .sched_adm_entry  (adm_index),
      .arb_beat_valid   (arb_beat_valid),
      .arb_beat_index   (arb_beat_index),
      .arb_beat_data    (arb_beat_data),
      .arb_beat_strb    (arb_beat_strb),
      .dfi_wr_acc_valid (dfi_burst_valid),
      .dfi_wr_acc_entry (cmd_index),
      .dfi_wr_acc_rmw   (sched_cmd_kind == PDM_KIND_RMW),
      .dfi_wr_acc_wb    (dfi_cmd_wb || dfi_cmd_scrub),
      .dfi_wr_acc_merge (cmd_merge),
      .dfi_wr_acc_fifo  (dfi_mpc_wr_acc),
      .dfi_wr_acc_seed  (acc_mrv),
      .merge_rd_valid   (merge_rd_valid),
      .merge_rd_line    (merge_rd_line),
      .merge_rd_beat    (merge_rd_beat),
      .merge_rd_data    (merge_rd_data),
      .dfi_wr_done_valid(dfi_wr_done_valid),
      .dfi_wr_done_entry(wr_done_index),
      .dfi_wdata_busy   (dfi_wdata_busy),
      .phy_wr_valid     (phy_wr_valid),
      .phy_wr_data      (phy_wr_data)
  );

  // ===========================================================================
  // Read return
  // ===========================================================================
  wire dfi_mrr_acc_valid;
  wire dfi_rdret_busy;
  wire dfi_merge_uncorr;
  wire dfi_merge_scrub;

  assign dfi_mrr_acc_valid = dfi_acc_valid && (acc_cmd == PDM_CMD_MRR);

  pdm_dfi_rdret #(
      .INDEX_W(INDEX_W),
      .MERGE_W(MERGE_W)
  ) u_rdret (
      .clk               (clk),
      .rst_n             (rst_n),
      .dfi_rd_acc_valid  (dfi_rec_valid),
      .dfi_rd_acc_kind   (dfi_mpc_rd_acc ? PDM_KIND_TRAIN : sched_cmd_kind),
      .dfi_rd_acc_port   (sched_cmd_port),
      .dfi_rd_acc_slot   (sched_cmd_slot),
      .dfi_rd_acc_merge  (cmd_merge),
      .dfi_rd_acc_entry  (cmd_index),
      .dfi_rd_acc_eline  (sched_cmd_eline),
      .dfi_rd_acc_ecc    (!dfi_mpc_rd_acc && dfi_cmd_ecc),
      .dfi_rd_acc_rank   (acc_rank),
      .dfi_rd_acc_bank   (sched_cmd_bank),
      .dfi_rd_acc_row    (sched_cmd_row),
      .dfi_rd_acc_col    (sched_cmd_col),
      .ecc_rd_bytes      (ecc_rd_bytes),
      .dfi_mrr_acc_valid (dfi_mrr_acc_valid),
      .dfi_mrr_acc_src   (dfi_take_drift ? PDM_MRR_SRC_DRIFT : PDM_MRR_SRC_REF),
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
      .dfi_fill_valid    (dfi_fill_valid),
      .dfi_fill_line     (dfi_fill_line),
      .dfi_fill_beat     (dfi_fill_beat),
      .dfi_fill_entry    (fill_index),
      .dfi_fill_data     (dfi_fill_data),
      .merge_ret_valid   (merge_ret_valid),
      .merge_ret_line    (merge_ret_line),
      .merge_ret_beat    (merge_ret_beat),
      .merge_ret_sectors (merge_ret_sectors),
      .merge_ret_data    (merge_ret_data),
      .merge_sv_line     (merge_sv_line),
      .merge_sv_bits     (merge_sv_bits),
      .chk_rmw_valid_s1  (chk_rmw_valid_s1),
      .chk_rmw_scrub_s1  (chk_rmw_scrub_s1),
      .chk_rmw_entry_s1  (chk_rmw_entry_s1),
      .chk_rmw_beat_s1   (chk_rmw_beat_s1),
      .chk_rmw_data_s2   (chk_rmw_data_s2),
      .chk_rmw_ue_s2     (chk_rmw_ue_s2),
      .dfi_merge_valid   (dfi_merge_valid),
      .dfi_merge_line    (merge_done_line),
      .dfi_merge_fixed   (dfi_merge_fixed),
      .dfi_merge_uncorr  (dfi_merge_uncorr),
      .dfi_merge_scrub   (dfi_merge_scrub),
      .dfi_ce_valid      (dfi_ce_valid),
      .dfi_ce_count      (dfi_ce_count),
      .dfi_ce_addr       (dfi_ce_addr),
      .dfi_ce_synd       (dfi_ce_synd),
      .dfi_ce_word       (dfi_ce_word),
      .dfi_ce_rmw        (dfi_ce_rmw),
      .dfi_ce_scrub      (dfi_ce_scrub),
      .dfi_ue_valid      (dfi_ue_valid),
      .dfi_ue_count      (dfi_ue_count),
      .dfi_ue_addr       (dfi_ue_addr),
      .dfi_ue_synd       (dfi_ue_synd),
      .dfi_ue_word       (dfi_ue_word),
      .dfi_ue_rmw        (dfi_ue_rmw),
      .dfi_ue_scrub      (dfi_ue_scrub),
      .dfi_mrr_valid     (dfi_mrr_valid),
      .dfi_mrr_value     (dfi_mrr_value),
      .dfi_mrr_src       (dfi_mrr_src),
      .dfi_train_rd_valid(dfi_train_rd_valid),
      .dfi_train_rd_data (dfi_train_rd_data),
      .dfi_rdret_busy    (dfi_rdret_busy)
  );

  // ===========================================================================
  // Poison and scrub reports
  // ===========================================================================
  reg                       poison_valid_q;
  reg  [               1:0] poison_count_q;
  reg                       scrub_uncorr_q;
  reg  [PDM_ECC_LINE_W-1:0] scrub_eline_q;
  reg                       scrub_unpin_q;
  reg                       scrub_done_q;
  reg                       scrub_done_fixed_q;
  reg                       scrub_done_uncorr_q;
  wire                      scrub_clean;
  wire                      scrub_wr_done;

  // Words go out poisoned with the WR beats that carry them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid_q <= 1'b0;
      poison_count_q <= 2'b00;
    end else begin
      poison_valid_q <= merge_rd_poison_valid && (merge_rd_poison != 2'b00);
      poison_count_q <= {1'b0, merge_rd_poison[0]} + {1'b0, merge_rd_poison[1]};
    end
  end

  // Only one scrub is in flight, so its cache line is kept from its RD. A
  // scrub freed at its merge report gives back its pin here, because it
  // issues no WR. The uncorrectable flag of the report is kept for a scrub
  // freed at its write done.
  assign scrub_clean   = sched_scrub_done && !sched_scrub_fixed;
  assign scrub_wr_done = sched_scrub_done && sched_scrub_fixed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_uncorr_q      <= 1'b0;
      scrub_eline_q       <= {PDM_ECC_LINE_W{1'b0}};
      scrub_unpin_q       <= 1'b0;
      scrub_done_q        <= 1'b0;
      scrub_done_fixed_q  <= 1'b0;
      scrub_done_uncorr_q <= 1'b0;
    end else begin
      if (dfi_rd_acc_valid && dfi_cmd_scrub) begin
        scrub_eline_q <= sched_cmd_eline;
      end
      if (dfi_merge_valid && dfi_merge_scrub) begin
        scrub_uncorr_q <= dfi_merge_uncorr;
      end
      scrub_unpin_q       <= scrub_clean;
      scrub_done_q        <= scrub_clean || scrub_wr_done;
      scrub_done_fixed_q  <= scrub_wr_done;
      scrub_done_uncorr_q <= scrub_clean ? dfi_merge_uncorr : (scrub_wr_done && scrub_uncorr_q);
    end
  end

  assign dfi_poison_valid      = poison_valid_q;
  assign dfi_poison_count      = poison_count_q;
  assign dfi_ecc_unpin_valid   = scrub_unpin_q;
  assign dfi_ecc_unpin_line    = scrub_eline_q;
  assign dfi_scrub_done_valid  = scrub_done_q;
  assign dfi_scrub_done_fixed  = scrub_done_fixed_q;
  assign dfi_scrub_done_uncorr = scrub_done_uncorr_q;

  // ===========================================================================
  // CA delay
  // ===========================================================================
  // The loaded taps are kept apart from the port registers, so the port
  // returns to them when training lets go of its rank.
  reg  [PDM_TAP_W-1:0] ca_load0_q;
  reg  [PDM_TAP_W-1:0] ca_load1_q;
  reg  [PDM_TAP_W-1:0] ca_delay0_q;
  reg  [PDM_TAP_W-1:0] ca_delay1_q;
  wire [PDM_TAP_W-1:0] ca_load0_d;
  wire [PDM_TAP_W-1:0] ca_load1_d;
  wire                 ca_train0;
  wire                 ca_train1;

  assign ca_load0_d = fsw_tim_load ? cfg_ca_delay[0+:PDM_TAP_W] : ca_load0_q;
  assign ca_load1_d = fsw_tim_load ? cfg_ca_delay[PDM_TAP_W+:PDM_TAP_W] : ca_load1_q;
  assign ca_train0  = cat_delay_valid && !fsw_cat_rank;
  assign ca_train1  = cat_delay_valid && fsw_cat_rank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_load0_q  <= {PDM_TAP_W{1'b0}};
      ca_load1_q  <= {PDM_TAP_W{1'b0}};
      ca_delay0_q <= {PDM_TAP_W{1'b0}};
      ca_delay1_q <= {PDM_TAP_W{1'b0}};
    end else begin
      ca_load0_q  <= ca_load0_d;
      ca_load1_q  <= ca_load1_d;
      ca_delay0_q <= ca_train0 ? cat_delay : ca_load0_d;
      ca_delay1_q <= ca_train1 ? cat_delay : ca_load1_d;
    end
  end

  assign phy_ca_delay0 = ca_delay0_q;
  assign phy_ca_delay1 = ca_delay1_q;

  // ===========================================================================
  // Lane delays and update window
  // ===========================================================================
  pdm_dfi_lane u_lane (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsw_tim_load     (fsw_tim_load),
      .cfg_wl           (cfg_wl),
      .cfg_drift_en     (cfg_drift_en),
      .cfg_lane_wl      (cfg_lane_wl),
      .cfg_lane_wr      (cfg_lane_wr),
      .cfg_lane_rd      (cfg_lane_rd),
      .cfg_lane_rd_vref (cfg_lane_rd_vref),
      .fsw_dqt_rank     (fsw_dqt_rank),
      .dqt_lane_valid   (dqt_lane_valid),
      .dqt_lane_wl_delay(dqt_lane_wl_delay),
      .dqt_lane_wr_delay(dqt_lane_wr_delay),
      .dqt_lane_rd_delay(dqt_lane_rd_delay),
      .dqt_lane_rd_vref (dqt_lane_rd_vref),
      .drift_upd_req    (drift_upd_req),
      .drift_upd_rank   (drift_upd_rank),
      .drift_upd_delay  (drift_upd_delay),
      .drift_measured   (drift_measured),
      .drift_limit      (drift_limit),
      .chan_peer_limit  (chan_peer_limit),
      .cfg_dq_stale     (cfg_dq_stale),
      .lane_wr_acc_valid(dfi_burst_valid),
      .lane_wr_acc_rank (acc_rank),
      .lane_wr_hold     (lane_wr_hold),
      .dfi_upd_done     (dfi_upd_done),
      .phy_lane_wl_delay(phy_lane_wl_delay),
      .phy_lane_wr_delay(phy_lane_wr_delay),
      .phy_lane_rd_delay(phy_lane_rd_delay),
      .phy_lane_rd_vref (phy_lane_rd_vref)
  );

  // ===========================================================================
  // Idle and data in flight
  // ===========================================================================
  assign dfi_idle = !phy_cmd_valid_q && !dfi_wdata_busy && !dfi_rdret_busy && !ecc_wr_valid_s1 &&
      !scrub_unpin_q && !scrub_done_q && !poison_valid_q;
  assign dfi_data_busy = dfi_wdata_busy || dfi_rdret_busy;

endmodule
