// =============================================================================
// pdm_ram_checker.sv : RAM wrapper port assertions
// =============================================================================

module pdm_ram_checker #(
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // Enables known
  a_wr_en_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(wr_en));

  a_rd_en_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(rd_en));

  // Addresses known and in range
  a_wr_addr_valid :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> !$isunknown(
      wr_addr
  ) && (int'(wr_addr) < DEPTH));

  a_rd_addr_valid :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> !$isunknown(
      rd_addr
  ) && (int'(rd_addr) < DEPTH));

  // No read of the word being written
  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!armed) !(wr_en && rd_en && (wr_addr == rd_addr)));

endmodule

bind pdm_ram_1r1w pdm_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_pdm_ram_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
