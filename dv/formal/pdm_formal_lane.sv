// =============================================================================
// pdm_formal_lane.sv : write delay update window proof
// =============================================================================

module pdm_formal_lane (
    input wire        clk,
    input wire        rst_n,
    input wire        fsw_tim_load,
    input wire [ 7:0] cfg_wl,
    input wire        cfg_drift_en,
    input wire [23:0] cfg_lane_wr,
    input wire        fsw_dqt_rank,
    input wire        dqt_lane_valid,
    input wire [11:0] dqt_lane_wr_delay,
    input wire        drift_upd_req,
    input wire        drift_upd_rank,
    input wire [11:0] drift_upd_delay,
    input wire [ 1:0] drift_measured,
    input wire        lane_wr_acc_valid,
    input wire        lane_wr_acc_rank,
    input wire        watch
);

  localparam integer AGE_W = 10;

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
  // Watched WR
  // ===========================================================================
  // One accepted WR, chosen freely, is followed from its accept to its last
  // beat. Its beats are on the PHY WL + 1 to WL + 4 cycles after the accept,
  // with WL as the data path takes it (at least 2), so the delay must hold
  // from the PHY command to the last beat.
  reg  [      7:0] wl_q;
  reg              watch_on_q;
  reg              watch_rank_q;
  reg  [AGE_W-1:0] watch_age_q;
  wire [AGE_W-1:0] watch_last;
  wire             watch_start;

  assign watch_last  = {{(AGE_W - 8) {1'b0}}, wl_q} + 10'd4;
  assign watch_start = watch && lane_wr_acc_valid && !watch_on_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_q         <= 8'd2;
      watch_on_q   <= 1'b0;
      watch_rank_q <= 1'b0;
      watch_age_q  <= {AGE_W{1'b0}};
    end else begin
      if (fsw_tim_load) begin
        wl_q <= (cfg_wl > 8'd2) ? cfg_wl : 8'd2;
      end
      if (watch_start) begin
        watch_on_q   <= 1'b1;
        watch_rank_q <= lane_wr_acc_rank;
        watch_age_q  <= 10'd1;
      end else begin
        watch_on_q <= watch_on_q && (watch_age_q != watch_last);
        if (watch_age_q != {AGE_W{1'b1}}) begin
          watch_age_q <= watch_age_q + 10'd1;
        end
      end
    end
  end

  // Environment: a load comes with no write data in flight, as the bound DFI
  // checker asserts in simulation
  always @(*) begin
    if (!first_q) begin
      assume (!(fsw_tim_load && (watch_on_q || watch_start)));
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire [ 1:0] lane_wr_hold;
  wire        dfi_upd_done;
  wire [23:0] phy_lane_wr_delay;

  pdm_dfi_lane u_lane (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsw_tim_load     (fsw_tim_load),
      .cfg_wl           (cfg_wl),
      .cfg_drift_en     (cfg_drift_en),
      .cfg_lane_wl      (24'd0),
      .cfg_lane_wr      (cfg_lane_wr),
      .cfg_lane_rd      (24'd0),
      .cfg_lane_rd_vref (28'd0),
      .fsw_dqt_rank     (fsw_dqt_rank),
      .dqt_lane_valid   (dqt_lane_valid),
      .dqt_lane_wl_delay(12'd0),
      .dqt_lane_wr_delay(dqt_lane_wr_delay),
      .dqt_lane_rd_delay(12'd0),
      .dqt_lane_rd_vref (14'd0),
      .drift_upd_req    (drift_upd_req),
      .drift_upd_rank   (drift_upd_rank),
      .drift_upd_delay  (drift_upd_delay),
      .drift_measured   (drift_measured),
      .drift_limit      (1'b0),
      .chan_peer_limit  (1'b0),
      .cfg_dq_stale     (1'b0),
      .lane_wr_acc_valid(lane_wr_acc_valid),
      .lane_wr_acc_rank (lane_wr_acc_rank),
      .lane_wr_hold     (lane_wr_hold),
      .dfi_upd_done     (dfi_upd_done),
      .phy_lane_wl_delay(),
      .phy_lane_wr_delay(phy_lane_wr_delay),
      .phy_lane_rd_delay(),
      .phy_lane_rd_vref ()
  );

  // ===========================================================================
  // History
  // ===========================================================================
  reg  [23:0] delay_q1;
  reg  [ 1:0] train_q1;
  reg  [ 1:0] train_q2;
  reg         load_q1;
  reg         req_q1;
  reg         rank_q1;
  reg  [11:0] upd_delay_q1;
  wire [ 1:0] train_now;

  assign train_now = {dqt_lane_valid && fsw_dqt_rank, dqt_lane_valid && !fsw_dqt_rank};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q1     <= 24'd0;
      train_q1     <= 2'b00;
      train_q2     <= 2'b00;
      load_q1      <= 1'b0;
      req_q1       <= 1'b0;
      rank_q1      <= 1'b0;
      upd_delay_q1 <= 12'd0;
    end else begin
      delay_q1     <= phy_lane_wr_delay;
      train_q1     <= train_now;
      train_q2     <= train_q1;
      load_q1      <= fsw_tim_load;
      req_q1       <= drift_upd_req;
      rank_q1      <= drift_upd_rank;
      upd_delay_q1 <= drift_upd_delay;
    end
  end

  wire [11:0] watch_delay;
  wire [11:0] watch_delay_q1;
  wire        watch_trained;
  wire [11:0] done_delay;

  assign watch_delay    = watch_rank_q ? phy_lane_wr_delay[23:12] : phy_lane_wr_delay[11:0];
  assign watch_delay_q1 = watch_rank_q ? delay_q1[23:12] : delay_q1[11:0];
  assign watch_trained  = train_q1[watch_rank_q] || train_q2[watch_rank_q];
  assign done_delay     = rank_q1 ? phy_lane_wr_delay[23:12] : phy_lane_wr_delay[11:0];

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================
  // The rank's burst count covers the watched WR's beats, and a port not taken
  // by the trainer in the last cycle shows its loaded delay, so the induction
  // step never starts from a state reset cannot reach.
  wire [ 8:0] count0 = u_lane.g_flight[0].count_q;
  wire [ 8:0] count1 = u_lane.g_flight[1].count_q;
  wire [ 8:0] watch_count = watch_rank_q ? count1 : count0;
  wire [23:0] load_wr = u_lane.wr_load_q;
  wire [ 9:0] watch_left = watch_last + 10'd1 - watch_age_q;

  always @(*) begin
    if (!first_q && rst_n) begin
      a_flight_load : assert (u_lane.flight_load_q == {1'b0, wl_q} + 9'd4);
      a_wl_floor : assert (wl_q >= 8'd2);
      if (watch_on_q) begin
        a_watch_age : assert ((watch_age_q != 10'd0) && (watch_age_q <= watch_last));
        a_watch_count : assert ({1'b0, watch_count} >= watch_left);
      end
      if (!train_q1[0]) begin
        a_port0_loaded : assert (phy_lane_wr_delay[11:0] == load_wr[11:0]);
      end
      if (!train_q1[1]) begin
        a_port1_loaded : assert (phy_lane_wr_delay[23:12] == load_wr[23:12]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @(*) begin
    if (!first_q && rst_n) begin
      // The write delay of a rank with write data in flight holds from the PHY
      // command to the last beat, unless the trainer drives the rank.
      if (watch_on_q && !watch_trained) begin
        a_delay_still_in_flight : assert (watch_delay == watch_delay_q1);
      end

      // Each done answers a request and shows its delay, unless the trainer
      // drives the rank.
      if (dfi_upd_done) begin
        a_done_answers_request : assert (req_q1);
      end
      if (dfi_upd_done && !train_q1[rank_q1] && !load_q1) begin
        a_done_shows_delay : assert (done_delay == upd_delay_q1);
      end

      // A request holds WRs to its rank
      if (drift_upd_req) begin
        a_request_holds : assert (lane_wr_hold[drift_upd_rank]);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // Covers of a done at the first cycle after a watched burst, a window that
  // waits for a burst, and a load and training beside a window
  always @(*) begin
    if (!first_q && rst_n) begin
      c_done_after_burst :
      cover (dfi_upd_done && !watch_on_q && (watch_age_q == watch_last + 10'd2) &&
             (rank_q1 == watch_rank_q) && (wl_q > 8'd3));
      c_window_waits :
      cover (req_q1 && drift_upd_req && !dfi_upd_done && watch_on_q &&
                              (drift_upd_rank == watch_rank_q) && (watch_age_q > 10'd4));
      c_done_while_training : cover (dfi_upd_done && train_q1[!rank_q1]);
    end
  end

endmodule
