// =============================================================================
// pdm_regs_log.v : error, scrub, training and refresh logs
// =============================================================================

module pdm_regs_log (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  1:0] regs_ecc_clear,
    input  wire [  1:0] regs_scrub_clear,
    input  wire         regs_debt_clear,
    input  wire [ 15:0] cfg_ecc_limit,
    input  wire [  6:0] cfg_ref_level,
    input  wire [  3:0] port_decerr_valid,
    input  wire [127:0] port_decerr_addr,
    input  wire [  3:0] port_decerr_write,
    input  wire [  1:0] ecc_ce_valid,
    input  wire [  3:0] ecc_ce_count,
    input  wire [ 49:0] ecc_ce_addr,
    input  wire [ 15:0] ecc_ce_synd,
    input  wire [  5:0] ecc_ce_word,
    input  wire [  1:0] ecc_ce_rmw,
    input  wire [  1:0] ecc_ce_scrub,
    input  wire [  1:0] ecc_ue_valid,
    input  wire [  3:0] ecc_ue_count,
    input  wire [ 49:0] ecc_ue_addr,
    input  wire [ 15:0] ecc_ue_synd,
    input  wire [  5:0] ecc_ue_word,
    input  wire [  1:0] ecc_ue_rmw,
    input  wire [  1:0] ecc_ue_scrub,
    input  wire [  1:0] ecc_poison_valid,
    input  wire [  3:0] ecc_poison_count,
    input  wire [  1:0] scrub_done_valid,
    input  wire [  1:0] scrub_done_fixed,
    input  wire [  1:0] scrub_done_uncorr,
    input  wire [  1:0] scrub_pass_done,
    input  wire         fsw_cat_fail_valid,
    input  wire [  1:0] fsw_cat_fail_sp,
    input  wire [  1:0] fsw_cat_fail_chan,
    input  wire         fsw_cat_fail_rank,
    input  wire         fsw_cat_fail_retry,
    input  wire         fsw_irq_abort,
    input  wire         fsw_irq_fatal,
    input  wire [  2:0] fsw_abort_step,
    input  wire [  1:0] fsw_abort_cause,
    input  wire [  1:0] fsw_last_target,
    input  wire [  1:0] fsw_fatal_step,
    input  wire [  1:0] fsw_run_sp,
    input  wire [ 31:0] ref_debt,
    output wire [ 31:0] log_decerr_addr,
    output wire [ 31:0] log_decerr_info,
    output wire [ 63:0] log_ecc_count,
    output wire [ 63:0] log_ce_addr,
    output wire [ 63:0] log_ce_info,
    output wire [ 63:0] log_ue_addr,
    output wire [ 63:0] log_ue_info,
    output wire [ 63:0] log_first_addr,
    output wire [ 63:0] log_first_info,
    output wire [ 31:0] log_ecc_poison,
    output wire [ 31:0] log_scrub_passes,
    output wire [ 63:0] log_scrub_count,
    output wire [ 31:0] log_cat_fail,
    output wire [ 31:0] log_fsw_abort,
    output wire [ 31:0] log_fsw_fatal,
    output wire [ 31:0] log_debt_max,
    output wire         log_ecc_limit,
    output wire         log_ref_near
);

  // The shared includes declare every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = 16;
  localparam integer NUM_W = 2;
  localparam integer INFO_W = PDM_ECC_INFO_SCRUB + 1;
  localparam integer FIRST_INFO_W = PDM_ECC_INFO_VALID + 1;
  localparam integer DEBT_W = PDM_REF_DEBT_W;
  localparam integer NUM_DEBTS = PDM_NUM_CHANNELS * PDM_NUM_RANKS;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  function automatic [COUNT_W-1:0] saturate(input [COUNT_W:0] sum);
    saturate = sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  // CE and UE info words share one layout, bit 11 reads as zero
  function automatic [INFO_W-1:0] ecc_info(input scrub, input rmw, input [PDM_ECC_WORD_W-1:0] word,
                                           input [PDM_ECC_SYND_W-1:0] synd);
    ecc_info = {INFO_W{1'b0}};
    ecc_info[PDM_ECC_INFO_SCRUB] = scrub;
    ecc_info[PDM_ECC_INFO_RMW] = rmw;
    ecc_info[PDM_ECC_INFO_WORD+:PDM_ECC_WORD_W] = word;
    ecc_info[PDM_ECC_INFO_SYND+:PDM_ECC_SYND_W] = synd;
  endfunction

  // ===========================================================================
  // DECERR log
  // ===========================================================================
  reg  [PDM_ADDR_W-7:0] log_decerr_addr_q;
  reg  [PDM_PORT_W-1:0] log_decerr_port_q;
  reg                   log_decerr_write_q;
  reg  [   COUNT_W-1:0] log_decerr_count_q;
  reg  [PDM_PORT_W-1:0] log_decerr_first;
  reg  [           2:0] log_decerr_events;
  wire [     COUNT_W:0] log_decerr_sum;

  assign log_decerr_sum = {1'b0, log_decerr_count_q} + {{(COUNT_W - 2) {1'b0}}, log_decerr_events};

  integer decerr_port;
  always @(*) begin
    log_decerr_first  = {PDM_PORT_W{1'b0}};
    log_decerr_events = 3'd0;
    for (decerr_port = PDM_NUM_PORTS - 1; decerr_port >= 0; decerr_port = decerr_port - 1) begin
      if (port_decerr_valid[decerr_port]) begin
        log_decerr_first  = decerr_port[PDM_PORT_W-1:0];
        log_decerr_events = log_decerr_events + 3'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_decerr_addr_q  <= {(PDM_ADDR_W - 6) {1'b0}};
      log_decerr_port_q  <= {PDM_PORT_W{1'b0}};
      log_decerr_write_q <= 1'b0;
      log_decerr_count_q <= {COUNT_W{1'b0}};
    end else if (|port_decerr_valid) begin
      log_decerr_addr_q  <= port_decerr_addr[PDM_ADDR_W*log_decerr_first+6+:PDM_ADDR_W-6];
      log_decerr_port_q  <= log_decerr_first;
      log_decerr_write_q <= port_decerr_write[log_decerr_first];
      log_decerr_count_q <= saturate(log_decerr_sum);
    end
  end

  // Bits 5:0 of a line address are zero by definition and are not stored
  assign log_decerr_addr = {log_decerr_addr_q, 6'd0};
  assign log_decerr_info = {log_decerr_count_q, 11'd0, log_decerr_write_q, 2'd0, log_decerr_port_q};

  // ===========================================================================
  // ECC logs per channel
  // ===========================================================================
  // A clear and a report in the same cycle leave the count of that report,
  // so no error is lost to the clear.
  wire [PDM_NUM_CHANNELS-1:0] log_limit_hit;

  genvar chan;
  generate
    for (chan = 0; chan < PDM_NUM_CHANNELS; chan = chan + 1) begin : g_ecc
      reg [COUNT_W-1:0] ce_count_q;
      reg [COUNT_W-1:0] ue_count_q;
      reg [COUNT_W-1:0] poison_q;
      reg [PDM_ECC_ADDR_W-1:0] ce_addr_q;
      reg [INFO_W-1:0] ce_info_q;
      reg [PDM_ECC_ADDR_W-1:0] ue_addr_q;
      reg [INFO_W-1:0] ue_info_q;
      reg [PDM_ECC_ADDR_W-1:0] first_addr_q;
      reg [FIRST_INFO_W-1:0] first_info_q;

      wire clear = regs_ecc_clear[chan];
      wire ce_valid = ecc_ce_valid[chan];
      wire ue_valid = ecc_ue_valid[chan];
      wire [NUM_W-1:0] ce_num = ce_valid ? ecc_ce_count[NUM_W*chan+:NUM_W] : {NUM_W{1'b0}};
      wire [NUM_W-1:0] ue_num = ue_valid ? ecc_ue_count[NUM_W*chan+:NUM_W] : {NUM_W{1'b0}};
      wire [         NUM_W-1:0] poison_num = ecc_poison_valid[chan] ?
          ecc_poison_count[NUM_W*chan+:NUM_W] : {NUM_W{1'b0}};
      wire [COUNT_W-1:0] ce_base = clear ? {COUNT_W{1'b0}} : ce_count_q;
      wire [COUNT_W-1:0] ue_base = clear ? {COUNT_W{1'b0}} : ue_count_q;
      wire [COUNT_W-1:0] poison_base = clear ? {COUNT_W{1'b0}} : poison_q;
      wire [COUNT_W:0] ce_sum = {1'b0, ce_base} + {{(COUNT_W - 1) {1'b0}}, ce_num};
      wire [COUNT_W:0] ue_sum = {1'b0, ue_base} + {{(COUNT_W - 1) {1'b0}}, ue_num};
      wire [COUNT_W:0] poison_sum = {1'b0, poison_base} + {{(COUNT_W - 1) {1'b0}}, poison_num};

      wire [PDM_ECC_ADDR_W-1:0] ce_addr = ecc_ce_addr[PDM_ECC_ADDR_W*chan+:PDM_ECC_ADDR_W];
      wire [PDM_ECC_ADDR_W-1:0] ue_addr = ecc_ue_addr[PDM_ECC_ADDR_W*chan+:PDM_ECC_ADDR_W];
      wire [INFO_W-1:0] ce_info = ecc_info(
          ecc_ce_scrub[chan],
          ecc_ce_rmw[chan],
          ecc_ce_word[PDM_ECC_WORD_W*chan+:PDM_ECC_WORD_W],
          ecc_ce_synd[PDM_ECC_SYND_W*chan+:PDM_ECC_SYND_W]
      );
      wire [INFO_W-1:0] ue_info = ecc_info(
          ecc_ue_scrub[chan],
          ecc_ue_rmw[chan],
          ecc_ue_word[PDM_ECC_WORD_W*chan+:PDM_ECC_WORD_W],
          ecc_ue_synd[PDM_ECC_SYND_W*chan+:PDM_ECC_SYND_W]
      );

      // The first-error log takes the uncorrectable word when both kinds
      // arrive in one cycle.
      wire first_open = clear || !first_info_q[PDM_ECC_INFO_VALID];
      wire first_take = first_open && (ce_valid || ue_valid);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ce_count_q <= {COUNT_W{1'b0}};
          ue_count_q <= {COUNT_W{1'b0}};
          poison_q   <= {COUNT_W{1'b0}};
        end else begin
          ce_count_q <= saturate(ce_sum);
          ue_count_q <= saturate(ue_sum);
          poison_q   <= saturate(poison_sum);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ce_addr_q <= {PDM_ECC_ADDR_W{1'b0}};
          ce_info_q <= {INFO_W{1'b0}};
        end else if (ce_valid) begin
          ce_addr_q <= ce_addr;
          ce_info_q <= ce_info;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ue_addr_q <= {PDM_ECC_ADDR_W{1'b0}};
          ue_info_q <= {INFO_W{1'b0}};
        end else if (ue_valid) begin
          ue_addr_q <= ue_addr;
          ue_info_q <= ue_info;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          first_addr_q <= {PDM_ECC_ADDR_W{1'b0}};
          first_info_q <= {FIRST_INFO_W{1'b0}};
        end else if (first_take) begin
          first_addr_q <= ue_valid ? ue_addr : ce_addr;
          first_info_q <= {1'b1, ue_valid, ue_valid ? ue_info : ce_info};
        end else if (clear) begin
          first_addr_q <= {PDM_ECC_ADDR_W{1'b0}};
          first_info_q <= {FIRST_INFO_W{1'b0}};
        end
      end

      // Crossing of ECC_CE_LIMIT, compared on the unsaturated sum
      assign log_limit_hit[chan] = (cfg_ecc_limit != {COUNT_W{1'b0}}) &&
          (ce_base < cfg_ecc_limit) && (ce_sum >= {1'b0, cfg_ecc_limit});

      assign log_ecc_count[32*chan+:32] = {ue_count_q, ce_count_q};
      assign log_ce_addr[32*chan+:32] = {{(32 - PDM_ECC_ADDR_W) {1'b0}}, ce_addr_q};
      assign log_ce_info[32*chan+:32] = {{(32 - INFO_W) {1'b0}}, ce_info_q};
      assign log_ue_addr[32*chan+:32] = {{(32 - PDM_ECC_ADDR_W) {1'b0}}, ue_addr_q};
      assign log_ue_info[32*chan+:32] = {{(32 - INFO_W) {1'b0}}, ue_info_q};
      assign log_first_addr[32*chan+:32] = {{(32 - PDM_ECC_ADDR_W) {1'b0}}, first_addr_q};
      assign log_first_info[32*chan+:32] = {{(32 - FIRST_INFO_W) {1'b0}}, first_info_q};
      assign log_ecc_poison[COUNT_W*chan+:COUNT_W] = poison_q;
    end
  endgenerate

  assign log_ecc_limit = |log_limit_hit;

  // ===========================================================================
  // Scrub counts and passes per channel
  // ===========================================================================
  genvar scrub_chan;
  generate
    for (scrub_chan = 0; scrub_chan < PDM_NUM_CHANNELS; scrub_chan = scrub_chan + 1) begin : g_scrub
      reg [COUNT_W-1:0] fixed_q;
      reg [COUNT_W-1:0] uncorr_q;
      reg [COUNT_W-1:0] passes_q;

      wire clear = regs_scrub_clear[scrub_chan];
      wire fixed = scrub_done_valid[scrub_chan] && scrub_done_fixed[scrub_chan];
      wire uncorr = scrub_done_valid[scrub_chan] && scrub_done_uncorr[scrub_chan];
      wire [COUNT_W-1:0] fixed_base = clear ? {COUNT_W{1'b0}} : fixed_q;
      wire [COUNT_W-1:0] uncorr_base = clear ? {COUNT_W{1'b0}} : uncorr_q;
      wire [COUNT_W:0] fixed_sum = {1'b0, fixed_base} + {{COUNT_W{1'b0}}, fixed};
      wire [COUNT_W:0] uncorr_sum = {1'b0, uncorr_base} + {{COUNT_W{1'b0}}, uncorr};
      wire [  COUNT_W:0] passes_sum = {1'b0, passes_q} + {{COUNT_W{1'b0}}, scrub_pass_done[scrub_chan]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fixed_q  <= {COUNT_W{1'b0}};
          uncorr_q <= {COUNT_W{1'b0}};
          passes_q <= {COUNT_W{1'b0}};
        end else begin
          fixed_q  <= saturate(fixed_sum);
          uncorr_q <= saturate(uncorr_sum);
          passes_q <= saturate(passes_sum);
        end
      end

      assign log_scrub_count[32*scrub_chan+:32] = {uncorr_q, fixed_q};
      assign log_scrub_passes[COUNT_W*scrub_chan+:COUNT_W] = passes_q;
    end
  endgenerate

  // ===========================================================================
  // Training failure log
  // ===========================================================================
  reg  [PDM_SP_W-1:0] log_cat_sp_q;
  reg  [         1:0] log_cat_chan_q;
  reg                 log_cat_rank_q;
  reg                 log_cat_retry_q;
  reg  [ COUNT_W-1:0] log_cat_count_q;
  wire [   COUNT_W:0] log_cat_sum = {1'b0, log_cat_count_q} + {{COUNT_W{1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_cat_sp_q    <= {PDM_SP_W{1'b0}};
      log_cat_chan_q  <= 2'd0;
      log_cat_rank_q  <= 1'b0;
      log_cat_retry_q <= 1'b0;
      log_cat_count_q <= {COUNT_W{1'b0}};
    end else if (fsw_cat_fail_valid) begin
      log_cat_sp_q    <= fsw_cat_fail_sp;
      log_cat_chan_q  <= fsw_cat_fail_chan;
      log_cat_rank_q  <= fsw_cat_fail_rank;
      log_cat_retry_q <= fsw_cat_fail_retry;
      log_cat_count_q <= saturate(log_cat_sum);
    end
  end

  assign log_cat_fail = {
    log_cat_count_q, 10'd0, log_cat_retry_q, log_cat_rank_q, log_cat_chan_q, log_cat_sp_q
  };

  // ===========================================================================
  // Switch abort and fatal logs
  // ===========================================================================
  // FSW_STATUS already holds the step, cause and target of the outcome in the
  // cycle of its interrupt pulse, so the fields are taken from there.
  localparam integer CAUSE_W = 2;
  localparam integer FATAL_W = 2;

  reg  [PDM_FSW_STEP_W-1:0] log_abort_step_q;
  reg  [      PDM_SP_W-1:0] log_abort_target_q;
  reg  [       CAUSE_W-1:0] log_abort_cause_q;
  reg  [       COUNT_W-1:0] log_abort_count_q;
  wire [         COUNT_W:0] log_abort_sum = {1'b0, log_abort_count_q} + {{COUNT_W{1'b0}}, 1'b1};
  reg  [       FATAL_W-1:0] log_fatal_step_q;
  reg  [      PDM_SP_W-1:0] log_fatal_sp_q;
  reg  [PDM_FSW_STEP_W-1:0] log_fatal_abort_q;
  reg                       log_fatal_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_abort_step_q   <= PDM_FSW_STEP_NONE;
      log_abort_target_q <= {PDM_SP_W{1'b0}};
      log_abort_cause_q  <= PDM_FSW_CAUSE_NONE;
      log_abort_count_q  <= {COUNT_W{1'b0}};
    end else if (fsw_irq_abort) begin
      log_abort_step_q   <= fsw_abort_step;
      log_abort_target_q <= fsw_last_target;
      log_abort_cause_q  <= fsw_abort_cause;
      log_abort_count_q  <= saturate(log_abort_sum);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_fatal_step_q  <= PDM_FSW_FATAL_NONE;
      log_fatal_sp_q    <= {PDM_SP_W{1'b0}};
      log_fatal_abort_q <= PDM_FSW_STEP_NONE;
      log_fatal_valid_q <= 1'b0;
    end else if (fsw_irq_fatal) begin
      log_fatal_step_q  <= fsw_fatal_step;
      log_fatal_sp_q    <= fsw_run_sp;
      log_fatal_abort_q <= fsw_abort_step;
      log_fatal_valid_q <= 1'b1;
    end
  end

  assign log_fsw_abort = {
    log_abort_count_q, 6'd0, log_abort_cause_q, 2'd0, log_abort_target_q, 1'b0, log_abort_step_q
  };
  assign log_fsw_fatal = {
    15'd0, log_fatal_valid_q, 5'd0, log_fatal_abort_q, 2'd0, log_fatal_sp_q, 2'd0, log_fatal_step_q
  };

  // ===========================================================================
  // Refresh debt high-water mark and alarm
  // ===========================================================================
  wire [NUM_DEBTS-1:0] log_near_hit;
  wire signed [DEBT_W-1:0] log_level = {1'b0, cfg_ref_level};

  genvar debt;
  generate
    for (debt = 0; debt < NUM_DEBTS; debt = debt + 1) begin : g_debt
      reg signed  [DEBT_W-1:0] max_q;
      reg signed  [DEBT_W-1:0] previous_q;
      wire signed [DEBT_W-1:0] now = ref_debt[DEBT_W*debt+:DEBT_W];
      wire signed [DEBT_W-1:0] base = regs_debt_clear ? {DEBT_W{1'b0}} : max_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          max_q      <= {DEBT_W{1'b0}};
          previous_q <= {DEBT_W{1'b0}};
        end else begin
          max_q      <= (now > base) ? now : base;
          previous_q <= now;
        end
      end

      assign log_near_hit[debt] = (cfg_ref_level != 7'd0) && (previous_q < log_level) &&
          (now >= log_level);
      assign log_debt_max[DEBT_W*debt+:DEBT_W] = max_q;
    end
  endgenerate

  assign log_ref_near = |log_near_hit;

endmodule
