// =============================================================================
// pdm_dfi_check.v : per-entry check bytes and read-modify-write merge
// =============================================================================

module pdm_dfi_check #(
    parameter integer ENTRIES = 32,
    parameter integer INDEX_W = $clog2(ENTRIES)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               chk_adm_valid,
    input  wire [INDEX_W-1:0] chk_adm_entry,
    input  wire [        1:0] chk_adm_beat,
    input  wire [      127:0] chk_adm_data,
    input  wire [       15:0] chk_adm_strb,
    input  wire               chk_rmw_valid_s1,
    input  wire               chk_rmw_scrub_s1,
    input  wire [INDEX_W-1:0] chk_rmw_entry_s1,
    input  wire [        1:0] chk_rmw_beat_s1,
    input  wire [      127:0] chk_rmw_data_s2,
    input  wire [        1:0] chk_rmw_ue_s2,
    output wire [        1:0] chk_rmw_poison_s2,
    input  wire               chk_wr_valid,
    input  wire [INDEX_W-1:0] chk_wr_entry,
    output wire [       63:0] chk_wr_bytes_s1
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer BYTE_W = 8;
  localparam integer BEAT_WORDS = 2;
  localparam integer BEAT_CHECK_W = BEAT_WORDS * PDM_CHECK_W;
  localparam integer WORD_BYTES = PDM_WORD_W / BYTE_W;
  localparam integer SLOT_W = INDEX_W + PDM_BEAT_W;
  localparam integer SLOTS = ENTRIES * PDM_BEATS;

  // ===========================================================================
  // Admission encode
  // ===========================================================================
  reg     [  PDM_DATA_W-1:0] adm_masked;
  wire    [BEAT_CHECK_W-1:0] adm_check;
  integer                    adm_byte;

  always @(*) begin
    for (adm_byte = 0; adm_byte < PDM_STRB_W; adm_byte = adm_byte + 1) begin
      adm_masked[adm_byte*BYTE_W+:BYTE_W] =
          chk_adm_data[adm_byte*BYTE_W+:BYTE_W] & {BYTE_W{chk_adm_strb[adm_byte]}};
    end
  end

  // ===========================================================================
  // Merge stage 2
  // ===========================================================================
  // The strobe copy is read at stage 1, so its data lines up with the
  // corrected old beat at stage 2.
  reg                   rmw_valid_s2;
  reg                   rmw_scrub_s2;
  reg  [   INDEX_W-1:0] rmw_entry_s2;
  reg  [PDM_BEAT_W-1:0] rmw_beat_s2;
  wire [PDM_STRB_W-1:0] rmw_strb_ram_s2;
  wire [PDM_STRB_W-1:0] rmw_strb_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_s2 <= 1'b0;
      rmw_scrub_s2 <= 1'b0;
      rmw_entry_s2 <= {INDEX_W{1'b0}};
      rmw_beat_s2  <= {PDM_BEAT_W{1'b0}};
    end else begin
      rmw_valid_s2 <= chk_rmw_valid_s1;
      rmw_scrub_s2 <= chk_rmw_scrub_s1;
      if (chk_rmw_valid_s1) begin
        rmw_entry_s2 <= chk_rmw_entry_s1;
        rmw_beat_s2  <= chk_rmw_beat_s1;
      end
    end
  end

  // A scrub has no beats, so its entry's strobe and check slots hold another
  // line's values. It merges as a write with no byte strobed.
  assign rmw_strb_s2 = rmw_scrub_s2 ? {PDM_STRB_W{1'b0}} : rmw_strb_ram_s2;

  pdm_ram_1r1w #(
      .WIDTH (PDM_STRB_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_strb_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (chk_adm_valid),
      .wr_addr({chk_adm_entry, chk_adm_beat}),
      .wr_data(chk_adm_strb),
      .rd_en  (chk_rmw_valid_s1),
      .rd_addr({chk_rmw_entry_s1, chk_rmw_beat_s1}),
      .rd_data(rmw_strb_ram_s2)
  );

  // Old bytes outside the strobes
  reg     [  PDM_DATA_W-1:0] rmw_kept;
  reg     [  BEAT_WORDS-1:0] rmw_covered;
  reg     [BEAT_CHECK_W-1:0] rmw_poison;
  reg     [  BEAT_WORDS-1:0] rmw_poisoned;
  wire    [BEAT_CHECK_W-1:0] rmw_kept_check;
  integer                    rmw_byte;
  integer                    rmw_word;

  always @(*) begin
    for (rmw_byte = 0; rmw_byte < PDM_STRB_W; rmw_byte = rmw_byte + 1) begin
      rmw_kept[rmw_byte*BYTE_W+:BYTE_W] =
          chk_rmw_data_s2[rmw_byte*BYTE_W+:BYTE_W] & {BYTE_W{!rmw_strb_s2[rmw_byte]}};
    end
    for (rmw_word = 0; rmw_word < BEAT_WORDS; rmw_word = rmw_word + 1) begin
      rmw_covered[rmw_word] = &rmw_strb_s2[rmw_word*WORD_BYTES+:WORD_BYTES];
      rmw_poisoned[rmw_word] = chk_rmw_ue_s2[rmw_word] && !rmw_covered[rmw_word];
      rmw_poison[rmw_word*PDM_CHECK_W+:PDM_CHECK_W] =
          rmw_poisoned[rmw_word] ? PDM_ECC_POISON : {PDM_CHECK_W{1'b0}};
    end
  end

  assign chk_rmw_poison_s2 = rmw_valid_s2 ? rmw_poisoned : {BEAT_WORDS{1'b0}};

  genvar word;
  generate
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin : g_word
      pdm_ecc_enc u_adm_enc (
          .enc_data (adm_masked[word*PDM_WORD_W+:PDM_WORD_W]),
          .enc_check(adm_check[word*PDM_CHECK_W+:PDM_CHECK_W])
      );

      pdm_ecc_enc u_rmw_enc (
          .enc_data (rmw_kept[word*PDM_WORD_W+:PDM_WORD_W]),
          .enc_check(rmw_kept_check[word*PDM_CHECK_W+:PDM_CHECK_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Check-byte store
  // ===========================================================================
  // Flops rather than a RAM wrapper, because admission beats and merges write
  // different entries in one cycle and each write covers a quarter of a row.
  reg  [ENTRIES*PDM_LINE_CHECK_W-1:0] chk_store_q;
  wire [            BEAT_CHECK_W-1:0] rmw_stored;
  wire [            BEAT_CHECK_W-1:0] rmw_merged;

  assign rmw_stored = chk_store_q[{rmw_entry_s2, rmw_beat_s2}*BEAT_CHECK_W+:BEAT_CHECK_W];
  assign rmw_merged = (rmw_scrub_s2 ? {BEAT_CHECK_W{1'b0}} : rmw_stored) ^ rmw_kept_check ^
      rmw_poison;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_INDEX = slot;

      always @(posedge clk) begin
        if (chk_adm_valid && ({chk_adm_entry, chk_adm_beat} == SLOT_INDEX)) begin
          chk_store_q[slot*BEAT_CHECK_W+:BEAT_CHECK_W] <= adm_check;
        end else if (rmw_valid_s2 && ({rmw_entry_s2, rmw_beat_s2} == SLOT_INDEX)) begin
          chk_store_q[slot*BEAT_CHECK_W+:BEAT_CHECK_W] <= rmw_merged;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // WR read
  // ===========================================================================
  reg [PDM_LINE_CHECK_W-1:0] wr_bytes_s1;

  always @(posedge clk) begin
    if (chk_wr_valid) begin
      wr_bytes_s1 <= chk_store_q[chk_wr_entry*PDM_LINE_CHECK_W+:PDM_LINE_CHECK_W];
    end
  end

  assign chk_wr_bytes_s1 = wr_bytes_s1;

endmodule
