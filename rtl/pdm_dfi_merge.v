// =============================================================================
// pdm_dfi_merge.v : merge lines and copy-time sector valid bits
// =============================================================================

module pdm_dfi_merge #(
    parameter integer MERGE_LINES = 8,
    parameter integer MERGE_W     = $clog2(MERGE_LINES)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               merge_ret_valid,
    input  wire [MERGE_W-1:0] merge_ret_line,
    input  wire [        1:0] merge_ret_beat,
    input  wire [        1:0] merge_ret_sectors,
    input  wire [      127:0] merge_ret_data,
    input  wire [        1:0] merge_ret_poison,
    input  wire               ecc_copy_valid,
    input  wire [MERGE_W-1:0] ecc_copy_merge,
    input  wire [        1:0] ecc_copy_beat,
    input  wire [      127:0] ecc_copy_data,
    input  wire [        1:0] ecc_copy_sector_valid,
    input  wire [MERGE_W-1:0] merge_sv_line,
    output wire [        7:0] merge_sv_bits,
    input  wire               merge_rd_valid,
    input  wire [MERGE_W-1:0] merge_rd_line,
    input  wire [        1:0] merge_rd_beat,
    output wire [      127:0] merge_rd_data,
    output wire               merge_rd_poison_valid,
    output wire [        1:0] merge_rd_poison
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer SLOT_W = MERGE_W + PDM_BEAT_W;
  localparam integer SLOTS = MERGE_LINES * PDM_BEATS;
  localparam integer BEAT_SECTORS = 2;
  localparam integer SECTOR_BITS = PDM_WORD_W;

  // ===========================================================================
  // Line data
  // ===========================================================================
  // A copy and a returned beat never meet on one line, because a write-back
  // reads its ECC line only after its copy is done.
  reg [SLOTS*PDM_DATA_W-1:0] merge_data_q;

  genvar slot;
  genvar half;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_INDEX = slot;

      for (half = 0; half < BEAT_SECTORS; half = half + 1) begin : g_half
        always @(posedge clk) begin
          if (ecc_copy_valid && ({ecc_copy_merge, ecc_copy_beat} == SLOT_INDEX)) begin
            merge_data_q[slot*PDM_DATA_W+half*SECTOR_BITS+:SECTOR_BITS] <=
                ecc_copy_data[half*SECTOR_BITS+:SECTOR_BITS];
          end else if (merge_ret_valid && merge_ret_sectors[half] &&
                       ({merge_ret_line, merge_ret_beat} == SLOT_INDEX)) begin
            merge_data_q[slot*PDM_DATA_W+half*SECTOR_BITS+:SECTOR_BITS] <=
                merge_ret_data[half*SECTOR_BITS+:SECTOR_BITS];
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Sector valid bits
  // ===========================================================================
  reg [MERGE_LINES*PDM_SECTORS-1:0] merge_sv_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_sv_q <= {(MERGE_LINES * PDM_SECTORS) {1'b0}};
    end else if (ecc_copy_valid) begin
      merge_sv_q[{ecc_copy_merge, ecc_copy_beat}*BEAT_SECTORS+:BEAT_SECTORS] <=
          ecc_copy_sector_valid;
    end
  end

  assign merge_sv_bits = merge_sv_q[merge_sv_line*PDM_SECTORS+:PDM_SECTORS];

  // ===========================================================================
  // Poisoned words
  // ===========================================================================
  // A copy clears the bits, so the WR of a write-back never reports poison.
  // A copy and a returned beat can reach two different lines in one cycle.
  reg [SLOTS*BEAT_SECTORS-1:0] merge_poison_q;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_poison
      localparam [SLOT_W-1:0] SLOT_INDEX = slot;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          merge_poison_q[slot*BEAT_SECTORS+:BEAT_SECTORS] <= 2'b00;
        end else if (ecc_copy_valid && ({ecc_copy_merge, ecc_copy_beat} == SLOT_INDEX)) begin
          merge_poison_q[slot*BEAT_SECTORS+:BEAT_SECTORS] <= 2'b00;
        end else if (merge_ret_valid && ({merge_ret_line, merge_ret_beat} == SLOT_INDEX)) begin
          merge_poison_q[slot*BEAT_SECTORS+:BEAT_SECTORS] <= merge_ret_poison;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // WR read
  // ===========================================================================
  reg [PDM_DATA_W-1:0] merge_rd_data_q;
  reg                  merge_rd_poison_valid_q;
  reg [           1:0] merge_rd_poison_q;

  always @(posedge clk) begin
    if (merge_rd_valid) begin
      merge_rd_data_q <= merge_data_q[{merge_rd_line, merge_rd_beat}*PDM_DATA_W+:PDM_DATA_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_rd_poison_valid_q <= 1'b0;
      merge_rd_poison_q       <= 2'b00;
    end else begin
      merge_rd_poison_valid_q <= merge_rd_valid;
      merge_rd_poison_q       <=
          merge_poison_q[{merge_rd_line, merge_rd_beat}*BEAT_SECTORS+:BEAT_SECTORS];
    end
  end

  assign merge_rd_data         = merge_rd_data_q;
  assign merge_rd_poison_valid = merge_rd_poison_valid_q;
  assign merge_rd_poison       = merge_rd_poison_q;

endmodule
