// =============================================================================
// pdm_ecc_mode_checker.sv : ECC mode change hold and bound assertions
// =============================================================================

module pdm_ecc_mode_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_ecc_en,
    input logic [3:0] port_idle,
    input logic [1:0] chan_idle,
    input logic [1:0] ecc_flush_done,
    input logic       ecc_on,
    input logic       ecc_busy,
    input logic       ecc_hold,
    input logic       ecc_flush_req
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // ===========================================================================
  // Idle pairs of a pending change
  // ===========================================================================
  // A pair is two consecutive idle cycles of one pending change. Turning on
  // may open it in any busy cycle after the mode was last applied, turning off
  // only from the first cycle in which both flushes are done.
  logic       idle_now;
  logic       flush_now;
  logic       changed;
  logic       eligible;
  logic       on_last;
  logic       flushed;
  logic       eligible_last;
  logic       counting;
  logic       count_to_on;
  logic [2:0] since;
  logic       settle_due;

  assign idle_now  = (&port_idle) && (&chan_idle);
  assign flush_now = ecc_flush_req && (&ecc_flush_done);
  assign changed   = (ecc_on != on_last);
  assign eligible  = ecc_busy && !changed && idle_now && (!ecc_on || flushed || flush_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_last       <= 1'b0;
      flushed       <= 1'b0;
      eligible_last <= 1'b0;
      counting      <= 1'b0;
      count_to_on   <= 1'b0;
      since         <= 3'd0;
      settle_due    <= 1'b0;
    end else begin
      on_last       <= ecc_on;
      eligible_last <= eligible;
      settle_due    <= counting && (count_to_on ? (since == 3'd3) : (since == 3'd2));

      if (!ecc_busy || changed) begin
        flushed <= 1'b0;
      end else if (flush_now) begin
        flushed <= 1'b1;
      end

      // since is the cycle count from the first cycle of the pair
      if (!ecc_busy || changed) begin
        counting <= 1'b0;
        since    <= 3'd0;
      end else if (!counting && eligible && eligible_last) begin
        counting    <= 1'b1;
        count_to_on <= !ecc_on;
        since       <= 3'd2;
      end else if (counting && (since != 3'd7)) begin
        since <= since + 3'd1;
      end
    end
  end

  // ===========================================================================
  // Busy and hold
  // ===========================================================================
  a_hold_is_busy :
  assert property (@(posedge clk) disable iff (!armed) ecc_hold == ecc_busy);

  a_busy_from_write :
  assert property (@(posedge clk) disable iff (!armed) (cfg_ecc_en != ecc_on) |-> ecc_busy);

  a_mode_within_busy :
  assert property (@(posedge clk) disable iff (!armed) changed |-> ecc_busy);

  a_flush_within_busy :
  assert property (@(posedge clk) disable iff (!armed) ecc_flush_req |-> (ecc_busy && ecc_on));

  // ===========================================================================
  // Completion bound
  // ===========================================================================
  a_on_at_bound :
  assert property (@(posedge clk) disable iff (!armed)
      (counting && count_to_on && (since == 3'd3)) |-> ecc_on);

  a_on_not_early :
  assert property (@(posedge clk) disable iff (!armed)
      (changed && ecc_on) |-> (counting && count_to_on && (since == 3'd3)));

  a_off_at_bound :
  assert property (@(posedge clk) disable iff (!armed)
      (counting && !count_to_on && (since == 3'd2)) |-> !ecc_on);

  a_off_not_early :
  assert property (@(posedge clk) disable iff (!armed)
      (changed && !ecc_on) |-> (counting && !count_to_on && (since == 3'd2)));

  // A write of the other value in the last cycles starts a change of its own
  a_busy_clear_at_bound :
  assert property (@(posedge clk) disable iff (!armed)
      settle_due |-> (!ecc_busy || (cfg_ecc_en != ecc_on)));

endmodule

bind pdm_ecc_mode pdm_ecc_mode_checker u_pdm_ecc_mode_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_ecc_en    (cfg_ecc_en),
    .port_idle     (port_idle),
    .chan_idle     (chan_idle),
    .ecc_flush_done(ecc_flush_done),
    .ecc_on        (ecc_on),
    .ecc_busy      (ecc_busy),
    .ecc_hold      (ecc_hold),
    .ecc_flush_req (ecc_flush_req)
);
