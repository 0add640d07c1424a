// =============================================================================
// pdm_rst_sync.v : reset synchronizer, asynchronous assert
// =============================================================================

module pdm_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg sync_stage1_q;
  reg sync_stage2_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_stage1_q <= 1'b0;
      sync_stage2_q <= 1'b0;
    end else begin
      sync_stage1_q <= 1'b1;
      sync_stage2_q <= sync_stage1_q;
    end
  end

  assign rst_n_out = sync_stage2_q;

endmodule
