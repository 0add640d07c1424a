// =============================================================================
// pdm_check_arm.sv : checker enable from the first reset
// =============================================================================

module pdm_check_arm (
    input  logic clk,
    input  logic rst_n,
    output logic armed
);

  // The initial block copies the random power-up value of check_reset and
  // reset stores its complement, so the two differ only once a reset has been
  // seen and no variable is written by both an initial and an always process.
  logic check_boot;
  logic check_reset;

  initial check_boot = check_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_reset <= !check_boot;
    end
  end

  assign armed = rst_n && (check_reset != check_boot);

endmodule
