// =============================================================================
// pdm_port_wrap.v : wrap window and line re-entry of an AXI burst
// =============================================================================

module pdm_port_wrap (
    input  wire [ 1:0] wrap_burst,
    input  wire [ 7:0] wrap_len,
    input  wire [ 2:0] wrap_size,
    input  wire [ 5:0] wrap_addr,
    output wire [11:0] wrap_region,
    output wire        wrap_multi,
    output wire        wrap_reenter
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A wrap over several lines that starts inside a line comes back to that
  // line for its last beats.
  assign wrap_region  = ({4'd0, wrap_len} + 12'd1) << wrap_size;
  assign wrap_multi   = (wrap_burst == PDM_BURST_WRAP) && (wrap_region > 12'd64);
  assign wrap_reenter = wrap_multi && ((wrap_addr & (6'h3f << wrap_size)) != 6'd0);

endmodule
