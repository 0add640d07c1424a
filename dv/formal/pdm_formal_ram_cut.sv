// =============================================================================
// pdm_formal_ram_cut.sv : RAM wrapper with free read data
// =============================================================================

// Stands in for the RAM wrapper in proofs that never look at stored data.
// The read data output is left undriven, and the harness script turns it
// into a free input of every cycle.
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

endmodule
