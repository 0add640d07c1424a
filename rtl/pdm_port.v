// =============================================================================
// pdm_port.v : AXI4 host port
// =============================================================================

module pdm_port #(
    parameter integer AXI_ID_WIDTH = 6,
    parameter integer PORT_INDEX   = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [AXI_ID_WIDTH-1:0] s_axi_awid,
    input  wire [            31:0] s_axi_awaddr,
    input  wire [             7:0] s_axi_awlen,
    input  wire [             2:0] s_axi_awsize,
    input  wire [             1:0] s_axi_awburst,
    input  wire                    s_axi_awlock,
    input  wire [             3:0] s_axi_awcache,
    input  wire [             2:0] s_axi_awprot,
    input  wire [             3:0] s_axi_awqos,
    input  wire                    s_axi_awvalid,
    output wire                    s_axi_awready,
    input  wire [           127:0] s_axi_wdata,
    input  wire [            15:0] s_axi_wstrb,
    input  wire                    s_axi_wlast,
    input  wire                    s_axi_wvalid,
    output wire                    s_axi_wready,
    output wire [AXI_ID_WIDTH-1:0] s_axi_bid,
    output wire [             1:0] s_axi_bresp,
    output wire                    s_axi_bvalid,
    input  wire                    s_axi_bready,
    input  wire [AXI_ID_WIDTH-1:0] s_axi_arid,
    input  wire [            31:0] s_axi_araddr,
    input  wire [             7:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    input  wire                    s_axi_arlock,
    input  wire [             3:0] s_axi_arcache,
    input  wire [             2:0] s_axi_arprot,
    input  wire [             3:0] s_axi_arqos,
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    output wire [AXI_ID_WIDTH-1:0] s_axi_rid,
    output wire [           127:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,
    input  wire                    cfg_two_ranks,
    input  wire [             1:0] cfg_row_bits,
    input  wire                    cfg_bank_xor,
    input  wire                    cfg_ecc_on,
    input  wire                    fsw_init_done,
    output wire                    port_rd0_valid,
    input  wire                    arb_rd0_ready,
    output wire                    port_rd0_rank,
    output wire [             2:0] port_rd0_bank,
    output wire [            15:0] port_rd0_row,
    output wire [             4:0] port_rd0_col,
    output wire [             3:0] port_rd0_qos,
    output wire [             3:0] port_rd0_slot,
    output wire                    port_wr0_valid,
    input  wire                    arb_wr0_ready,
    output wire                    port_wr0_partial,
    output wire                    port_wr0_rank,
    output wire [             2:0] port_wr0_bank,
    output wire [            15:0] port_wr0_row,
    output wire [             4:0] port_wr0_col,
    output wire [             3:0] port_wr0_qos,
    output wire [           127:0] port_wr0_data,
    output wire [            15:0] port_wr0_strb,
    output wire                    port_rd1_valid,
    input  wire                    arb_rd1_ready,
    output wire                    port_rd1_rank,
    output wire [             2:0] port_rd1_bank,
    output wire [            15:0] port_rd1_row,
    output wire [             4:0] port_rd1_col,
    output wire [             3:0] port_rd1_qos,
    output wire [             3:0] port_rd1_slot,
    output wire                    port_wr1_valid,
    input  wire                    arb_wr1_ready,
    output wire                    port_wr1_partial,
    output wire                    port_wr1_rank,
    output wire [             2:0] port_wr1_bank,
    output wire [            15:0] port_wr1_row,
    output wire [             4:0] port_wr1_col,
    output wire [             3:0] port_wr1_qos,
    output wire [           127:0] port_wr1_data,
    output wire [            15:0] port_wr1_strb,
    input  wire                    chan0_ret_valid,
    input  wire [             1:0] chan0_ret_port,
    input  wire [             3:0] chan0_ret_slot,
    input  wire [             1:0] chan0_ret_beat,
    input  wire [           127:0] chan0_ret_data,
    input  wire                    chan0_ret_err,
    input  wire                    chan1_ret_valid,
    input  wire [             1:0] chan1_ret_port,
    input  wire [             3:0] chan1_ret_slot,
    input  wire [             1:0] chan1_ret_beat,
    input  wire [           127:0] chan1_ret_data,
    input  wire                    chan1_ret_err,
    output wire                    port_decerr_valid,
    output wire [            31:0] port_decerr_addr,
    output wire                    port_decerr_write,
    output wire                    port_idle
);

  // AxLOCK, AxCACHE and AxPROT have no effect, and the burst length, not
  // WLAST, ends a write burst.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] port_unused_axi = {
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_wlast
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Write path
  // ===========================================================================
  wire [1:0] port_wr_valid;
  wire [1:0] port_wr_partial;
  wire [1:0] port_wr_rank;
  wire [5:0] port_wr_bank;
  wire [31:0] port_wr_row;
  wire [9:0] port_wr_col;
  wire [7:0] port_wr_qos;
  wire [255:0] port_wr_data;
  wire [31:0] port_wr_strb;
  wire port_wdec_valid;
  wire [31:0] port_wdec_addr;
  wire port_wdec_taken;
  wire port_wr_idle;

  pdm_port_wr #(
      .AXI_ID_WIDTH(AXI_ID_WIDTH)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awqos    (s_axi_awqos),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .cfg_two_ranks  (cfg_two_ranks),
      .cfg_row_bits   (cfg_row_bits),
      .cfg_bank_xor   (cfg_bank_xor),
      .cfg_ecc_on     (cfg_ecc_on),
      .fsw_init_done  (fsw_init_done),
      .wr_valid       (port_wr_valid),
      .wr_ready       ({arb_wr1_ready, arb_wr0_ready}),
      .wr_partial     (port_wr_partial),
      .wr_rank        (port_wr_rank),
      .wr_bank        (port_wr_bank),
      .wr_row         (port_wr_row),
      .wr_col         (port_wr_col),
      .wr_qos         (port_wr_qos),
      .wr_data        (port_wr_data),
      .wr_strb        (port_wr_strb),
      .wr_decerr_valid(port_wdec_valid),
      .wr_decerr_addr (port_wdec_addr),
      .wr_decerr_taken(port_wdec_taken),
      .wr_idle        (port_wr_idle)
  );

  assign port_wr0_valid   = port_wr_valid[0];
  assign port_wr0_partial = port_wr_partial[0];
  assign port_wr0_rank    = port_wr_rank[0];
  assign port_wr0_bank    = port_wr_bank[2:0];
  assign port_wr0_row     = port_wr_row[15:0];
  assign port_wr0_col     = port_wr_col[4:0];
  assign port_wr0_qos     = port_wr_qos[3:0];
  assign port_wr0_data    = port_wr_data[127:0];
  assign port_wr0_strb    = port_wr_strb[15:0];
  assign port_wr1_valid   = port_wr_valid[1];
  assign port_wr1_partial = port_wr_partial[1];
  assign port_wr1_rank    = port_wr_rank[1];
  assign port_wr1_bank    = port_wr_bank[5:3];
  assign port_wr1_row     = port_wr_row[31:16];
  assign port_wr1_col     = port_wr_col[9:5];
  assign port_wr1_qos     = port_wr_qos[7:4];
  assign port_wr1_data    = port_wr_data[255:128];
  assign port_wr1_strb    = port_wr_strb[31:16];

  // ===========================================================================
  // Read path
  // ===========================================================================
  wire [ 1:0] port_rd_valid;
  wire [ 1:0] port_rd_rank;
  wire [ 5:0] port_rd_bank;
  wire [31:0] port_rd_row;
  wire [ 9:0] port_rd_col;
  wire [ 7:0] port_rd_qos;
  wire [ 7:0] port_rd_slot;
  wire        port_rdec_valid;
  wire [31:0] port_rdec_addr;
  wire        port_rdec_taken;
  wire        port_rd_idle;

  pdm_port_rd #(
      .AXI_ID_WIDTH(AXI_ID_WIDTH),
      .PORT_INDEX  (PORT_INDEX)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arqos    (s_axi_arqos),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .cfg_two_ranks  (cfg_two_ranks),
      .cfg_row_bits   (cfg_row_bits),
      .cfg_bank_xor   (cfg_bank_xor),
      .cfg_ecc_on     (cfg_ecc_on),
      .fsw_init_done  (fsw_init_done),
      .rd_valid       (port_rd_valid),
      .rd_ready       ({arb_rd1_ready, arb_rd0_ready}),
      .rd_rank        (port_rd_rank),
      .rd_bank        (port_rd_bank),
      .rd_row         (port_rd_row),
      .rd_col         (port_rd_col),
      .rd_qos         (port_rd_qos),
      .rd_slot        (port_rd_slot),
      .ret_valid      ({chan1_ret_valid, chan0_ret_valid}),
      .ret_port       ({chan1_ret_port, chan0_ret_port}),
      .ret_slot       ({chan1_ret_slot, chan0_ret_slot}),
      .ret_beat       ({chan1_ret_beat, chan0_ret_beat}),
      .ret_data       ({chan1_ret_data, chan0_ret_data}),
      .ret_err        ({chan1_ret_err, chan0_ret_err}),
      .rd_decerr_valid(port_rdec_valid),
      .rd_decerr_addr (port_rdec_addr),
      .rd_decerr_taken(port_rdec_taken),
      .rd_idle        (port_rd_idle)
  );

  assign port_rd0_valid = port_rd_valid[0];
  assign port_rd0_rank  = port_rd_rank[0];
  assign port_rd0_bank  = port_rd_bank[2:0];
  assign port_rd0_row   = port_rd_row[15:0];
  assign port_rd0_col   = port_rd_col[4:0];
  assign port_rd0_qos   = port_rd_qos[3:0];
  assign port_rd0_slot  = port_rd_slot[3:0];
  assign port_rd1_valid = port_rd_valid[1];
  assign port_rd1_rank  = port_rd_rank[1];
  assign port_rd1_bank  = port_rd_bank[5:3];
  assign port_rd1_row   = port_rd_row[31:16];
  assign port_rd1_col   = port_rd_col[9:5];
  assign port_rd1_qos   = port_rd_qos[7:4];
  assign port_rd1_slot  = port_rd_slot[7:4];

  // ===========================================================================
  // DECERR report
  // ===========================================================================
  // Reads and writes take turns when both hold a report
  reg        port_dec_turn_q;
  reg        port_dec_valid_q;
  reg [31:0] port_dec_addr_q;
  reg        port_dec_write_q;

  assign port_wdec_taken = port_wdec_valid && (!port_rdec_valid || port_dec_turn_q);
  assign port_rdec_taken = port_rdec_valid && !port_wdec_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_dec_turn_q  <= 1'b0;
      port_dec_valid_q <= 1'b0;
      port_dec_addr_q  <= 32'd0;
      port_dec_write_q <= 1'b0;
    end else begin
      port_dec_valid_q <= port_wdec_taken || port_rdec_taken;
      if (port_wdec_taken) begin
        port_dec_turn_q  <= 1'b0;
        port_dec_addr_q  <= port_wdec_addr;
        port_dec_write_q <= 1'b1;
      end else if (port_rdec_taken) begin
        port_dec_turn_q  <= 1'b1;
        port_dec_addr_q  <= port_rdec_addr;
        port_dec_write_q <= 1'b0;
      end
    end
  end

  assign port_decerr_valid = port_dec_valid_q;
  assign port_decerr_addr  = port_dec_addr_q;
  assign port_decerr_write = port_dec_write_q;
  assign port_idle         = port_wr_idle && port_rd_idle;

endmodule
