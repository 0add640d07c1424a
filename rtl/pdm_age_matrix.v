// =============================================================================
// pdm_age_matrix.v : relative age of queue entries
// =============================================================================

module pdm_age_matrix #(
    parameter integer ENTRIES = 32,
    parameter integer INDEX_W = 5
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       age_alloc,
    input  wire [        INDEX_W-1:0] age_alloc_index,
    output wire [ENTRIES*ENTRIES-1:0] age_older
);

  // Bit i*ENTRIES+j is set when entry i was admitted before entry j
  genvar i;
  genvar j;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_row
      for (j = 0; j < ENTRIES; j = j + 1) begin : g_col
        if (i == j) begin : g_diag
          assign age_older[i*ENTRIES+j] = 1'b0;
        end else begin : g_cell
          reg cell_q;

          // A new entry is younger than every entry already held
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              cell_q <= 1'b0;
            end else if (age_alloc && (age_alloc_index == i)) begin
              cell_q <= 1'b0;
            end else if (age_alloc && (age_alloc_index == j)) begin
              cell_q <= 1'b1;
            end
          end

          assign age_older[i*ENTRIES+j] = cell_q;
        end
      end
    end
  endgenerate

endmodule
