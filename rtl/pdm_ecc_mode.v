// =============================================================================
// pdm_ecc_mode.v : ECC on and off sequencing
// =============================================================================

module pdm_ecc_mode (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       cfg_ecc_en,
    input  wire [3:0] port_idle,
    input  wire [1:0] chan_idle,
    input  wire [1:0] ecc_flush_done,
    output reg        ecc_on,
    output wire       ecc_busy,
    output wire       ecc_hold,
    output reg        ecc_flush_req,
    output reg        ecc_inval
);

  // ===========================================================================
  // States
  // ===========================================================================

  localparam [2:0] ST_STEADY = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_FLUSH = 3'd2;
  localparam [2:0] ST_SETTLE = 3'd3;
  localparam [2:0] ST_INVAL = 3'd4;
  localparam [2:0] ST_APPLY = 3'd5;

  reg  [2:0] mode_state_q;
  reg        mode_target_q;
  reg        mode_busy_q;
  reg        mode_idle_q;
  wire       mode_change;
  wire       mode_hold;
  wire       mode_idle_now;
  wire       mode_idle_two;

  // Busy and hold rise in the first cycle the register shows the new enable,
  // one cycle ahead of the state, so a request sent just after the write is
  // already held.
  assign mode_change = (cfg_ecc_en != ecc_on);
  assign mode_hold = mode_busy_q || mode_change;

  // A scrub granted in the cycle of the write shows in no idle bit until the
  // channel admits it a cycle later, so idle counts only when it has been
  // seen in two consecutive cycles of the hold.
  assign mode_idle_now = (&port_idle) && (&chan_idle);
  assign mode_idle_two = mode_idle_now && mode_idle_q;

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_state_q  <= ST_STEADY;
      mode_target_q <= 1'b0;
      mode_busy_q   <= 1'b0;
      mode_idle_q   <= 1'b0;
      ecc_on        <= 1'b0;
      ecc_flush_req <= 1'b0;
      ecc_inval     <= 1'b0;
    end else begin
      mode_idle_q <= mode_idle_now && mode_hold;
      ecc_inval   <= 1'b0;
      case (mode_state_q)
        ST_STEADY: begin
          if (cfg_ecc_en != ecc_on) begin
            mode_state_q  <= ST_DRAIN;
            mode_target_q <= cfg_ecc_en;
            mode_busy_q   <= 1'b1;
          end
        end
        ST_DRAIN: begin
          if (mode_idle_two && mode_target_q) begin
            mode_state_q <= ST_INVAL;
            ecc_inval    <= 1'b1;
          end else if (mode_idle_two) begin
            mode_state_q  <= ST_FLUSH;
            ecc_flush_req <= 1'b1;
          end
        end
        ST_FLUSH: begin
          if (&ecc_flush_done) begin
            mode_state_q  <= ST_SETTLE;
            ecc_flush_req <= 1'b0;
          end
        end

        // Write-back entries of the flush may still be in the channels
        ST_SETTLE: begin
          if (mode_idle_two) begin
            mode_state_q <= ST_APPLY;
            ecc_on       <= 1'b0;
          end
        end
        ST_INVAL: begin
          mode_state_q <= ST_APPLY;
          ecc_on       <= 1'b1;
        end
        ST_APPLY: begin
          mode_state_q <= ST_STEADY;
          mode_busy_q  <= 1'b0;
        end
        default: begin
          mode_state_q <= ST_STEADY;
          mode_busy_q  <= 1'b0;
        end
      endcase
    end
  end

  assign ecc_busy = mode_hold;
  assign ecc_hold = mode_hold;

endmodule
