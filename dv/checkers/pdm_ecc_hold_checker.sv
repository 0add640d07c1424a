// =============================================================================
// pdm_ecc_hold_checker.sv : port hold during an ECC mode change
// =============================================================================

module pdm_ecc_hold_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] axi_awvalid,
    input logic [3:0] axi_awready,
    input logic [3:0] axi_arvalid,
    input logic [3:0] axi_arready,
    input logic [3:0] port_idle,
    input logic       ecc_busy
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  logic       busy_last;
  logic [3:0] idle_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_last <= 1'b0;
      idle_last <= 4'd0;
    end else begin
      busy_last <= ecc_busy;
      idle_last <= port_idle;
    end
  end

  // No request while busy
  a_no_aw_while_busy :
  assert property (@(posedge clk) disable iff (!armed)
      ecc_busy |-> ((axi_awvalid & axi_awready) == 4'd0));

  a_no_ar_while_busy :
  assert property (@(posedge clk) disable iff (!armed)
      ecc_busy |-> ((axi_arvalid & axi_arready) == 4'd0));

  // W beats taken while held never make an idle port busy
  a_idle_port_stays_idle :
  assert property (@(posedge clk) disable iff (!armed)
      (ecc_busy && busy_last) |-> ((port_idle | ~idle_last) == 4'hF));

endmodule

bind pdm_top pdm_ecc_hold_checker u_pdm_ecc_hold_checker (
    .clk        (clk),
    .rst_n      (sync_rst_n),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .port_idle  (port_idle),
    .ecc_busy   (ecc_busy)
);
