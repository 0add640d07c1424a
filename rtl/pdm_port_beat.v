// =============================================================================
// pdm_port_beat.v : next beat address of an AXI burst
// =============================================================================

module pdm_port_beat (
    input  wire [11:0] beat_addr,
    input  wire [ 2:0] beat_size,
    input  wire [ 1:0] beat_burst,
    input  wire [ 7:0] beat_len,
    output reg  [11:0] beat_next
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [11:0] beat_bytes;
  wire [11:0] beat_low_mask;
  wire [11:0] beat_wrap_mask;
  wire [11:0] beat_incr;

  // Bursts never cross 4 KB, so only the low twelve bits move
  assign beat_bytes     = 12'd1 << beat_size;
  assign beat_low_mask  = beat_bytes - 12'd1;
  assign beat_incr      = (beat_addr & ~beat_low_mask) + beat_bytes;
  assign beat_wrap_mask = ({4'd0, beat_len} << beat_size) | beat_low_mask;

  always @(*) begin
    case (beat_burst)
      PDM_BURST_FIXED: beat_next = beat_addr;
      PDM_BURST_WRAP:  beat_next = (beat_addr & ~beat_wrap_mask) | (beat_incr & beat_wrap_mask);
      default:         beat_next = beat_incr;
    endcase
  end

endmodule
