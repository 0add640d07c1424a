// =============================================================================
// pdm_axi_checker.sv : AXI4 slave protocol of a host port
// =============================================================================

module pdm_axi_checker #(
    parameter integer AXI_ID_WIDTH = 6,
    parameter integer AR_SLOTS     = 64,
    parameter integer AW_SLOTS     = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fsw_init_done,
    input logic [AXI_ID_WIDTH-1:0] s_axi_awid,
    input logic [            31:0] s_axi_awaddr,
    input logic [             7:0] s_axi_awlen,
    input logic [             2:0] s_axi_awsize,
    input logic [             1:0] s_axi_awburst,
    input logic                    s_axi_awlock,
    input logic [             3:0] s_axi_awcache,
    input logic [             2:0] s_axi_awprot,
    input logic [             3:0] s_axi_awqos,
    input logic                    s_axi_awvalid,
    input logic                    s_axi_awready,
    input logic [           127:0] s_axi_wdata,
    input logic [            15:0] s_axi_wstrb,
    input logic                    s_axi_wlast,
    input logic                    s_axi_wvalid,
    input logic                    s_axi_wready,
    input logic [AXI_ID_WIDTH-1:0] s_axi_bid,
    input logic [             1:0] s_axi_bresp,
    input logic                    s_axi_bvalid,
    input logic                    s_axi_bready,
    input logic [AXI_ID_WIDTH-1:0] s_axi_arid,
    input logic [            31:0] s_axi_araddr,
    input logic [             7:0] s_axi_arlen,
    input logic [             2:0] s_axi_arsize,
    input logic [             1:0] s_axi_arburst,
    input logic                    s_axi_arlock,
    input logic [             3:0] s_axi_arcache,
    input logic [             2:0] s_axi_arprot,
    input logic [             3:0] s_axi_arqos,
    input logic                    s_axi_arvalid,
    input logic                    s_axi_arready,
    input logic [AXI_ID_WIDTH-1:0] s_axi_rid,
    input logic [           127:0] s_axi_rdata,
    input logic [             1:0] s_axi_rresp,
    input logic                    s_axi_rlast,
    input logic                    s_axi_rvalid,
    input logic                    s_axi_rready
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  `include "pdm_defs.vh"

  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam integer AW_INDEX_W = $clog2(AW_SLOTS);
  localparam integer AR_INDEX_W = $clog2(AR_SLOTS);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire  = s_axi_rvalid && s_axi_rready;

  // ===========================================================================
  // Outstanding read bursts
  // ===========================================================================
  logic                           ar_used_q     [AR_SLOTS];
  logic        [AXI_ID_WIDTH-1:0] ar_id_q       [AR_SLOTS];
  logic        [             7:0] ar_len_q      [AR_SLOTS];
  int unsigned                    ar_seq_q      [AR_SLOTS];
  int unsigned                    ar_next_seq_q;

  logic                           r_in_burst_q;
  logic        [  AR_INDEX_W-1:0] r_slot_q;
  logic        [             7:0] r_beat_q;

  // Oldest burst of the returned ID
  logic                           r_match;
  logic        [  AR_INDEX_W-1:0] r_match_slot;
  logic                           ar_free;
  logic        [  AR_INDEX_W-1:0] ar_free_slot;

  always_comb begin
    r_match      = 1'b0;
    r_match_slot = '0;
    ar_free      = 1'b0;
    ar_free_slot = '0;
    for (int slot = 0; slot < AR_SLOTS; slot++) begin
      if (ar_used_q[slot] && ar_id_q[slot] == s_axi_rid) begin
        if (!r_match || ar_seq_q[slot] < ar_seq_q[r_match_slot]) begin
          r_match      = 1'b1;
          r_match_slot = AR_INDEX_W'(slot);
        end
      end
      if (!ar_used_q[slot] && !ar_free) begin
        ar_free      = 1'b1;
        ar_free_slot = AR_INDEX_W'(slot);
      end
    end
  end

  // Burst being returned and its beat number
  logic                  r_known;
  logic [AR_INDEX_W-1:0] r_slot;
  logic [           7:0] r_beat;
  logic [           7:0] r_len;

  assign r_known = r_in_burst_q || r_match;
  assign r_slot  = r_in_burst_q ? r_slot_q : r_match_slot;
  assign r_beat  = r_in_burst_q ? r_beat_q : 8'd0;
  assign r_len   = ar_len_q[r_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < AR_SLOTS; slot++) begin
        ar_used_q[slot] <= 1'b0;
        ar_id_q[slot]   <= '0;
        ar_len_q[slot]  <= '0;
        ar_seq_q[slot]  <= 0;
      end
      ar_next_seq_q <= 0;
      r_in_burst_q  <= 1'b0;
      r_slot_q      <= '0;
      r_beat_q      <= '0;
    end else begin
      if (r_fire && r_known) begin
        if (s_axi_rlast) begin
          ar_used_q[r_slot] <= 1'b0;
          r_in_burst_q      <= 1'b0;
        end else begin
          r_in_burst_q <= 1'b1;
          r_slot_q     <= r_slot;
          r_beat_q     <= r_beat + 8'd1;
        end
      end
      if (ar_fire && ar_free) begin
        ar_used_q[ar_free_slot] <= 1'b1;
        ar_id_q[ar_free_slot]   <= s_axi_arid;
        ar_len_q[ar_free_slot]  <= s_axi_arlen;
        ar_seq_q[ar_free_slot]  <= ar_next_seq_q;
        ar_next_seq_q           <= ar_next_seq_q + 1;
      end
    end
  end

  // ===========================================================================
  // Write bursts in AW order
  // ===========================================================================
  logic        [AXI_ID_WIDTH-1:0] aw_id_q       [AW_SLOTS];
  int unsigned                    aw_count_q;
  int unsigned                    wlast_count_q;
  int unsigned                    b_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < AW_SLOTS; slot++) begin
        aw_id_q[slot] <= '0;
      end
      aw_count_q    <= 0;
      wlast_count_q <= 0;
      b_count_q     <= 0;
    end else begin
      if (aw_fire) begin
        aw_id_q[aw_count_q[AW_INDEX_W-1:0]] <= s_axi_awid;
        aw_count_q                          <= aw_count_q + 1;
      end
      if (w_fire && s_axi_wlast) begin
        wlast_count_q <= wlast_count_q + 1;
      end
      if (b_fire) begin
        b_count_q <= b_count_q + 1;
      end
    end
  end

  // ===========================================================================
  // Master side, checked as assertions
  // ===========================================================================
  a_aw_held :
  assert property (@(posedge clk) disable iff (!armed)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst,
       s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awqos}
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!armed)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!armed)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst,
       s_axi_arlock, s_axi_arcache, s_axi_arprot, s_axi_arqos}
  ));

  a_master_valid_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {s_axi_awvalid, s_axi_wvalid, s_axi_arvalid, s_axi_bready, s_axi_rready}
  ));

  // ===========================================================================
  // Slave side
  // ===========================================================================
  a_b_held :
  assert property (@(posedge clk) disable iff (!armed)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!armed)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_slave_valid_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid}
  ));

  a_b_payload_known :
  assert property (@(posedge clk) disable iff (!armed) s_axi_bvalid |-> !$isunknown(
      {s_axi_bid, s_axi_bresp}
  ));

  a_r_payload_known :
  assert property (@(posedge clk) disable iff (!armed) s_axi_rvalid |-> !$isunknown(
      {s_axi_rid, s_axi_rresp, s_axi_rlast}
  ));

  // Nothing accepted before initialization
  a_no_accept_before_init :
  assert property (@(posedge clk) disable iff (!armed)
    !fsw_init_done |-> !s_axi_awready && !s_axi_arready);

  // Exclusive accesses are answered OKAY
  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!armed)
    s_axi_bvalid |-> s_axi_bresp == PDM_RESP_OKAY || s_axi_bresp == PDM_RESP_DECERR);

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!armed) s_axi_rvalid |-> s_axi_rresp != RESP_EXOKAY);

  // ===========================================================================
  // Read bursts
  // ===========================================================================
  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!armed) s_axi_rvalid |-> r_known);

  // A burst returns whole, never interleaved with another
  a_r_not_interleaved :
  assert property (@(posedge clk) disable iff (!armed)
    s_axi_rvalid && r_in_burst_q |-> s_axi_rid == ar_id_q[r_slot_q]);

  a_rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!armed)
    s_axi_rvalid && r_known |-> s_axi_rlast == (r_beat == r_len));

  a_ar_table_capacity :
  assert property (@(posedge clk) disable iff (!armed) ar_fire |-> ar_free);

  // ===========================================================================
  // Write responses
  // ===========================================================================
  a_b_after_aw :
  assert property (@(posedge clk) disable iff (!armed) s_axi_bvalid |-> b_count_q < aw_count_q);

  a_b_after_wlast :
  assert property (@(posedge clk) disable iff (!armed) s_axi_bvalid |-> b_count_q < wlast_count_q);

  a_b_in_aw_order :
  assert property (@(posedge clk) disable iff (!armed)
    s_axi_bvalid && b_count_q < aw_count_q |-> s_axi_bid == aw_id_q[b_count_q[AW_INDEX_W-1:0]]);

  a_aw_table_capacity :
  assert property (@(posedge clk) disable iff (!armed)
    aw_fire |-> aw_count_q - b_count_q < AW_SLOTS);

endmodule

bind pdm_port pdm_axi_checker #(
    .AXI_ID_WIDTH(AXI_ID_WIDTH)
) u_pdm_axi_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .fsw_init_done(fsw_init_done),
    .s_axi_awid   (s_axi_awid),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_awsize (s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awlock (s_axi_awlock),
    .s_axi_awcache(s_axi_awcache),
    .s_axi_awprot (s_axi_awprot),
    .s_axi_awqos  (s_axi_awqos),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_wlast  (s_axi_wlast),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_bid    (s_axi_bid),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_arid   (s_axi_arid),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arsize (s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arlock (s_axi_arlock),
    .s_axi_arcache(s_axi_arcache),
    .s_axi_arprot (s_axi_arprot),
    .s_axi_arqos  (s_axi_arqos),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready)
);
