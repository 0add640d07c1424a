// =============================================================================
// pdm_ram_1r1w.v : one-read one-write RAM wrapper
// =============================================================================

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

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  // An array of at least the 4,096 bits of one 64x64 macro takes macros,
  // because that many flops with their muxes cost far more area.
  localparam integer MACRO_MIN_BITS = 4096;
  localparam integer TILE_W = 64;
  localparam integer TILE_DEPTH = (DEPTH > 64) ? 128 : 64;
  localparam integer TILE_AW = (TILE_DEPTH == 128) ? 7 : 6;
  localparam integer TILE_COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam integer PAD_W = TILE_COLS * TILE_W;
  localparam integer EXT_W = (ADDR_W > TILE_AW + ROW_W) ? ADDR_W : TILE_AW + ROW_W;
  localparam integer USE_MACRO = (WIDTH * DEPTH >= MACRO_MIN_BITS) ? 1 : 0;

  generate
    if (USE_MACRO == 0) begin : g_flop

      // -----------------------------------------------------------------------
      // Flop array
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          ram_array[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          ram_rd_data_q <= ram_array[rd_addr];
        end
      end

      assign rd_data = ram_rd_data_q;

      // The flop array carries no reset, so rst_n has no load here.
      /* verilator lint_off UNUSEDSIGNAL */
      wire ram_unused_rst_n = rst_n;
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_macro

      // -----------------------------------------------------------------------
      // Macro tiles
      // -----------------------------------------------------------------------
      wire [ROW_W-1:0] ram_wr_row;
      wire [ROW_W-1:0] ram_rd_row;
      wire [TILE_AW-1:0] ram_wr_index;
      wire [TILE_AW-1:0] ram_rd_index;
      wire [PAD_W-1:0] ram_wr_data_pad;
      wire [PAD_W*TILE_ROWS-1:0] ram_rd_data_tiles;
      reg [ROW_W-1:0] ram_rd_row_q;
      reg [PAD_W-1:0] ram_rd_data_pad;

      wire [EXT_W-1:0] ram_wr_addr_ext;
      wire [EXT_W-1:0] ram_rd_addr_ext;

      if (EXT_W > ADDR_W) begin : g_ext
        assign ram_wr_addr_ext = {{(EXT_W - ADDR_W) {1'b0}}, wr_addr};
        assign ram_rd_addr_ext = {{(EXT_W - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_no_ext
        assign ram_wr_addr_ext = wr_addr;
        assign ram_rd_addr_ext = rd_addr;
      end

      assign ram_wr_index = ram_wr_addr_ext[TILE_AW-1:0];
      assign ram_rd_index = ram_rd_addr_ext[TILE_AW-1:0];
      assign ram_wr_row   = ram_wr_addr_ext[TILE_AW+:ROW_W];
      assign ram_rd_row   = ram_rd_addr_ext[TILE_AW+:ROW_W];

      // A single tile row leaves the row bit constant, and address bits above
      // the tile rows are out of range by construction.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EXT_W-1:0] ram_unused_addr = ram_wr_addr_ext ^ ram_rd_addr_ext;
      /* verilator lint_on UNUSEDSIGNAL */

      if (PAD_W > WIDTH) begin : g_pad
        assign ram_wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_no_pad
        assign ram_wr_data_pad = wr_data;
      end

      // Row of the last read, to pick the tile whose output is current
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_rd_row_q <= {ROW_W{1'b0}};
        end else if (rd_en) begin
          ram_rd_row_q <= ram_rd_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        wire tile_wen;
        wire tile_ren;

        assign tile_wen = wr_en && (ram_wr_row == row);
        assign tile_ren = rd_en && (ram_rd_row == row);

        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 128) begin : g_128
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (ram_rd_index),
                .rdata_out(ram_rd_data_tiles[(row*PAD_W)+(col*TILE_W)+:TILE_W]),
                .wen_in   (tile_wen),
                .waddr_in (ram_wr_index),
                .wdata_in (ram_wr_data_pad[col*TILE_W+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end else begin : g_64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (ram_rd_index),
                .rdata_out(ram_rd_data_tiles[(row*PAD_W)+(col*TILE_W)+:TILE_W]),
                .wen_in   (tile_wen),
                .waddr_in (ram_wr_index),
                .wdata_in (ram_wr_data_pad[col*TILE_W+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
        end
      end

      // Output row select
      always @(*) begin
        ram_rd_data_pad = ram_rd_data_tiles[ram_rd_row_q*PAD_W+:PAD_W];
      end

      assign rd_data = ram_rd_data_pad[WIDTH-1:0];

      // Pad bits of the last tile column are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] ram_unused_pad = ram_rd_data_pad;
      /* verilator lint_on UNUSEDSIGNAL */

    end
  endgenerate

endmodule
