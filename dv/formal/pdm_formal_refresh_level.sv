// =============================================================================
// pdm_formal_refresh_level.sv : registered ACT hold level proof
// =============================================================================

module pdm_formal_refresh_level #(
    parameter integer COVERS = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        rank_running,
    input wire        rank_all_bank,
    input wire        sched_head_valid,
    input wire        sched_head_rank,
    input wire        fsw_init_busy,
    input wire        fsw_traffic_en,
    input wire        fsw_tim_load,
    input wire        fsw_pullin_req,
    input wire        fsw_ref_hold,
    input wire [17:0] ref_load_m1,
    input wire [17:0] ref_interval_m1,
    input wire        ref_restart,
    input wire [17:0] ref_restart_m1,
    input wire [ 7:0] ref_urgent_level,
    input wire [ 7:0] ref_postpone_level,
    input wire [ 7:0] ref_refab_level,
    input wire        ref_burst_step,
    input wire        ref_burst_free,
    input wire [ 7:0] ref_burst_pending,
    input wire        dfi_acc_valid,
    input wire [ 3:0] dfi_acc_cmd,
    input wire        dfi_acc_rank,
    input wire [ 2:0] dfi_acc_bank,
    input wire        acc_valid_q1,
    input wire        acc_rank_q1,
    input wire [ 2:0] acc_bank_q1,
    input wire        mask_wide_s0,
    input wire        mask_any_s0,
    input wire [ 7:0] tim_refpb_ready,
    input wire        tim_refab_ready,
    input wire [ 7:0] tim_bank_open,
    input wire [ 7:0] sched_bank_busy
);

  localparam [7:0] DEBT_ZERO = 8'd16;

  // ===========================================================================
  // Reset in the first cycle, every input free after it
  // ===========================================================================
  reg       first_q = 1'b1;
  reg [7:0] level_q;

  always @(posedge clk) begin
    first_q <= 1'b0;
    level_q <= ref_urgent_level;
  end

  always @(*) begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Rank under test
  // ===========================================================================
  wire       rank_cand_s0;
  wire       rank_refab_s0;
  wire       rank_urgent_s0;
  wire       rank_act_hold;
  wire       rank_yield;
  wire [2:0] rank_bank_s0;
  wire       rank_settled;
  wire [7:0] rank_debt;
  wire [7:0] rank_block;

  pdm_refresh_rank #(
      .RANK(1'b0)
  ) u_rank (
      .clk               (clk),
      .rst_n             (rst_n),
      .rank_running      (rank_running),
      .rank_all_bank     (rank_all_bank),
      .sched_head_valid  (sched_head_valid),
      .sched_head_rank   (sched_head_rank),
      .fsw_init_busy     (fsw_init_busy),
      .fsw_traffic_en    (fsw_traffic_en),
      .fsw_tim_load      (fsw_tim_load),
      .fsw_pullin_req    (fsw_pullin_req),
      .fsw_ref_hold      (fsw_ref_hold),
      .ref_load_m1       (ref_load_m1),
      .ref_interval_m1   (ref_interval_m1),
      .ref_restart       (ref_restart),
      .ref_restart_m1    (ref_restart_m1),
      .ref_urgent_level  (ref_urgent_level),
      .ref_postpone_level(ref_postpone_level),
      .ref_refab_level   (ref_refab_level),
      .ref_burst_step    (ref_burst_step),
      .ref_burst_free    (ref_burst_free),
      .ref_burst_pending (ref_burst_pending),
      .dfi_acc_valid     (dfi_acc_valid),
      .dfi_acc_cmd       (dfi_acc_cmd),
      .dfi_acc_rank      (dfi_acc_rank),
      .dfi_acc_bank      (dfi_acc_bank),
      .acc_valid_q1      (acc_valid_q1),
      .acc_rank_q1       (acc_rank_q1),
      .acc_bank_q1       (acc_bank_q1),
      .mask_wide_s0      (mask_wide_s0),
      .mask_any_s0       (mask_any_s0),
      .tim_refpb_ready   (tim_refpb_ready),
      .tim_refab_ready   (tim_refab_ready),
      .tim_bank_open     (tim_bank_open),
      .sched_bank_busy   (sched_bank_busy),
      .rank_cand_s0      (rank_cand_s0),
      .rank_refab_s0     (rank_refab_s0),
      .rank_urgent_s0    (rank_urgent_s0),
      .rank_act_hold     (rank_act_hold),
      .rank_yield        (rank_yield),
      .rank_bank_s0      (rank_bank_s0),
      .rank_settled      (rank_settled),
      .rank_debt         (rank_debt),
      .rank_block        (rank_block)
  );

  // ===========================================================================
  // ACT hold level
  // ===========================================================================
  // While the URGENT level is unchanged from the cycle before, the hold is
  // exactly the compare of the present debt that the refresh hold proofs use.
  always @(*) begin
    if (!first_q && (ref_urgent_level == level_q)) begin
      a_refresh_level :
      assert (rank_act_hold == (rank_running && !fsw_ref_hold && (rank_debt > DEBT_ZERO) &&
                                (rank_debt >= ref_urgent_level)));
    end
  end

  // A hold raised, and a hold that differs from the compare after a level
  // change
  if (COVERS) begin : g_covers
    always @(*) begin
      if (!first_q) begin
        c_refresh_level_hold : cover (rank_act_hold);
        c_refresh_level_lag :
        cover (rank_act_hold != (rank_running && !fsw_ref_hold && (rank_debt > DEBT_ZERO) &&
                                 (rank_debt >= ref_urgent_level)));
      end
    end
  end

endmodule
