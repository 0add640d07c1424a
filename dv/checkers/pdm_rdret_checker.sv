// =============================================================================
// pdm_rdret_checker.sv : read tracking FIFO occupancy assertions
// =============================================================================

module pdm_rdret_checker #(
    parameter integer DEPTH   = 16,
    parameter integer ADDR_W  = 4,
    parameter integer FIELD_W = 51
) (
    input logic               clk,
    input logic               rst_n,
    input logic               track_push,
    input logic               track_full,
    input logic [   ADDR_W:0] track_count,
    input logic               dfi_ce_valid,
    input logic               dfi_ce_rmw,
    input logic               dfi_ce_scrub,
    input logic               dfi_ue_rmw,
    input logic               dfi_ue_scrub,
    input logic               dfi_merge_valid,
    input logic               dfi_merge_fixed,
    input logic               dfi_merge_scrub,
    input logic [FIELD_W-1:0] track_fields,
    input logic [FIELD_W-1:0] track_head_fields,
    input logic               track_pop,
    input logic               phy_rd_valid
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // ===========================================================================
  // Overflow
  // ===========================================================================
  // The FIFO has no back-pressure and drops a record pushed while full, even
  // in a cycle that also pops. A failure here means the PHY read latency is
  // past its specification limit or RDs were issued closer than tCCD.
  a_track_push_not_full :
  assert property (@(posedge clk) disable iff (!armed) track_push |-> !track_full);

  a_track_count_in_range :
  assert property (@(posedge clk) disable iff (!armed) int'(track_count) <= DEPTH);

  // ===========================================================================
  // Scrub reports
  // ===========================================================================
  a_report_one_flag :
  assert property (@(posedge clk) disable iff (!armed)
      !(dfi_ce_rmw && dfi_ce_scrub) && !(dfi_ue_rmw && dfi_ue_scrub));

  a_merge_flags_with_merge :
  assert property (@(posedge clk) disable iff (!armed)
      !dfi_merge_valid |-> !dfi_merge_fixed && !dfi_merge_scrub);

  // A corrected word of a merge read is reported before the line's merge. The
  // next line's first report can come in the cycle of that merge.
  logic ce_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_seen_q <= 1'b0;
    end else begin
      ce_seen_q <= (ce_seen_q && !dfi_merge_valid) ||
          (dfi_ce_valid && (dfi_ce_rmw || dfi_ce_scrub));
    end
  end

  a_merge_fixed_reported :
  assert property (@(posedge clk) disable iff (!armed)
      dfi_merge_valid && dfi_merge_scrub |-> dfi_merge_fixed == ce_seen_q);

  // ===========================================================================
  // Record order (twins of the formal harness)
  // ===========================================================================
  // A queue of the records pushed and not yet popped, kept apart from the
  // FIFO, so that a lost, repeated or reordered record shows at its beats.
  logic [FIELD_W-1:0] shadow[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (track_pop && (shadow.size() != 0)) begin
        void'(shadow.pop_front());
      end
      if (track_push) begin
        shadow.push_back(track_fields);
      end
    end
  end

  a_track_beat_record :
  assert property (@(posedge clk) disable iff (!armed)
      phy_rd_valid |-> (shadow.size() != 0) && (track_head_fields == shadow[0]));

  a_track_count_shadow :
  assert property (@(posedge clk) disable iff (!armed) int'(track_count) == shadow.size());

endmodule

bind pdm_dfi_rdret pdm_rdret_checker #(
    .DEPTH  (PDM_RD_TRACK_DEPTH),
    .ADDR_W (TRACK_AW),
    .FIELD_W(TRACK_W - PDM_LINE_CHECK_W)
) u_pdm_rdret_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .track_push       (track_push_s1),
    .track_full       (track_full),
    .track_count      (track_count),
    .dfi_ce_valid     (dfi_ce_valid),
    .dfi_ce_rmw       (dfi_ce_rmw),
    .dfi_ce_scrub     (dfi_ce_scrub),
    .dfi_ue_rmw       (dfi_ue_rmw),
    .dfi_ue_scrub     (dfi_ue_scrub),
    .dfi_merge_valid  (dfi_merge_valid),
    .dfi_merge_fixed  (dfi_merge_fixed),
    .dfi_merge_scrub  (dfi_merge_scrub),
    .track_fields     (track_fields_s1),
    .track_head_fields(track_head[TRACK_W-1:PDM_LINE_CHECK_W]),
    .track_pop        (track_pop),
    .phy_rd_valid     (phy_rd_valid)
);
