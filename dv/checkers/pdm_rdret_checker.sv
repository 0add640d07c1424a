// =============================================================================
// pdm_rdret_checker.sv : read tracking FIFO occupancy assertions
// =============================================================================

module pdm_rdret_checker #(
    parameter integer DEPTH  = 16,
    parameter integer ADDR_W = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            track_push,
    input logic            track_full,
    input logic [ADDR_W:0] track_count
);

  // ===========================================================================
  // Overflow
  // ===========================================================================
  // The FIFO has no back-pressure and drops a record pushed while full, even
  // in a cycle that also pops. A failure here means the PHY read latency is
  // past its specification limit or RDs were issued closer than tCCD.
  a_track_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) track_push |-> !track_full);

  a_track_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(track_count) <= DEPTH);

endmodule

bind pdm_dfi_rdret pdm_rdret_checker #(
    .DEPTH (PDM_RD_TRACK_DEPTH),
    .ADDR_W(TRACK_AW)
) u_pdm_rdret_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .track_push (track_push_s1),
    .track_full (track_full),
    .track_count(track_count)
);
