// =============================================================================
// pdm_timing_cnt.v : saturating spacing down-counter
// =============================================================================

module pdm_timing_cnt #(
    parameter integer WIDTH = 9
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             cnt_clear,
    input  wire             cnt_load,
    input  wire [WIDTH-1:0] cnt_value,
    output wire             cnt_zero
);

  reg  [WIDTH-1:0] cnt_q;
  wire [WIDTH-1:0] cnt_dec;
  wire [WIDTH-1:0] cnt_base;
  wire [WIDTH-1:0] cnt_d;

  assign cnt_dec  = (cnt_q == {WIDTH{1'b0}}) ? cnt_q : cnt_q - {{(WIDTH - 1) {1'b0}}, 1'b1};
  assign cnt_base = cnt_clear ? {WIDTH{1'b0}} : cnt_dec;

  // A reload never shortens a running spacing, so the later of the two ends wins
  assign cnt_d    = (cnt_load && (cnt_value > cnt_base)) ? cnt_value : cnt_base;

  assign cnt_zero = (cnt_q == {WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= {WIDTH{1'b0}};
    end else begin
      cnt_q <= cnt_d;
    end
  end

endmodule
