// =============================================================================
// pdm_freq_stub.v : sequencer side of the frequency handshake for tests
// =============================================================================

module pdm_freq_stub (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_req,
    input  wire [ 1:0] seq_sp,
    output reg         phy_freq_req,
    output reg  [ 1:0] phy_freq_sp,
    input  wire        phy_freq_ack,
    input  wire        phy_freq_ready,
    input  wire [ 1:0] phy_freq_ready_sp,
    output reg         seq_ack_q,
    output reg         seq_ready_q,
    output reg  [ 1:0] seq_ready_sp_q,
    output reg  [31:0] seq_edges_q
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_freq_req   <= 1'b0;
      phy_freq_sp    <= 2'd0;
      seq_ack_q      <= 1'b0;
      seq_ready_q    <= 1'b0;
      seq_ready_sp_q <= 2'd0;
      seq_edges_q    <= 32'd0;
    end else begin
      phy_freq_req   <= seq_req;
      phy_freq_sp    <= seq_sp;
      seq_ack_q      <= phy_freq_ack;
      seq_ready_q    <= phy_freq_ready;
      seq_ready_sp_q <= phy_freq_ready_sp;
      seq_edges_q    <= seq_edges_q + 32'd1;
    end
  end

endmodule
