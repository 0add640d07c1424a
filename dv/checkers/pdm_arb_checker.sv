// =============================================================================
// pdm_arb_checker.sv : line arbiter grant and beat assertions
// =============================================================================

module pdm_arb_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [ 15:0] cfg_arb_age,
    input logic [  3:0] port_rd_valid,
    input logic [  3:0] arb_rd_ready,
    input logic [  3:0] port_wr_valid,
    input logic [  3:0] port_wr_partial,
    input logic [511:0] port_wr_data,
    input logic [ 63:0] port_wr_strb,
    input logic [  3:0] arb_wr_ready,
    input logic         sched_ready_rd,
    input logic         sched_ready_wr,
    input logic         sched_ready_rmw,
    input logic         scrub_req_valid,
    input logic         scrub_req_rank,
    input logic [  2:0] scrub_req_bank,
    input logic [ 15:0] scrub_req_row,
    input logic [  4:0] scrub_req_col,
    input logic         sched_ready_scrub,
    input logic         arb_scrub_ready,
    input logic         arb_scrub_aged,
    input logic         arb_req_valid,
    input logic [  2:0] arb_req_kind,
    input logic [  1:0] arb_req_port,
    input logic [  3:0] arb_req_slot,
    input logic [  3:0] arb_req_qos,
    input logic         arb_req_rank,
    input logic [  2:0] arb_req_bank,
    input logic [ 15:0] arb_req_row,
    input logic [  4:0] arb_req_col,
    input logic         arb_beat_valid,
    input logic [  1:0] arb_beat_index,
    input logic [127:0] arb_beat_data,
    input logic [ 15:0] arb_beat_strb
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // ---------------------------------------------------------------------------
  // Starvation bound
  // ---------------------------------------------------------------------------
  // A request whose class stays ready reaches the top level after 15 aging
  // periods. From there a read waits at most 8 cycles (four read grants, one
  // in every two cycles) and a write at most 20 (four write grants, each at
  // most five cycles apart). 24 cycles of margin cover both. A cycle that
  // grants the scrub is not counted, because an aged scrub may take it from a
  // ready host line.
  localparam int TOP_STEPS = 15;
  localparam int TOP_MARGIN = 24;

  int unsigned check_bound;
  assign check_bound = TOP_STEPS * ((cfg_arb_age == 16'd0) ? 1 : int'(cfg_arb_age)) + TOP_MARGIN;

  logic [7:0] check_valid;
  logic [7:0] check_ready;
  logic [7:0] check_grant;
  int unsigned check_wait[8];
  logic check_late;

  assign check_valid = {port_wr_valid, port_rd_valid};
  assign check_grant = {arb_wr_ready, arb_rd_ready};

  always_comb begin
    for (int port = 0; port < 4; port++) begin
      check_ready[port]   = sched_ready_rd;
      check_ready[4+port] = port_wr_partial[port] ? sched_ready_rmw : sched_ready_wr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int src = 0; src < 8; src++) check_wait[src] <= 0;
    end else begin
      for (int src = 0; src < 8; src++) begin
        if (arb_scrub_ready) begin
          check_wait[src] <= check_wait[src];
        end else if (check_valid[src] && check_ready[src] && !check_grant[src]) begin
          check_wait[src] <= check_wait[src] + 1;
        end else begin
          check_wait[src] <= 0;
        end
      end
    end
  end

  always_comb begin
    check_late = 1'b0;
    for (int src = 0; src < 8; src++) begin
      if (check_wait[src] > check_bound) check_late = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat window
  // ---------------------------------------------------------------------------
  logic [1:0] check_beats_left;
  logic [1:0] check_beat_port;
  logic [1:0] check_beat_next;
  logic       check_write_grant;
  logic [1:0] check_grant_port;

  assign check_write_grant = |arb_wr_ready;

  logic [127:0] check_grant_data;
  logic [ 15:0] check_grant_strb;
  logic [127:0] check_window_data;
  logic [ 15:0] check_window_strb;

  always_comb begin
    check_grant_data  = '0;
    check_grant_strb  = '0;
    check_window_data = '0;
    check_window_strb = '0;
    for (int port = 0; port < 4; port++) begin
      if (check_grant_port == port[1:0]) begin
        check_grant_data = port_wr_data[128*port+:128];
        check_grant_strb = port_wr_strb[16*port+:16];
      end
      if (check_beat_port == port[1:0]) begin
        check_window_data = port_wr_data[128*port+:128];
        check_window_strb = port_wr_strb[16*port+:16];
      end
    end
  end

  always_comb begin
    check_grant_port = 2'd0;
    for (int port = 0; port < 4; port++) begin
      if (arb_wr_ready[port] || arb_rd_ready[port]) check_grant_port = port[1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_beats_left <= 2'd0;
      check_beat_port  <= 2'd0;
      check_beat_next  <= 2'd0;
    end else if (check_write_grant) begin
      check_beats_left <= 2'd3;
      check_beat_port  <= check_grant_port;
      check_beat_next  <= 2'd1;
    end else if (check_beats_left != 2'd0) begin
      check_beats_left <= check_beats_left - 2'd1;
      check_beat_next  <= check_beat_next + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Grant rules
  // ---------------------------------------------------------------------------
  a_one_grant :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(check_grant));

  a_grant_needs_valid :
  assert property (@(posedge clk) disable iff (!armed) (check_grant & ~check_valid) == 8'd0);

  a_grant_needs_ready :
  assert property (@(posedge clk) disable iff (!armed) (check_grant & ~check_ready) == 8'd0);

  a_no_write_in_window :
  assert property (@(posedge clk) disable iff (!armed)
      !(check_write_grant && (check_beats_left != 2'd0)));

  a_no_starvation :
  assert property (@(posedge clk) disable iff (!armed) !check_late);

  // ---------------------------------------------------------------------------
  // Scrub source
  // ---------------------------------------------------------------------------
  logic [15:0] check_scrub_wait;
  logic        check_scrub_aged;
  logic        check_scrub_elig;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_scrub_wait <= 16'd0;
    end else if (!scrub_req_valid || arb_scrub_ready) begin
      check_scrub_wait <= 16'd0;
    end else if (check_scrub_wait != 16'hFFFF) begin
      check_scrub_wait <= check_scrub_wait + 16'd1;
    end
  end

  assign check_scrub_aged = check_scrub_wait >= ((cfg_arb_age == 16'd0) ? 16'd1 : cfg_arb_age);
  assign check_scrub_elig = scrub_req_valid && sched_ready_scrub && (check_beats_left == 2'd0);

  a_scrub_needs_valid :
  assert property (@(posedge clk) disable iff (!armed) arb_scrub_ready |-> scrub_req_valid);

  a_scrub_needs_ready :
  assert property (@(posedge clk) disable iff (!armed) arb_scrub_ready |-> sched_ready_scrub);

  a_scrub_alone :
  assert property (@(posedge clk) disable iff (!armed) arb_scrub_ready |-> check_grant == 8'd0);

  a_scrub_not_in_window :
  assert property (@(posedge clk) disable iff (!armed)
      arb_scrub_ready |-> check_beats_left == 2'd0);

  a_scrub_when_idle :
  assert property (@(posedge clk) disable iff (!armed)
      check_scrub_elig && (check_grant == 8'd0) |-> arb_scrub_ready);

  a_scrub_aged_first :
  assert property (@(posedge clk) disable iff (!armed)
      check_scrub_elig && check_scrub_aged |-> arb_scrub_ready);

  // The registered flag follows a change of ARB_AGE one cycle late
  a_scrub_aged_flag :
  assert property (@(posedge clk) disable iff (!armed)
      $stable(cfg_arb_age) |-> arb_scrub_aged == check_scrub_aged);

  // ---------------------------------------------------------------------------
  // Registered outputs
  // ---------------------------------------------------------------------------
  a_req_follows_grant :
  assert property (@(posedge clk) disable iff (!armed)
      (|check_grant) |=> arb_req_valid && (arb_req_port == $past(
      check_grant_port
  )));

  a_req_needs_grant :
  assert property (@(posedge clk) disable iff (!armed)
      !(|check_grant) && !arb_scrub_ready |=> !arb_req_valid);

  a_req_scrub :
  assert property (@(posedge clk) disable iff (!armed)
      arb_scrub_ready |=> arb_req_valid && (arb_req_kind == 3'd5) && (arb_req_port == 2'd0) &&
          (arb_req_slot == 4'd0) && (arb_req_qos == 4'd0) &&
          ({arb_req_rank, arb_req_bank, arb_req_row, arb_req_col} == $past(
      {scrub_req_rank, scrub_req_bank, scrub_req_row, scrub_req_col}
  )));

  a_no_beat_after_scrub :
  assert property (@(posedge clk) disable iff (!armed) arb_scrub_ready |=> !arb_beat_valid);

  a_req_kind :
  assert property (@(posedge clk) disable iff (!armed) (|check_grant) |=> arb_req_kind == (!$past(
      check_write_grant
  ) ? 3'd0 : ($past(
      |(port_wr_partial & arb_wr_ready)
  ) ? 3'd2 : 3'd1)));

  a_beat_zero :
  assert property (@(posedge clk) disable iff (!armed)
      check_write_grant |=> arb_beat_valid && (arb_beat_index == 2'd0) &&
          (arb_beat_data == $past(
      check_grant_data
  )) && (arb_beat_strb == $past(
      check_grant_strb
  )));

  a_beat_follow :
  assert property (@(posedge clk) disable iff (!armed)
      (check_beats_left != 2'd0) |=> arb_beat_valid &&
          (arb_beat_index == $past(
      check_beat_next
  )) && (arb_beat_data == $past(
      check_window_data
  )) && (arb_beat_strb == $past(
      check_window_strb
  )));

  a_beat_only_in_window :
  assert property (@(posedge clk) disable iff (!armed)
      (!check_write_grant && (check_beats_left == 2'd0)) |=> !arb_beat_valid);

endmodule

bind pdm_arb pdm_arb_checker u_pdm_arb_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_arb_age      (cfg_arb_age),
    .port_rd_valid    (port_rd_valid),
    .arb_rd_ready     (arb_rd_ready),
    .port_wr_valid    (port_wr_valid),
    .port_wr_partial  (port_wr_partial),
    .port_wr_data     (port_wr_data),
    .port_wr_strb     (port_wr_strb),
    .arb_wr_ready     (arb_wr_ready),
    .sched_ready_rd   (sched_ready_rd),
    .sched_ready_wr   (sched_ready_wr),
    .sched_ready_rmw  (sched_ready_rmw),
    .scrub_req_valid  (scrub_req_valid),
    .scrub_req_rank   (scrub_req_rank),
    .scrub_req_bank   (scrub_req_bank),
    .scrub_req_row    (scrub_req_row),
    .scrub_req_col    (scrub_req_col),
    .sched_ready_scrub(sched_ready_scrub),
    .arb_scrub_ready  (arb_scrub_ready),
    .arb_scrub_aged   (arb_scrub_aged),
    .arb_req_valid    (arb_req_valid),
    .arb_req_kind     (arb_req_kind),
    .arb_req_port     (arb_req_port),
    .arb_req_slot     (arb_req_slot),
    .arb_req_qos      (arb_req_qos),
    .arb_req_rank     (arb_req_rank),
    .arb_req_bank     (arb_req_bank),
    .arb_req_row      (arb_req_row),
    .arb_req_col      (arb_req_col),
    .arb_beat_valid   (arb_beat_valid),
    .arb_beat_index   (arb_beat_index),
    .arb_beat_data    (arb_beat_data),
    .arb_beat_strb    (arb_beat_strb)
);
