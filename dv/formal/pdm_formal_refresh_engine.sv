// =============================================================================
// pdm_formal_refresh_engine.sv : engine share of an ACT hold
// =============================================================================

module pdm_formal_refresh_engine (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       engine_run,
    input  wire       engine_clear,
    input  wire       acc_now,
    input  wire       acc_last,
    input  wire [2:0] acc_bank,
    input  wire [2:0] acc_bank_q,
    input  wire       acc_wide,
    input  wire       acc_wide_q,
    input  wire [7:0] held,
    input  wire [7:0] ready,
    input  wire       refab_ready,
    output reg  [2:0] engine_q
);

  // Counted as the refresh checker does: cycles with every held bank
  // closed, its permit up and no masking command of the rank in the cycle or
  // the one before, from the last masking accept on
  wire [7:0] touched = ({7'd0, acc_now} << acc_bank) | ({7'd0, acc_last} << acc_bank_q);
  wire masked_wide = (acc_now && acc_wide) || (acc_last && acc_wide_q);
  wire masked_any = acc_now || acc_last;
  wire       owed = engine_run && (held != 8'd0) && ((held & ~(ready & ~touched)) == 8'd0) &&
      ((held == 8'hFF) ? (refab_ready && !masked_any) : !masked_wide);
  wire restarted = acc_now && (acc_wide || (held == 8'hFF));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= 3'd0;
    end else if (engine_clear || restarted) begin
      engine_q <= 3'd0;
    end else if (owed && (engine_q != 3'd7)) begin
      engine_q <= engine_q + 3'd1;
    end
  end

endmodule
