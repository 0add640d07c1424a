// =============================================================================
// pdm_fifo_checker.sv : FIFO wrapper assertions
// =============================================================================

module pdm_fifo_checker #(
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic            push,
    input logic            pop,
    input logic            empty,
    input logic            full,
    input logic [ADDR_W:0] count
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // Reference occupancy
  int unsigned check_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_count <= 0;
    end else begin
      check_count <= check_count + ((push && !full) ? 1 : 0) - ((pop && !empty) ? 1 : 0);
    end
  end

  // Strobes legal
  a_push_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({push, pop}));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!armed) !(push && full));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!armed) !(pop && empty));

  // Count consistent
  a_count_matches :
  assert property (@(posedge clk) disable iff (!armed) int'(count) == int'(check_count));

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!armed) int'(count) <= DEPTH);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!armed) empty == (count == 0));

  a_full_flag :
  assert property (@(posedge clk) disable iff (!armed) full == (int'(count) == DEPTH));

endmodule

bind pdm_fifo pdm_fifo_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_pdm_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
