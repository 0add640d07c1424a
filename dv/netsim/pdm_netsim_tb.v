// =============================================================================
// pdm_netsim_tb.v : reset of the synthesized pdm_top from X
// =============================================================================

`timescale 1ns / 1ps

module pdm_netsim_tb;

  localparam integer ID_W = 6;
  localparam real CLK_PERIOD_NS = 2.5;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 16;

  // ---------------------------------------------------------------------------
  // Ports of the netlist
  // ---------------------------------------------------------------------------
  reg            clk;
  reg            rst_n;
  wire           irq;
  reg  [ID_W-1:0] s0_axi_awid;
  reg  [31:0]    s0_axi_awaddr;
  reg  [7:0]     s0_axi_awlen;
  reg  [2:0]     s0_axi_awsize;
  reg  [1:0]     s0_axi_awburst;
  reg            s0_axi_awlock;
  reg  [3:0]     s0_axi_awcache;
  reg  [2:0]     s0_axi_awprot;
  reg  [3:0]     s0_axi_awqos;
  reg            s0_axi_awvalid;
  wire           s0_axi_awready;
  reg  [127:0]   s0_axi_wdata;
  reg  [15:0]    s0_axi_wstrb;
  reg            s0_axi_wlast;
  reg            s0_axi_wvalid;
  wire           s0_axi_wready;
  wire [ID_W-1:0] s0_axi_bid;
  wire [1:0]     s0_axi_bresp;
  wire           s0_axi_bvalid;
  reg            s0_axi_bready;
  reg  [ID_W-1:0] s0_axi_arid;
  reg  [31:0]    s0_axi_araddr;
  reg  [7:0]     s0_axi_arlen;
  reg  [2:0]     s0_axi_arsize;
  reg  [1:0]     s0_axi_arburst;
  reg            s0_axi_arlock;
  reg  [3:0]     s0_axi_arcache;
  reg  [2:0]     s0_axi_arprot;
  reg  [3:0]     s0_axi_arqos;
  reg            s0_axi_arvalid;
  wire           s0_axi_arready;
  wire [ID_W-1:0] s0_axi_rid;
  wire [127:0]   s0_axi_rdata;
  wire [1:0]     s0_axi_rresp;
  wire           s0_axi_rlast;
  wire           s0_axi_rvalid;
  reg            s0_axi_rready;
  reg  [ID_W-1:0] s1_axi_awid;
  reg  [31:0]    s1_axi_awaddr;
  reg  [7:0]     s1_axi_awlen;
  reg  [2:0]     s1_axi_awsize;
  reg  [1:0]     s1_axi_awburst;
  reg            s1_axi_awlock;
  reg  [3:0]     s1_axi_awcache;
  reg  [2:0]     s1_axi_awprot;
  reg  [3:0]     s1_axi_awqos;
  reg            s1_axi_awvalid;
  wire           s1_axi_awready;
  reg  [127:0]   s1_axi_wdata;
  reg  [15:0]    s1_axi_wstrb;
  reg            s1_axi_wlast;
  reg            s1_axi_wvalid;
  wire           s1_axi_wready;
  wire [ID_W-1:0] s1_axi_bid;
  wire [1:0]     s1_axi_bresp;
  wire           s1_axi_bvalid;
  reg            s1_axi_bready;
  reg  [ID_W-1:0] s1_axi_arid;
  reg  [31:0]    s1_axi_araddr;
  reg  [7:0]     s1_axi_arlen;
  reg  [2:0]     s1_axi_arsize;
  reg  [1:0]     s1_axi_arburst;
  reg            s1_axi_arlock;
  reg  [3:0]     s1_axi_arcache;
  reg  [2:0]     s1_axi_arprot;
  reg  [3:0]     s1_axi_arqos;
  reg            s1_axi_arvalid;
  wire           s1_axi_arready;
  wire [ID_W-1:0] s1_axi_rid;
  wire [127:0]   s1_axi_rdata;
  wire [1:0]     s1_axi_rresp;
  wire           s1_axi_rlast;
  wire           s1_axi_rvalid;
  reg            s1_axi_rready;
  reg  [ID_W-1:0] s2_axi_awid;
  reg  [31:0]    s2_axi_awaddr;
  reg  [7:0]     s2_axi_awlen;
  reg  [2:0]     s2_axi_awsize;
  reg  [1:0]     s2_axi_awburst;
  reg            s2_axi_awlock;
  reg  [3:0]     s2_axi_awcache;
  reg  [2:0]     s2_axi_awprot;
  reg  [3:0]     s2_axi_awqos;
  reg            s2_axi_awvalid;
  wire           s2_axi_awready;
  reg  [127:0]   s2_axi_wdata;
  reg  [15:0]    s2_axi_wstrb;
  reg            s2_axi_wlast;
  reg            s2_axi_wvalid;
  wire           s2_axi_wready;
  wire [ID_W-1:0] s2_axi_bid;
  wire [1:0]     s2_axi_bresp;
  wire           s2_axi_bvalid;
  reg            s2_axi_bready;
  reg  [ID_W-1:0] s2_axi_arid;
  reg  [31:0]    s2_axi_araddr;
  reg  [7:0]     s2_axi_arlen;
  reg  [2:0]     s2_axi_arsize;
  reg  [1:0]     s2_axi_arburst;
  reg            s2_axi_arlock;
  reg  [3:0]     s2_axi_arcache;
  reg  [2:0]     s2_axi_arprot;
  reg  [3:0]     s2_axi_arqos;
  reg            s2_axi_arvalid;
  wire           s2_axi_arready;
  wire [ID_W-1:0] s2_axi_rid;
  wire [127:0]   s2_axi_rdata;
  wire [1:0]     s2_axi_rresp;
  wire           s2_axi_rlast;
  wire           s2_axi_rvalid;
  reg            s2_axi_rready;
  reg  [ID_W-1:0] s3_axi_awid;
  reg  [31:0]    s3_axi_awaddr;
  reg  [7:0]     s3_axi_awlen;
  reg  [2:0]     s3_axi_awsize;
  reg  [1:0]     s3_axi_awburst;
  reg            s3_axi_awlock;
  reg  [3:0]     s3_axi_awcache;
  reg  [2:0]     s3_axi_awprot;
  reg  [3:0]     s3_axi_awqos;
  reg            s3_axi_awvalid;
  wire           s3_axi_awready;
  reg  [127:0]   s3_axi_wdata;
  reg  [15:0]    s3_axi_wstrb;
  reg            s3_axi_wlast;
  reg            s3_axi_wvalid;
  wire           s3_axi_wready;
  wire [ID_W-1:0] s3_axi_bid;
  wire [1:0]     s3_axi_bresp;
  wire           s3_axi_bvalid;
  reg            s3_axi_bready;
  reg  [ID_W-1:0] s3_axi_arid;
  reg  [31:0]    s3_axi_araddr;
  reg  [7:0]     s3_axi_arlen;
  reg  [2:0]     s3_axi_arsize;
  reg  [1:0]     s3_axi_arburst;
  reg            s3_axi_arlock;
  reg  [3:0]     s3_axi_arcache;
  reg  [2:0]     s3_axi_arprot;
  reg  [3:0]     s3_axi_arqos;
  reg            s3_axi_arvalid;
  wire           s3_axi_arready;
  wire [ID_W-1:0] s3_axi_rid;
  wire [127:0]   s3_axi_rdata;
  wire [1:0]     s3_axi_rresp;
  wire           s3_axi_rlast;
  wire           s3_axi_rvalid;
  reg            s3_axi_rready;
  reg            apb_psel;
  reg            apb_penable;
  reg            apb_pwrite;
  reg  [11:0]    apb_paddr;
  reg  [31:0]    apb_pwdata;
  reg  [3:0]     apb_pstrb;
  reg  [2:0]     apb_pprot;
  wire [31:0]    apb_prdata;
  wire           apb_pready;
  wire           apb_pslverr;
  wire           phy0_cmd_valid;
  wire [3:0]     phy0_cmd;
  wire           phy0_cmd_rank;
  wire [2:0]     phy0_cmd_bank;
  wire [15:0]    phy0_cmd_row;
  wire [4:0]     phy0_cmd_col;
  wire [3:0]     phy0_cmd_mrf;
  wire [7:0]     phy0_cmd_mrv;
  wire           phy0_wr_valid;
  wire [127:0]   phy0_wr_data;
  reg            phy0_rd_valid;
  reg  [127:0]   phy0_rd_data;
  reg            phy0_mrr_valid;
  reg  [7:0]     phy0_mrr_value;
  wire           phy0_ca_valid;
  wire           phy0_ca_rank;
  wire [5:0]     phy0_ca_pattern;
  wire [6:0]     phy0_ca_vref;
  reg            phy0_ca_sample_valid;
  reg  [5:0]     phy0_ca_sample;
  wire [5:0]     phy0_ca_delay0;
  wire [5:0]     phy0_ca_delay1;
  wire [23:0]    phy0_lane_wl_delay;
  wire [23:0]    phy0_lane_wr_delay;
  wire [23:0]    phy0_lane_rd_delay;
  wire [27:0]    phy0_lane_rd_vref;
  wire           phy0_wl_pulse;
  reg            phy0_wl_valid;
  reg  [1:0]     phy0_wl_level;
  wire           phy0_reset_n;
  wire [1:0]     phy0_cke;
  wire           phy1_cmd_valid;
  wire [3:0]     phy1_cmd;
  wire           phy1_cmd_rank;
  wire [2:0]     phy1_cmd_bank;
  wire [15:0]    phy1_cmd_row;
  wire [4:0]     phy1_cmd_col;
  wire [3:0]     phy1_cmd_mrf;
  wire [7:0]     phy1_cmd_mrv;
  wire           phy1_wr_valid;
  wire [127:0]   phy1_wr_data;
  reg            phy1_rd_valid;
  reg  [127:0]   phy1_rd_data;
  reg            phy1_mrr_valid;
  reg  [7:0]     phy1_mrr_value;
  wire           phy1_ca_valid;
  wire           phy1_ca_rank;
  wire [5:0]     phy1_ca_pattern;
  wire [6:0]     phy1_ca_vref;
  reg            phy1_ca_sample_valid;
  reg  [5:0]     phy1_ca_sample;
  wire [5:0]     phy1_ca_delay0;
  wire [5:0]     phy1_ca_delay1;
  wire [23:0]    phy1_lane_wl_delay;
  wire [23:0]    phy1_lane_wr_delay;
  wire [23:0]    phy1_lane_rd_delay;
  wire [27:0]    phy1_lane_rd_vref;
  wire           phy1_wl_pulse;
  reg            phy1_wl_valid;
  reg  [1:0]     phy1_wl_level;
  wire           phy1_reset_n;
  wire [1:0]     phy1_cke;
  wire           phy_freq_req;
  wire [1:0]     phy_freq_sp;
  reg            phy_freq_ack;
  reg            phy_freq_ready;
  reg  [1:0]     phy_freq_ready_sp;

  pdm_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .irq                 (irq),
      .s0_axi_awid         (s0_axi_awid),
      .s0_axi_awaddr       (s0_axi_awaddr),
      .s0_axi_awlen        (s0_axi_awlen),
      .s0_axi_awsize       (s0_axi_awsize),
      .s0_axi_awburst      (s0_axi_awburst),
      .s0_axi_awlock       (s0_axi_awlock),
      .s0_axi_awcache      (s0_axi_awcache),
      .s0_axi_awprot       (s0_axi_awprot),
      .s0_axi_awqos        (s0_axi_awqos),
      .s0_axi_awvalid      (s0_axi_awvalid),
      .s0_axi_awready      (s0_axi_awready),
      .s0_axi_wdata        (s0_axi_wdata),
      .s0_axi_wstrb        (s0_axi_wstrb),
      .s0_axi_wlast        (s0_axi_wlast),
      .s0_axi_wvalid       (s0_axi_wvalid),
      .s0_axi_wready       (s0_axi_wready),
      .s0_axi_bid          (s0_axi_bid),
      .s0_axi_bresp        (s0_axi_bresp),
      .s0_axi_bvalid       (s0_axi_bvalid),
      .s0_axi_bready       (s0_axi_bready),
      .s0_axi_arid         (s0_axi_arid),
      .s0_axi_araddr       (s0_axi_araddr),
      .s0_axi_arlen        (s0_axi_arlen),
      .s0_axi_arsize       (s0_axi_arsize),
      .s0_axi_arburst      (s0_axi_arburst),
      .s0_axi_arlock       (s0_axi_arlock),
      .s0_axi_arcache      (s0_axi_arcache),
      .s0_axi_arprot       (s0_axi_arprot),
      .s0_axi_arqos        (s0_axi_arqos),
      .s0_axi_arvalid      (s0_axi_arvalid),
      .s0_axi_arready      (s0_axi_arready),
      .s0_axi_rid          (s0_axi_rid),
      .s0_axi_rdata        (s0_axi_rdata),
      .s0_axi_rresp        (s0_axi_rresp),
      .s0_axi_rlast        (s0_axi_rlast),
      .s0_axi_rvalid       (s0_axi_rvalid),
      .s0_axi_rready       (s0_axi_rready),
      .s1_axi_awid         (s1_axi_awid),
      .s1_axi_awaddr       (s1_axi_awaddr),
      .s1_axi_awlen        (s1_axi_awlen),
      .s1_axi_awsize       (s1_axi_awsize),
      .s1_axi_awburst      (s1_axi_awburst),
      .s1_axi_awlock       (s1_axi_awlock),
      .s1_axi_awcache      (s1_axi_awcache),
      .s1_axi_awprot       (s1_axi_awprot),
      .s1_axi_awqos        (s1_axi_awqos),
      .s1_axi_awvalid      (s1_axi_awvalid),
      .s1_axi_awready      (s1_axi_awready),
      .s1_axi_wdata        (s1_axi_wdata),
      .s1_axi_wstrb        (s1_axi_wstrb),
      .s1_axi_wlast        (s1_axi_wlast),
      .s1_axi_wvalid       (s1_axi_wvalid),
      .s1_axi_wready       (s1_axi_wready),
      .s1_axi_bid          (s1_axi_bid),
      .s1_axi_bresp        (s1_axi_bresp),
      .s1_axi_bvalid       (s1_axi_bvalid),
      .s1_axi_bready       (s1_axi_bready),
      .s1_axi_arid         (s1_axi_arid),
      .s1_axi_araddr       (s1_axi_araddr),
      .s1_axi_arlen        (s1_axi_arlen),
      .s1_axi_arsize       (s1_axi_arsize),
      .s1_axi_arburst      (s1_axi_arburst),
      .s1_axi_arlock       (s1_axi_arlock),
      .s1_axi_arcache      (s1_axi_arcache),
      .s1_axi_arprot       (s1_axi_arprot),
      .s1_axi_arqos        (s1_axi_arqos),
      .s1_axi_arvalid      (s1_axi_arvalid),
      .s1_axi_arready      (s1_axi_arready),
      .s1_axi_rid          (s1_axi_rid),
      .s1_axi_rdata        (s1_axi_rdata),
      .s1_axi_rresp        (s1_axi_rresp),
      .s1_axi_rlast        (s1_axi_rlast),
      .s1_axi_rvalid       (s1_axi_rvalid),
      .s1_axi_rready       (s1_axi_rready),
      .s2_axi_awid         (s2_axi_awid),
      .s2_axi_awaddr       (s2_axi_awaddr),
      .s2_axi_awlen        (s2_axi_awlen),
      .s2_axi_awsize       (s2_axi_awsize),
      .s2_axi_awburst      (s2_axi_awburst),
      .s2_axi_awlock       (s2_axi_awlock),
      .s2_axi_awcache      (s2_axi_awcache),
      .s2_axi_awprot       (s2_axi_awprot),
      .s2_axi_awqos        (s2_axi_awqos),
      .s2_axi_awvalid      (s2_axi_awvalid),
      .s2_axi_awready      (s2_axi_awready),
      .s2_axi_wdata        (s2_axi_wdata),
      .s2_axi_wstrb        (s2_axi_wstrb),
      .s2_axi_wlast        (s2_axi_wlast),
      .s2_axi_wvalid       (s2_axi_wvalid),
      .s2_axi_wready       (s2_axi_wready),
      .s2_axi_bid          (s2_axi_bid),
      .s2_axi_bresp        (s2_axi_bresp),
      .s2_axi_bvalid       (s2_axi_bvalid),
      .s2_axi_bready       (s2_axi_bready),
      .s2_axi_arid         (s2_axi_arid),
      .s2_axi_araddr       (s2_axi_araddr),
      .s2_axi_arlen        (s2_axi_arlen),
      .s2_axi_arsize       (s2_axi_arsize),
      .s2_axi_arburst      (s2_axi_arburst),
      .s2_axi_arlock       (s2_axi_arlock),
      .s2_axi_arcache      (s2_axi_arcache),
      .s2_axi_arprot       (s2_axi_arprot),
      .s2_axi_arqos        (s2_axi_arqos),
      .s2_axi_arvalid      (s2_axi_arvalid),
      .s2_axi_arready      (s2_axi_arready),
      .s2_axi_rid          (s2_axi_rid),
      .s2_axi_rdata        (s2_axi_rdata),
      .s2_axi_rresp        (s2_axi_rresp),
      .s2_axi_rlast        (s2_axi_rlast),
      .s2_axi_rvalid       (s2_axi_rvalid),
      .s2_axi_rready       (s2_axi_rready),
      .s3_axi_awid         (s3_axi_awid),
      .s3_axi_awaddr       (s3_axi_awaddr),
      .s3_axi_awlen        (s3_axi_awlen),
      .s3_axi_awsize       (s3_axi_awsize),
      .s3_axi_awburst      (s3_axi_awburst),
      .s3_axi_awlock       (s3_axi_awlock),
      .s3_axi_awcache      (s3_axi_awcache),
      .s3_axi_awprot       (s3_axi_awprot),
      .s3_axi_awqos        (s3_axi_awqos),
      .s3_axi_awvalid      (s3_axi_awvalid),
      .s3_axi_awready      (s3_axi_awready),
      .s3_axi_wdata        (s3_axi_wdata),
      .s3_axi_wstrb        (s3_axi_wstrb),
      .s3_axi_wlast        (s3_axi_wlast),
      .s3_axi_wvalid       (s3_axi_wvalid),
      .s3_axi_wready       (s3_axi_wready),
      .s3_axi_bid          (s3_axi_bid),
      .s3_axi_bresp        (s3_axi_bresp),
      .s3_axi_bvalid       (s3_axi_bvalid),
      .s3_axi_bready       (s3_axi_bready),
      .s3_axi_arid         (s3_axi_arid),
      .s3_axi_araddr       (s3_axi_araddr),
      .s3_axi_arlen        (s3_axi_arlen),
      .s3_axi_arsize       (s3_axi_arsize),
      .s3_axi_arburst      (s3_axi_arburst),
      .s3_axi_arlock       (s3_axi_arlock),
      .s3_axi_arcache      (s3_axi_arcache),
      .s3_axi_arprot       (s3_axi_arprot),
      .s3_axi_arqos        (s3_axi_arqos),
      .s3_axi_arvalid      (s3_axi_arvalid),
      .s3_axi_arready      (s3_axi_arready),
      .s3_axi_rid          (s3_axi_rid),
      .s3_axi_rdata        (s3_axi_rdata),
      .s3_axi_rresp        (s3_axi_rresp),
      .s3_axi_rlast        (s3_axi_rlast),
      .s3_axi_rvalid       (s3_axi_rvalid),
      .s3_axi_rready       (s3_axi_rready),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .phy0_cmd_valid      (phy0_cmd_valid),
      .phy0_cmd            (phy0_cmd),
      .phy0_cmd_rank       (phy0_cmd_rank),
      .phy0_cmd_bank       (phy0_cmd_bank),
      .phy0_cmd_row        (phy0_cmd_row),
      .phy0_cmd_col        (phy0_cmd_col),
      .phy0_cmd_mrf        (phy0_cmd_mrf),
      .phy0_cmd_mrv        (phy0_cmd_mrv),
      .phy0_wr_valid       (phy0_wr_valid),
      .phy0_wr_data        (phy0_wr_data),
      .phy0_rd_valid       (phy0_rd_valid),
      .phy0_rd_data        (phy0_rd_data),
      .phy0_mrr_valid      (phy0_mrr_valid),
      .phy0_mrr_value      (phy0_mrr_value),
      .phy0_ca_valid       (phy0_ca_valid),
      .phy0_ca_rank        (phy0_ca_rank),
      .phy0_ca_pattern     (phy0_ca_pattern),
      .phy0_ca_vref        (phy0_ca_vref),
      .phy0_ca_sample_valid(phy0_ca_sample_valid),
      .phy0_ca_sample      (phy0_ca_sample),
      .phy0_ca_delay0      (phy0_ca_delay0),
      .phy0_ca_delay1      (phy0_ca_delay1),
      .phy0_lane_wl_delay  (phy0_lane_wl_delay),
      .phy0_lane_wr_delay  (phy0_lane_wr_delay),
      .phy0_lane_rd_delay  (phy0_lane_rd_delay),
      .phy0_lane_rd_vref   (phy0_lane_rd_vref),
      .phy0_wl_pulse       (phy0_wl_pulse),
      .phy0_wl_valid       (phy0_wl_valid),
      .phy0_wl_level       (phy0_wl_level),
      .phy0_reset_n        (phy0_reset_n),
      .phy0_cke            (phy0_cke),
      .phy1_cmd_valid      (phy1_cmd_valid),
      .phy1_cmd            (phy1_cmd),
      .phy1_cmd_rank       (phy1_cmd_rank),
      .phy1_cmd_bank       (phy1_cmd_bank),
      .phy1_cmd_row        (phy1_cmd_row),
      .phy1_cmd_col        (phy1_cmd_col),
      .phy1_cmd_mrf        (phy1_cmd_mrf),
      .phy1_cmd_mrv        (phy1_cmd_mrv),
      .phy1_wr_valid       (phy1_wr_valid),
      .phy1_wr_data        (phy1_wr_data),
      .phy1_rd_valid       (phy1_rd_valid),
      .phy1_rd_data        (phy1_rd_data),
      .phy1_mrr_valid      (phy1_mrr_valid),
      .phy1_mrr_value      (phy1_mrr_value),
      .phy1_ca_valid       (phy1_ca_valid),
      .phy1_ca_rank        (phy1_ca_rank),
      .phy1_ca_pattern     (phy1_ca_pattern),
      .phy1_ca_vref        (phy1_ca_vref),
      .phy1_ca_sample_valid(phy1_ca_sample_valid),
      .phy1_ca_sample      (phy1_ca_sample),
      .phy1_ca_delay0      (phy1_ca_delay0),
      .phy1_ca_delay1      (phy1_ca_delay1),
      .phy1_lane_wl_delay  (phy1_lane_wl_delay),
      .phy1_lane_wr_delay  (phy1_lane_wr_delay),
      .phy1_lane_rd_delay  (phy1_lane_rd_delay),
      .phy1_lane_rd_vref   (phy1_lane_rd_vref),
      .phy1_wl_pulse       (phy1_wl_pulse),
      .phy1_wl_valid       (phy1_wl_valid),
      .phy1_wl_level       (phy1_wl_level),
      .phy1_reset_n        (phy1_reset_n),
      .phy1_cke            (phy1_cke),
      .phy_freq_req        (phy_freq_req),
      .phy_freq_sp         (phy_freq_sp),
      .phy_freq_ack        (phy_freq_ack),
      .phy_freq_ready      (phy_freq_ready),
      .phy_freq_ready_sp   (phy_freq_ready_sp)
  );

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Known inputs from time zero
  // ---------------------------------------------------------------------------
  // The PHY reports the boot set point ready, as the top-level testbench does.
  initial begin
    rst_n = 1'b0;
    s0_axi_awid          = 0;
    s0_axi_awaddr        = 0;
    s0_axi_awlen         = 0;
    s0_axi_awsize        = 0;
    s0_axi_awburst       = 0;
    s0_axi_awlock        = 0;
    s0_axi_awcache       = 0;
    s0_axi_awprot        = 0;
    s0_axi_awqos         = 0;
    s0_axi_awvalid       = 0;
    s0_axi_wdata         = 0;
    s0_axi_wstrb         = 0;
    s0_axi_wlast         = 0;
    s0_axi_wvalid        = 0;
    s0_axi_bready        = 0;
    s0_axi_arid          = 0;
    s0_axi_araddr        = 0;
    s0_axi_arlen         = 0;
    s0_axi_arsize        = 0;
    s0_axi_arburst       = 0;
    s0_axi_arlock        = 0;
    s0_axi_arcache       = 0;
    s0_axi_arprot        = 0;
    s0_axi_arqos         = 0;
    s0_axi_arvalid       = 0;
    s0_axi_rready        = 0;
    s1_axi_awid          = 0;
    s1_axi_awaddr        = 0;
    s1_axi_awlen         = 0;
    s1_axi_awsize        = 0;
    s1_axi_awburst       = 0;
    s1_axi_awlock        = 0;
    s1_axi_awcache       = 0;
    s1_axi_awprot        = 0;
    s1_axi_awqos         = 0;
    s1_axi_awvalid       = 0;
    s1_axi_wdata         = 0;
    s1_axi_wstrb         = 0;
    s1_axi_wlast         = 0;
    s1_axi_wvalid        = 0;
    s1_axi_bready        = 0;
    s1_axi_arid          = 0;
    s1_axi_araddr        = 0;
    s1_axi_arlen         = 0;
    s1_axi_arsize        = 0;
    s1_axi_arburst       = 0;
    s1_axi_arlock        = 0;
    s1_axi_arcache       = 0;
    s1_axi_arprot        = 0;
    s1_axi_arqos         = 0;
    s1_axi_arvalid       = 0;
    s1_axi_rready        = 0;
    s2_axi_awid          = 0;
    s2_axi_awaddr        = 0;
    s2_axi_awlen         = 0;
    s2_axi_awsize        = 0;
    s2_axi_awburst       = 0;
    s2_axi_awlock        = 0;
    s2_axi_awcache       = 0;
    s2_axi_awprot        = 0;
    s2_axi_awqos         = 0;
    s2_axi_awvalid       = 0;
    s2_axi_wdata         = 0;
    s2_axi_wstrb         = 0;
    s2_axi_wlast         = 0;
    s2_axi_wvalid        = 0;
    s2_axi_bready        = 0;
    s2_axi_arid          = 0;
    s2_axi_araddr        = 0;
    s2_axi_arlen         = 0;
    s2_axi_arsize        = 0;
    s2_axi_arburst       = 0;
    s2_axi_arlock        = 0;
    s2_axi_arcache       = 0;
    s2_axi_arprot        = 0;
    s2_axi_arqos         = 0;
    s2_axi_arvalid       = 0;
    s2_axi_rready        = 0;
    s3_axi_awid          = 0;
    s3_axi_awaddr        = 0;
    s3_axi_awlen         = 0;
    s3_axi_awsize        = 0;
    s3_axi_awburst       = 0;
    s3_axi_awlock        = 0;
    s3_axi_awcache       = 0;
    s3_axi_awprot        = 0;
    s3_axi_awqos         = 0;
    s3_axi_awvalid       = 0;
    s3_axi_wdata         = 0;
    s3_axi_wstrb         = 0;
    s3_axi_wlast         = 0;
    s3_axi_wvalid        = 0;
    s3_axi_bready        = 0;
    s3_axi_arid          = 0;
    s3_axi_araddr        = 0;
    s3_axi_arlen         = 0;
    s3_axi_arsize        = 0;
    s3_axi_arburst       = 0;
    s3_axi_arlock        = 0;
    s3_axi_arcache       = 0;
    s3_axi_arprot        = 0;
    s3_axi_arqos         = 0;
    s3_axi_arvalid       = 0;
    s3_axi_rready        = 0;
    apb_psel             = 0;
    apb_penable          = 0;
    apb_pwrite           = 0;
    apb_paddr            = 0;
    apb_pwdata           = 0;
    apb_pstrb            = 0;
    apb_pprot            = 0;
    phy0_rd_valid        = 0;
    phy0_rd_data         = 0;
    phy0_mrr_valid       = 0;
    phy0_mrr_value       = 0;
    phy0_ca_sample_valid = 0;
    phy0_ca_sample       = 0;
    phy0_wl_valid        = 0;
    phy0_wl_level        = 0;
    phy1_rd_valid        = 0;
    phy1_rd_data         = 0;
    phy1_mrr_valid       = 0;
    phy1_mrr_value       = 0;
    phy1_ca_sample_valid = 0;
    phy1_ca_sample       = 0;
    phy1_wl_valid        = 0;
    phy1_wl_level        = 0;
    phy_freq_ack         = 0;
    phy_freq_ready       = 1'b1;
    phy_freq_ready_sp    = 0;
  end

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  integer unknown_count;
  integer cycle;

  task check_known;
    input [8*24-1:0] name;
    input [15:0] value;
    begin
      if ((^value) === 1'bx) begin
        unknown_count = unknown_count + 1;
        $display("netsim: cycle %0d %0s = %b unknown", cycle, name, value);
      end else if (cycle == CHECK_CYCLES) begin
        $display("netsim: %0s = %b", name, value);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and checks
  // ---------------------------------------------------------------------------
  // Every control output is checked on each falling edge after the release,
  // and the values of the last cycle are printed.
  initial begin
    unknown_count = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("irq",            {8'd0, irq});
      check_known("s0_axi_awready", {8'd0, s0_axi_awready});
      check_known("s0_axi_wready",  {8'd0, s0_axi_wready});
      check_known("s0_axi_bvalid",  {8'd0, s0_axi_bvalid});
      check_known("s0_axi_arready", {8'd0, s0_axi_arready});
      check_known("s0_axi_rvalid",  {8'd0, s0_axi_rvalid});
      check_known("s1_axi_awready", {8'd0, s1_axi_awready});
      check_known("s1_axi_wready",  {8'd0, s1_axi_wready});
      check_known("s1_axi_bvalid",  {8'd0, s1_axi_bvalid});
      check_known("s1_axi_arready", {8'd0, s1_axi_arready});
      check_known("s1_axi_rvalid",  {8'd0, s1_axi_rvalid});
      check_known("s2_axi_awready", {8'd0, s2_axi_awready});
      check_known("s2_axi_wready",  {8'd0, s2_axi_wready});
      check_known("s2_axi_bvalid",  {8'd0, s2_axi_bvalid});
      check_known("s2_axi_arready", {8'd0, s2_axi_arready});
      check_known("s2_axi_rvalid",  {8'd0, s2_axi_rvalid});
      check_known("s3_axi_awready", {8'd0, s3_axi_awready});
      check_known("s3_axi_wready",  {8'd0, s3_axi_wready});
      check_known("s3_axi_bvalid",  {8'd0, s3_axi_bvalid});
      check_known("s3_axi_arready", {8'd0, s3_axi_arready});
      check_known("s3_axi_rvalid",  {8'd0, s3_axi_rvalid});
      check_known("apb_pready",     {8'd0, apb_pready});
      check_known("apb_pslverr",    {8'd0, apb_pslverr});
      check_known("phy0_cmd_valid", {8'd0, phy0_cmd_valid});
      check_known("phy0_cmd",       {8'd0, phy0_cmd});
      check_known("phy0_wr_valid",  {8'd0, phy0_wr_valid});
      check_known("phy0_ca_valid",  {8'd0, phy0_ca_valid});
      check_known("phy0_cke",       {8'd0, phy0_cke});
      check_known("phy0_reset_n",   {8'd0, phy0_reset_n});
      check_known("phy1_cmd_valid", {8'd0, phy1_cmd_valid});
      check_known("phy1_cmd",       {8'd0, phy1_cmd});
      check_known("phy1_wr_valid",  {8'd0, phy1_wr_valid});
      check_known("phy1_ca_valid",  {8'd0, phy1_ca_valid});
      check_known("phy1_cke",       {8'd0, phy1_cke});
      check_known("phy1_reset_n",   {8'd0, phy1_reset_n});
      check_known("phy_freq_req",   {8'd0, phy_freq_req});
      check_known("phy_freq_sp",    {8'd0, phy_freq_sp});
    end
    if (unknown_count == 0) begin
      $display("netsim: PASS, every control output known for %0d cycles after reset",
               CHECK_CYCLES);
    end else begin
      $display("netsim: FAIL, %0d unknown control output samples", unknown_count);
    end
    $finish;
  end

endmodule
