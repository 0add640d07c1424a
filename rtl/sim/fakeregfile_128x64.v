// =============================================================================
// fakeregfile_128x64.v : simulation model of the 128x64 1R1W macro
// =============================================================================

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] model_array[0:127];

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      model_array[waddr_in] <= (model_array[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Registered read
  // A read of the word being written in the same cycle returns X, so any
  // dependence on it shows up in a four-state simulator.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 64'bx;
      end else begin
        rdata_out <= model_array[raddr_in];
      end
    end
  end

endmodule
