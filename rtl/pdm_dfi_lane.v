// =============================================================================
// pdm_dfi_lane.v : lane delay ports, update window and write holds
// =============================================================================

module pdm_dfi_lane (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_tim_load,
    input  wire [ 7:0] cfg_wl,
    input  wire        cfg_drift_en,
    input  wire [23:0] cfg_lane_wl,
    input  wire [23:0] cfg_lane_wr,
    input  wire [23:0] cfg_lane_rd,
    input  wire [27:0] cfg_lane_rd_vref,
    input  wire        fsw_dqt_rank,
    input  wire        dqt_lane_valid,
    input  wire [11:0] dqt_lane_wl_delay,
    input  wire [11:0] dqt_lane_wr_delay,
    input  wire [11:0] dqt_lane_rd_delay,
    input  wire [13:0] dqt_lane_rd_vref,
    input  wire        drift_upd_req,
    input  wire        drift_upd_rank,
    input  wire [11:0] drift_upd_delay,
    input  wire [ 1:0] drift_measured,
    input  wire        drift_limit,
    input  wire        chan_peer_limit,
    input  wire        cfg_dq_stale,
    input  wire        lane_wr_acc_valid,
    input  wire        lane_wr_acc_rank,
    output wire [ 1:0] lane_wr_hold,
    output wire        dfi_upd_done,
    output wire [23:0] phy_lane_wl_delay,
    output wire [23:0] phy_lane_wr_delay,
    output wire [23:0] phy_lane_rd_delay,
    output wire [27:0] phy_lane_rd_vref
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer RANK_TAP_W = PDM_LANES * PDM_TAP_W;
  localparam integer RANK_VREF_W = PDM_LANES * PDM_VREF_W;
  localparam integer FLIGHT_W = PDM_TIM_W + 1;

  localparam [PDM_TIM_W-1:0] WL_MIN = 8'd2;
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = {{(FLIGHT_W - 1) {1'b0}}, 1'b1};

  // A WR accepted in cycle a has its last beat on the PHY in cycle a + WL + 4,
  // so its rank's count stays above zero through that cycle.
  localparam [FLIGHT_W-1:0] FLIGHT_TAIL = 4;

  // ===========================================================================
  // Write bursts in flight
  // ===========================================================================
  reg [FLIGHT_W-1:0] flight_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_load_q <= {1'b0, WL_MIN} + FLIGHT_TAIL;
    end else if (fsw_tim_load) begin
      flight_load_q <= {1'b0, (cfg_wl > WL_MIN) ? cfg_wl : WL_MIN} + FLIGHT_TAIL;
    end
  end

  wire [PDM_NUM_RANKS-1:0] flight_idle;

  genvar rank;
  generate
    for (rank = 0; rank < PDM_NUM_RANKS; rank = rank + 1) begin : g_flight
      reg  [FLIGHT_W-1:0] count_q;
      wire                hit;

      assign hit = lane_wr_acc_valid && (lane_wr_acc_rank == rank);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {FLIGHT_W{1'b0}};
        end else if (hit) begin
          count_q <= flight_load_q;
        end else if (count_q != {FLIGHT_W{1'b0}}) begin
          count_q <= count_q - FLIGHT_ONE;
        end
      end

      assign flight_idle[rank] = (count_q == {FLIGHT_W{1'b0}}) && !hit;
    end
  endgenerate

  // ===========================================================================
  // Update window
  // ===========================================================================
  // The delay changes once the last burst to the rank has left the PHY, and
  // the done pulse comes with the new delay on the port.
  reg  upd_done_q;
  wire upd_open;
  wire upd_change;

  assign upd_open   = drift_upd_req && !upd_done_q && !fsw_tim_load;
  assign upd_change = upd_open && flight_idle[drift_upd_rank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_done_q <= 1'b0;
    end else begin
      upd_done_q <= upd_change;
    end
  end

  assign dfi_upd_done = upd_done_q;

  // ===========================================================================
  // Write holds
  // ===========================================================================
  // After a load with tracking on, WRs to a rank wait for its first
  // measurement at the new set point.
  reg meas_armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_armed_q <= 1'b0;
    end else if (fsw_tim_load) begin
      meas_armed_q <= cfg_drift_en;
    end
  end

  // A drift limit on either channel holds every WR of the channel from its
  // pulse, until the next timing load or until software clears the STALE bit
  // that the limit set.
  reg  stale_hold_q;
  reg  stale_seen_q;
  wire stale_set;

  assign stale_set = drift_limit || chan_peer_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_hold_q <= 1'b0;
      stale_seen_q <= 1'b0;
    end else if (fsw_tim_load) begin
      stale_hold_q <= 1'b0;
      stale_seen_q <= 1'b0;
    end else if (stale_set) begin
      stale_hold_q <= 1'b1;
    end else if (stale_hold_q && stale_seen_q && !cfg_dq_stale) begin
      stale_hold_q <= 1'b0;
      stale_seen_q <= 1'b0;
    end else if (stale_hold_q && cfg_dq_stale) begin
      stale_seen_q <= 1'b1;
    end
  end

  generate
    for (rank = 0; rank < PDM_NUM_RANKS; rank = rank + 1) begin : g_hold
      assign lane_wr_hold[rank] = (drift_upd_req && (drift_upd_rank == rank)) ||
          (meas_armed_q && cfg_drift_en && !drift_measured[rank]) || stale_set || stale_hold_q;
    end
  endgenerate

  // ===========================================================================
  // Lane delay registers
  // ===========================================================================
  // The loaded settings are kept apart from the port registers, so the ports
  // return to them when training lets go of its rank.
  reg  [PDM_LANE_DELAY_W-1:0] wl_load_q;
  reg  [PDM_LANE_DELAY_W-1:0] wr_load_q;
  reg  [PDM_LANE_DELAY_W-1:0] rd_load_q;
  reg  [ PDM_LANE_VREF_W-1:0] vref_load_q;
  reg  [PDM_LANE_DELAY_W-1:0] wl_port_q;
  reg  [PDM_LANE_DELAY_W-1:0] wr_port_q;
  reg  [PDM_LANE_DELAY_W-1:0] rd_port_q;
  reg  [ PDM_LANE_VREF_W-1:0] vref_port_q;
  wire [PDM_LANE_DELAY_W-1:0] wl_load_d;
  wire [PDM_LANE_DELAY_W-1:0] wr_load_d;
  wire [PDM_LANE_DELAY_W-1:0] rd_load_d;
  wire [ PDM_LANE_VREF_W-1:0] vref_load_d;
  wire [PDM_LANE_DELAY_W-1:0] wl_port_d;
  wire [PDM_LANE_DELAY_W-1:0] wr_port_d;
  wire [PDM_LANE_DELAY_W-1:0] rd_port_d;
  wire [ PDM_LANE_VREF_W-1:0] vref_port_d;
  wire [   PDM_NUM_RANKS-1:0] rank_train;
  wire [   PDM_NUM_RANKS-1:0] rank_update;

  assign wl_load_d   = fsw_tim_load ? cfg_lane_wl : wl_load_q;
  assign rd_load_d   = fsw_tim_load ? cfg_lane_rd : rd_load_q;
  assign vref_load_d = fsw_tim_load ? cfg_lane_rd_vref : vref_load_q;

  generate
    for (rank = 0; rank < PDM_NUM_RANKS; rank = rank + 1) begin : g_rank
      assign rank_train[rank] = dqt_lane_valid && (fsw_dqt_rank == rank);
      assign rank_update[rank] = upd_change && (drift_upd_rank == rank);

      assign wr_load_d[rank*RANK_TAP_W+:RANK_TAP_W] = fsw_tim_load ?
          cfg_lane_wr[rank*RANK_TAP_W+:RANK_TAP_W] :
          rank_update[rank] ? drift_upd_delay : wr_load_q[rank*RANK_TAP_W+:RANK_TAP_W];

      assign wl_port_d[rank*RANK_TAP_W+:RANK_TAP_W] = rank_train[rank] ? dqt_lane_wl_delay :
          wl_load_d[rank*RANK_TAP_W+:RANK_TAP_W];
      assign wr_port_d[rank*RANK_TAP_W+:RANK_TAP_W] = rank_train[rank] ? dqt_lane_wr_delay :
          wr_load_d[rank*RANK_TAP_W+:RANK_TAP_W];
      assign rd_port_d[rank*RANK_TAP_W+:RANK_TAP_W] = rank_train[rank] ? dqt_lane_rd_delay :
          rd_load_d[rank*RANK_TAP_W+:RANK_TAP_W];
      assign vref_port_d[rank*RANK_VREF_W+:RANK_VREF_W] = rank_train[rank] ? dqt_lane_rd_vref :
          vref_load_d[rank*RANK_VREF_W+:RANK_VREF_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_load_q   <= {PDM_LANE_DELAY_W{1'b0}};
      wr_load_q   <= {PDM_LANE_DELAY_W{1'b0}};
      rd_load_q   <= {PDM_LANE_DELAY_W{1'b0}};
      vref_load_q <= {PDM_LANE_VREF_W{1'b0}};
      wl_port_q   <= {PDM_LANE_DELAY_W{1'b0}};
      wr_port_q   <= {PDM_LANE_DELAY_W{1'b0}};
      rd_port_q   <= {PDM_LANE_DELAY_W{1'b0}};
      vref_port_q <= {PDM_LANE_VREF_W{1'b0}};
    end else begin
      wl_load_q   <= wl_load_d;
      wr_load_q   <= wr_load_d;
      rd_load_q   <= rd_load_d;
      vref_load_q <= vref_load_d;
      wl_port_q   <= wl_port_d;
      wr_port_q   <= wr_port_d;
      rd_port_q   <= rd_port_d;
      vref_port_q <= vref_port_d;
    end
  end

  assign phy_lane_wl_delay = wl_port_q;
  assign phy_lane_wr_delay = wr_port_q;
  assign phy_lane_rd_delay = rd_port_q;
  assign phy_lane_rd_vref  = vref_port_q;

endmodule
