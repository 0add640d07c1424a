// =============================================================================
// pdm_arbif_checker.sv : arbiter to channel line interface
// =============================================================================

module pdm_arbif_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] port_rd_valid,
    input logic [ 3:0] arb_rd_ready,
    input logic [ 3:0] port_wr_valid,
    input logic [ 3:0] port_wr_partial,
    input logic [ 3:0] arb_wr_ready,
    input logic        sched_ready_rd,
    input logic        sched_ready_wr,
    input logic        sched_ready_rmw,
    input logic        arb_scrub_ready,
    input logic        arb_req_valid,
    input logic [ 2:0] arb_req_kind,
    input logic [ 1:0] arb_req_port,
    input logic        arb_beat_valid,
    input logic [ 1:0] arb_beat_index,
    input logic [15:0] arb_beat_strb
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  `include "pdm_defs.vh"

  // ===========================================================================
  // Grants of this cycle
  // ===========================================================================
  logic [3:0] rd_grant;
  logic [3:0] wr_grant;
  logic [3:0] wr_full_grant;
  logic [3:0] wr_partial_grant;
  logic       any_grant;

  assign rd_grant         = port_rd_valid & arb_rd_ready;
  assign wr_grant         = port_wr_valid & arb_wr_ready;
  assign wr_full_grant    = wr_grant & ~port_wr_partial;
  assign wr_partial_grant = wr_grant & port_wr_partial;
  assign any_grant        = |{rd_grant, wr_grant, arb_scrub_ready};

  logic [1:0] grant_port;

  always_comb begin
    grant_port = 2'd0;
    for (int port = 0; port < PDM_NUM_PORTS; port++) begin
      if (rd_grant[port] || wr_grant[port]) begin
        grant_port = 2'(port);
      end
    end
  end

  // ===========================================================================
  // Expected request and write window
  // ===========================================================================
  logic       exp_valid_q;
  logic [2:0] exp_kind_q;
  logic [1:0] exp_port_q;
  logic [1:0] beats_left_q;
  logic [1:0] beat_next_q;
  logic [2:0] line_kind_q;
  logic       strb_all_q;
  logic       strb_any_q;

  logic       req_write;

  assign req_write = arb_req_valid
      && (arb_req_kind == PDM_KIND_WRITE || arb_req_kind == PDM_KIND_RMW);

  // Strobes of the line so far, this beat included
  logic strb_all_now;
  logic strb_any_now;

  assign strb_all_now = (req_write || strb_all_q) && (&arb_beat_strb);
  assign strb_any_now = (!req_write && strb_any_q) || (|arb_beat_strb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_valid_q  <= 1'b0;
      exp_kind_q   <= PDM_KIND_READ;
      exp_port_q   <= 2'd0;
      beats_left_q <= 2'd0;
      beat_next_q  <= 2'd0;
      line_kind_q  <= PDM_KIND_READ;
      strb_all_q   <= 1'b0;
      strb_any_q   <= 1'b0;
    end else begin
      exp_valid_q <= any_grant;
      exp_port_q  <= grant_port;
      if (arb_scrub_ready) begin
        exp_kind_q <= PDM_KIND_SCRUB;
      end else if (|rd_grant) begin
        exp_kind_q <= PDM_KIND_READ;
      end else if (|wr_partial_grant) begin
        exp_kind_q <= PDM_KIND_RMW;
      end else begin
        exp_kind_q <= PDM_KIND_WRITE;
      end

      if (req_write) begin
        beats_left_q <= 2'd3;
        beat_next_q  <= 2'd1;
        line_kind_q  <= arb_req_kind;
      end else if (beats_left_q != 2'd0) begin
        beats_left_q <= beats_left_q - 2'd1;
        beat_next_q  <= beat_next_q + 2'd1;
      end
      if (arb_beat_valid) begin
        strb_all_q <= strb_all_now;
        strb_any_q <= strb_any_now;
      end
    end
  end

  logic last_beat;

  assign last_beat = beats_left_q == 2'd1 && arb_beat_valid;

  // ===========================================================================
  // Grants
  // ===========================================================================
  a_grant_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {arb_rd_ready, arb_wr_ready, arb_req_valid, arb_beat_valid}
  ));

  a_one_grant_per_cycle :
  assert property (@(posedge clk) disable iff (!armed) $onehot0({rd_grant, wr_grant, arb_scrub_ready}));

  a_read_grant_ready :
  assert property (@(posedge clk) disable iff (!armed) |rd_grant |-> sched_ready_rd);

  a_write_grant_ready :
  assert property (@(posedge clk) disable iff (!armed) |wr_full_grant |-> sched_ready_wr);

  a_rmw_grant_ready :
  assert property (@(posedge clk) disable iff (!armed) |wr_partial_grant |-> sched_ready_rmw);

  // ===========================================================================
  // Request one cycle after its grant
  // ===========================================================================
  a_request_follows_grant :
  assert property (@(posedge clk) disable iff (!armed) arb_req_valid == exp_valid_q);

  a_request_kind :
  assert property (@(posedge clk) disable iff (!armed)
    arb_req_valid |-> arb_req_kind == exp_kind_q && arb_req_port == exp_port_q);

  // ===========================================================================
  // Write beats
  // ===========================================================================
  a_beat0_with_request :
  assert property (@(posedge clk) disable iff (!armed)
    req_write |-> arb_beat_valid && arb_beat_index == 2'd0);

  a_beats_follow :
  assert property (@(posedge clk) disable iff (!armed)
    beats_left_q != 2'd0 |-> arb_beat_valid && arb_beat_index == beat_next_q);

  a_no_stray_beat :
  assert property (@(posedge clk) disable iff (!armed)
    arb_beat_valid |-> req_write || beats_left_q != 2'd0);

  a_no_write_in_window :
  assert property (@(posedge clk) disable iff (!armed) beats_left_q != 2'd0 |-> !req_write);

  // Full lines carry every strobe, partial lines some but not all
  a_full_line_strobes :
  assert property (@(posedge clk) disable iff (!armed)
    last_beat && line_kind_q == PDM_KIND_WRITE |-> strb_all_now);

  a_partial_line_strobes :
  assert property (@(posedge clk) disable iff (!armed)
    last_beat && line_kind_q == PDM_KIND_RMW |-> strb_any_now && !strb_all_now);

endmodule

bind pdm_arb pdm_arbif_checker u_pdm_arbif_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_rd_valid  (port_rd_valid),
    .arb_rd_ready   (arb_rd_ready),
    .port_wr_valid  (port_wr_valid),
    .port_wr_partial(port_wr_partial),
    .arb_wr_ready   (arb_wr_ready),
    .sched_ready_rd (sched_ready_rd),
    .sched_ready_wr (sched_ready_wr),
    .sched_ready_rmw(sched_ready_rmw),
    .arb_scrub_ready(arb_scrub_ready),
    .arb_req_valid  (arb_req_valid),
    .arb_req_kind   (arb_req_kind),
    .arb_req_port   (arb_req_port),
    .arb_beat_valid (arb_beat_valid),
    .arb_beat_index (arb_beat_index),
    .arb_beat_strb  (arb_beat_strb)
);
