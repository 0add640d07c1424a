// =============================================================================
// pdm_scrub_checker.sv : scrub request and walk assertions
// =============================================================================

module pdm_scrub_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_scrub_en,
    input logic [24:0] cfg_scrub_start,
    input logic [24:0] cfg_scrub_end,
    input logic        cfg_two_ranks,
    input logic [ 1:0] cfg_row_bits,
    input logic        ecc_on,
    input logic        scrub_pause,
    input logic        arb_scrub_ready,
    input logic        chan_scrub_done_valid,
    input logic        scrub_req_valid,
    input logic        scrub_req_rank,
    input logic [ 2:0] scrub_req_bank,
    input logic [15:0] scrub_req_row,
    input logic [ 4:0] scrub_req_col,
    input logic [24:0] scrub_pos
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // ===========================================================================
  // Usable lines
  // ===========================================================================
  function automatic logic row_usable(logic [15:0] row, logic [1:0] row_bits);
    int unsigned bits;
    bits = (row_bits == 2'd0) ? 14 : (row_bits == 2'd1) ? 15 : 16;
    return ((32'(row) >> bits) == 0) && (((32'(row) >> (bits - 3)) & 7) != 7);
  endfunction

  function automatic logic line_usable(logic [24:0] line);
    return row_usable(line[20:5], cfg_row_bits) && (cfg_two_ranks || !line[24]);
  endfunction

  // START after its move out of the carve-out
  logic [24:0] first_line;

  always_comb begin
    logic [24:0] start;
    start = cfg_scrub_start;
    start[24] = start[24] && cfg_two_ranks;
    if (row_usable(start[20:5], cfg_row_bits)) begin
      first_line = start;
    end else if (start[23:21] == 3'd7 && (start[24] || !cfg_two_ranks)) begin
      first_line = '0;
    end else begin
      first_line = {start[24:21] + 4'd1, 21'd0};
    end
  end

  logic [24:0] req_line;
  logic        scrub_grant;
  logic        scrub_active;

  assign req_line     = {scrub_req_rank, scrub_req_bank, scrub_req_row, scrub_req_col};
  assign scrub_grant  = scrub_req_valid && arb_scrub_ready;
  assign scrub_active = cfg_scrub_en && ecc_on && !scrub_pause;

  // ===========================================================================
  // Scrubs in flight
  // ===========================================================================
  int unsigned in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + (scrub_grant ? 1 : 0) - (chan_scrub_done_valid ? 1 : 0);
    end
  end

  // ===========================================================================
  // Request
  // ===========================================================================
  a_req_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(scrub_req_valid));

  a_req_usable_line :
  assert property (@(posedge clk) disable iff (!armed) scrub_req_valid |-> line_usable(req_line));

  a_req_is_position :
  assert property (@(posedge clk) disable iff (!armed) scrub_req_valid |-> req_line == scrub_pos);

  a_req_held :
  assert property (@(posedge clk) disable iff (!armed)
      scrub_req_valid && !arb_scrub_ready && $stable(
      cfg_row_bits
  ) && $stable(
      cfg_two_ranks
  ) |=> !scrub_active || (scrub_req_valid && $stable(
      req_line
  )));

  a_no_request_while_off :
  assert property (@(posedge clk) disable iff (!armed) scrub_req_valid |-> scrub_active);

  // ===========================================================================
  // One scrub in flight
  // ===========================================================================
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!armed) in_flight <= 1);

  a_no_request_in_flight :
  assert property (@(posedge clk) disable iff (!armed) scrub_req_valid |-> in_flight == 0);

  a_done_needs_flight :
  assert property (@(posedge clk) disable iff (!armed) chan_scrub_done_valid |-> in_flight == 1);

  // ===========================================================================
  // Walk order
  // ===========================================================================
  // After a grant the position either moves forward or goes back to the
  // first line of the pass. With START at or below END it never leaves that
  // range.
  a_walk_forward :
  assert property (@(posedge clk) disable iff (!armed) scrub_grant && $stable(
      cfg_scrub_start
  ) && !(cfg_scrub_en && !$past(
      cfg_scrub_en
  )) |=> (scrub_pos > $past(
      req_line
  )) || (scrub_pos == $past(
      first_line
  )));

  a_walk_in_range :
  assert property (@(posedge clk) disable iff (!armed)
      scrub_grant && (first_line <= cfg_scrub_end) && (req_line >= first_line) &&
      (req_line <= cfg_scrub_end) && $stable(
      cfg_scrub_start
  ) && $stable(
      cfg_scrub_end
  ) |=> (scrub_pos >= $past(
      first_line
  )) && (scrub_pos <= $past(
      cfg_scrub_end
  )));

endmodule

bind pdm_scrub pdm_scrub_checker u_pdm_scrub_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_scrub_en         (cfg_scrub_en),
    .cfg_scrub_start      (cfg_scrub_start),
    .cfg_scrub_end        (cfg_scrub_end),
    .cfg_two_ranks        (cfg_two_ranks),
    .cfg_row_bits         (cfg_row_bits),
    .ecc_on               (ecc_on),
    .scrub_pause          (scrub_pause),
    .arb_scrub_ready      (arb_scrub_ready),
    .chan_scrub_done_valid(chan_scrub_done_valid),
    .scrub_req_valid      (scrub_req_valid),
    .scrub_req_rank       (scrub_req_rank),
    .scrub_req_bank       (scrub_req_bank),
    .scrub_req_row        (scrub_req_row),
    .scrub_req_col        (scrub_req_col),
    .scrub_pos            (scrub_pos)
);
