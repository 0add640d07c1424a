// =============================================================================
// pdm_timing_bank.v : state and spacing counters of one bank
// =============================================================================

module pdm_timing_bank #(
    parameter integer CNT_W = 9,
    parameter integer ROW_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             bank_clear,
    input  wire             bank_reset,
    input  wire             bank_act,
    input  wire             bank_pre,
    input  wire             bank_close,
    input  wire             bank_rd,
    input  wire             bank_wr,
    input  wire             bank_refpb,
    input  wire             bank_rrd_load,
    input  wire             bank_pbr_load,
    input  wire [ROW_W-1:0] bank_row_in,
    input  wire [CNT_W-1:0] bank_ld_rcd,
    input  wire [CNT_W-1:0] bank_ld_rppb,
    input  wire [CNT_W-1:0] bank_ld_ras,
    input  wire [CNT_W-1:0] bank_ld_rc,
    input  wire [CNT_W-1:0] bank_ld_rtp,
    input  wire [CNT_W-1:0] bank_ld_wrpre,
    input  wire [CNT_W-1:0] bank_ld_rfcpb,
    input  wire [CNT_W-1:0] bank_ld_rrd,
    input  wire [CNT_W-1:0] bank_ld_pbr,
    output reg              bank_open_q,
    output reg  [ROW_W-1:0] bank_row_q,
    output wire             bank_act_ok,
    output wire             bank_pre_ok,
    output wire             bank_prea_ok,
    output wire             bank_col_ok,
    output wire             bank_refpb_ok,
    output wire             bank_refresh_busy,
    output reg              bank_busy_q
);

  wire rcd_zero;
  wire rppb_zero;
  wire ras_zero;
  wire rc_zero;
  wire rtp_zero;
  wire wrpre_zero;
  wire rfcpb_zero;
  wire rrd_zero;
  wire pbr_zero;

  // ===========================================================================
  // Open row
  // ===========================================================================

  // The DRAM reset of an initialization closes the bank.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q <= 1'b0;
    end else if (bank_reset) begin
      bank_open_q <= 1'b0;
    end else if (bank_act) begin
      bank_open_q <= 1'b1;
    end else if (bank_close) begin
      bank_open_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_row_q <= {ROW_W{1'b0}};
    end else if (bank_act) begin
      bank_row_q <= bank_row_in;
    end
  end

  // ===========================================================================
  // Spacing counters
  // ===========================================================================

  pdm_timing_cnt #(
      .WIDTH(CNT_W)
  ) u_rcd (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(bank_clear),
      .cnt_load (bank_act),
      .cnt_value(bank_ld_rcd),
      .cnt_zero (rcd_zero)
  );

  pdm_timing_cnt #(
      .WIDTH(CNT_W)
  ) u_rppb (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(bank_clear),
      .cnt_load (bank_pre),
      .cnt_value(bank_ld_rppb),
      .cnt_zero (rppb_zero)
  );

  pdm_timing_cnt #(
      .WIDTH(CNT_W)
  ) u_ras (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(bank_clear),
      .cnt_load (bank_act),
      .cnt_value(bank_ld_ras),
      .cnt_zero (ras_zero)
  );

  pdm_timing_cnt #(
      .WIDTH(CNT_W)
  ) u_rc (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(bank_clear),
      .cnt_load (bank_act),
      .cnt_value(bank_ld_rc),
      .cnt_zero (rc_zero)
  );

  pdm_timing_cnt #(
      .WIDTH(CNT_W)
  ) u_rtp (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(bank_clear),
      .cnt_load (bank_rd),
      .cnt_value(bank_ld_rtp),
      .cnt_zero (rtp_zero)
  );

  pdm_timing_cnt #(
      .WIDTH(CNT_W)
  ) u_wrpre (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(bank_clear),
      .cnt_load (bank_wr),
      .cnt_value(bank_ld_wrpre),
      .cnt_zero (wrpre_zero)
  );

  pdm_timing_cnt #(
      .WIDTH(CNT_W)
  ) u_rfcpb (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(bank_clear),
      .cnt_load (bank_refpb),
      .cnt_value(bank_ld_rfcpb),
      .cnt_zero (rfcpb_zero)
  );

  pdm_timing_cnt #(
      .WIDTH(CNT_W)
  ) u_rrd (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(bank_clear),
      .cnt_load (bank_rrd_load),
      .cnt_value(bank_ld_rrd),
      .cnt_zero (rrd_zero)
  );

  pdm_timing_cnt #(
      .WIDTH(CNT_W)
  ) u_pbr (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(bank_clear),
      .cnt_load (bank_pbr_load),
      .cnt_value(bank_ld_pbr),
      .cnt_zero (pbr_zero)
  );

  // ===========================================================================
  // Bank-scope readiness
  // ===========================================================================

  assign bank_act_ok = !bank_open_q && rppb_zero && rc_zero && rfcpb_zero && rrd_zero;
  assign bank_pre_ok = bank_open_q && ras_zero && rtp_zero && wrpre_zero;
  assign bank_prea_ok = ras_zero && rtp_zero && wrpre_zero;
  assign bank_col_ok = bank_open_q && rcd_zero;
  assign bank_refpb_ok = !bank_open_q && rppb_zero && rfcpb_zero && rrd_zero && pbr_zero;
  assign bank_refresh_busy = !rfcpb_zero;

  // ===========================================================================
  // Running spacing
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy_q <= 1'b0;
    end else begin
      bank_busy_q <= !(rcd_zero && rppb_zero && ras_zero && rc_zero && rtp_zero && wrpre_zero &&
                       rfcpb_zero && rrd_zero && pbr_zero);
    end
  end

endmodule
