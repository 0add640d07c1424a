// =============================================================================
// pdm_formal_refresh_quiet.sv : cycles since the last command, saturating
// =============================================================================

module pdm_formal_refresh_quiet (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       touched,
    output reg  [2:0] quiet_q
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 3'd0;
    end else if (touched) begin
      quiet_q <= 3'd0;
    end else if (quiet_q != 3'd7) begin
      quiet_q <= quiet_q + 3'd1;
    end
  end

endmodule
