// =============================================================================
// pdm_ecc_enc.v : check byte of one 64-bit word
// =============================================================================

module pdm_ecc_enc (
    input  wire [63:0] enc_data,
    output wire [ 7:0] enc_check
);

  `include "pdm_ecc.vh"

  // ===========================================================================
  // Parity trees
  // ===========================================================================
  reg [7:0] enc_parity;
  integer check_bit;
  integer data_bit;

  always @(*) begin
    enc_parity = 8'h00;
    for (check_bit = 0; check_bit < 8; check_bit = check_bit + 1) begin
      for (data_bit = 0; data_bit < 64; data_bit = data_bit + 1) begin
        if (PDM_ECC_COLUMNS[8*data_bit+check_bit]) begin
          enc_parity[check_bit] = enc_parity[check_bit] ^ enc_data[data_bit];
        end
      end
    end
  end

  assign enc_check = enc_parity;

endmodule
