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
    input logic        regs_fsw_req,
    input logic        regs_cat_start,
    input logic [15:0] regs_irq_status,
    input logic        fsw_init_done,
    input logic        fsw_init_busy,
    input logic        fsw_busy,
    input logic [ 3:0] port_idle,
    input logic [ 1:0] chan_idle,
    input logic [ 1:0] fsw_run_sp,
    input logic [ 3:0] port_decerr_valid,
    input logic [ 1:0] rate_change,
    input logic [ 1:0] ecc_ce_valid,
    input logic [ 3:0] ecc_ce_count,
    input logic [ 1:0] ecc_ue_valid,
    input logic        fsw_irq_done,
    input logic        fsw_irq_abort,
    input logic        fsw_irq_fatal,
    input logic        fsw_irq_refused,
    input logic        fsw_irq_cat_done,
    input logic        fsw_irq_cat_fail,
    input logic [31:0] ref_debt,
    input logic        regs_dqt_retrain,
    input logic        fsw_dqt_busy,
    input logic        fsw_dq_retraining,
    input logic        fsw_irq_dqt_fail,
    input logic [ 1:0] chan_drift_limit
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  `include "pdm_regs.vh"

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam logic [11:0] GLOBAL_HOLE = 12'h00C;
  localparam logic [11:0] ECC_HOLE = 12'h07C;
  localparam logic [11:0] SP_END = PDM_REG_SP_BASE + 4 * PDM_REG_SP_STRIDE;
  localparam logic [11:0] CAT_END = PDM_REG_CAT_BASE + 4 * PDM_REG_CAT_STRIDE;
  localparam logic [11:0] DRIFT_END = PDM_REG_DRIFT_BASE + 4 * PDM_REG_DRIFT_STRIDE;
  localparam logic [11:0] DQ_END = PDM_REG_DQ_BASE + 16 * PDM_REG_DQ_STRIDE;

  logic [11:0] word_addr;
  logic        mapped;

  assign word_addr = {apb_paddr[11:2], 2'b00};

  always_comb begin
    if (word_addr <= PDM_REG_REF_ALARM) begin
      mapped = word_addr != GLOBAL_HOLE && word_addr != ECC_HOLE;
    end else if (word_addr >= PDM_REG_SP_BASE && word_addr < SP_END) begin
      mapped = 1'b1;
    end else if (word_addr >= PDM_REG_CAT_BASE && word_addr < CAT_END) begin
      mapped = word_addr[3:2] != 2'b11;
    end else if (word_addr >= PDM_REG_DQT_CTRL && word_addr <= PDM_REG_DQT_FAIL_LOG) begin
      mapped = 1'b1;
    end else if (word_addr >= PDM_REG_DRIFT_BASE && word_addr < DRIFT_END) begin
      mapped = word_addr[3:2] != 2'b11;
    end else if (word_addr >= PDM_REG_DRIFT_STATUS0 && word_addr <= PDM_REG_DRIFT_STATUS3) begin
      mapped = 1'b1;
    end else if (word_addr >= PDM_REG_DQ_BASE && word_addr < DQ_END) begin
      mapped = 1'b1;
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
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({apb_psel, apb_penable}));

  a_payload_known :
  assert property (@(posedge clk) disable iff (!armed) apb_psel |-> !$isunknown(
      {apb_pwrite, apb_paddr, apb_pstrb}
  ));

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!armed) apb_penable |-> apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!armed) setup |=> access && $stable(
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot}
  ));

  a_access_held :
  assert property (@(posedge clk) disable iff (!armed) access && !apb_pready |=> access && $stable(
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot}
  ));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!armed) access && apb_pready |=> !apb_penable);

  a_read_strobes_low :
  assert property (@(posedge clk) disable iff (!armed)
    apb_psel && !apb_pwrite |-> apb_pstrb == 4'b0000);

  // ===========================================================================
  // Completer side
  // ===========================================================================
  a_response_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({apb_pready, apb_pslverr}));

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!armed) apb_pready);

  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (!armed) apb_pslverr |-> access && apb_pready);

  a_slverr_unmapped :
  assert property (@(posedge clk) disable iff (!armed)
    access && apb_pready |-> apb_pslverr == !mapped);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!armed) access && !apb_pwrite |-> !$isunknown(
      apb_prdata
  ));

  a_id_value :
  assert property (@(posedge clk) disable iff (!armed)
    access && !apb_pwrite && word_addr == PDM_REG_ID |-> apb_prdata == PDM_ID_VALUE);

  a_unmapped_reads_zero :
  assert property (@(posedge clk) disable iff (!armed)
    access && !apb_pwrite && !mapped |-> apb_prdata == 32'h0);

  // ===========================================================================
  // Write-one-to-start strobes
  // ===========================================================================
  logic init_write;
  logic fsw_write;
  logic init_write_q;
  logic fsw_write_q;
  logic retrain_write;
  logic retrain_write_q;

  assign init_write = access && apb_pwrite && word_addr == PDM_REG_CTRL && apb_pstrb[0] &&
      apb_pwdata[PDM_CTRL_INIT_START];
  assign fsw_write = access && apb_pwrite && word_addr == PDM_REG_FSW_CTRL && apb_pstrb[0] &&
      apb_pwdata[PDM_FSW_CTRL_REQ];
  assign retrain_write = access && apb_pwrite && word_addr == PDM_REG_DQT_CTRL && apb_pstrb[0] &&
      apb_pwdata[PDM_DQT_CTRL_RETRAIN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_write_q    <= 1'b0;
      fsw_write_q     <= 1'b0;
      retrain_write_q <= 1'b0;
    end else begin
      init_write_q    <= init_write;
      fsw_write_q     <= fsw_write;
      retrain_write_q <= retrain_write;
    end
  end

  // A second initialization is accepted only with every port and both
  // channels idle, and never while a sequence or a switch is under way. After
  // the first accepted start the written BOOT_SP must name the clocked set
  // point.
  logic init_open;
  logic init_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
    end else if (regs_init_start) begin
      init_seen_q <= 1'b1;
    end
  end

  assign init_open = !fsw_init_busy && !regs_init_start && !fsw_busy && !regs_fsw_req &&
      !regs_cat_start && !fsw_dqt_busy && !fsw_dq_retraining && !regs_dqt_retrain &&
      (!init_seen_q || (apb_pwdata[PDM_CTRL_BOOT_SP+:2] == fsw_run_sp)) &&
      (!fsw_init_done || (&port_idle && &chan_idle));

  logic init_refused;
  logic init_open_q;

  assign init_refused = init_write && !init_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_open_q <= 1'b0;
    end else begin
      init_open_q <= init_open;
    end
  end

  a_init_start_pulse :
  assert property (@(posedge clk) disable iff (!armed) regs_init_start == (init_write_q && init_open_q));

  a_fsw_req_pulse :
  assert property (@(posedge clk) disable iff (!armed) regs_fsw_req == fsw_write_q);

  a_retrain_pulse :
  assert property (@(posedge clk) disable iff (!armed) regs_dqt_retrain == retrain_write_q);

  a_strobes_read_zero :
  assert property (@(posedge clk) disable iff (!armed)
    access && !apb_pwrite && (word_addr == PDM_REG_CTRL || word_addr == PDM_REG_FSW_CTRL ||
      word_addr == PDM_REG_DQT_CTRL)
      |-> !apb_prdata[0]);

  // ===========================================================================
  // Interrupt status
  // ===========================================================================
  // The checker keeps its own copy of ECC_CE_LIMIT, REF_ALARM and the
  // corrected counts, so that each bit's event is known independently.
  localparam int IRQ_W = PDM_IRQ_W;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;

  logic [31:0] byte_mask;
  logic        write_now;
  logic [31:0] write_data;

  assign byte_mask  = {{8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};
  assign write_now  = access && apb_pwrite && mapped;
  assign write_data = apb_pwdata & byte_mask;

  logic [15:0] limit_q;
  logic [ 6:0] level_q;
  logic [15:0] ce_count_q  [2];
  logic [16:0] ce_sum      [2];
  logic [15:0] ce_base     [2];
  logic [ 1:0] limit_hit;
  logic [ 7:0] debt_q      [4];
  logic [ 3:0] near_hit;
  logic        init_done_q;

  always_comb begin
    for (int chan = 0; chan < 2; chan++) begin
      ce_base[chan] = (write_now && word_addr == PDM_REG_ECC_COUNT0 + 12'(4 * chan)) ? 16'd0 :
          ce_count_q[chan];
      ce_sum[chan] = {1'b0, ce_base[chan]} + (ecc_ce_valid[chan] ? 17'(ecc_ce_count[2*chan+:2]) : 17'd0);
      limit_hit[chan] = limit_q != 16'd0 && ce_base[chan] < limit_q && ce_sum[chan] >= {1'b0, limit_q};
    end
    for (int rank = 0; rank < 4; rank++) begin
      near_hit[rank] = level_q != 7'd0 && $signed(debt_q[rank]) < $signed({1'b0, level_q}) &&
          $signed(ref_debt[8*rank+:8]) >= $signed({1'b0, level_q});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q     <= 16'd0;
      level_q     <= 7'h34;
      init_done_q <= 1'b0;
      for (int chan = 0; chan < 2; chan++) ce_count_q[chan] <= 16'd0;
      for (int rank = 0; rank < 4; rank++) debt_q[rank] <= 8'd0;
    end else begin
      if (write_now && word_addr == PDM_REG_ECC_CE_LIMIT) begin
        limit_q <= (limit_q & ~byte_mask[15:0]) | write_data[15:0];
      end
      if (write_now && word_addr == PDM_REG_REF_ALARM && apb_pstrb[0]) begin
        level_q <= apb_pwdata[6:0];
      end
      for (int chan = 0; chan < 2; chan++) begin
        ce_count_q[chan] <= ce_sum[chan][16] ? COUNT_MAX : ce_sum[chan][15:0];
      end
      for (int rank = 0; rank < 4; rank++) debt_q[rank] <= ref_debt[8*rank+:8];
      init_done_q <= fsw_init_done;
    end
  end

  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;

  // The history checks start one cycle after a reset was seen, so that no
  // sample from before the reset takes part.
  logic             reset_seen = 1'b0;
  logic             history = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    history <= reset_seen && rst_n;
  end

  always_comb begin
    irq_event = '0;
    irq_event[PDM_IRQ_INIT_DONE] = fsw_init_done && !init_done_q;
    irq_event[PDM_IRQ_DECERR] = |port_decerr_valid;
    irq_event[PDM_IRQ_MR4] = |rate_change;
    irq_event[PDM_IRQ_ECC_CE] = |ecc_ce_valid;
    irq_event[PDM_IRQ_ECC_UE] = |ecc_ue_valid;
    irq_event[PDM_IRQ_FSW_DONE] = fsw_irq_done;
    irq_event[PDM_IRQ_FSW_ABORT] = fsw_irq_abort;
    irq_event[PDM_IRQ_FSW_FATAL] = fsw_irq_fatal;
    irq_event[PDM_IRQ_FSW_REFUSED] = fsw_irq_refused;
    irq_event[PDM_IRQ_CAT_DONE] = fsw_irq_cat_done;
    irq_event[PDM_IRQ_CAT_FAIL] = fsw_irq_cat_fail;
    irq_event[PDM_IRQ_ECC_LIMIT] = |limit_hit;
    irq_event[PDM_IRQ_REF_NEAR] = |near_hit;
    irq_event[PDM_IRQ_INIT_REFUSED] = init_refused;
    irq_event[PDM_IRQ_DRIFT] = |chan_drift_limit;
    irq_event[PDM_IRQ_DQT_FAIL] = fsw_irq_dqt_fail;
    irq_clear = (write_now && word_addr == PDM_REG_IRQ_STATUS) ? write_data[IRQ_W-1:0] : '0;
  end

  // Status, events and clears of the previous cycle
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_event_q;
  logic [IRQ_W-1:0] irq_clear_q;
  logic [IRQ_W-1:0] irq_rose;
  logic [IRQ_W-1:0] irq_fell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_event_q  <= '0;
      irq_clear_q  <= '0;
    end else begin
      irq_status_q <= regs_irq_status;
      irq_event_q  <= irq_event;
      irq_clear_q  <= irq_clear;
    end
  end

  assign irq_rose = regs_irq_status & ~irq_status_q;
  assign irq_fell = ~regs_irq_status & irq_status_q;

  a_irq_rises_on_event :
  assert property (@(posedge clk) disable iff (!armed || !history) (irq_rose & ~irq_event_q) == '0);

  a_irq_event_sets :
  assert property (@(posedge clk) disable iff (!armed || !history)
    (irq_event_q & ~regs_irq_status) == '0);

  a_irq_falls_on_clear :
  assert property (@(posedge clk) disable iff (!armed || !history) (irq_fell & ~irq_clear_q) == '0);

endmodule

bind pdm_regs pdm_apb_checker u_pdm_apb_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pwrite       (apb_pwrite),
    .apb_paddr        (apb_paddr),
    .apb_pwdata       (apb_pwdata),
    .apb_pstrb        (apb_pstrb),
    .apb_pprot        (apb_pprot),
    .apb_prdata       (apb_prdata),
    .apb_pready       (apb_pready),
    .apb_pslverr      (apb_pslverr),
    .regs_init_start  (regs_init_start),
    .regs_fsw_req     (regs_fsw_req),
    .regs_cat_start   (regs_cat_start),
    .regs_irq_status  (regs_irq_status),
    .fsw_init_done    (fsw_init_done),
    .fsw_init_busy    (fsw_init_busy),
    .fsw_busy         (fsw_busy),
    .port_idle        (port_idle),
    .chan_idle        (chan_idle),
    .fsw_run_sp       (fsw_run_sp),
    .port_decerr_valid(port_decerr_valid),
    .rate_change      (rate_change),
    .ecc_ce_valid     (ecc_ce_valid),
    .ecc_ce_count     (ecc_ce_count),
    .ecc_ue_valid     (ecc_ue_valid),
    .fsw_irq_done     (fsw_irq_done),
    .fsw_irq_abort    (fsw_irq_abort),
    .fsw_irq_fatal    (fsw_irq_fatal),
    .fsw_irq_refused  (fsw_irq_refused),
    .fsw_irq_cat_done (fsw_irq_cat_done),
    .fsw_irq_cat_fail (fsw_irq_cat_fail),
    .ref_debt         (ref_debt),
    .regs_dqt_retrain (regs_dqt_retrain),
    .fsw_dqt_busy     (fsw_dqt_busy),
    .fsw_dq_retraining(fsw_dq_retraining),
    .fsw_irq_dqt_fail (fsw_irq_dqt_fail),
    .chan_drift_limit (chan_drift_limit)
);
