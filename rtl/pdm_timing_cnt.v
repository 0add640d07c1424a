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
  reg              cnt_fresh_q;
  wire [WIDTH-1:0] cnt_dec;
  wire [WIDTH-1:0] cnt_base;
  wire [WIDTH-1:0] cnt_d;

  // A clear is kept as a flag until this counter's next load, so the clear
  // input drives one flop here rather than every count bit. The flag reads as
  // an expired count from the cycle after the clear, as a cleared count would.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_fresh_q <= 1'b0;
    end else if (cnt_load) begin
      cnt_fresh_q <= 1'b0;
    end else if (cnt_clear) begin
      cnt_fresh_q <= 1'b1;
    end
  end

  assign cnt_dec  = (cnt_q == {WIDTH{1'b0}}) ? cnt_q : cnt_q - {{(WIDTH - 1) {1'b0}}, 1'b1};
  assign cnt_base = cnt_fresh_q ? {WIDTH{1'b0}} : cnt_dec;

  // A reload never shortens a running spacing, so the later of the two ends wins
  assign cnt_d    = (cnt_load && (cnt_value > cnt_base)) ? cnt_value : cnt_base;

  assign cnt_zero = cnt_fresh_q || (cnt_q == {WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= {WIDTH{1'b0}};
    end else begin
      cnt_q <= cnt_d;
    end
  end

endmodule
