// =============================================================================
// pdm_phyif_checker.sv : PHY-side command and data protocol
// =============================================================================

module pdm_phyif_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fsw_tim_load,
    input logic [ 7:0] cfg_wl,
    input logic        seq_cmd_valid,
    input logic        ref_cmd_valid,
    input logic        dfi_ref_accept,
    input logic        sched_cmd_valid,
    input logic        dfi_sched_accept,
    input logic        dfi_drift_accept,
    input logic        dfi_acc_valid,
    input logic [ 3:0] dfi_acc_cmd,
    input logic        dfi_acc_rank,
    input logic [ 2:0] dfi_acc_bank,
    input logic        phy_cmd_valid,
    input logic [ 3:0] phy_cmd,
    input logic        phy_cmd_rank,
    input logic [ 2:0] phy_cmd_bank,
    input logic [ 3:0] phy_cmd_mrf,
    input logic        phy_wr_valid,
    input logic        phy_rd_valid,
    input logic        phy_mrr_valid,
    input logic [ 5:0] phy_ca_delay0,
    input logic [ 5:0] phy_ca_delay1,
    input logic [11:0] cfg_ca_delay,
    input logic        fsw_cat_rank,
    input logic        cat_delay_valid,
    input logic [ 5:0] cat_delay
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  `include "pdm_defs.vh"

  localparam integer WL_MIN = 2;
  localparam integer DUE_W = 264;
  localparam integer RD_BEATS = 4;
  localparam integer COUNT_W = 16;

  // ===========================================================================
  // Write latency copy
  // ===========================================================================
  logic [7:0] wl_q;
  logic       wl_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_q        <= 8'd0;
      wl_loaded_q <= 1'b0;
    end else if (fsw_tim_load) begin
      wl_q        <= cfg_wl;
      wl_loaded_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Write data windows
  // ===========================================================================
  logic             phy_wr;
  logic             phy_rd;
  logic             phy_mrr;
  logic [DUE_W-1:0] wr_due_q;
  logic [DUE_W-1:0] wr_window;

  // WR_FIFO drives its line as a WR, and RDDQ_CAL and RD_FIFO return one as
  // a RD.
  assign phy_wr    = phy_cmd_valid && ((phy_cmd == PDM_CMD_WR) ||
                                       ((phy_cmd == PDM_CMD_MPC) && (phy_cmd_mrf == PDM_MPC_WR_FIFO)));
  assign phy_rd    = phy_cmd_valid && ((phy_cmd == PDM_CMD_RD) ||
                                       ((phy_cmd == PDM_CMD_MPC) &&
                                        ((phy_cmd_mrf == PDM_MPC_RDDQ_CAL) ||
                                         (phy_cmd_mrf == PDM_MPC_RD_FIFO))));
  assign phy_mrr = phy_cmd_valid && phy_cmd == PDM_CMD_MRR;

  // Bit k stands for k + 1 cycles after this one
  assign wr_window = {{(DUE_W - 4) {1'b0}}, 4'b1111} << (wl_q - 8'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_due_q <= '0;
    end else begin
      wr_due_q <= (wr_due_q >> 1) | (phy_wr ? wr_window : '0);
    end
  end

  // ===========================================================================
  // Outstanding reads
  // ===========================================================================
  logic [COUNT_W-1:0] rd_beats_q;
  logic [COUNT_W-1:0] mrr_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beats_q  <= '0;
      mrr_count_q <= '0;
    end else begin
      rd_beats_q <= rd_beats_q + (phy_rd ? COUNT_W'(RD_BEATS) : '0)
          - (phy_rd_valid ? COUNT_W'(1) : '0);
      mrr_count_q <= mrr_count_q + (phy_mrr ? COUNT_W'(1) : '0)
          - (phy_mrr_valid ? COUNT_W'(1) : '0);
    end
  end

  // ===========================================================================
  // Accepted command registered to the PHY
  // ===========================================================================
  logic       acc_valid_q;
  logic [3:0] acc_cmd_q;
  logic       acc_rank_q;
  logic [2:0] acc_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      acc_cmd_q   <= PDM_CMD_NOP;
      acc_rank_q  <= 1'b0;
      acc_bank_q  <= 3'd0;
    end else begin
      acc_valid_q <= dfi_acc_valid;
      acc_cmd_q   <= dfi_acc_cmd;
      acc_rank_q  <= dfi_acc_rank;
      acc_bank_q  <= dfi_acc_bank;
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================
  a_phy_valid_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({phy_cmd_valid, phy_wr_valid}));

  a_phy_cmd_known :
  assert property (@(posedge clk) disable iff (!armed) phy_cmd_valid |-> !$isunknown(
      {phy_cmd, phy_cmd_rank}
  ));

  a_phy_cmd_legal :
  assert property (@(posedge clk) disable iff (!armed)
    phy_cmd_valid |-> phy_cmd >= PDM_CMD_ACT && phy_cmd <= PDM_CMD_MPC);

  // One accept per cycle, the sequencer always taken
  a_one_source_accepted :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      {seq_cmd_valid, dfi_ref_accept, dfi_sched_accept, dfi_drift_accept}
  ));

  a_ref_accept_valid :
  assert property (@(posedge clk) disable iff (!armed) dfi_ref_accept |-> ref_cmd_valid);

  a_sched_accept_valid :
  assert property (@(posedge clk) disable iff (!armed) dfi_sched_accept |-> sched_cmd_valid);

  a_acc_valid :
  assert property (@(posedge clk) disable iff (!armed)
    dfi_acc_valid == (seq_cmd_valid || dfi_ref_accept || dfi_sched_accept || dfi_drift_accept));

  a_phy_cmd_registered :
  assert property (@(posedge clk) disable iff (!armed) phy_cmd_valid == acc_valid_q);

  a_phy_cmd_matches_accept :
  assert property (@(posedge clk) disable iff (!armed)
    phy_cmd_valid |-> phy_cmd == acc_cmd_q && phy_cmd_rank == acc_rank_q);

  a_phy_bank_matches_accept :
  assert property (@(posedge clk) disable iff (!armed)
    phy_cmd_valid && (phy_cmd == PDM_CMD_RD || phy_cmd == PDM_CMD_WR || phy_cmd == PDM_CMD_ACT
                      || phy_cmd == PDM_CMD_PRE || phy_cmd == PDM_CMD_REFPB)
    |-> phy_cmd_bank == acc_bank_q);

  // ===========================================================================
  // Write data
  // ===========================================================================
  a_wl_supported :
  assert property (@(posedge clk) disable iff (!armed) fsw_tim_load |-> cfg_wl >= 8'(WL_MIN));

  a_wr_after_load :
  assert property (@(posedge clk) disable iff (!armed) phy_wr |-> wl_loaded_q);

  a_wr_data_in_window :
  assert property (@(posedge clk) disable iff (!armed) phy_wr_valid |-> wr_due_q[0]);

  a_wr_data_complete :
  assert property (@(posedge clk) disable iff (!armed) wr_due_q[0] |-> phy_wr_valid);

  // ===========================================================================
  // Read data
  // ===========================================================================
  a_rd_data_outstanding :
  assert property (@(posedge clk) disable iff (!armed) phy_rd_valid |-> rd_beats_q != '0);

  a_mrr_outstanding :
  assert property (@(posedge clk) disable iff (!armed) phy_mrr_valid |-> mrr_count_q != '0);

  // ===========================================================================
  // CA delay
  // ===========================================================================
  // Each tap is the training tap of the cycle before while training drives
  // its rank, and otherwise the value of the last load.
  logic [5:0] ca_loaded0_q;
  logic [5:0] ca_loaded1_q;
  logic       ca_loaded_q;
  logic [5:0] ca_expect0_q;
  logic [5:0] ca_expect1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_loaded0_q <= '0;
      ca_loaded1_q <= '0;
      ca_loaded_q  <= 1'b0;
      ca_expect0_q <= '0;
      ca_expect1_q <= '0;
    end else begin
      if (fsw_tim_load) begin
        ca_loaded0_q <= cfg_ca_delay[5:0];
        ca_loaded1_q <= cfg_ca_delay[11:6];
        ca_loaded_q  <= 1'b1;
      end
      ca_expect0_q <= (cat_delay_valid && !fsw_cat_rank) ? cat_delay :
          fsw_tim_load ? cfg_ca_delay[5:0] : ca_loaded0_q;
      ca_expect1_q <= (cat_delay_valid && fsw_cat_rank) ? cat_delay :
          fsw_tim_load ? cfg_ca_delay[11:6] : ca_loaded1_q;
    end
  end

  a_ca_delay_source :
  assert property (@(posedge clk) disable iff (!armed)
    phy_ca_delay0 == ca_expect0_q && phy_ca_delay1 == ca_expect1_q);

  // Training starts after the first load
  a_ca_train_loaded :
  assert property (@(posedge clk) disable iff (!armed) cat_delay_valid |-> ca_loaded_q);

endmodule

bind pdm_dfi pdm_phyif_checker u_pdm_phyif_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fsw_tim_load    (fsw_tim_load),
    .cfg_wl          (cfg_wl),
    .seq_cmd_valid   (seq_cmd_valid),
    .ref_cmd_valid   (ref_cmd_valid),
    .dfi_ref_accept  (dfi_ref_accept),
    .sched_cmd_valid (sched_cmd_valid),
    .dfi_sched_accept(dfi_sched_accept),
    .dfi_drift_accept(dfi_drift_accept),
    .dfi_acc_valid   (dfi_acc_valid),
    .dfi_acc_cmd     (dfi_acc_cmd),
    .dfi_acc_rank    (dfi_acc_rank),
    .dfi_acc_bank    (dfi_acc_bank),
    .phy_cmd_valid   (phy_cmd_valid),
    .phy_cmd         (phy_cmd),
    .phy_cmd_rank    (phy_cmd_rank),
    .phy_cmd_bank    (phy_cmd_bank),
    .phy_cmd_mrf     (phy_cmd_mrf),
    .phy_wr_valid    (phy_wr_valid),
    .phy_rd_valid    (phy_rd_valid),
    .phy_mrr_valid   (phy_mrr_valid),
    .phy_ca_delay0   (phy_ca_delay0),
    .phy_ca_delay1   (phy_ca_delay1),
    .cfg_ca_delay    (cfg_ca_delay),
    .fsw_cat_rank    (fsw_cat_rank),
    .cat_delay_valid (cat_delay_valid),
    .cat_delay       (cat_delay)
);
