// =============================================================================
// pdm_ecc_dec.v : two-word SECDED decoder, syndrome then correct
// =============================================================================

module pdm_ecc_dec (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         dec_valid,
    input  wire         dec_enable,
    input  wire [127:0] dec_data,
    input  wire [ 15:0] dec_check,
    output wire [127:0] dec_data_s1,
    output wire [  1:0] dec_ce_s1,
    output wire [  1:0] dec_ue_s1,
    output wire [ 15:0] dec_synd_s1
);

  `include "pdm_ecc.vh"

  localparam integer WORDS = 2;
  localparam integer WORD_W = 64;
  localparam integer CHECK_W = 8;

  // ===========================================================================
  // Syndrome, stage 0
  // ===========================================================================
  wire [WORDS*CHECK_W-1:0] dec_calc;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_enc
      pdm_ecc_enc u_enc (
          .enc_data (dec_data[word*WORD_W+:WORD_W]),
          .enc_check(dec_calc[word*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Stage 1 registers
  // ===========================================================================
  // A beat that is not decoded is held with a zero syndrome, so it passes
  // through unchanged and raises no error.
  reg [ WORDS*WORD_W-1:0] dec_data_q;
  reg [WORDS*CHECK_W-1:0] dec_synd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_synd_q <= {(WORDS * CHECK_W) {1'b0}};
    end else if (dec_valid) begin
      dec_synd_q <= dec_enable ? (dec_calc ^ dec_check) : {(WORDS * CHECK_W) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (dec_valid) begin
      dec_data_q <= dec_data;
    end
  end

  // ===========================================================================
  // Correct and classify, stage 1
  // ===========================================================================
  reg     [WORDS*WORD_W-1:0] dec_flip;
  reg     [       WORDS-1:0] dec_data_hit;
  reg     [       WORDS-1:0] dec_check_hit;
  reg     [       WORDS-1:0] dec_zero;
  integer                    word_index;
  integer                    bit_index;

  always @(*) begin
    dec_flip      = {(WORDS * WORD_W) {1'b0}};
    dec_data_hit  = {WORDS{1'b0}};
    dec_check_hit = {WORDS{1'b0}};
    dec_zero      = {WORDS{1'b0}};
    for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
      dec_zero[word_index] = (dec_synd_q[word_index*CHECK_W+:CHECK_W] == 8'h00);
      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin
        if (dec_synd_q[word_index*CHECK_W+:CHECK_W] == PDM_ECC_COLUMNS[CHECK_W*bit_index+:CHECK_W])
        begin
          dec_flip[word_index*WORD_W+bit_index] = 1'b1;
          dec_data_hit[word_index] = 1'b1;
        end
      end
      for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin
        if (dec_synd_q[word_index*CHECK_W+:CHECK_W] == (8'h01 << bit_index)) begin
          dec_check_hit[word_index] = 1'b1;
        end
      end
    end
  end

  assign dec_data_s1 = dec_data_q ^ dec_flip;
  assign dec_ce_s1   = dec_data_hit | dec_check_hit;
  assign dec_ue_s1   = ~(dec_zero | dec_data_hit | dec_check_hit);
  assign dec_synd_s1 = dec_synd_q;

endmodule
