// =============================================================================
// pdm_top.v : Porphyry-DMC controller top level
// =============================================================================

module pdm_top #(
    parameter integer AXI_ID_WIDTH = 6
) (
    input  wire clk,
    input  wire rst_n,
    output wire irq,

    // ---------------------------------------------------------------------------
    // AXI4 host port 0
    // ---------------------------------------------------------------------------
    input  wire [AXI_ID_WIDTH-1:0] s0_axi_awid,
    input  wire [            31:0] s0_axi_awaddr,
    input  wire [             7:0] s0_axi_awlen,
    input  wire [             2:0] s0_axi_awsize,
    input  wire [             1:0] s0_axi_awburst,
    input  wire                    s0_axi_awlock,
    input  wire [             3:0] s0_axi_awcache,
    input  wire [             2:0] s0_axi_awprot,
    input  wire [             3:0] s0_axi_awqos,
    input  wire                    s0_axi_awvalid,
    output wire                    s0_axi_awready,
    input  wire [           127:0] s0_axi_wdata,
    input  wire [            15:0] s0_axi_wstrb,
    input  wire                    s0_axi_wlast,
    input  wire                    s0_axi_wvalid,
    output wire                    s0_axi_wready,
    output wire [AXI_ID_WIDTH-1:0] s0_axi_bid,
    output wire [             1:0] s0_axi_bresp,
    output wire                    s0_axi_bvalid,
    input  wire                    s0_axi_bready,
    input  wire [AXI_ID_WIDTH-1:0] s0_axi_arid,
    input  wire [            31:0] s0_axi_araddr,
    input  wire [             7:0] s0_axi_arlen,
    input  wire [             2:0] s0_axi_arsize,
    input  wire [             1:0] s0_axi_arburst,
    input  wire                    s0_axi_arlock,
    input  wire [             3:0] s0_axi_arcache,
    input  wire [             2:0] s0_axi_arprot,
    input  wire [             3:0] s0_axi_arqos,
    input  wire                    s0_axi_arvalid,
    output wire                    s0_axi_arready,
    output wire [AXI_ID_WIDTH-1:0] s0_axi_rid,
    output wire [           127:0] s0_axi_rdata,
    output wire [             1:0] s0_axi_rresp,
    output wire                    s0_axi_rlast,
    output wire                    s0_axi_rvalid,
    input  wire                    s0_axi_rready,

    // ---------------------------------------------------------------------------
    // AXI4 host port 1
    // ---------------------------------------------------------------------------
    input  wire [AXI_ID_WIDTH-1:0] s1_axi_awid,
    input  wire [            31:0] s1_axi_awaddr,
    input  wire [             7:0] s1_axi_awlen,
    input  wire [             2:0] s1_axi_awsize,
    input  wire [             1:0] s1_axi_awburst,
    input  wire                    s1_axi_awlock,
    input  wire [             3:0] s1_axi_awcache,
    input  wire [             2:0] s1_axi_awprot,
    input  wire [             3:0] s1_axi_awqos,
    input  wire                    s1_axi_awvalid,
    output wire                    s1_axi_awready,
    input  wire [           127:0] s1_axi_wdata,
    input  wire [            15:0] s1_axi_wstrb,
    input  wire                    s1_axi_wlast,
    input  wire                    s1_axi_wvalid,
    output wire                    s1_axi_wready,
    output wire [AXI_ID_WIDTH-1:0] s1_axi_bid,
    output wire [             1:0] s1_axi_bresp,
    output wire                    s1_axi_bvalid,
    input  wire                    s1_axi_bready,
    input  wire [AXI_ID_WIDTH-1:0] s1_axi_arid,
    input  wire [            31:0] s1_axi_araddr,
    input  wire [             7:0] s1_axi_arlen,
    input  wire [             2:0] s1_axi_arsize,
    input  wire [             1:0] s1_axi_arburst,
    input  wire                    s1_axi_arlock,
    input  wire [             3:0] s1_axi_arcache,
    input  wire [             2:0] s1_axi_arprot,
    input  wire [             3:0] s1_axi_arqos,
    input  wire                    s1_axi_arvalid,
    output wire                    s1_axi_arready,
    output wire [AXI_ID_WIDTH-1:0] s1_axi_rid,
    output wire [           127:0] s1_axi_rdata,
    output wire [             1:0] s1_axi_rresp,
    output wire                    s1_axi_rlast,
    output wire                    s1_axi_rvalid,
    input  wire                    s1_axi_rready,

    // ---------------------------------------------------------------------------
    // AXI4 host port 2
    // ---------------------------------------------------------------------------
    input  wire [AXI_ID_WIDTH-1:0] s2_axi_awid,
    input  wire [            31:0] s2_axi_awaddr,
    input  wire [             7:0] s2_axi_awlen,
    input  wire [             2:0] s2_axi_awsize,
    input  wire [             1:0] s2_axi_awburst,
    input  wire                    s2_axi_awlock,
    input  wire [             3:0] s2_axi_awcache,
    input  wire [             2:0] s2_axi_awprot,
    input  wire [             3:0] s2_axi_awqos,
    input  wire                    s2_axi_awvalid,
    output wire                    s2_axi_awready,
    input  wire [           127:0] s2_axi_wdata,
    input  wire [            15:0] s2_axi_wstrb,
    input  wire                    s2_axi_wlast,
    input  wire                    s2_axi_wvalid,
    output wire                    s2_axi_wready,
    output wire [AXI_ID_WIDTH-1:0] s2_axi_bid,
    output wire [             1:0] s2_axi_bresp,
    output wire                    s2_axi_bvalid,
    input  wire                    s2_axi_bready,
    input  wire [AXI_ID_WIDTH-1:0] s2_axi_arid,
    input  wire [            31:0] s2_axi_araddr,
    input  wire [             7:0] s2_axi_arlen,
    input  wire [             2:0] s2_axi_arsize,
    input  wire [             1:0] s2_axi_arburst,
    input  wire                    s2_axi_arlock,
    input  wire [             3:0] s2_axi_arcache,
    input  wire [             2:0] s2_axi_arprot,
    input  wire [             3:0] s2_axi_arqos,
    input  wire                    s2_axi_arvalid,
    output wire                    s2_axi_arready,
    output wire [AXI_ID_WIDTH-1:0] s2_axi_rid,
    output wire [           127:0] s2_axi_rdata,
    output wire [             1:0] s2_axi_rresp,
    output wire                    s2_axi_rlast,
    output wire                    s2_axi_rvalid,
    input  wire                    s2_axi_rready,

    // ---------------------------------------------------------------------------
    // AXI4 host port 3
    // ---------------------------------------------------------------------------
    input  wire [AXI_ID_WIDTH-1:0] s3_axi_awid,
    input  wire [            31:0] s3_axi_awaddr,
    input  wire [             7:0] s3_axi_awlen,
    input  wire [             2:0] s3_axi_awsize,
    input  wire [             1:0] s3_axi_awburst,
    input  wire                    s3_axi_awlock,
    input  wire [             3:0] s3_axi_awcache,
    input  wire [             2:0] s3_axi_awprot,
    input  wire [             3:0] s3_axi_awqos,
    input  wire                    s3_axi_awvalid,
    output wire                    s3_axi_awready,
    input  wire [           127:0] s3_axi_wdata,
    input  wire [            15:0] s3_axi_wstrb,
    input  wire                    s3_axi_wlast,
    input  wire                    s3_axi_wvalid,
    output wire                    s3_axi_wready,
    output wire [AXI_ID_WIDTH-1:0] s3_axi_bid,
    output wire [             1:0] s3_axi_bresp,
    output wire                    s3_axi_bvalid,
    input  wire                    s3_axi_bready,
    input  wire [AXI_ID_WIDTH-1:0] s3_axi_arid,
    input  wire [            31:0] s3_axi_araddr,
    input  wire [             7:0] s3_axi_arlen,
    input  wire [             2:0] s3_axi_arsize,
    input  wire [             1:0] s3_axi_arburst,
    input  wire                    s3_axi_arlock,
    input  wire [             3:0] s3_axi_arcache,
    input  wire [             2:0] s3_axi_arprot,
    input  wire [             3:0] s3_axi_arqos,
    input  wire                    s3_axi_arvalid,
    output wire                    s3_axi_arready,
    output wire [AXI_ID_WIDTH-1:0] s3_axi_rid,
    output wire [           127:0] s3_axi_rdata,
    output wire [             1:0] s3_axi_rresp,
    output wire                    s3_axi_rlast,
    output wire                    s3_axi_rvalid,
    input  wire                    s3_axi_rready,

    // ---------------------------------------------------------------------------
    // APB register port
    // ---------------------------------------------------------------------------
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,

    // ---------------------------------------------------------------------------
    // PHY interface of channel 0
    // ---------------------------------------------------------------------------
    output wire         phy0_cmd_valid,
    output wire [  3:0] phy0_cmd,
    output wire         phy0_cmd_rank,
    output wire [  2:0] phy0_cmd_bank,
    output wire [ 15:0] phy0_cmd_row,
    output wire [  4:0] phy0_cmd_col,
    output wire [  3:0] phy0_cmd_mrf,
    output wire [  7:0] phy0_cmd_mrv,
    output wire         phy0_wr_valid,
    output wire [127:0] phy0_wr_data,
    input  wire         phy0_rd_valid,
    input  wire [127:0] phy0_rd_data,
    input  wire         phy0_mrr_valid,
    input  wire [  7:0] phy0_mrr_value,
    output wire         phy0_ca_valid,
    output wire         phy0_ca_rank,
    output wire [  5:0] phy0_ca_pattern,
    output wire [  6:0] phy0_ca_vref,
    input  wire         phy0_ca_sample_valid,
    input  wire [  5:0] phy0_ca_sample,
    output wire [  5:0] phy0_ca_delay0,
    output wire [  5:0] phy0_ca_delay1,
    output wire [ 23:0] phy0_lane_wl_delay,
    output wire [ 23:0] phy0_lane_wr_delay,
    output wire [ 23:0] phy0_lane_rd_delay,
    output wire [ 27:0] phy0_lane_rd_vref,
    output wire         phy0_wl_pulse,
    input  wire         phy0_wl_valid,
    input  wire [  1:0] phy0_wl_level,
    output wire         phy0_reset_n,
    output wire [  1:0] phy0_cke,

    // ---------------------------------------------------------------------------
    // PHY interface of channel 1
    // ---------------------------------------------------------------------------
    output wire         phy1_cmd_valid,
    output wire [  3:0] phy1_cmd,
    output wire         phy1_cmd_rank,
    output wire [  2:0] phy1_cmd_bank,
    output wire [ 15:0] phy1_cmd_row,
    output wire [  4:0] phy1_cmd_col,
    output wire [  3:0] phy1_cmd_mrf,
    output wire [  7:0] phy1_cmd_mrv,
    output wire         phy1_wr_valid,
    output wire [127:0] phy1_wr_data,
    input  wire         phy1_rd_valid,
    input  wire [127:0] phy1_rd_data,
    input  wire         phy1_mrr_valid,
    input  wire [  7:0] phy1_mrr_value,
    output wire         phy1_ca_valid,
    output wire         phy1_ca_rank,
    output wire [  5:0] phy1_ca_pattern,
    output wire [  6:0] phy1_ca_vref,
    input  wire         phy1_ca_sample_valid,
    input  wire [  5:0] phy1_ca_sample,
    output wire [  5:0] phy1_ca_delay0,
    output wire [  5:0] phy1_ca_delay1,
    output wire [ 23:0] phy1_lane_wl_delay,
    output wire [ 23:0] phy1_lane_wr_delay,
    output wire [ 23:0] phy1_lane_rd_delay,
    output wire [ 27:0] phy1_lane_rd_vref,
    output wire         phy1_wl_pulse,
    input  wire         phy1_wl_valid,
    input  wire [  1:0] phy1_wl_level,
    output wire         phy1_reset_n,
    output wire [  1:0] phy1_cke,

    // ---------------------------------------------------------------------------
    // Frequency handshake
    // ---------------------------------------------------------------------------
    output wire       phy_freq_req,
    output wire [1:0] phy_freq_sp,
    input  wire       phy_freq_ack,
    input  wire       phy_freq_ready,
    input  wire [1:0] phy_freq_ready_sp
);

  localparam integer IdW = AXI_ID_WIDTH;

  // ===========================================================================
  // Host port buses, port p in slice p
  // ===========================================================================

  wire [4*IdW-1:0] axi_awid;
  wire [    127:0] axi_awaddr;
  wire [     31:0] axi_awlen;
  wire [     11:0] axi_awsize;
  wire [      7:0] axi_awburst;
  wire [      3:0] axi_awlock;
  wire [     15:0] axi_awcache;
  wire [     11:0] axi_awprot;
  wire [     15:0] axi_awqos;
  wire [      3:0] axi_awvalid;
  wire [      3:0] axi_awready;
  wire [    511:0] axi_wdata;
  wire [     63:0] axi_wstrb;
  wire [      3:0] axi_wlast;
  wire [      3:0] axi_wvalid;
  wire [      3:0] axi_wready;
  wire [4*IdW-1:0] axi_bid;
  wire [      7:0] axi_bresp;
  wire [      3:0] axi_bvalid;
  wire [      3:0] axi_bready;
  wire [4*IdW-1:0] axi_arid;
  wire [    127:0] axi_araddr;
  wire [     31:0] axi_arlen;
  wire [     11:0] axi_arsize;
  wire [      7:0] axi_arburst;
  wire [      3:0] axi_arlock;
  wire [     15:0] axi_arcache;
  wire [     11:0] axi_arprot;
  wire [     15:0] axi_arqos;
  wire [      3:0] axi_arvalid;
  wire [      3:0] axi_arready;
  wire [4*IdW-1:0] axi_rid;
  wire [    511:0] axi_rdata;
  wire [      7:0] axi_rresp;
  wire [      3:0] axi_rlast;
  wire [      3:0] axi_rvalid;
  wire [      3:0] axi_rready;

  assign axi_awid = {s3_axi_awid, s2_axi_awid, s1_axi_awid, s0_axi_awid};
  assign axi_awaddr = {s3_axi_awaddr, s2_axi_awaddr, s1_axi_awaddr, s0_axi_awaddr};
  assign axi_awlen = {s3_axi_awlen, s2_axi_awlen, s1_axi_awlen, s0_axi_awlen};
  assign axi_awsize = {s3_axi_awsize, s2_axi_awsize, s1_axi_awsize, s0_axi_awsize};
  assign axi_awburst = {s3_axi_awburst, s2_axi_awburst, s1_axi_awburst, s0_axi_awburst};
  assign axi_awlock = {s3_axi_awlock, s2_axi_awlock, s1_axi_awlock, s0_axi_awlock};
  assign axi_awcache = {s3_axi_awcache, s2_axi_awcache, s1_axi_awcache, s0_axi_awcache};
  assign axi_awprot = {s3_axi_awprot, s2_axi_awprot, s1_axi_awprot, s0_axi_awprot};
  assign axi_awqos = {s3_axi_awqos, s2_axi_awqos, s1_axi_awqos, s0_axi_awqos};
  assign axi_awvalid = {s3_axi_awvalid, s2_axi_awvalid, s1_axi_awvalid, s0_axi_awvalid};
  assign axi_wdata = {s3_axi_wdata, s2_axi_wdata, s1_axi_wdata, s0_axi_wdata};
  assign axi_wstrb = {s3_axi_wstrb, s2_axi_wstrb, s1_axi_wstrb, s0_axi_wstrb};
  assign axi_wlast = {s3_axi_wlast, s2_axi_wlast, s1_axi_wlast, s0_axi_wlast};
  assign axi_wvalid = {s3_axi_wvalid, s2_axi_wvalid, s1_axi_wvalid, s0_axi_wvalid};
  assign axi_bready = {s3_axi_bready, s2_axi_bready, s1_axi_bready, s0_axi_bready};
  assign axi_arid = {s3_axi_arid, s2_axi_arid, s1_axi_arid, s0_axi_arid};
  assign axi_araddr = {s3_axi_araddr, s2_axi_araddr, s1_axi_araddr, s0_axi_araddr};
  assign axi_arlen = {s3_axi_arlen, s2_axi_arlen, s1_axi_arlen, s0_axi_arlen};
  assign axi_arsize = {s3_axi_arsize, s2_axi_arsize, s1_axi_arsize, s0_axi_arsize};
  assign axi_arburst = {s3_axi_arburst, s2_axi_arburst, s1_axi_arburst, s0_axi_arburst};
  assign axi_arlock = {s3_axi_arlock, s2_axi_arlock, s1_axi_arlock, s0_axi_arlock};
  assign axi_arcache = {s3_axi_arcache, s2_axi_arcache, s1_axi_arcache, s0_axi_arcache};
  assign axi_arprot = {s3_axi_arprot, s2_axi_arprot, s1_axi_arprot, s0_axi_arprot};
  assign axi_arqos = {s3_axi_arqos, s2_axi_arqos, s1_axi_arqos, s0_axi_arqos};
  assign axi_arvalid = {s3_axi_arvalid, s2_axi_arvalid, s1_axi_arvalid, s0_axi_arvalid};
  assign axi_rready = {s3_axi_rready, s2_axi_rready, s1_axi_rready, s0_axi_rready};

  assign {s3_axi_awready, s2_axi_awready, s1_axi_awready, s0_axi_awready} = axi_awready;
  assign {s3_axi_wready, s2_axi_wready, s1_axi_wready, s0_axi_wready} = axi_wready;
  assign {s3_axi_bid, s2_axi_bid, s1_axi_bid, s0_axi_bid} = axi_bid;
  assign {s3_axi_bresp, s2_axi_bresp, s1_axi_bresp, s0_axi_bresp} = axi_bresp;
  assign {s3_axi_bvalid, s2_axi_bvalid, s1_axi_bvalid, s0_axi_bvalid} = axi_bvalid;
  assign {s3_axi_arready, s2_axi_arready, s1_axi_arready, s0_axi_arready} = axi_arready;
  assign {s3_axi_rid, s2_axi_rid, s1_axi_rid, s0_axi_rid} = axi_rid;
  assign {s3_axi_rdata, s2_axi_rdata, s1_axi_rdata, s0_axi_rdata} = axi_rdata;
  assign {s3_axi_rresp, s2_axi_rresp, s1_axi_rresp, s0_axi_rresp} = axi_rresp;
  assign {s3_axi_rlast, s2_axi_rlast, s1_axi_rlast, s0_axi_rlast} = axi_rlast;
  assign {s3_axi_rvalid, s2_axi_rvalid, s1_axi_rvalid, s0_axi_rvalid} = axi_rvalid;

  // ===========================================================================
  // Internal nets
  // ===========================================================================

  wire         sync_rst_n;

  // line requests, port p in slice p, one set per channel
  wire [  3:0] port_rd0_valid;
  wire [  3:0] port_rd0_rank;
  wire [ 11:0] port_rd0_bank;
  wire [ 63:0] port_rd0_row;
  wire [ 19:0] port_rd0_col;
  wire [ 15:0] port_rd0_qos;
  wire [ 15:0] port_rd0_slot;
  wire [  3:0] port_wr0_valid;
  wire [  3:0] port_wr0_partial;
  wire [  3:0] port_wr0_rank;
  wire [ 11:0] port_wr0_bank;
  wire [ 63:0] port_wr0_row;
  wire [ 19:0] port_wr0_col;
  wire [ 15:0] port_wr0_qos;
  wire [511:0] port_wr0_data;
  wire [ 63:0] port_wr0_strb;
  wire [  3:0] port_rd1_valid;
  wire [  3:0] port_rd1_rank;
  wire [ 11:0] port_rd1_bank;
  wire [ 63:0] port_rd1_row;
  wire [ 19:0] port_rd1_col;
  wire [ 15:0] port_rd1_qos;
  wire [ 15:0] port_rd1_slot;
  wire [  3:0] port_wr1_valid;
  wire [  3:0] port_wr1_partial;
  wire [  3:0] port_wr1_rank;
  wire [ 11:0] port_wr1_bank;
  wire [ 63:0] port_wr1_row;
  wire [ 19:0] port_wr1_col;
  wire [ 15:0] port_wr1_qos;
  wire [511:0] port_wr1_data;
  wire [ 63:0] port_wr1_strb;
  wire [  3:0] arb0_rd_ready;
  wire [  3:0] arb0_wr_ready;
  wire [  3:0] arb1_rd_ready;
  wire [  3:0] arb1_wr_ready;
  wire [  3:0] port_decerr_valid;
  wire [127:0] port_decerr_addr;
  wire [  3:0] port_decerr_write;
  wire [  3:0] port_idle;

  // arbiter to channel
  wire         arb0_req_valid;
  wire [  2:0] arb0_req_kind;
  wire [  1:0] arb0_req_port;
  wire [  3:0] arb0_req_slot;
  wire [  3:0] arb0_req_qos;
  wire         arb0_req_rank;
  wire [  2:0] arb0_req_bank;
  wire [ 15:0] arb0_req_row;
  wire [  4:0] arb0_req_col;
  wire         arb0_beat_valid;
  wire [  1:0] arb0_beat_index;
  wire [127:0] arb0_beat_data;
  wire [ 15:0] arb0_beat_strb;
  wire         arb1_req_valid;
  wire [  2:0] arb1_req_kind;
  wire [  1:0] arb1_req_port;
  wire [  3:0] arb1_req_slot;
  wire [  3:0] arb1_req_qos;
  wire         arb1_req_rank;
  wire [  2:0] arb1_req_bank;
  wire [ 15:0] arb1_req_row;
  wire [  4:0] arb1_req_col;
  wire         arb1_beat_valid;
  wire [  1:0] arb1_beat_index;
  wire [127:0] arb1_beat_data;
  wire [ 15:0] arb1_beat_strb;
  wire         chan0_ready_rd;
  wire         chan0_ready_wr;
  wire         chan0_ready_rmw;
  wire         chan1_ready_rd;
  wire         chan1_ready_wr;
  wire         chan1_ready_rmw;

  // read return
  wire         chan0_ret_valid;
  wire [  1:0] chan0_ret_port;
  wire [  3:0] chan0_ret_slot;
  wire [  1:0] chan0_ret_beat;
  wire [127:0] chan0_ret_data;
  wire         chan0_ret_err;
  wire         chan1_ret_valid;
  wire [  1:0] chan1_ret_port;
  wire [  3:0] chan1_ret_slot;
  wire [  1:0] chan1_ret_beat;
  wire [127:0] chan1_ret_data;
  wire         chan1_ret_err;

  // channel status
  wire [  1:0] chan_idle;
  wire [  1:0] chan_flush_done;

  // ECC mode and error reports
  wire         cfg_ecc_en;
  wire         ecc_on;
  wire         ecc_busy;
  wire         ecc_hold;
  wire         ecc_flush_req;
  wire         ecc_inval;
  wire         port_accept_en;
  wire [  1:0] ecc_ce_valid;
  wire [  3:0] ecc_ce_count;
  wire [ 49:0] ecc_ce_addr;
  wire [ 15:0] ecc_ce_synd;
  wire [  5:0] ecc_ce_word;
  wire [  1:0] ecc_ce_rmw;
  wire [  1:0] ecc_ue_valid;
  wire [  3:0] ecc_ue_count;
  wire [ 49:0] ecc_ue_addr;
  wire [ 15:0] ecc_ue_synd;
  wire [  5:0] ecc_ue_word;
  wire [  1:0] ecc_ue_rmw;
  wire [  1:0] chan_pullin_done;
  wire [  5:0] chan0_rank_rate;
  wire [  5:0] chan1_rank_rate;
  wire [  1:0] chan_rate_change;

  // global configuration
  wire         regs_init_start;
  wire         cfg_two_ranks;
  wire [  1:0] cfg_row_bits;
  wire         cfg_bank_xor;
  wire [  1:0] cfg_boot_sp;
  wire         cfg_ref_en;
  wire         cfg_mr4_en;
  wire         cfg_zq_en;
  wire [  5:0] cfg_wr_high;
  wire [  5:0] cfg_wr_low;
  wire [ 15:0] cfg_starve;
  wire [  3:0] cfg_high_qos;
  wire [ 15:0] cfg_arb_age;
  wire [ 15:0] cfg_port_qos;
  wire [  6:0] cfg_postpone;
  wire [  6:0] cfg_urgent;
  wire [ 23:0] cfg_init_reset;
  wire [ 23:0] cfg_init_cke;
  wire [ 23:0] cfg_init_cmd;

  // running set point
  wire [  7:0] cfg_trcd;
  wire [  7:0] cfg_trppb;
  wire [  7:0] cfg_trpab;
  wire [  7:0] cfg_tras;
  wire [  7:0] cfg_trc;
  wire [  7:0] cfg_trrd;
  wire [  7:0] cfg_tfaw;
  wire [  7:0] cfg_trtp;
  wire [  7:0] cfg_twrpre;
  wire [  7:0] cfg_tccd;
  wire [  7:0] cfg_trtrs;
  wire [  7:0] cfg_trtw;
  wire [  7:0] cfg_twtr;
  wire [  7:0] cfg_twtrr;
  wire [  7:0] cfg_tmrw;
  wire [  7:0] cfg_tmrd;
  wire [  7:0] cfg_trfcpb;
  wire [  7:0] cfg_trfcab;
  wire [  7:0] cfg_tpbr2pbr;
  wire [  7:0] cfg_tmrr;
  wire [  7:0] cfg_tzqlat;
  wire [  7:0] cfg_derate;
  wire [  7:0] cfg_wl;
  wire [ 15:0] cfg_tzqcal;
  wire [ 15:0] cfg_trefi;
  wire         cfg_ref_all_bank;
  wire [ 23:0] cfg_mr4_interval;
  wire [ 23:0] cfg_zq_interval;
  wire [ 15:0] cfg_period;
  wire [ 15:0] cfg_tfc;
  wire [ 23:0] cfg_ca_delay;

  // target set point
  wire [ 31:0] cfg_tgt_mr_rank0;
  wire [ 31:0] cfg_tgt_mr_rank1;
  wire [ 31:0] cfg_tgt_vref_ca;
  wire [ 15:0] cfg_tgt_vref_default;
  wire [ 15:0] cfg_tgt_period;
  wire [ 15:0] cfg_tgt_tfc;
  wire [ 15:0] cfg_tgt_trefi;

  // switch control and status
  wire         regs_fsw_req;
  wire [  1:0] cfg_fsw_target;
  wire [  3:0] cfg_fsw_usable;
  wire [  1:0] cfg_fsw_recovery;
  wire [ 31:0] cfg_fsw_timeout0;
  wire [ 23:0] cfg_fsw_timeout1;
  wire [ 31:0] fsw_status;
  wire         fsw_busy;
  wire         fsw_irq_done;
  wire         fsw_irq_abort;
  wire         fsw_irq_fatal;
  wire         fsw_irq_refused;

  // sequencer
  wire [  1:0] fsw_run_sp;
  wire [  1:0] fsw_tgt_sp;
  wire         fsw_tim_load;
  wire         fsw_traffic_en;
  wire         fsw_init_done;
  wire         fsw_init_busy;
  wire         fsw_init_seq_busy;
  wire         fsw_pullin_req;
  wire         fsw_reset_n;
  wire [  1:0] fsw_cke;
  wire         seq_cmd_valid;
  wire [  3:0] seq_cmd;
  wire         seq_cmd_rank;
  wire [  3:0] seq_cmd_mrf;
  wire [ 15:0] seq_cmd_mrv;

  // sequencer port commands and channel answers, channel c rank r at bit 2c+r
  wire         fsw_ref_hold;
  wire         fsw_freq_window;
  wire [  1:0] fsw_seq_valid;
  wire [  3:0] fsw_seq_cmd;
  wire         fsw_seq_rank;
  wire [  3:0] fsw_seq_mrf;
  wire [ 15:0] fsw_seq_mrv;
  wire [  1:0] chan_seq_accept;
  wire [  1:0] chan_ref_quiet;
  wire [  1:0] chan_tim_idle;
  wire [  1:0] chan_drained;
  wire [  3:0] chan_prea_ready;
  wire [  3:0] chan_mr_ready;
  wire [  3:0] chan_rank_closed;

  // CA training, channel answers as for the switch
  wire         regs_cat_start;
  wire [  1:0] cfg_cat_target;
  wire [  3:0] cfg_cat_needs;
  wire [  3:0] cfg_cat_trained;
  wire [  6:0] cfg_cat_vref_min;
  wire [  6:0] cfg_cat_vref_max;
  wire [  3:0] cfg_cat_vref_step;
  wire [  3:0] cfg_cat_tap_step;
  wire [  5:0] cfg_cat_min_width;
  wire [  7:0] cfg_cat_vref_settle;
  wire [  7:0] cfg_cat_delay_settle;
  wire [  3:0] cfg_cat_patterns;
  wire [  6:0] cfg_cat_margin;
  wire         fsw_cat_start;
  wire         fsw_cat_rank;
  wire         fsw_cat_run;
  wire         fsw_cat_commit;
  wire [  1:0] fsw_cat_sp;
  wire [  7:0] fsw_cat_status;
  wire         fsw_irq_cat_done;
  wire         fsw_irq_cat_fail;
  wire [  1:0] chan_cat_session_end;
  wire [  1:0] chan_cat_rank_done;
  wire [  1:0] chan_cat_rank_fail;
  wire [  1:0] chan_cat_attempt_fail;
  wire [  1:0] chan_ref_margin_ok;
  wire [ 11:0] chan_cat_res_tap;
  wire [ 13:0] chan_cat_res_vref;
  wire [ 11:0] chan_cat_res_width;

  // DQ training and drift tracking, channel c in slice c
  wire         regs_dqt_retrain;
  wire         cfg_dqt_en;
  wire         cfg_drift_en;
  wire [  3:0] cfg_lev_samples;
  wire [  3:0] cfg_lev_run;
  wire [  7:0] cfg_lev_settle;
  wire [  7:0] cfg_delay_settle;
  wire [  7:0] cfg_vref_settle;
  wire [  6:0] cfg_rd_vref_min;
  wire [  6:0] cfg_rd_vref_max;
  wire [  3:0] cfg_rd_vref_step;
  wire [  3:0] cfg_tap_step;
  wire [  5:0] cfg_min_width;
  wire [  6:0] cfg_wr_vref_min;
  wire [  6:0] cfg_wr_vref_max;
  wire [  3:0] cfg_wr_vref_step;
  wire [  3:0] cfg_patterns;
  wire [  7:0] cfg_rd_pat_a;
  wire [  7:0] cfg_rd_pat_b;
  wire [  3:0] cfg_dqt_valid;
  wire [  3:0] cfg_dqt_stale;
  wire [ 23:0] cfg_drift_interval;
  wire [ 15:0] cfg_drift_run;
  wire [  7:0] cfg_drift_tpc;
  wire [  6:0] cfg_drift_limit;
  wire [ 47:0] cfg_run_wl;
  wire [ 47:0] cfg_run_wr;
  wire [ 47:0] cfg_run_rd;
  wire [ 55:0] cfg_run_rd_vref;
  wire [ 63:0] cfg_run_base;
  wire [ 27:0] cfg_tgt_vref_dq;
  wire         cfg_tgt_dq_valid;
  wire         fsw_dqt_start;
  wire         fsw_dqt_rank;
  wire         fsw_dqt_run;
  wire         fsw_dqt_busy;
  wire         fsw_dq_retraining;
  wire         fsw_dqt_hold;
  wire         fsw_dqt_commit;
  wire         fsw_dqt_stale;
  wire [  3:0] fsw_dqt_unusable;
  wire [  1:0] fsw_dqt_sp;
  wire         fsw_init_fail;
  wire         fsw_irq_dqt_fail;
  wire         fsw_dqt_fail_valid;
  wire [  1:0] fsw_dqt_fail_sp;
  wire         fsw_dqt_fail_chan;
  wire         fsw_dqt_fail_rank;
  wire [  1:0] fsw_dqt_fail_step;
  wire         fsw_dqt_fail_lane;
  wire         fsw_dqt_fail_retry;
  wire [  1:0] chan_dqt_rank_done;
  wire [  1:0] chan_dqt_rank_fail;
  wire [  1:0] chan_dqt_attempt_fail;
  wire [  3:0] chan_dqt_fail_step;
  wire [  1:0] chan_dqt_fail_lane;
  wire [ 23:0] chan_dqt_res_wl;
  wire [ 23:0] chan_dqt_res_wr;
  wire [ 23:0] chan_dqt_res_rd;
  wire [ 27:0] chan_dqt_res_rd_vref;
  wire [ 13:0] chan_dqt_res_vref_dq;
  wire [ 31:0] chan_dqt_res_base;
  wire [  3:0] chan_drift_measured;
  wire [  1:0] chan_drift_limit;
  wire [  1:0] chan_drift_count_valid;
  wire [  1:0] chan_drift_count_rank;
  wire [ 31:0] chan_drift_count;
  wire [ 31:0] chan_drift_corr;

  // scrubber, channel c in slice c
  wire         cfg_scrub_en;
  wire [ 23:0] cfg_scrub_interval;
  wire [ 24:0] cfg_scrub_start;
  wire [ 24:0] cfg_scrub_end;
  wire         scrub_pause;
  wire [  1:0] scrub_req_valid;
  wire [  1:0] scrub_req_rank;
  wire [  5:0] scrub_req_bank;
  wire [ 31:0] scrub_req_row;
  wire [  9:0] scrub_req_col;
  wire [  1:0] arb_scrub_ready;
  wire [  1:0] arb_scrub_aged;
  wire [  1:0] sched_ready_scrub;
  wire [  1:0] scrub_done_valid;
  wire [  1:0] scrub_done_fixed;
  wire [  1:0] scrub_done_uncorr;
  wire [  1:0] scrub_pass_done;
  wire [ 49:0] scrub_pos;
  wire [  1:0] scrub_on;
  wire [  1:0] ecc_ce_scrub;
  wire [  1:0] ecc_ue_scrub;
  wire [  1:0] ecc_poison_valid;
  wire [  3:0] ecc_poison_count;

  // refresh debt, rank r of channel c in [16c+8r +: 8], and training failures
  wire [ 31:0] ref_debt;
  wire         fsw_cat_fail_valid;
  wire [  1:0] fsw_cat_fail_sp;
  wire [  1:0] fsw_cat_fail_chan;
  wire         fsw_cat_fail_rank;
  wire         fsw_cat_fail_retry;

  // ===========================================================================
  // Reset synchronizer
  // ===========================================================================

  pdm_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sync_rst_n)
  );

  // ===========================================================================
  // Host ports
  // ===========================================================================

  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_port
      pdm_port #(
          .AXI_ID_WIDTH(AXI_ID_WIDTH),
          .PORT_INDEX  (p)
      ) u_port (
          .clk              (clk),
          .rst_n            (sync_rst_n),
          .s_axi_awid       (axi_awid[p*IdW+:IdW]),
          .s_axi_awaddr     (axi_awaddr[p*32+:32]),
          .s_axi_awlen      (axi_awlen[p*8+:8]),
          .s_axi_awsize     (axi_awsize[p*3+:3]),
          .s_axi_awburst    (axi_awburst[p*2+:2]),
          .s_axi_awlock     (axi_awlock[p]),
          .s_axi_awcache    (axi_awcache[p*4+:4]),
          .s_axi_awprot     (axi_awprot[p*3+:3]),
          .s_axi_awqos      (axi_awqos[p*4+:4]),
          .s_axi_awvalid    (axi_awvalid[p]),
          .s_axi_awready    (axi_awready[p]),
          .s_axi_wdata      (axi_wdata[p*128+:128]),
          .s_axi_wstrb      (axi_wstrb[p*16+:16]),
          .s_axi_wlast      (axi_wlast[p]),
          .s_axi_wvalid     (axi_wvalid[p]),
          .s_axi_wready     (axi_wready[p]),
          .s_axi_bid        (axi_bid[p*IdW+:IdW]),
          .s_axi_bresp      (axi_bresp[p*2+:2]),
          .s_axi_bvalid     (axi_bvalid[p]),
          .s_axi_bready     (axi_bready[p]),
          .s_axi_arid       (axi_arid[p*IdW+:IdW]),
          .s_axi_araddr     (axi_araddr[p*32+:32]),
          .s_axi_arlen      (axi_arlen[p*8+:8]),
          .s_axi_arsize     (axi_arsize[p*3+:3]),
          .s_axi_arburst    (axi_arburst[p*2+:2]),
          .s_axi_arlock     (axi_arlock[p]),
          .s_axi_arcache    (axi_arcache[p*4+:4]),
          .s_axi_arprot     (axi_arprot[p*3+:3]),
          .s_axi_arqos      (axi_arqos[p*4+:4]),
          .s_axi_arvalid    (axi_arvalid[p]),
          .s_axi_arready    (axi_arready[p]),
          .s_axi_rid        (axi_rid[p*IdW+:IdW]),
          .s_axi_rdata      (axi_rdata[p*128+:128]),
          .s_axi_rresp      (axi_rresp[p*2+:2]),
          .s_axi_rlast      (axi_rlast[p]),
          .s_axi_rvalid     (axi_rvalid[p]),
          .s_axi_rready     (axi_rready[p]),
          .cfg_two_ranks    (cfg_two_ranks),
          .cfg_row_bits     (cfg_row_bits),
          .cfg_bank_xor     (cfg_bank_xor),
          .cfg_ecc_on       (ecc_on),
          .fsw_init_done    (port_accept_en),
          .port_rd0_valid   (port_rd0_valid[p]),
          .arb_rd0_ready    (arb0_rd_ready[p]),
          .port_rd0_rank    (port_rd0_rank[p]),
          .port_rd0_bank    (port_rd0_bank[p*3+:3]),
          .port_rd0_row     (port_rd0_row[p*16+:16]),
          .port_rd0_col     (port_rd0_col[p*5+:5]),
          .port_rd0_qos     (port_rd0_qos[p*4+:4]),
          .port_rd0_slot    (port_rd0_slot[p*4+:4]),
          .port_wr0_valid   (port_wr0_valid[p]),
          .arb_wr0_ready    (arb0_wr_ready[p]),
          .port_wr0_partial (port_wr0_partial[p]),
          .port_wr0_rank    (port_wr0_rank[p]),
          .port_wr0_bank    (port_wr0_bank[p*3+:3]),
          .port_wr0_row     (port_wr0_row[p*16+:16]),
          .port_wr0_col     (port_wr0_col[p*5+:5]),
          .port_wr0_qos     (port_wr0_qos[p*4+:4]),
          .port_wr0_data    (port_wr0_data[p*128+:128]),
          .port_wr0_strb    (port_wr0_strb[p*16+:16]),
          .port_rd1_valid   (port_rd1_valid[p]),
          .arb_rd1_ready    (arb1_rd_ready[p]),
          .port_rd1_rank    (port_rd1_rank[p]),
          .port_rd1_bank    (port_rd1_bank[p*3+:3]),
          .port_rd1_row     (port_rd1_row[p*16+:16]),
          .port_rd1_col     (port_rd1_col[p*5+:5]),
          .port_rd1_qos     (port_rd1_qos[p*4+:4]),
          .port_rd1_slot    (port_rd1_slot[p*4+:4]),
          .port_wr1_valid   (port_wr1_valid[p]),
          .arb_wr1_ready    (arb1_wr_ready[p]),
          .port_wr1_partial (port_wr1_partial[p]),
          .port_wr1_rank    (port_wr1_rank[p]),
          .port_wr1_bank    (port_wr1_bank[p*3+:3]),
          .port_wr1_row     (port_wr1_row[p*16+:16]),
          .port_wr1_col     (port_wr1_col[p*5+:5]),
          .port_wr1_qos     (port_wr1_qos[p*4+:4]),
          .port_wr1_data    (port_wr1_data[p*128+:128]),
          .port_wr1_strb    (port_wr1_strb[p*16+:16]),
          .chan0_ret_valid  (chan0_ret_valid),
          .chan0_ret_port   (chan0_ret_port),
          .chan0_ret_slot   (chan0_ret_slot),
          .chan0_ret_beat   (chan0_ret_beat),
          .chan0_ret_data   (chan0_ret_data),
          .chan0_ret_err    (chan0_ret_err),
          .chan1_ret_valid  (chan1_ret_valid),
          .chan1_ret_port   (chan1_ret_port),
          .chan1_ret_slot   (chan1_ret_slot),
          .chan1_ret_beat   (chan1_ret_beat),
          .chan1_ret_data   (chan1_ret_data),
          .chan1_ret_err    (chan1_ret_err),
          .port_decerr_valid(port_decerr_valid[p]),
          .port_decerr_addr (port_decerr_addr[p*32+:32]),
          .port_decerr_write(port_decerr_write[p]),
          .port_idle        (port_idle[p])
      );
    end
  endgenerate

  // ===========================================================================
  // Channel 0
  // ===========================================================================

  pdm_arb u_arb0 (
      .clk              (clk),
      .rst_n            (sync_rst_n),
      .cfg_port_qos     (cfg_port_qos),
      .cfg_arb_age      (cfg_arb_age),
      .port_rd_valid    (port_rd0_valid),
      .port_rd_rank     (port_rd0_rank),
      .port_rd_bank     (port_rd0_bank),
      .port_rd_row      (port_rd0_row),
      .port_rd_col      (port_rd0_col),
      .port_rd_qos      (port_rd0_qos),
      .port_rd_slot     (port_rd0_slot),
      .arb_rd_ready     (arb0_rd_ready),
      .port_wr_valid    (port_wr0_valid),
      .port_wr_partial  (port_wr0_partial),
      .port_wr_rank     (port_wr0_rank),
      .port_wr_bank     (port_wr0_bank),
      .port_wr_row      (port_wr0_row),
      .port_wr_col      (port_wr0_col),
      .port_wr_qos      (port_wr0_qos),
      .port_wr_data     (port_wr0_data),
      .port_wr_strb     (port_wr0_strb),
      .arb_wr_ready     (arb0_wr_ready),
      .sched_ready_rd   (chan0_ready_rd),
      .sched_ready_wr   (chan0_ready_wr),
      .sched_ready_rmw  (chan0_ready_rmw),
      .scrub_req_valid  (scrub_req_valid[0]),
      .scrub_req_rank   (scrub_req_rank[0]),
      .scrub_req_bank   (scrub_req_bank[0*3+:3]),
      .scrub_req_row    (scrub_req_row[0*16+:16]),
      .scrub_req_col    (scrub_req_col[0*5+:5]),
      .sched_ready_scrub(sched_ready_scrub[0]),
      .arb_scrub_ready  (arb_scrub_ready[0]),
      .arb_scrub_aged   (arb_scrub_aged[0]),
      .arb_req_valid    (arb0_req_valid),
      .arb_req_kind     (arb0_req_kind),
      .arb_req_port     (arb0_req_port),
      .arb_req_slot     (arb0_req_slot),
      .arb_req_qos      (arb0_req_qos),
      .arb_req_rank     (arb0_req_rank),
      .arb_req_bank     (arb0_req_bank),
      .arb_req_row      (arb0_req_row),
      .arb_req_col      (arb0_req_col),
      .arb_beat_valid   (arb0_beat_valid),
      .arb_beat_index   (arb0_beat_index),
      .arb_beat_data    (arb0_beat_data),
      .arb_beat_strb    (arb0_beat_strb)
  );

  pdm_scrub u_scrub0 (
      .clk(clk),
      .rst_n(sync_rst_n),
      .cfg_scrub_en(cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_scrub_start(cfg_scrub_start),
      .cfg_scrub_end(cfg_scrub_end),
      .cfg_two_ranks(cfg_two_ranks),
      .cfg_row_bits(cfg_row_bits),
      .ecc_on(ecc_on),
      .scrub_pause(scrub_pause),
      .arb_scrub_ready(arb_scrub_ready[0]),
      .chan_scrub_done_valid(scrub_done_valid[0]),
      .scrub_req_valid(scrub_req_valid[0]),
      .scrub_req_rank(scrub_req_rank[0]),
      .scrub_req_bank(scrub_req_bank[0*3+:3]),
      .scrub_req_row(scrub_req_row[0*16+:16]),
      .scrub_req_col(scrub_req_col[0*5+:5]),
      .scrub_pos(scrub_pos[0*25+:25]),
      .scrub_pass_done(scrub_pass_done[0]),
      .scrub_on(scrub_on[0])
  );

  pdm_chan u_chan0 (
      .clk                   (clk),
      .rst_n                 (sync_rst_n),
      .cfg_wr_high           (cfg_wr_high),
      .cfg_wr_low            (cfg_wr_low),
      .cfg_starve            (cfg_starve),
      .cfg_high_qos          (cfg_high_qos),
      .cfg_trcd              (cfg_trcd),
      .cfg_trppb             (cfg_trppb),
      .cfg_trpab             (cfg_trpab),
      .cfg_tras              (cfg_tras),
      .cfg_trc               (cfg_trc),
      .cfg_trrd              (cfg_trrd),
      .cfg_tfaw              (cfg_tfaw),
      .cfg_trtp              (cfg_trtp),
      .cfg_twrpre            (cfg_twrpre),
      .cfg_tccd              (cfg_tccd),
      .cfg_trtrs             (cfg_trtrs),
      .cfg_trtw              (cfg_trtw),
      .cfg_twtr              (cfg_twtr),
      .cfg_twtrr             (cfg_twtrr),
      .cfg_tmrw              (cfg_tmrw),
      .cfg_tmrd              (cfg_tmrd),
      .cfg_trfcpb            (cfg_trfcpb),
      .cfg_trfcab            (cfg_trfcab),
      .cfg_tpbr2pbr          (cfg_tpbr2pbr),
      .cfg_tmrr              (cfg_tmrr),
      .cfg_tzqlat            (cfg_tzqlat),
      .cfg_derate            (cfg_derate),
      .cfg_wl                (cfg_wl),
      .cfg_tzqcal            (cfg_tzqcal),
      .cfg_two_ranks         (cfg_two_ranks),
      .cfg_ref_en            (cfg_ref_en),
      .cfg_mr4_en            (cfg_mr4_en),
      .cfg_zq_en             (cfg_zq_en),
      .cfg_trefi             (cfg_trefi),
      .cfg_ref_all_bank      (cfg_ref_all_bank),
      .cfg_mr4_interval      (cfg_mr4_interval),
      .cfg_zq_interval       (cfg_zq_interval),
      .cfg_postpone          (cfg_postpone),
      .cfg_urgent            (cfg_urgent),
      .fsw_traffic_en        (fsw_traffic_en),
      .fsw_dqt_busy          (fsw_dqt_busy),
      .fsw_init_busy         (fsw_init_seq_busy),
      .fsw_tim_load          (fsw_tim_load),
      .fsw_pullin_req        (fsw_pullin_req),
      .seq_cmd_valid         (seq_cmd_valid),
      .seq_cmd               (seq_cmd),
      .seq_cmd_rank          (seq_cmd_rank),
      .seq_cmd_mrf           (seq_cmd_mrf),
      .seq_cmd_mrv           (seq_cmd_mrv[0*8+:8]),
      .fsw_ref_hold          (fsw_ref_hold),
      .fsw_freq_window       (fsw_freq_window),
      .cfg_tgt_trefi         (cfg_tgt_trefi),
      .fsw_seq_valid         (fsw_seq_valid[0]),
      .fsw_seq_cmd           (fsw_seq_cmd),
      .fsw_seq_rank          (fsw_seq_rank),
      .fsw_seq_mrf           (fsw_seq_mrf),
      .fsw_seq_mrv           (fsw_seq_mrv[0*8+:8]),
      .chan_seq_accept       (chan_seq_accept[0]),
      .chan_ref_quiet        (chan_ref_quiet[0]),
      .chan_tim_idle         (chan_tim_idle[0]),
      .chan_drained          (chan_drained[0]),
      .chan_prea_ready       (chan_prea_ready[0*2+:2]),
      .chan_mr_ready         (chan_mr_ready[0*2+:2]),
      .chan_rank_closed      (chan_rank_closed[0*2+:2]),
      .fsw_cat_start         (fsw_cat_start),
      .fsw_cat_rank          (fsw_cat_rank),
      .fsw_cat_run           (fsw_cat_run),
      .cfg_cat_vref_min      (cfg_cat_vref_min),
      .cfg_cat_vref_max      (cfg_cat_vref_max),
      .cfg_cat_vref_step     (cfg_cat_vref_step),
      .cfg_cat_tap_step      (cfg_cat_tap_step),
      .cfg_cat_min_width     (cfg_cat_min_width),
      .cfg_cat_vref_settle   (cfg_cat_vref_settle),
      .cfg_cat_delay_settle  (cfg_cat_delay_settle),
      .cfg_cat_patterns      (cfg_cat_patterns),
      .cfg_cat_margin        (cfg_cat_margin),
      .chan_cat_session_end  (chan_cat_session_end[0]),
      .chan_cat_rank_done    (chan_cat_rank_done[0]),
      .chan_cat_rank_fail    (chan_cat_rank_fail[0]),
      .chan_cat_attempt_fail (chan_cat_attempt_fail[0]),
      .chan_ref_margin_ok    (chan_ref_margin_ok[0]),
      .chan_cat_res_tap      (chan_cat_res_tap[0*6+:6]),
      .chan_cat_res_vref     (chan_cat_res_vref[0*7+:7]),
      .chan_cat_res_width    (chan_cat_res_width[0*6+:6]),
      .phy_ca_valid          (phy0_ca_valid),
      .phy_ca_rank           (phy0_ca_rank),
      .phy_ca_pattern        (phy0_ca_pattern),
      .phy_ca_vref           (phy0_ca_vref),
      .phy_ca_sample_valid   (phy0_ca_sample_valid),
      .phy_ca_sample         (phy0_ca_sample),
      .fsw_dqt_start         (fsw_dqt_start),
      .fsw_dqt_rank          (fsw_dqt_rank),
      .fsw_dqt_run           (fsw_dqt_run),
      .cfg_lev_samples       (cfg_lev_samples),
      .cfg_lev_run           (cfg_lev_run),
      .cfg_lev_settle        (cfg_lev_settle),
      .cfg_delay_settle      (cfg_delay_settle),
      .cfg_vref_settle       (cfg_vref_settle),
      .cfg_rd_vref_min       (cfg_rd_vref_min),
      .cfg_rd_vref_max       (cfg_rd_vref_max),
      .cfg_rd_vref_step      (cfg_rd_vref_step),
      .cfg_tap_step          (cfg_tap_step),
      .cfg_min_width         (cfg_min_width),
      .cfg_wr_vref_min       (cfg_wr_vref_min),
      .cfg_wr_vref_max       (cfg_wr_vref_max),
      .cfg_wr_vref_step      (cfg_wr_vref_step),
      .cfg_patterns          (cfg_patterns),
      .cfg_rd_pat_a          (cfg_rd_pat_a),
      .cfg_rd_pat_b          (cfg_rd_pat_b),
      .cfg_drift_en          (cfg_drift_en),
      .cfg_drift_interval    (cfg_drift_interval),
      .cfg_drift_run         (cfg_drift_run),
      .cfg_drift_tpc         (cfg_drift_tpc),
      .cfg_drift_limit       (cfg_drift_limit),
      .cfg_lane_wl           (cfg_run_wl[0*24+:24]),
      .cfg_lane_wr           (cfg_run_wr[0*24+:24]),
      .cfg_lane_rd           (cfg_run_rd[0*24+:24]),
      .cfg_lane_rd_vref      (cfg_run_rd_vref[0*28+:28]),
      .cfg_lane_base         (cfg_run_base[0*32+:32]),
      .cfg_dq_stale          (cfg_dqt_stale[fsw_run_sp]),
      .chan_peer_limit       (chan_drift_limit[1]),
      .chan_dqt_rank_done    (chan_dqt_rank_done[0]),
      .chan_dqt_rank_fail    (chan_dqt_rank_fail[0]),
      .chan_dqt_attempt_fail (chan_dqt_attempt_fail[0]),
      .chan_dqt_fail_step    (chan_dqt_fail_step[0*2+:2]),
      .chan_dqt_fail_lane    (chan_dqt_fail_lane[0]),
      .chan_dqt_res_wl       (chan_dqt_res_wl[0*12+:12]),
      .chan_dqt_res_wr       (chan_dqt_res_wr[0*12+:12]),
      .chan_dqt_res_rd       (chan_dqt_res_rd[0*12+:12]),
      .chan_dqt_res_rd_vref  (chan_dqt_res_rd_vref[0*14+:14]),
      .chan_dqt_res_vref_dq  (chan_dqt_res_vref_dq[0*7+:7]),
      .chan_dqt_res_base     (chan_dqt_res_base[0*16+:16]),
      .chan_drift_measured   (chan_drift_measured[0*2+:2]),
      .chan_drift_limit      (chan_drift_limit[0]),
      .chan_drift_count_valid(chan_drift_count_valid[0]),
      .chan_drift_count_rank (chan_drift_count_rank[0]),
      .chan_drift_count      (chan_drift_count[0*16+:16]),
      .chan_drift_corr       (chan_drift_corr[0*16+:16]),
      .phy_lane_wl_delay     (phy0_lane_wl_delay),
      .phy_lane_wr_delay     (phy0_lane_wr_delay),
      .phy_lane_rd_delay     (phy0_lane_rd_delay),
      .phy_lane_rd_vref      (phy0_lane_rd_vref),
      .phy_wl_pulse          (phy0_wl_pulse),
      .phy_wl_valid          (phy0_wl_valid),
      .phy_wl_level          (phy0_wl_level),
      .arb_req_valid         (arb0_req_valid),
      .arb_req_kind          (arb0_req_kind),
      .arb_req_port          (arb0_req_port),
      .arb_req_slot          (arb0_req_slot),
      .arb_req_qos           (arb0_req_qos),
      .arb_req_rank          (arb0_req_rank),
      .arb_req_bank          (arb0_req_bank),
      .arb_req_row           (arb0_req_row),
      .arb_req_col           (arb0_req_col),
      .arb_beat_valid        (arb0_beat_valid),
      .arb_beat_index        (arb0_beat_index),
      .arb_beat_data         (arb0_beat_data),
      .arb_beat_strb         (arb0_beat_strb),
      .sched_ready_rd        (chan0_ready_rd),
      .sched_ready_wr        (chan0_ready_wr),
      .sched_ready_rmw       (chan0_ready_rmw),
      .sched_ready_scrub     (sched_ready_scrub[0]),
      .arb_scrub_aged        (arb_scrub_aged[0]),
      .chan_ret_valid        (chan0_ret_valid),
      .chan_ret_port         (chan0_ret_port),
      .chan_ret_slot         (chan0_ret_slot),
      .chan_ret_beat         (chan0_ret_beat),
      .chan_ret_data         (chan0_ret_data),
      .chan_ret_err          (chan0_ret_err),
      .phy_cmd_valid         (phy0_cmd_valid),
      .phy_cmd               (phy0_cmd),
      .phy_cmd_rank          (phy0_cmd_rank),
      .phy_cmd_bank          (phy0_cmd_bank),
      .phy_cmd_row           (phy0_cmd_row),
      .phy_cmd_col           (phy0_cmd_col),
      .phy_cmd_mrf           (phy0_cmd_mrf),
      .phy_cmd_mrv           (phy0_cmd_mrv),
      .phy_wr_valid          (phy0_wr_valid),
      .phy_wr_data           (phy0_wr_data),
      .phy_rd_valid          (phy0_rd_valid),
      .phy_rd_data           (phy0_rd_data),
      .phy_mrr_valid         (phy0_mrr_valid),
      .phy_mrr_value         (phy0_mrr_value),
      .cfg_ca_delay          (cfg_ca_delay[0*12+:12]),
      .phy_ca_delay0         (phy0_ca_delay0),
      .phy_ca_delay1         (phy0_ca_delay1),
      .chan_idle             (chan_idle[0]),
      .chan_pullin_done      (chan_pullin_done[0]),
      .chan_rank_rate        (chan0_rank_rate),
      .chan_rate_change      (chan_rate_change[0]),
      .chan_scrub_done_valid (scrub_done_valid[0]),
      .chan_scrub_done_fixed (scrub_done_fixed[0]),
      .chan_scrub_done_uncorr(scrub_done_uncorr[0]),
      .chan_ce_scrub         (ecc_ce_scrub[0]),
      .chan_ue_scrub         (ecc_ue_scrub[0]),
      .chan_poison_valid     (ecc_poison_valid[0]),
      .chan_poison_count     (ecc_poison_count[0*2+:2]),
      .cfg_row_bits          (cfg_row_bits),
      .ecc_on                (ecc_on),
      .ecc_flush_req         (ecc_flush_req),
      .ecc_inval             (ecc_inval),
      .chan_flush_done       (chan_flush_done[0]),
      .chan_ce_valid         (ecc_ce_valid[0]),
      .chan_ce_count         (ecc_ce_count[0*2+:2]),
      .chan_ce_addr          (ecc_ce_addr[0*25+:25]),
      .chan_ce_synd          (ecc_ce_synd[0*8+:8]),
      .chan_ce_word          (ecc_ce_word[0*3+:3]),
      .chan_ce_rmw           (ecc_ce_rmw[0]),
      .chan_ue_valid         (ecc_ue_valid[0]),
      .chan_ue_count         (ecc_ue_count[0*2+:2]),
      .chan_ue_addr          (ecc_ue_addr[0*25+:25]),
      .chan_ue_synd          (ecc_ue_synd[0*8+:8]),
      .chan_ue_word          (ecc_ue_word[0*3+:3]),
      .chan_ue_rmw           (ecc_ue_rmw[0]),
      .chan_ref_debt         (ref_debt[0*16+:16])
  );

  // ===========================================================================
  // Channel 1
  // ===========================================================================

  pdm_arb u_arb1 (
      .clk              (clk),
      .rst_n            (sync_rst_n),
      .cfg_port_qos     (cfg_port_qos),
      .cfg_arb_age      (cfg_arb_age),
      .port_rd_valid    (port_rd1_valid),
      .port_rd_rank     (port_rd1_rank),
      .port_rd_bank     (port_rd1_bank),
      .port_rd_row      (port_rd1_row),
      .port_rd_col      (port_rd1_col),
      .port_rd_qos      (port_rd1_qos),
      .port_rd_slot     (port_rd1_slot),
      .arb_rd_ready     (arb1_rd_ready),
      .port_wr_valid    (port_wr1_valid),
      .port_wr_partial  (port_wr1_partial),
      .port_wr_rank     (port_wr1_rank),
      .port_wr_bank     (port_wr1_bank),
      .port_wr_row      (port_wr1_row),
      .port_wr_col      (port_wr1_col),
      .port_wr_qos      (port_wr1_qos),
      .port_wr_data     (port_wr1_data),
      .port_wr_strb     (port_wr1_strb),
      .arb_wr_ready     (arb1_wr_ready),
      .sched_ready_rd   (chan1_ready_rd),
      .sched_ready_wr   (chan1_ready_wr),
      .sched_ready_rmw  (chan1_ready_rmw),
      .scrub_req_valid  (scrub_req_valid[1]),
      .scrub_req_rank   (scrub_req_rank[1]),
      .scrub_req_bank   (scrub_req_bank[1*3+:3]),
      .scrub_req_row    (scrub_req_row[1*16+:16]),
      .scrub_req_col    (scrub_req_col[1*5+:5]),
      .sched_ready_scrub(sched_ready_scrub[1]),
      .arb_scrub_ready  (arb_scrub_ready[1]),
      .arb_scrub_aged   (arb_scrub_aged[1]),
      .arb_req_valid    (arb1_req_valid),
      .arb_req_kind     (arb1_req_kind),
      .arb_req_port     (arb1_req_port),
      .arb_req_slot     (arb1_req_slot),
      .arb_req_qos      (arb1_req_qos),
      .arb_req_rank     (arb1_req_rank),
      .arb_req_bank     (arb1_req_bank),
      .arb_req_row      (arb1_req_row),
      .arb_req_col      (arb1_req_col),
      .arb_beat_valid   (arb1_beat_valid),
      .arb_beat_index   (arb1_beat_index),
      .arb_beat_data    (arb1_beat_data),
      .arb_beat_strb    (arb1_beat_strb)
  );

  pdm_scrub u_scrub1 (
      .clk(clk),
      .rst_n(sync_rst_n),
      .cfg_scrub_en(cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_scrub_start(cfg_scrub_start),
      .cfg_scrub_end(cfg_scrub_end),
      .cfg_two_ranks(cfg_two_ranks),
      .cfg_row_bits(cfg_row_bits),
      .ecc_on(ecc_on),
      .scrub_pause(scrub_pause),
      .arb_scrub_ready(arb_scrub_ready[1]),
      .chan_scrub_done_valid(scrub_done_valid[1]),
      .scrub_req_valid(scrub_req_valid[1]),
      .scrub_req_rank(scrub_req_rank[1]),
      .scrub_req_bank(scrub_req_bank[1*3+:3]),
      .scrub_req_row(scrub_req_row[1*16+:16]),
      .scrub_req_col(scrub_req_col[1*5+:5]),
      .scrub_pos(scrub_pos[1*25+:25]),
      .scrub_pass_done(scrub_pass_done[1]),
      .scrub_on(scrub_on[1])
  );

  pdm_chan u_chan1 (
      .clk                   (clk),
      .rst_n                 (sync_rst_n),
      .cfg_wr_high           (cfg_wr_high),
      .cfg_wr_low            (cfg_wr_low),
      .cfg_starve            (cfg_starve),
      .cfg_high_qos          (cfg_high_qos),
      .cfg_trcd              (cfg_trcd),
      .cfg_trppb             (cfg_trppb),
      .cfg_trpab             (cfg_trpab),
      .cfg_tras              (cfg_tras),
      .cfg_trc               (cfg_trc),
      .cfg_trrd              (cfg_trrd),
      .cfg_tfaw              (cfg_tfaw),
      .cfg_trtp              (cfg_trtp),
      .cfg_twrpre            (cfg_twrpre),
      .cfg_tccd              (cfg_tccd),
      .cfg_trtrs             (cfg_trtrs),
      .cfg_trtw              (cfg_trtw),
      .cfg_twtr              (cfg_twtr),
      .cfg_twtrr             (cfg_twtrr),
      .cfg_tmrw              (cfg_tmrw),
      .cfg_tmrd              (cfg_tmrd),
      .cfg_trfcpb            (cfg_trfcpb),
      .cfg_trfcab            (cfg_trfcab),
      .cfg_tpbr2pbr          (cfg_tpbr2pbr),
      .cfg_tmrr              (cfg_tmrr),
      .cfg_tzqlat            (cfg_tzqlat),
      .cfg_derate            (cfg_derate),
      .cfg_wl                (cfg_wl),
      .cfg_tzqcal            (cfg_tzqcal),
      .cfg_two_ranks         (cfg_two_ranks),
      .cfg_ref_en            (cfg_ref_en),
      .cfg_mr4_en            (cfg_mr4_en),
      .cfg_zq_en             (cfg_zq_en),
      .cfg_trefi             (cfg_trefi),
      .cfg_ref_all_bank      (cfg_ref_all_bank),
      .cfg_mr4_interval      (cfg_mr4_interval),
      .cfg_zq_interval       (cfg_zq_interval),
      .cfg_postpone          (cfg_postpone),
      .cfg_urgent            (cfg_urgent),
      .fsw_traffic_en        (fsw_traffic_en),
      .fsw_dqt_busy          (fsw_dqt_busy),
      .fsw_init_busy         (fsw_init_seq_busy),
      .fsw_tim_load          (fsw_tim_load),
      .fsw_pullin_req        (fsw_pullin_req),
      .seq_cmd_valid         (seq_cmd_valid),
      .seq_cmd               (seq_cmd),
      .seq_cmd_rank          (seq_cmd_rank),
      .seq_cmd_mrf           (seq_cmd_mrf),
      .seq_cmd_mrv           (seq_cmd_mrv[1*8+:8]),
      .fsw_ref_hold          (fsw_ref_hold),
      .fsw_freq_window       (fsw_freq_window),
      .cfg_tgt_trefi         (cfg_tgt_trefi),
      .fsw_seq_valid         (fsw_seq_valid[1]),
      .fsw_seq_cmd           (fsw_seq_cmd),
      .fsw_seq_rank          (fsw_seq_rank),
      .fsw_seq_mrf           (fsw_seq_mrf),
      .fsw_seq_mrv           (fsw_seq_mrv[1*8+:8]),
      .chan_seq_accept       (chan_seq_accept[1]),
      .chan_ref_quiet        (chan_ref_quiet[1]),
      .chan_tim_idle         (chan_tim_idle[1]),
      .chan_drained          (chan_drained[1]),
      .chan_prea_ready       (chan_prea_ready[1*2+:2]),
      .chan_mr_ready         (chan_mr_ready[1*2+:2]),
      .chan_rank_closed      (chan_rank_closed[1*2+:2]),
      .fsw_cat_start         (fsw_cat_start),
      .fsw_cat_rank          (fsw_cat_rank),
      .fsw_cat_run           (fsw_cat_run),
      .cfg_cat_vref_min      (cfg_cat_vref_min),
      .cfg_cat_vref_max      (cfg_cat_vref_max),
      .cfg_cat_vref_step     (cfg_cat_vref_step),
      .cfg_cat_tap_step      (cfg_cat_tap_step),
      .cfg_cat_min_width     (cfg_cat_min_width),
      .cfg_cat_vref_settle   (cfg_cat_vref_settle),
      .cfg_cat_delay_settle  (cfg_cat_delay_settle),
      .cfg_cat_patterns      (cfg_cat_patterns),
      .cfg_cat_margin        (cfg_cat_margin),
      .chan_cat_session_end  (chan_cat_session_end[1]),
      .chan_cat_rank_done    (chan_cat_rank_done[1]),
      .chan_cat_rank_fail    (chan_cat_rank_fail[1]),
      .chan_cat_attempt_fail (chan_cat_attempt_fail[1]),
      .chan_ref_margin_ok    (chan_ref_margin_ok[1]),
      .chan_cat_res_tap      (chan_cat_res_tap[1*6+:6]),
      .chan_cat_res_vref     (chan_cat_res_vref[1*7+:7]),
      .chan_cat_res_width    (chan_cat_res_width[1*6+:6]),
      .phy_ca_valid          (phy1_ca_valid),
      .phy_ca_rank           (phy1_ca_rank),
      .phy_ca_pattern        (phy1_ca_pattern),
      .phy_ca_vref           (phy1_ca_vref),
      .phy_ca_sample_valid   (phy1_ca_sample_valid),
      .phy_ca_sample         (phy1_ca_sample),
      .fsw_dqt_start         (fsw_dqt_start),
      .fsw_dqt_rank          (fsw_dqt_rank),
      .fsw_dqt_run           (fsw_dqt_run),
      .cfg_lev_samples       (cfg_lev_samples),
      .cfg_lev_run           (cfg_lev_run),
      .cfg_lev_settle        (cfg_lev_settle),
      .cfg_delay_settle      (cfg_delay_settle),
      .cfg_vref_settle       (cfg_vref_settle),
      .cfg_rd_vref_min       (cfg_rd_vref_min),
      .cfg_rd_vref_max       (cfg_rd_vref_max),
      .cfg_rd_vref_step      (cfg_rd_vref_step),
      .cfg_tap_step          (cfg_tap_step),
      .cfg_min_width         (cfg_min_width),
      .cfg_wr_vref_min       (cfg_wr_vref_min),
      .cfg_wr_vref_max       (cfg_wr_vref_max),
      .cfg_wr_vref_step      (cfg_wr_vref_step),
      .cfg_patterns          (cfg_patterns),
      .cfg_rd_pat_a          (cfg_rd_pat_a),
      .cfg_rd_pat_b          (cfg_rd_pat_b),
      .cfg_drift_en          (cfg_drift_en),
      .cfg_drift_interval    (cfg_drift_interval),
      .cfg_drift_run         (cfg_drift_run),
      .cfg_drift_tpc         (cfg_drift_tpc),
      .cfg_drift_limit       (cfg_drift_limit),
      .cfg_lane_wl           (cfg_run_wl[1*24+:24]),
      .cfg_lane_wr           (cfg_run_wr[1*24+:24]),
      .cfg_lane_rd           (cfg_run_rd[1*24+:24]),
      .cfg_lane_rd_vref      (cfg_run_rd_vref[1*28+:28]),
      .cfg_lane_base         (cfg_run_base[1*32+:32]),
      .cfg_dq_stale          (cfg_dqt_stale[fsw_run_sp]),
      .chan_peer_limit       (chan_drift_limit[0]),
      .chan_dqt_rank_done    (chan_dqt_rank_done[1]),
      .chan_dqt_rank_fail    (chan_dqt_rank_fail[1]),
      .chan_dqt_attempt_fail (chan_dqt_attempt_fail[1]),
      .chan_dqt_fail_step    (chan_dqt_fail_step[1*2+:2]),
      .chan_dqt_fail_lane    (chan_dqt_fail_lane[1]),
      .chan_dqt_res_wl       (chan_dqt_res_wl[1*12+:12]),
      .chan_dqt_res_wr       (chan_dqt_res_wr[1*12+:12]),
      .chan_dqt_res_rd       (chan_dqt_res_rd[1*12+:12]),
      .chan_dqt_res_rd_vref  (chan_dqt_res_rd_vref[1*14+:14]),
      .chan_dqt_res_vref_dq  (chan_dqt_res_vref_dq[1*7+:7]),
      .chan_dqt_res_base     (chan_dqt_res_base[1*16+:16]),
      .chan_drift_measured   (chan_drift_measured[1*2+:2]),
      .chan_drift_limit      (chan_drift_limit[1]),
      .chan_drift_count_valid(chan_drift_count_valid[1]),
      .chan_drift_count_rank (chan_drift_count_rank[1]),
      .chan_drift_count      (chan_drift_count[1*16+:16]),
      .chan_drift_corr       (chan_drift_corr[1*16+:16]),
      .phy_lane_wl_delay     (phy1_lane_wl_delay),
      .phy_lane_wr_delay     (phy1_lane_wr_delay),
      .phy_lane_rd_delay     (phy1_lane_rd_delay),
      .phy_lane_rd_vref      (phy1_lane_rd_vref),
      .phy_wl_pulse          (phy1_wl_pulse),
      .phy_wl_valid          (phy1_wl_valid),
      .phy_wl_level          (phy1_wl_level),
      .arb_req_valid         (arb1_req_valid),
      .arb_req_kind          (arb1_req_kind),
      .arb_req_port          (arb1_req_port),
      .arb_req_slot          (arb1_req_slot),
      .arb_req_qos           (arb1_req_qos),
      .arb_req_rank          (arb1_req_rank),
      .arb_req_bank          (arb1_req_bank),
      .arb_req_row           (arb1_req_row),
      .arb_req_col           (arb1_req_col),
      .arb_beat_valid        (arb1_beat_valid),
      .arb_beat_index        (arb1_beat_index),
      .arb_beat_data         (arb1_beat_data),
      .arb_beat_strb         (arb1_beat_strb),
      .sched_ready_rd        (chan1_ready_rd),
      .sched_ready_wr        (chan1_ready_wr),
      .sched_ready_rmw       (chan1_ready_rmw),
      .sched_ready_scrub     (sched_ready_scrub[1]),
      .arb_scrub_aged        (arb_scrub_aged[1]),
      .chan_ret_valid        (chan1_ret_valid),
      .chan_ret_port         (chan1_ret_port),
      .chan_ret_slot         (chan1_ret_slot),
      .chan_ret_beat         (chan1_ret_beat),
      .chan_ret_data         (chan1_ret_data),
      .chan_ret_err          (chan1_ret_err),
      .phy_cmd_valid         (phy1_cmd_valid),
      .phy_cmd               (phy1_cmd),
      .phy_cmd_rank          (phy1_cmd_rank),
      .phy_cmd_bank          (phy1_cmd_bank),
      .phy_cmd_row           (phy1_cmd_row),
      .phy_cmd_col           (phy1_cmd_col),
      .phy_cmd_mrf           (phy1_cmd_mrf),
      .phy_cmd_mrv           (phy1_cmd_mrv),
      .phy_wr_valid          (phy1_wr_valid),
      .phy_wr_data           (phy1_wr_data),
      .phy_rd_valid          (phy1_rd_valid),
      .phy_rd_data           (phy1_rd_data),
      .phy_mrr_valid         (phy1_mrr_valid),
      .phy_mrr_value         (phy1_mrr_value),
      .cfg_ca_delay          (cfg_ca_delay[1*12+:12]),
      .phy_ca_delay0         (phy1_ca_delay0),
      .phy_ca_delay1         (phy1_ca_delay1),
      .chan_idle             (chan_idle[1]),
      .chan_pullin_done      (chan_pullin_done[1]),
      .chan_rank_rate        (chan1_rank_rate),
      .chan_rate_change      (chan_rate_change[1]),
      .chan_scrub_done_valid (scrub_done_valid[1]),
      .chan_scrub_done_fixed (scrub_done_fixed[1]),
      .chan_scrub_done_uncorr(scrub_done_uncorr[1]),
      .chan_ce_scrub         (ecc_ce_scrub[1]),
      .chan_ue_scrub         (ecc_ue_scrub[1]),
      .chan_poison_valid     (ecc_poison_valid[1]),
      .chan_poison_count     (ecc_poison_count[1*2+:2]),
      .cfg_row_bits          (cfg_row_bits),
      .ecc_on                (ecc_on),
      .ecc_flush_req         (ecc_flush_req),
      .ecc_inval             (ecc_inval),
      .chan_flush_done       (chan_flush_done[1]),
      .chan_ce_valid         (ecc_ce_valid[1]),
      .chan_ce_count         (ecc_ce_count[1*2+:2]),
      .chan_ce_addr          (ecc_ce_addr[1*25+:25]),
      .chan_ce_synd          (ecc_ce_synd[1*8+:8]),
      .chan_ce_word          (ecc_ce_word[1*3+:3]),
      .chan_ce_rmw           (ecc_ce_rmw[1]),
      .chan_ue_valid         (ecc_ue_valid[1]),
      .chan_ue_count         (ecc_ue_count[1*2+:2]),
      .chan_ue_addr          (ecc_ue_addr[1*25+:25]),
      .chan_ue_synd          (ecc_ue_synd[1*8+:8]),
      .chan_ue_word          (ecc_ue_word[1*3+:3]),
      .chan_ue_rmw           (ecc_ue_rmw[1]),
      .chan_ref_debt         (ref_debt[1*16+:16])
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  pdm_regs u_regs (
      .clk                   (clk),
      .rst_n                 (sync_rst_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .irq                   (irq),
      .regs_init_start       (regs_init_start),
      .cfg_two_ranks         (cfg_two_ranks),
      .cfg_row_bits          (cfg_row_bits),
      .cfg_bank_xor          (cfg_bank_xor),
      .cfg_boot_sp           (cfg_boot_sp),
      .cfg_ref_en            (cfg_ref_en),
      .cfg_mr4_en            (cfg_mr4_en),
      .cfg_zq_en             (cfg_zq_en),
      .cfg_wr_high           (cfg_wr_high),
      .cfg_wr_low            (cfg_wr_low),
      .cfg_starve            (cfg_starve),
      .cfg_high_qos          (cfg_high_qos),
      .cfg_arb_age           (cfg_arb_age),
      .cfg_port_qos          (cfg_port_qos),
      .cfg_postpone          (cfg_postpone),
      .cfg_urgent            (cfg_urgent),
      .cfg_init_reset        (cfg_init_reset),
      .cfg_init_cke          (cfg_init_cke),
      .cfg_init_cmd          (cfg_init_cmd),
      .fsw_run_sp            (fsw_run_sp),
      .fsw_tgt_sp            (fsw_tgt_sp),
      .cfg_trcd              (cfg_trcd),
      .cfg_trppb             (cfg_trppb),
      .cfg_trpab             (cfg_trpab),
      .cfg_tras              (cfg_tras),
      .cfg_trc               (cfg_trc),
      .cfg_trrd              (cfg_trrd),
      .cfg_tfaw              (cfg_tfaw),
      .cfg_trtp              (cfg_trtp),
      .cfg_twrpre            (cfg_twrpre),
      .cfg_tccd              (cfg_tccd),
      .cfg_trtrs             (cfg_trtrs),
      .cfg_trtw              (cfg_trtw),
      .cfg_twtr              (cfg_twtr),
      .cfg_twtrr             (cfg_twtrr),
      .cfg_tmrw              (cfg_tmrw),
      .cfg_tmrd              (cfg_tmrd),
      .cfg_trfcpb            (cfg_trfcpb),
      .cfg_trfcab            (cfg_trfcab),
      .cfg_tpbr2pbr          (cfg_tpbr2pbr),
      .cfg_tmrr              (cfg_tmrr),
      .cfg_tzqlat            (cfg_tzqlat),
      .cfg_derate            (cfg_derate),
      .cfg_wl                (cfg_wl),
      .cfg_tzqcal            (cfg_tzqcal),
      .cfg_trefi             (cfg_trefi),
      .cfg_ref_all_bank      (cfg_ref_all_bank),
      .cfg_mr4_interval      (cfg_mr4_interval),
      .cfg_zq_interval       (cfg_zq_interval),
      .cfg_period            (cfg_period),
      .cfg_tfc               (cfg_tfc),
      .cfg_tgt_mr_rank0      (cfg_tgt_mr_rank0),
      .cfg_tgt_mr_rank1      (cfg_tgt_mr_rank1),
      .cfg_tgt_vref_ca       (cfg_tgt_vref_ca),
      .cfg_tgt_vref_default  (cfg_tgt_vref_default),
      .cfg_tgt_period        (cfg_tgt_period),
      .cfg_tgt_tfc           (cfg_tgt_tfc),
      .cfg_tgt_trefi         (cfg_tgt_trefi),
      .cfg_ca_delay          (cfg_ca_delay),
      .regs_fsw_req          (regs_fsw_req),
      .cfg_fsw_target        (cfg_fsw_target),
      .cfg_fsw_usable        (cfg_fsw_usable),
      .cfg_fsw_recovery      (cfg_fsw_recovery),
      .cfg_fsw_timeout0      (cfg_fsw_timeout0),
      .cfg_fsw_timeout1      (cfg_fsw_timeout1),
      .fsw_status            (fsw_status),
      .fsw_busy              (fsw_busy),
      .fsw_irq_done          (fsw_irq_done),
      .fsw_irq_abort         (fsw_irq_abort),
      .fsw_irq_fatal         (fsw_irq_fatal),
      .fsw_irq_refused       (fsw_irq_refused),
      .regs_cat_start        (regs_cat_start),
      .cfg_cat_target        (cfg_cat_target),
      .cfg_cat_needs         (cfg_cat_needs),
      .cfg_cat_trained       (cfg_cat_trained),
      .cfg_cat_vref_min      (cfg_cat_vref_min),
      .cfg_cat_vref_max      (cfg_cat_vref_max),
      .cfg_cat_vref_step     (cfg_cat_vref_step),
      .cfg_cat_tap_step      (cfg_cat_tap_step),
      .cfg_cat_min_width     (cfg_cat_min_width),
      .cfg_cat_vref_settle   (cfg_cat_vref_settle),
      .cfg_cat_delay_settle  (cfg_cat_delay_settle),
      .cfg_cat_patterns      (cfg_cat_patterns),
      .cfg_cat_margin        (cfg_cat_margin),
      .fsw_cat_status        (fsw_cat_status),
      .fsw_cat_commit        (fsw_cat_commit),
      .fsw_cat_sp            (fsw_cat_sp),
      .fsw_cat_rank          (fsw_cat_rank),
      .fsw_irq_cat_done      (fsw_irq_cat_done),
      .fsw_irq_cat_fail      (fsw_irq_cat_fail),
      .chan_cat_rank_fail    (chan_cat_rank_fail),
      .chan_cat_res_tap      (chan_cat_res_tap),
      .chan_cat_res_vref     (chan_cat_res_vref),
      .chan_cat_res_width    (chan_cat_res_width),
      .fsw_init_done         (fsw_init_done),
      .fsw_init_busy         (fsw_init_busy),
      .chan_idle             (chan_idle),
      .ch0_rank_rate         (chan0_rank_rate),
      .ch1_rank_rate         (chan1_rank_rate),
      .rate_change           (chan_rate_change),
      .port_decerr_valid     (port_decerr_valid),
      .port_decerr_addr      (port_decerr_addr),
      .port_decerr_write     (port_decerr_write),
      .cfg_ecc_en            (cfg_ecc_en),
      .ecc_on                (ecc_on),
      .ecc_busy              (ecc_busy),
      .ecc_ce_valid          (ecc_ce_valid),
      .ecc_ce_count          (ecc_ce_count),
      .ecc_ce_addr           (ecc_ce_addr),
      .ecc_ce_synd           (ecc_ce_synd),
      .ecc_ce_word           (ecc_ce_word),
      .ecc_ce_rmw            (ecc_ce_rmw),
      .ecc_ue_valid          (ecc_ue_valid),
      .ecc_ue_count          (ecc_ue_count),
      .ecc_ue_addr           (ecc_ue_addr),
      .ecc_ue_synd           (ecc_ue_synd),
      .ecc_ue_word           (ecc_ue_word),
      .ecc_ue_rmw            (ecc_ue_rmw),
      .port_idle             (port_idle),
      .ecc_ce_scrub          (ecc_ce_scrub),
      .ecc_ue_scrub          (ecc_ue_scrub),
      .ecc_poison_valid      (ecc_poison_valid),
      .ecc_poison_count      (ecc_poison_count),
      .scrub_done_valid      (scrub_done_valid),
      .scrub_done_fixed      (scrub_done_fixed),
      .scrub_done_uncorr     (scrub_done_uncorr),
      .scrub_pass_done       (scrub_pass_done),
      .scrub_pos             (scrub_pos),
      .scrub_on              (scrub_on),
      .ref_debt              (ref_debt),
      .fsw_cat_fail_valid    (fsw_cat_fail_valid),
      .fsw_cat_fail_sp       (fsw_cat_fail_sp),
      .fsw_cat_fail_chan     (fsw_cat_fail_chan),
      .fsw_cat_fail_rank     (fsw_cat_fail_rank),
      .fsw_cat_fail_retry    (fsw_cat_fail_retry),
      .cfg_scrub_en          (cfg_scrub_en),
      .cfg_scrub_interval    (cfg_scrub_interval),
      .cfg_scrub_start       (cfg_scrub_start),
      .cfg_scrub_end         (cfg_scrub_end),
      .fsw_dqt_busy          (fsw_dqt_busy),
      .fsw_dq_retraining     (fsw_dq_retraining),
      .fsw_init_fail         (fsw_init_fail),
      .fsw_irq_dqt_fail      (fsw_irq_dqt_fail),
      .fsw_dqt_unusable      (fsw_dqt_unusable),
      .fsw_dqt_hold          (fsw_dqt_hold),
      .fsw_dqt_commit        (fsw_dqt_commit),
      .fsw_dqt_stale         (fsw_dqt_stale),
      .fsw_dqt_sp            (fsw_dqt_sp),
      .chan_dqt_res_wl       (chan_dqt_res_wl),
      .chan_dqt_res_wr       (chan_dqt_res_wr),
      .chan_dqt_res_rd       (chan_dqt_res_rd),
      .chan_dqt_res_rd_vref  (chan_dqt_res_rd_vref),
      .chan_dqt_res_vref_dq  (chan_dqt_res_vref_dq),
      .chan_dqt_res_base     (chan_dqt_res_base),
      .fsw_dqt_fail_valid    (fsw_dqt_fail_valid),
      .fsw_dqt_fail_sp       (fsw_dqt_fail_sp),
      .fsw_dqt_fail_chan     (fsw_dqt_fail_chan),
      .fsw_dqt_fail_rank     (fsw_dqt_fail_rank),
      .fsw_dqt_fail_step     (fsw_dqt_fail_step),
      .fsw_dqt_fail_lane     (fsw_dqt_fail_lane),
      .fsw_dqt_fail_retry    (fsw_dqt_fail_retry),
      .chan_drift_count_valid(chan_drift_count_valid),
      .chan_drift_count_rank (chan_drift_count_rank),
      .chan_drift_count      (chan_drift_count),
      .chan_drift_corr       (chan_drift_corr),
      .chan_drift_limit      (chan_drift_limit),
      .regs_dqt_retrain      (regs_dqt_retrain),
      .cfg_dqt_en            (cfg_dqt_en),
      .cfg_drift_en          (cfg_drift_en),
      .cfg_lev_samples       (cfg_lev_samples),
      .cfg_lev_run           (cfg_lev_run),
      .cfg_lev_settle        (cfg_lev_settle),
      .cfg_delay_settle      (cfg_delay_settle),
      .cfg_vref_settle       (cfg_vref_settle),
      .cfg_rd_vref_min       (cfg_rd_vref_min),
      .cfg_rd_vref_max       (cfg_rd_vref_max),
      .cfg_rd_vref_step      (cfg_rd_vref_step),
      .cfg_tap_step          (cfg_tap_step),
      .cfg_min_width         (cfg_min_width),
      .cfg_wr_vref_min       (cfg_wr_vref_min),
      .cfg_wr_vref_max       (cfg_wr_vref_max),
      .cfg_wr_vref_step      (cfg_wr_vref_step),
      .cfg_patterns          (cfg_patterns),
      .cfg_rd_pat_a          (cfg_rd_pat_a),
      .cfg_rd_pat_b          (cfg_rd_pat_b),
      .cfg_dqt_valid         (cfg_dqt_valid),
      .cfg_dqt_stale         (cfg_dqt_stale),
      .cfg_drift_interval    (cfg_drift_interval),
      .cfg_drift_run         (cfg_drift_run),
      .cfg_drift_tpc         (cfg_drift_tpc),
      .cfg_drift_limit       (cfg_drift_limit),
      .cfg_run_wl            (cfg_run_wl),
      .cfg_run_wr            (cfg_run_wr),
      .cfg_run_rd            (cfg_run_rd),
      .cfg_run_rd_vref       (cfg_run_rd_vref),
      .cfg_run_base          (cfg_run_base),
      .cfg_tgt_vref_dq       (cfg_tgt_vref_dq),
      .cfg_tgt_dq_valid      (cfg_tgt_dq_valid)
  );

  // ===========================================================================
  // ECC mode
  // ===========================================================================

  pdm_ecc_mode u_ecc_mode (
      .clk           (clk),
      .rst_n         (sync_rst_n),
      .cfg_ecc_en    (cfg_ecc_en),
      .port_idle     (port_idle),
      .chan_idle     (chan_idle),
      .ecc_flush_done(chan_flush_done),
      .ecc_on        (ecc_on),
      .ecc_busy      (ecc_busy),
      .ecc_hold      (ecc_hold),
      .ecc_flush_req (ecc_flush_req),
      .ecc_inval     (ecc_inval)
  );

  assign port_accept_en = fsw_init_done && !ecc_hold;

  // ===========================================================================
  // Scrub pause
  // ===========================================================================
  // The switch and training request pulses count as busy one cycle before
  // fsw_busy rises, as STATUS.FSW_BUSY does.
  assign scrub_pause = fsw_busy || regs_fsw_req || regs_cat_start || regs_init_start ||
      ecc_busy || !fsw_init_done;

  // ===========================================================================
  // Initialization and set-point sequencer
  // ===========================================================================

  pdm_fsw u_fsw (
      .clk                  (clk),
      .rst_n                (sync_rst_n),
      .regs_init_start      (regs_init_start),
      .cfg_two_ranks        (cfg_two_ranks),
      .cfg_boot_sp          (cfg_boot_sp),
      .cfg_init_reset       (cfg_init_reset),
      .cfg_init_cke         (cfg_init_cke),
      .cfg_init_cmd         (cfg_init_cmd),
      .cfg_tmrw             (cfg_tmrw),
      .cfg_tmrd             (cfg_tmrd),
      .cfg_tzqlat           (cfg_tzqlat),
      .cfg_tzqcal           (cfg_tzqcal),
      .cfg_tgt_mr_rank0     (cfg_tgt_mr_rank0),
      .cfg_tgt_mr_rank1     (cfg_tgt_mr_rank1),
      .cfg_tgt_vref_ca      (cfg_tgt_vref_ca),
      .cfg_tgt_vref_default (cfg_tgt_vref_default),
      .cfg_period           (cfg_period),
      .cfg_tgt_period       (cfg_tgt_period),
      .cfg_tgt_tfc          (cfg_tgt_tfc),
      .regs_fsw_req         (regs_fsw_req),
      .cfg_fsw_target       (cfg_fsw_target),
      .cfg_fsw_usable       (cfg_fsw_usable),
      .cfg_fsw_recovery     (cfg_fsw_recovery),
      .cfg_fsw_timeout0     (cfg_fsw_timeout0),
      .cfg_fsw_timeout1     (cfg_fsw_timeout1),
      .regs_cat_start       (regs_cat_start),
      .cfg_cat_target       (cfg_cat_target),
      .cfg_cat_needs        (cfg_cat_needs),
      .cfg_cat_trained      (cfg_cat_trained),
      .fsw_status           (fsw_status),
      .fsw_busy             (fsw_busy),
      .fsw_irq_done         (fsw_irq_done),
      .fsw_irq_abort        (fsw_irq_abort),
      .fsw_irq_fatal        (fsw_irq_fatal),
      .fsw_irq_refused      (fsw_irq_refused),
      .fsw_cat_start        (fsw_cat_start),
      .fsw_cat_rank         (fsw_cat_rank),
      .fsw_cat_run          (fsw_cat_run),
      .fsw_cat_commit       (fsw_cat_commit),
      .fsw_cat_sp           (fsw_cat_sp),
      .fsw_cat_status       (fsw_cat_status),
      .fsw_irq_cat_done     (fsw_irq_cat_done),
      .fsw_irq_cat_fail     (fsw_irq_cat_fail),
      .chan_cat_session_end (chan_cat_session_end),
      .chan_cat_rank_done   (chan_cat_rank_done),
      .chan_cat_rank_fail   (chan_cat_rank_fail),
      .chan_cat_attempt_fail(chan_cat_attempt_fail),
      .chan_ref_margin_ok   (chan_ref_margin_ok),
      .chan_cat_res_vref    (chan_cat_res_vref),
      .fsw_ref_hold         (fsw_ref_hold),
      .fsw_freq_window      (fsw_freq_window),
      .fsw_seq_valid        (fsw_seq_valid),
      .fsw_seq_cmd          (fsw_seq_cmd),
      .fsw_seq_rank         (fsw_seq_rank),
      .fsw_seq_mrf          (fsw_seq_mrf),
      .fsw_seq_mrv          (fsw_seq_mrv),
      .chan_seq_accept      (chan_seq_accept),
      .chan_pullin_done     (chan_pullin_done),
      .chan_ref_quiet       (chan_ref_quiet),
      .chan_tim_idle        (chan_tim_idle),
      .chan_drained         (chan_drained),
      .chan_prea_ready      (chan_prea_ready),
      .chan_mr_ready        (chan_mr_ready),
      .chan_rank_closed     (chan_rank_closed),
      .fsw_run_sp           (fsw_run_sp),
      .fsw_tgt_sp           (fsw_tgt_sp),
      .fsw_tim_load         (fsw_tim_load),
      .fsw_traffic_en       (fsw_traffic_en),
      .fsw_init_done        (fsw_init_done),
      .fsw_init_busy        (fsw_init_busy),
      .fsw_init_seq_busy    (fsw_init_seq_busy),
      .fsw_pullin_req       (fsw_pullin_req),
      .seq_cmd_valid        (seq_cmd_valid),
      .seq_cmd              (seq_cmd),
      .seq_cmd_rank         (seq_cmd_rank),
      .seq_cmd_mrf          (seq_cmd_mrf),
      .seq_cmd_mrv          (seq_cmd_mrv),
      .fsw_reset_n          (fsw_reset_n),
      .fsw_cke              (fsw_cke),
      .phy_freq_req         (phy_freq_req),
      .phy_freq_sp          (phy_freq_sp),
      .phy_freq_ack         (phy_freq_ack),
      .phy_freq_ready       (phy_freq_ready),
      .phy_freq_ready_sp    (phy_freq_ready_sp),
      .fsw_cat_fail_valid   (fsw_cat_fail_valid),
      .fsw_cat_fail_sp      (fsw_cat_fail_sp),
      .fsw_cat_fail_chan    (fsw_cat_fail_chan),
      .fsw_cat_fail_rank    (fsw_cat_fail_rank),
      .fsw_cat_fail_retry   (fsw_cat_fail_retry),
      .cfg_dqt_en           (cfg_dqt_en),
      .cfg_drift_en         (cfg_drift_en),
      .cfg_dqt_valid        (cfg_dqt_valid),
      .cfg_dqt_stale        (cfg_dqt_stale),
      .cfg_tgt_vref_dq      (cfg_tgt_vref_dq),
      .cfg_tgt_dq_valid     (cfg_tgt_dq_valid),
      .regs_dqt_retrain     (regs_dqt_retrain),
      .chan_dqt_rank_done   (chan_dqt_rank_done),
      .chan_dqt_rank_fail   (chan_dqt_rank_fail),
      .chan_dqt_attempt_fail(chan_dqt_attempt_fail),
      .chan_dqt_fail_step   (chan_dqt_fail_step),
      .chan_dqt_fail_lane   (chan_dqt_fail_lane),
      .chan_drift_measured  (chan_drift_measured),
      .chan_drift_limit     (chan_drift_limit),
      .fsw_dqt_start        (fsw_dqt_start),
      .fsw_dqt_rank         (fsw_dqt_rank),
      .fsw_dqt_run          (fsw_dqt_run),
      .fsw_dqt_busy         (fsw_dqt_busy),
      .fsw_dq_retraining    (fsw_dq_retraining),
      .fsw_dqt_hold         (fsw_dqt_hold),
      .fsw_dqt_commit       (fsw_dqt_commit),
      .fsw_dqt_stale        (fsw_dqt_stale),
      .fsw_dqt_unusable     (fsw_dqt_unusable),
      .fsw_dqt_sp           (fsw_dqt_sp),
      .fsw_init_fail        (fsw_init_fail),
      .fsw_irq_dqt_fail     (fsw_irq_dqt_fail),
      .fsw_dqt_fail_valid   (fsw_dqt_fail_valid),
      .fsw_dqt_fail_sp      (fsw_dqt_fail_sp),
      .fsw_dqt_fail_chan    (fsw_dqt_fail_chan),
      .fsw_dqt_fail_rank    (fsw_dqt_fail_rank),
      .fsw_dqt_fail_step    (fsw_dqt_fail_step),
      .fsw_dqt_fail_lane    (fsw_dqt_fail_lane),
      .fsw_dqt_fail_retry   (fsw_dqt_fail_retry)
  );

  // ===========================================================================
  // DRAM reset, CKE and raw CA path
  // ===========================================================================

  assign phy0_reset_n = fsw_reset_n;
  assign phy1_reset_n = fsw_reset_n;
  assign phy0_cke     = fsw_cke;
  assign phy1_cke     = fsw_cke;

  // The sequencer takes tFC from the target view only, so the running set
  // point's TFC has no load.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_top = &{1'b0, cfg_tfc};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
