// =============================================================================
// pdm_formal_refresh_last.sv : command accepted in the cycle before
// =============================================================================

module pdm_formal_refresh_last (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       acc_valid,
    input  wire [3:0] acc_cmd,
    input  wire       acc_rank,
    input  wire [2:0] acc_bank,
    output wire       acc_wide,
    output reg        acc_valid_q,
    output reg        acc_rank_q,
    output reg  [2:0] acc_bank_q,
    output reg        acc_wide_q
);

  `include "pdm_defs.vh"

  // RD, WR and PRE mask their own bank only, any other command the rank
  assign acc_wide = (acc_cmd != PDM_CMD_RD) && (acc_cmd != PDM_CMD_WR) && (acc_cmd != PDM_CMD_PRE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      acc_rank_q  <= 1'b0;
      acc_bank_q  <= 3'd0;
      acc_wide_q  <= 1'b0;
    end else begin
      acc_valid_q <= acc_valid;
      acc_rank_q  <= acc_rank;
      acc_bank_q  <= acc_bank;
      acc_wide_q  <= acc_wide;
    end
  end

endmodule
