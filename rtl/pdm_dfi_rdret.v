// =============================================================================
// pdm_dfi_rdret.v : read tracking and read data return
// =============================================================================

module pdm_dfi_rdret (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         dfi_rd_acc_valid,
    input  wire [  2:0] dfi_rd_acc_kind,
    input  wire [  1:0] dfi_rd_acc_port,
    input  wire [  3:0] dfi_rd_acc_slot,
    input  wire [  2:0] dfi_rd_acc_merge,
    input  wire         dfi_mrr_acc_valid,
    input  wire         phy_rd_valid,
    input  wire [127:0] phy_rd_data,
    input  wire         phy_mrr_valid,
    input  wire [  7:0] phy_mrr_value,
    output wire         chan_ret_valid,
    output wire [  1:0] chan_ret_port,
    output wire [  3:0] chan_ret_slot,
    output wire [  1:0] chan_ret_beat,
    output wire [127:0] chan_ret_data,
    output wire         chan_ret_err,
    output wire         dfi_merge_wr_valid,
    output wire [  2:0] dfi_merge_wr_line,
    output wire [  1:0] dfi_merge_wr_beat,
    output wire [127:0] dfi_merge_wr_data,
    output wire         dfi_merge_valid,
    output wire [  2:0] dfi_merge_line,
    output wire         dfi_mrr_valid,
    output wire [  7:0] dfi_mrr_value,
    output wire         dfi_rdret_busy
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer TRACK_AW = $clog2(PDM_RD_TRACK_DEPTH);
  localparam integer TRACK_W = PDM_KIND_W + PDM_PORT_W + PDM_SLOT_W + PDM_MERGE_W;
  localparam integer MRR_COUNT_W = TRACK_AW + 1;

  localparam integer BEAT_LAST_INT = PDM_BEATS - 1;
  localparam [PDM_BEAT_W-1:0] BEAT_LAST = BEAT_LAST_INT[PDM_BEAT_W-1:0];
  localparam [PDM_BEAT_W-1:0] BEAT_ONE = {{(PDM_BEAT_W - 1) {1'b0}}, 1'b1};
  localparam [MRR_COUNT_W-1:0] MRR_ONE = {{(MRR_COUNT_W - 1) {1'b0}}, 1'b1};

  // ===========================================================================
  // Tracking FIFO
  // ===========================================================================
  // Records are pushed in the PHY command cycle, one cycle after the accept,
  // which is still ahead of the earliest read data.
  reg                track_push_s1;
  reg  [TRACK_W-1:0] track_data_s1;
  wire               track_pop;
  wire [TRACK_W-1:0] track_head;
  wire               track_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               track_full;
  wire [ TRACK_AW:0] track_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_push_s1 <= 1'b0;
      track_data_s1 <= {TRACK_W{1'b0}};
    end else begin
      track_push_s1 <= dfi_rd_acc_valid;
      track_data_s1 <= {dfi_rd_acc_kind, dfi_rd_acc_port, dfi_rd_acc_slot, dfi_rd_acc_merge};
    end
  end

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

  wire [ PDM_KIND_W-1:0] head_kind;
  wire [ PDM_PORT_W-1:0] head_port;
  wire [ PDM_SLOT_W-1:0] head_slot;
  wire [PDM_MERGE_W-1:0] head_merge;
  wire                   head_to_port;
  wire                   head_to_merge;

  assign {head_kind, head_port, head_slot, head_merge} = track_head;
  assign head_to_port = (head_kind == PDM_KIND_READ);
  assign head_to_merge = (head_kind == PDM_KIND_RMW) || (head_kind == PDM_KIND_ECC_WB) ||
      (head_kind == PDM_KIND_SCRUB);

  // ===========================================================================
  // Beat count
  // ===========================================================================
  reg [PDM_BEAT_W-1:0] rd_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q <= {PDM_BEAT_W{1'b0}};
    end else if (phy_rd_valid) begin
      rd_beat_q <= rd_beat_q + BEAT_ONE;
    end
  end

  assign track_pop = phy_rd_valid && (rd_beat_q == BEAT_LAST);

  // ===========================================================================
  // Return stage
  // ===========================================================================
  reg                   ret_port_valid_q;
  reg                   ret_merge_valid_q;
  reg [ PDM_PORT_W-1:0] ret_port_q;
  reg [ PDM_SLOT_W-1:0] ret_slot_q;
  reg [ PDM_BEAT_W-1:0] ret_beat_q;
  reg [PDM_MERGE_W-1:0] ret_merge_q;
  reg [ PDM_DATA_W-1:0] ret_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_port_valid_q  <= 1'b0;
      ret_merge_valid_q <= 1'b0;
      ret_port_q        <= {PDM_PORT_W{1'b0}};
      ret_slot_q        <= {PDM_SLOT_W{1'b0}};
      ret_beat_q        <= {PDM_BEAT_W{1'b0}};
      ret_merge_q       <= {PDM_MERGE_W{1'b0}};
      ret_data_q        <= {PDM_DATA_W{1'b0}};
    end else begin
      ret_port_valid_q  <= phy_rd_valid && head_to_port;
      ret_merge_valid_q <= phy_rd_valid && head_to_merge;
      if (phy_rd_valid) begin
        ret_port_q  <= head_port;
        ret_slot_q  <= head_slot;
        ret_beat_q  <= rd_beat_q;
        ret_merge_q <= head_merge;
        ret_data_q  <= phy_rd_data;
      end
    end
  end

  assign chan_ret_valid     = ret_port_valid_q;
  assign chan_ret_port      = ret_port_q;
  assign chan_ret_slot      = ret_slot_q;
  assign chan_ret_beat      = ret_beat_q;
  assign chan_ret_data      = ret_data_q;
  assign chan_ret_err       = 1'b0;

  assign dfi_merge_wr_valid = ret_merge_valid_q;
  assign dfi_merge_wr_line  = ret_merge_q;
  assign dfi_merge_wr_beat  = ret_beat_q;
  assign dfi_merge_wr_data  = ret_data_q;

  // The merge line is complete in the cycle after its last beat is written.
  reg                   merge_done_q;
  reg [PDM_MERGE_W-1:0] merge_done_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_done_q      <= 1'b0;
      merge_done_line_q <= {PDM_MERGE_W{1'b0}};
    end else begin
      merge_done_q      <= ret_merge_valid_q && (ret_beat_q == BEAT_LAST);
      merge_done_line_q <= ret_merge_q;
    end
  end

  assign dfi_merge_valid = merge_done_q;
  assign dfi_merge_line  = merge_done_line_q;

  // ===========================================================================
  // MRR responses
  // ===========================================================================
  // MRR answers come back on their own strobe in MRR order, unordered against
  // read data, so they are counted here and never enter the tracking FIFO.
  reg                   mrr_push_s1;
  reg [MRR_COUNT_W-1:0] mrr_pending_q;
  reg                   mrr_valid_q;
  reg [  PDM_MRV_W-1:0] mrr_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_push_s1 <= 1'b0;
    end else begin
      mrr_push_s1 <= dfi_mrr_acc_valid;
    end
  end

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
    end else begin
      mrr_valid_q <= phy_mrr_valid;
      if (phy_mrr_valid) begin
        mrr_value_q <= phy_mrr_value;
      end
    end
  end

  assign dfi_mrr_valid = mrr_valid_q;
  assign dfi_mrr_value = mrr_value_q;

  assign dfi_rdret_busy = track_push_s1 || !track_empty || mrr_push_s1 ||
      (mrr_pending_q != {MRR_COUNT_W{1'b0}}) || ret_port_valid_q || ret_merge_valid_q ||
      merge_done_q || mrr_valid_q;

endmodule
