// =============================================================================
// pdm_apb_checker.sv : APB4 protocol of the register port
// =============================================================================

module pdm_apb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        regs_init_start,
    input logic        regs_fsw_req
);

  `include "pdm_regs.vh"

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam logic [11:0] GLOBAL_HOLE = 12'h00C;
  localparam logic [11:0] SP_END = PDM_REG_SP_BASE + 4 * PDM_REG_SP_STRIDE;
  localparam logic [11:0] CAT_END = PDM_REG_CAT_BASE + 4 * PDM_REG_CAT_STRIDE;

  logic [11:0] word_addr;
  logic        mapped;

  assign word_addr = {apb_paddr[11:2], 2'b00};

  always_comb begin
    if (word_addr <= PDM_REG_MR4_STATUS) begin
      mapped = word_addr != GLOBAL_HOLE;
    end else if (word_addr == PDM_REG_ECC_CTRL) begin
      mapped = 1'b1;
    end else if (word_addr >= PDM_REG_ECC_COUNT0 && word_addr <= PDM_REG_ECC_UE_INFO1) begin
      mapped = 1'b1;
    end else if (word_addr >= PDM_REG_FSW_CTRL && word_addr <= PDM_REG_CAT_STATUS) begin
      mapped = 1'b1;
    end else if (word_addr >= PDM_REG_SP_BASE && word_addr < SP_END) begin
      mapped = 1'b1;
    end else if (word_addr >= PDM_REG_CAT_BASE && word_addr < CAT_END) begin
      mapped = word_addr[3:2] != 2'b11;
    end else begin
      mapped = 1'b0;
    end
  end

  logic setup;
  logic access;

  assign setup  = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;

  // ===========================================================================
  // Requester side, checked as assertions
  // ===========================================================================
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({apb_psel, apb_penable}));

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel |-> !$isunknown(
      {apb_pwrite, apb_paddr, apb_pstrb}
  ));

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access && $stable(
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot}
  ));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !apb_pready |=> access && $stable(
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot}
  ));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) access && apb_pready |=> !apb_penable);

  a_read_strobes_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_pwrite |-> apb_pstrb == 4'b0000);

  // ===========================================================================
  // Completer side
  // ===========================================================================
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({apb_pready, apb_pslverr}));

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready);

  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> access && apb_pready);

  a_slverr_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && apb_pready |-> apb_pslverr == !mapped);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && !apb_pwrite |-> !$isunknown(
      apb_prdata
  ));

  a_id_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !apb_pwrite && word_addr == PDM_REG_ID |-> apb_prdata == PDM_ID_VALUE);

  a_unmapped_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !apb_pwrite && !mapped |-> apb_prdata == 32'h0);

  // ===========================================================================
  // Write-one-to-start strobes
  // ===========================================================================
  logic init_write;
  logic fsw_write;
  logic init_write_q;
  logic fsw_write_q;

  assign init_write = access && apb_pwrite && word_addr == PDM_REG_CTRL && apb_pstrb[0] &&
      apb_pwdata[PDM_CTRL_INIT_START];
  assign fsw_write = access && apb_pwrite && word_addr == PDM_REG_FSW_CTRL && apb_pstrb[0] &&
      apb_pwdata[PDM_FSW_CTRL_REQ];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_write_q <= 1'b0;
      fsw_write_q  <= 1'b0;
    end else begin
      init_write_q <= init_write;
      fsw_write_q  <= fsw_write;
    end
  end

  a_init_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_init_start == init_write_q);

  a_fsw_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_fsw_req == fsw_write_q);

  a_strobes_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !apb_pwrite && (word_addr == PDM_REG_CTRL || word_addr == PDM_REG_FSW_CTRL)
      |-> !apb_prdata[0]);

endmodule

bind pdm_regs pdm_apb_checker u_pdm_apb_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_pprot      (apb_pprot),
    .apb_prdata     (apb_prdata),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .regs_init_start(regs_init_start),
    .regs_fsw_req   (regs_fsw_req)
);
