// =============================================================================
// pdm_formal_ram_tag.sv : RAM wrapper keeping only tag bits
// =============================================================================

// Stands in for the RAM wrapper in proofs that follow tag bits through the
// data. The low TAG_W bits (five in the data proof, which adds the beat
// number to the marks) are stored with the registered read of the
// wrapper, and a read of the word being written returns a free value as the
// macro model does. The other read data bits are left undriven, and the
// harness script turns them into free inputs of every cycle.
module pdm_ram_1r1w #(
    parameter integer WIDTH  = 128,
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef PDM_FORMAL_DATA
  localparam integer TAG_W = 5;
`else
  localparam integer TAG_W = 3;
`endif

  // Kept as one vector, so that a harness can read every word
  reg [DEPTH*TAG_W-1:0] ram_bits_q;
  reg [TAG_W-1:0] ram_rd_tag_q;
  wire [TAG_W-1:0] ram_collide_tag;

  always @(posedge clk) begin
    if (wr_en) begin
      ram_bits_q[wr_addr*TAG_W+:TAG_W] <= wr_data[TAG_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      ram_rd_tag_q <= (wr_en && (wr_addr == rd_addr)) ? ram_collide_tag
                                                      : ram_bits_q[rd_addr*TAG_W+:TAG_W];
    end
  end

  assign rd_data[TAG_W-1:0] = ram_rd_tag_q;

endmodule
