// =============================================================================
// pdm_port_decode.v : host line address to DRAM coordinates
// =============================================================================

module pdm_port_decode (
    input  wire [31:6] line_addr,
    input  wire        cfg_two_ranks,
    input  wire [ 1:0] cfg_row_bits,
    input  wire        cfg_bank_xor,
    input  wire        cfg_ecc_on,
    output wire        line_chan,
    output wire        line_rank,
    output wire [ 2:0] line_bank,
    output wire [15:0] line_row,
    output wire [ 4:0] line_col,
    output wire        line_decerr
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Row field
  // ---------------------------------------------------------------------------
  localparam integer ROW_LSB_ONE = PDM_RANK_BIT;
  localparam integer ROW_LSB_TWO = PDM_RANK_BIT + 1;

  localparam integer CARVE_W = 3;

  reg  [PDM_ROW_W-1:0] decode_row_mask;
  reg  [          2:0] decode_top_mask;
  reg  [  CARVE_W-1:0] decode_row_top;
  wire [PDM_ROW_W-1:0] decode_row_field;
  wire                 decode_carve;

  assign decode_row_field = cfg_two_ranks ? line_addr[ROW_LSB_TWO+:PDM_ROW_W]
                                          : line_addr[ROW_LSB_ONE+:PDM_ROW_W];

  // Address bits 31:29 above the device size and the three top row bits,
  // per rank and row setting
  always @(*) begin
    case (cfg_row_bits)
      PDM_ROWS_14: begin
        decode_row_mask = 16'h3fff;
        decode_top_mask = cfg_two_ranks ? 3'b110 : 3'b111;
        decode_row_top  = decode_row_field[13:11];
      end
      PDM_ROWS_15: begin
        decode_row_mask = 16'h7fff;
        decode_top_mask = cfg_two_ranks ? 3'b100 : 3'b110;
        decode_row_top  = decode_row_field[14:12];
      end
      default: begin
        decode_row_mask = 16'hffff;
        decode_top_mask = cfg_two_ranks ? 3'b000 : 3'b100;
        decode_row_top  = decode_row_field[15:13];
      end
    endcase
  end

  // ECC carve-out, the top eighth of the rows of every bank
  assign decode_carve = cfg_ecc_on && (&decode_row_top);

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  assign line_row = decode_row_field & decode_row_mask;
  assign line_chan = line_addr[PDM_CHAN_BIT];
  assign line_col = line_addr[PDM_COL_LSB+:PDM_COL_W];
  assign line_rank = cfg_two_ranks & line_addr[PDM_RANK_BIT];
  assign line_bank   = line_addr[PDM_BANK_LSB+:PDM_BANK_W]
                     ^ (cfg_bank_xor ? line_row[PDM_BANK_W-1:0] : {PDM_BANK_W{1'b0}});
  assign line_decerr = (|(line_addr[31:29] & decode_top_mask)) || decode_carve;

endmodule
