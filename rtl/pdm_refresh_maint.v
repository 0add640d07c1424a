// =============================================================================
// pdm_refresh_maint.v : MR4 polling and ZQ calibration of a channel
// =============================================================================

module pdm_refresh_maint (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_traffic_en,
    input  wire        fsw_init_busy,
    input  wire        fsw_tim_load,
    input  wire        fsw_ref_hold,
    input  wire        cfg_mr4_en,
    input  wire        cfg_zq_en,
    input  wire [23:0] cfg_mr4_interval,
    input  wire [23:0] cfg_zq_interval,
    input  wire        maint_started,
    input  wire [ 1:0] maint_rank_used,
    input  wire [ 1:0] tim_mr_ready,
    input  wire [ 1:0] tim_mrr_ready,
    input  wire [ 1:0] tim_zql_ready,
    input  wire [ 1:0] mask_rank_s0,
    input  wire        mask_bus_s0,
    input  wire        dfi_ref_accept,
    input  wire [ 3:0] ref_cmd,
    input  wire        ref_cmd_rank,
    input  wire        dfi_mrr_valid,
    output wire        maint_mrr_cand_s0,
    output wire        maint_mrr_rank_s0,
    output wire        maint_mrr_response,
    output wire        maint_mrr_rank,
    output wire        maint_mrr_wait,
    output wire        maint_zq_cand_s0,
    output wire        maint_zq_latch,
    output wire        maint_zq_rank
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [PDM_INTERVAL_W-1:0] INTERVAL_ONE = {{(PDM_INTERVAL_W - 1) {1'b0}}, 1'b1};

  // An interval of zero counts as one cycle
  function [PDM_INTERVAL_W-1:0] interval_m1;
    input [PDM_INTERVAL_W-1:0] interval;
    begin
      interval_m1 = (interval == {PDM_INTERVAL_W{1'b0}}) ? interval : interval - INTERVAL_ONE;
    end
  endfunction

  // ===========================================================================
  // Set-point copies
  // ===========================================================================
  reg  [PDM_INTERVAL_W-1:0] ref_mr4_m1_q;
  reg  [PDM_INTERVAL_W-1:0] ref_zq_m1_q;
  wire [PDM_INTERVAL_W-1:0] ref_mr4_load_m1;
  wire [PDM_INTERVAL_W-1:0] ref_zq_load_m1;

  assign ref_mr4_load_m1 = interval_m1(cfg_mr4_interval);
  assign ref_zq_load_m1  = interval_m1(cfg_zq_interval);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mr4_m1_q <= {PDM_INTERVAL_W{1'b0}};
      ref_zq_m1_q  <= {PDM_INTERVAL_W{1'b0}};
    end else if (fsw_tim_load) begin
      ref_mr4_m1_q <= ref_mr4_load_m1;
      ref_zq_m1_q  <= ref_zq_load_m1;
    end
  end

  // ===========================================================================
  // MR4 polling
  // ===========================================================================
  reg  [PDM_INTERVAL_W-1:0] mr4_count_q;
  reg  [ PDM_NUM_RANKS-1:0] mr4_pending_q;
  wire                      mr4_running;
  wire                      mr4_due;
  wire [ PDM_NUM_RANKS-1:0] mr4_waiting;
  wire                      mrr_rank_s0;
  wire                      mrr_cand_s0;
  wire                      ref_acc_mrr;
  reg                       mrr_wait_q;
  reg                       mrr_rank_q;
  wire                      mrr_response;

  assign mr4_running = maint_started && cfg_mr4_en;
  assign mr4_due = mr4_running && !fsw_tim_load && (mr4_count_q == {PDM_INTERVAL_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr4_count_q <= {PDM_INTERVAL_W{1'b0}};
    end else if (fsw_tim_load) begin
      mr4_count_q <= ref_mr4_load_m1;
    end else if (mr4_running) begin
      mr4_count_q <= mr4_due ? ref_mr4_m1_q : mr4_count_q - INTERVAL_ONE;
    end
  end

  assign ref_acc_mrr  = dfi_ref_accept && (ref_cmd == PDM_CMD_MRR);
  assign mrr_response = dfi_mrr_valid && mrr_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr4_pending_q <= {PDM_NUM_RANKS{1'b0}};
    end else if (fsw_init_busy) begin
      mr4_pending_q <= {PDM_NUM_RANKS{1'b0}};
    end else begin
      mr4_pending_q <= (mr4_pending_q & ~({{(PDM_NUM_RANKS - 1) {1'b0}}, ref_acc_mrr} <<
                                          ref_cmd_rank)) | ({PDM_NUM_RANKS{mr4_due}} &
                                                            maint_rank_used);
    end
  end

  // One MRR in flight at a time, so each response belongs to the last MRR. A
  // response still owed at an initialization start is dropped, because the
  // DRAM reset may swallow it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_wait_q <= 1'b0;
      mrr_rank_q <= 1'b0;
    end else if (fsw_init_busy) begin
      mrr_wait_q <= 1'b0;
    end else if (ref_acc_mrr) begin
      mrr_wait_q <= 1'b1;
      mrr_rank_q <= ref_cmd_rank;
    end else if (dfi_mrr_valid) begin
      mrr_wait_q <= 1'b0;
    end
  end

  // Rank turn
  // A rank due again before the other rank was polled would win every pick at
  // short intervals, so the rank not polled last goes first when both are due.
  reg mr4_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr4_next_q <= 1'b0;
    end else if (ref_acc_mrr) begin
      mr4_next_q <= !ref_cmd_rank;
    end
  end

  assign mr4_waiting = mr4_pending_q & maint_rank_used;
  assign mrr_rank_s0 = mr4_waiting[1] && (!mr4_waiting[0] || mr4_next_q);
  assign mrr_cand_s0 = fsw_traffic_en && !fsw_ref_hold && cfg_mr4_en && (|mr4_waiting) &&
      !mrr_wait_q && tim_mrr_ready[mrr_rank_s0] &&
      !mask_rank_s0[mrr_rank_s0] && !mask_bus_s0;

  // ===========================================================================
  // ZQ calibration
  // ===========================================================================
  reg  [PDM_NUM_RANKS-1:0] zq_pending_q;
  wire [PDM_NUM_RANKS-1:0] zq_due;
  reg                      zq_active_q;
  reg                      zq_rank_q;
  reg                      zq_latch_q;
  wire                     zq_cand_s0;
  wire                     ref_acc_zqstart;
  wire                     ref_acc_zqlatch;

  genvar zq_rank;
  generate
    for (zq_rank = 0; zq_rank < PDM_NUM_RANKS; zq_rank = zq_rank + 1) begin : g_zq
      reg  [PDM_INTERVAL_W-1:0] count_q;
      wire                      running;

      assign running = maint_started && cfg_zq_en && maint_rank_used[zq_rank];
      assign zq_due[zq_rank] = running && !fsw_tim_load && (count_q == {PDM_INTERVAL_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {PDM_INTERVAL_W{1'b0}};
        end else if (fsw_tim_load) begin
          count_q <= ref_zq_load_m1;
        end else if (running) begin
          count_q <= zq_due[zq_rank] ? ref_zq_m1_q : count_q - INTERVAL_ONE;
        end
      end
    end
  endgenerate

  assign ref_acc_zqstart = dfi_ref_accept && (ref_cmd == PDM_CMD_ZQSTART);
  assign ref_acc_zqlatch = dfi_ref_accept && (ref_cmd == PDM_CMD_ZQLATCH);

  wire [PDM_NUM_RANKS-1:0] zq_waiting;
  wire                     zq_start_rank;
  wire                     zq_take;
  reg                      zq_next_q;

  // Rank turn, as for MR4
  assign zq_waiting = zq_pending_q & maint_rank_used;
  assign zq_start_rank = zq_waiting[1] && (!zq_waiting[0] || zq_next_q);
  assign zq_take = !zq_active_q && (|zq_waiting);

  // A calibration taken but not yet started when an initialization begins gives
  // its rank back the first turn, so the ranks still alternate by ZQSTART.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_next_q <= 1'b0;
    end else if (fsw_init_busy) begin
      if (zq_active_q && !zq_latch_q) begin
        zq_next_q <= zq_rank_q;
      end
    end else if (zq_take) begin
      zq_next_q <= !zq_start_rank;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_pending_q <= {PDM_NUM_RANKS{1'b0}};
    end else if (fsw_init_busy) begin
      zq_pending_q <= {PDM_NUM_RANKS{1'b0}};
    end else begin
      zq_pending_q <= (zq_pending_q & ~({{(PDM_NUM_RANKS - 1) {1'b0}}, zq_take} << zq_start_rank)) |
          zq_due;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_active_q <= 1'b0;
      zq_rank_q   <= 1'b0;
      zq_latch_q  <= 1'b0;
    end else if (fsw_init_busy) begin
      zq_active_q <= 1'b0;
      zq_latch_q  <= 1'b0;
    end else if (zq_take) begin
      zq_active_q <= 1'b1;
      zq_rank_q   <= zq_start_rank;
      zq_latch_q  <= 1'b0;
    end else if (ref_acc_zqstart) begin
      zq_latch_q <= 1'b1;
    end else if (ref_acc_zqlatch) begin
      zq_active_q <= 1'b0;
      zq_latch_q  <= 1'b0;
    end
  end

  // A calibration already started is latched during the hold-off, because the
  // hold ends only when no calibration is in progress.
  assign zq_cand_s0 = fsw_traffic_en && cfg_zq_en && zq_active_q &&
      (zq_latch_q ? tim_zql_ready[zq_rank_q] : (tim_mr_ready[zq_rank_q] && !fsw_ref_hold)) &&
      !mask_rank_s0[zq_rank_q];


  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign maint_mrr_cand_s0 = mrr_cand_s0;
  assign maint_mrr_rank_s0 = mrr_rank_s0;
  assign maint_mrr_response = mrr_response;
  assign maint_mrr_rank = mrr_rank_q;
  assign maint_mrr_wait = mrr_wait_q;
  assign maint_zq_cand_s0 = zq_cand_s0;
  assign maint_zq_latch = zq_latch_q;
  assign maint_zq_rank = zq_rank_q;

endmodule
