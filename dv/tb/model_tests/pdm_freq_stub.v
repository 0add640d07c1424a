// =============================================================================
// pdm_freq_stub.v : sequencer and PHY port stand-in for model tests
// =============================================================================

module pdm_freq_stub (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         seq_req,
    input  wire [  1:0] seq_sp,
    output reg          phy_freq_req,
    output reg  [  1:0] phy_freq_sp,
    input  wire         phy_freq_ack,
    input  wire         phy_freq_ready,
    input  wire [  1:0] phy_freq_ready_sp,
    output reg          seq_ack_q,
    output reg          seq_ready_q,
    output reg  [  1:0] seq_ready_sp_q,
    output reg  [ 31:0] seq_edges_q,
    // The PHY ports are driven and read by the Python models alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         phy0_cmd_valid,
    input  wire [  3:0] phy0_cmd,
    input  wire         phy0_cmd_rank,
    input  wire [  2:0] phy0_cmd_bank,
    input  wire [ 15:0] phy0_cmd_row,
    input  wire [  4:0] phy0_cmd_col,
    input  wire [  3:0] phy0_cmd_mrf,
    input  wire [  7:0] phy0_cmd_mrv,
    input  wire         phy0_wr_valid,
    input  wire [127:0] phy0_wr_data,
    input  wire         phy0_rd_valid,
    input  wire [127:0] phy0_rd_data,
    input  wire         phy0_mrr_valid,
    input  wire [  7:0] phy0_mrr_value,
    input  wire         phy0_ca_valid,
    input  wire         phy0_ca_rank,
    input  wire [  5:0] phy0_ca_pattern,
    input  wire [  6:0] phy0_ca_vref,
    input  wire         phy0_ca_sample_valid,
    input  wire [  5:0] phy0_ca_sample,
    input  wire [  5:0] phy0_ca_delay0,
    input  wire [  5:0] phy0_ca_delay1,
    input  wire         phy0_reset_n,
    input  wire [  1:0] phy0_cke,
    input  wire         phy1_cmd_valid,
    input  wire [  3:0] phy1_cmd,
    input  wire         phy1_cmd_rank,
    input  wire [  2:0] phy1_cmd_bank,
    input  wire [ 15:0] phy1_cmd_row,
    input  wire [  4:0] phy1_cmd_col,
    input  wire [  3:0] phy1_cmd_mrf,
    input  wire [  7:0] phy1_cmd_mrv,
    input  wire         phy1_wr_valid,
    input  wire [127:0] phy1_wr_data,
    input  wire         phy1_rd_valid,
    input  wire [127:0] phy1_rd_data,
    input  wire         phy1_mrr_valid,
    input  wire [  7:0] phy1_mrr_value,
    input  wire         phy1_ca_valid,
    input  wire         phy1_ca_rank,
    input  wire [  5:0] phy1_ca_pattern,
    input  wire [  6:0] phy1_ca_vref,
    input  wire         phy1_ca_sample_valid,
    input  wire [  5:0] phy1_ca_sample,
    input  wire [  5:0] phy1_ca_delay0,
    input  wire [  5:0] phy1_ca_delay1,
    input  wire         phy1_reset_n,
    input  wire [  1:0] phy1_cke
    /* verilator lint_on UNUSEDSIGNAL */
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_freq_req   <= 1'b0;
      phy_freq_sp    <= 2'd0;
      seq_ack_q      <= 1'b0;
      seq_ready_q    <= 1'b0;
      seq_ready_sp_q <= 2'd0;
      seq_edges_q    <= 32'd0;
    end else begin
      phy_freq_req   <= seq_req;
      phy_freq_sp    <= seq_sp;
      seq_ack_q      <= phy_freq_ack;
      seq_ready_q    <= phy_freq_ready;
      seq_ready_sp_q <= phy_freq_ready_sp;
      seq_edges_q    <= seq_edges_q + 32'd1;
    end
  end

endmodule
