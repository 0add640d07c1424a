// =============================================================================
// pdm_age_matrix.v : relative age of queue entries
// =============================================================================

module pdm_age_matrix #(
    parameter integer ENTRIES = 32,
    parameter integer INDEX_W = 5,
    parameter integer SLOTS   = 3
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [          SLOTS-1:0] age_alloc,
    input  wire [  SLOTS*INDEX_W-1:0] age_alloc_index,
    output wire [ENTRIES*ENTRIES-1:0] age_older
);

  // Slot 0 is the oldest of the entries admitted in one cycle, and the slots
  // always name different entries.

  // ===========================================================================
  // Admission decode
  // ===========================================================================

  // Per entry and slot, whether the entry is admitted in that slot or in an
  // earlier one, so each cell needs only a short AND-OR.
  wire [SLOTS*ENTRIES-1:0] age_hit;
  wire [SLOTS*ENTRIES-1:0] age_earlier;
  wire [      ENTRIES-1:0] age_new;

  genvar i;
  genvar j;
  genvar s;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        assign age_hit[SLOTS*i+s] = age_alloc[s] && (age_alloc_index[INDEX_W*s+:INDEX_W] == i);
        if (s == 0) begin : g_first
          assign age_earlier[SLOTS*i+s] = 1'b0;
        end else begin : g_next
          assign age_earlier[SLOTS*i+s] = |age_hit[SLOTS*i+:s];
        end
      end
      assign age_new[i] = |age_hit[SLOTS*i+:SLOTS];
    end
  endgenerate

  // ===========================================================================
  // Age cells
  // ===========================================================================

  // Bit i*ENTRIES+j is set when entry i was admitted before entry j. A new
  // entry is younger than every entry already held and than the entries of
  // lower slots admitted with it.
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_row
      for (j = 0; j < ENTRIES; j = j + 1) begin : g_col
        if (i == j) begin : g_diag
          assign age_older[i*ENTRIES+j] = 1'b0;
        end else begin : g_cell
          reg cell_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              cell_q <= 1'b0;
            end else if (age_new[i]) begin
              cell_q <= |(age_hit[SLOTS*j+:SLOTS] & age_earlier[SLOTS*i+:SLOTS]);
            end else if (age_new[j]) begin
              cell_q <= 1'b1;
            end
          end

          assign age_older[i*ENTRIES+j] = cell_q;
        end
      end
    end
  endgenerate

endmodule
