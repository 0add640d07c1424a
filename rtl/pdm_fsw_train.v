// =============================================================================
// pdm_fsw_train.v : CA training record and session slot writes
// =============================================================================

module pdm_fsw_train (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ct_begin,
    input  wire [ 1:0] ct_begin_sp,
    input  wire        ct_begin_switch,
    input  wire        ct_session,
    input  wire        ct_field_issue,
    input  wire        ct_field_rank,
    input  wire        ct_slot_done,
    input  wire        ct_next_rank,
    input  wire        ct_commit,
    input  wire        ct_session_taken,
    input  wire        ct_resume,
    input  wire        ct_aborting,
    input  wire        ct_end,
    input  wire        ct_end_trained,
    input  wire        fsw_slot_index,
    input  wire        cfg_two_ranks,
    input  wire [31:0] cfg_tgt_mr_rank0,
    input  wire [31:0] cfg_tgt_mr_rank1,
    input  wire [15:0] cfg_tgt_vref_default,
    input  wire [27:0] fsw_vref_dq,
    input  wire [ 1:0] chan_cat_session_end,
    input  wire [ 1:0] chan_cat_rank_done,
    input  wire [ 1:0] chan_cat_rank_fail,
    input  wire [ 1:0] chan_cat_attempt_fail,
    input  wire [ 1:0] chan_ref_margin_ok,
    output wire        ct_busy,
    output wire        ct_switch,
    output wire        ct_first,
    output wire        ct_session_end,
    output wire        ct_rank_done,
    output wire        ct_rank_fail,
    output wire [ 1:0] ct_rank_pass,
    output wire [ 1:0] ct_field_todo,
    output reg  [ 3:0] ct_field_mrf0,
    output wire [15:0] ct_field_mrv0,
    output reg  [ 3:0] ct_field_mrf1,
    output wire [15:0] ct_field_mrv1,
    output reg         fsw_cat_start,
    output wire        fsw_cat_rank,
    output reg         fsw_cat_commit,
    output wire [ 1:0] fsw_cat_sp,
    output wire [ 7:0] fsw_cat_status,
    output reg         fsw_irq_cat_done,
    output reg         fsw_irq_cat_fail,
    output reg         fsw_cat_fail_valid,
    output reg  [ 1:0] fsw_cat_fail_sp,
    output reg  [ 1:0] fsw_cat_fail_chan,
    output reg         fsw_cat_fail_rank,
    output reg         fsw_cat_fail_retry
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "pdm_slot_field.vh"

  localparam integer FIELD_W = 3;
  localparam [FIELD_W-1:0] FIELD_DONE = 3'd7;
  localparam integer COUNT_W = 4;

  // ===========================================================================
  // Training record
  // ===========================================================================
  reg                busy_q;
  reg                switch_q;
  reg                first_q;
  reg                rank_q;
  reg [PDM_SP_W-1:0] sp_q;
  reg [ COUNT_W-1:0] sessions_q;
  reg                next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q           <= 1'b0;
      switch_q         <= 1'b0;
      first_q          <= 1'b0;
      rank_q           <= 1'b0;
      sp_q             <= {PDM_SP_W{1'b0}};
      sessions_q       <= {COUNT_W{1'b0}};
      next_q           <= 1'b0;
      fsw_cat_start    <= 1'b0;
      fsw_cat_commit   <= 1'b0;
      fsw_irq_cat_done <= 1'b0;
      fsw_irq_cat_fail <= 1'b0;
    end else begin
      fsw_cat_start    <= 1'b0;
      fsw_cat_commit   <= 1'b0;
      fsw_irq_cat_done <= 1'b0;
      fsw_irq_cat_fail <= 1'b0;

      if (ct_begin) begin
        busy_q        <= 1'b1;
        switch_q      <= ct_begin_switch;
        first_q       <= 1'b1;
        rank_q        <= 1'b0;
        sp_q          <= ct_begin_sp;
        sessions_q    <= {COUNT_W{1'b0}};
        fsw_cat_start <= 1'b1;
      end

      if (ct_session && (sessions_q != {COUNT_W{1'b1}})) begin
        sessions_q <= sessions_q + 1'b1;
      end

      if (ct_slot_done) begin
        first_q <= 1'b0;
      end

      // The rank moves on after the commit pulse, which names the rank it
      // stores.
      next_q <= ct_next_rank;
      if (next_q) begin
        rank_q        <= 1'b1;
        fsw_cat_start <= 1'b1;
      end

      if (ct_commit) begin
        fsw_cat_commit   <= 1'b1;
        fsw_irq_cat_fail <= ct_rank_fail;
      end

      if (ct_end) begin
        busy_q           <= 1'b0;
        fsw_irq_cat_done <= ct_end_trained;
      end
    end
  end

  assign ct_busy = busy_q;
  assign ct_switch = switch_q;
  assign ct_first = first_q;

  assign fsw_cat_rank = rank_q;
  assign fsw_cat_sp = sp_q;
  assign fsw_cat_status = {sessions_q, rank_q, sp_q, busy_q};

  // ===========================================================================
  // Engine answers
  // ===========================================================================
  reg [1:0] session_end_q;
  reg [1:0] rank_done_q;
  reg [1:0] rank_fail_q;
  reg [1:0] attempt_fail_q;
  reg [1:0] margin_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_end_q  <= 2'b00;
      rank_done_q    <= 2'b00;
      rank_fail_q    <= 2'b00;
      attempt_fail_q <= 2'b00;
      margin_ok_q    <= 2'b00;
    end else begin
      session_end_q  <= chan_cat_session_end;
      rank_done_q    <= chan_cat_rank_done;
      rank_fail_q    <= chan_cat_rank_fail & chan_cat_rank_done;
      attempt_fail_q <= chan_cat_attempt_fail;
      margin_ok_q    <= chan_ref_margin_ok;
    end
  end

  // ===========================================================================
  // Failure log
  // ===========================================================================
  // A first attempt ends while its rank is still sweeping on the same channel,
  // so it never meets the end of a failed rank, which needs both channels done.
  wire log_first = busy_q && (attempt_fail_q != 2'b00);

  // A session taken for the margin of one channel can leave the last point of
  // the other in flight, and that point can still end the rank. The end of the
  // rank is therefore awaited from the session end until the traffic resumes.
  reg  retry_wait_q;
  wire rank_end = (ct_session_taken || (retry_wait_q && !ct_aborting)) && ct_rank_done;
  wire log_retry = rank_end && ct_rank_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_wait_q <= 1'b0;
    end else if (ct_begin || ct_resume || ct_end || rank_end) begin
      retry_wait_q <= 1'b0;
    end else if (ct_session_taken) begin
      retry_wait_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsw_cat_fail_valid <= 1'b0;
      fsw_cat_fail_sp    <= {PDM_SP_W{1'b0}};
      fsw_cat_fail_chan  <= 2'b00;
      fsw_cat_fail_rank  <= 1'b0;
      fsw_cat_fail_retry <= 1'b0;
    end else begin
      fsw_cat_fail_valid <= log_first || log_retry;
      if (log_retry) begin
        fsw_cat_fail_sp    <= sp_q;
        fsw_cat_fail_chan  <= rank_fail_q;
        fsw_cat_fail_rank  <= rank_q;
        fsw_cat_fail_retry <= 1'b1;
      end else if (log_first) begin
        fsw_cat_fail_sp    <= sp_q;
        fsw_cat_fail_chan  <= attempt_fail_q;
        fsw_cat_fail_rank  <= rank_q;
        fsw_cat_fail_retry <= 1'b0;
      end
    end
  end

  // Refresh is held on both channels, so a channel out of margin ends the
  // session at once. The point in progress on the other channel is then cut
  // off, and its engine sends it again in full in the next session. A channel
  // whose rank is done no longer stops by itself, so its margin is taken here.
  assign ct_session_end = (&session_end_q) || (|(session_end_q & ~rank_done_q)) ||
      (|(rank_done_q & ~margin_ok_q));
  assign ct_rank_done = &rank_done_q;
  assign ct_rank_fail = |rank_fail_q;
  assign ct_rank_pass = rank_done_q & ~rank_fail_q;

  // ===========================================================================
  // Slot write of the first session
  // ===========================================================================
  // One field counter per rank, so the two ranks interleave on the direct
  // path and each rank's tMRW overlaps the other's writes.
  reg [FIELD_W-1:0] field0_q;
  reg [FIELD_W-1:0] field1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field0_q <= FIELD_DONE;
      field1_q <= FIELD_DONE;
    end else if (ct_begin) begin
      field0_q <= {FIELD_W{1'b0}};
      field1_q <= cfg_two_ranks ? {FIELD_W{1'b0}} : FIELD_DONE;
    end else if (ct_field_issue) begin
      if (ct_field_rank) begin
        field1_q <= field1_q + 1'b1;
      end else begin
        field0_q <= field0_q + 1'b1;
      end
    end
  end

  assign ct_field_todo = {field1_q != FIELD_DONE, field0_q != FIELD_DONE};

  // VREF_DQ of each channel comes from the sequencer's select, channel c
  // rank r at index 2c + r. VREF_CA keeps T's default on both channels.
  wire [PDM_VREF_W-1:0] field0_dq_ch0 = fsw_vref_dq[0*PDM_VREF_W+:PDM_VREF_W];
  wire [PDM_VREF_W-1:0] field1_dq_ch0 = fsw_vref_dq[1*PDM_VREF_W+:PDM_VREF_W];
  wire [PDM_VREF_W-1:0] field0_dq_ch1 = fsw_vref_dq[2*PDM_VREF_W+:PDM_VREF_W];
  wire [PDM_VREF_W-1:0] field1_dq_ch1 = fsw_vref_dq[3*PDM_VREF_W+:PDM_VREF_W];
  wire [30:0] field0_mr = {field0_dq_ch0, cfg_tgt_mr_rank0[PDM_MR_VREF_DQ-1:0]};
  wire [30:0] field1_mr = {field1_dq_ch0, cfg_tgt_mr_rank1[PDM_MR_VREF_DQ-1:0]};

  reg [PDM_MRV_W-1:0] field0_mrv_ch0;
  reg [PDM_MRV_W-1:0] field0_mrv_ch1;
  reg [PDM_MRV_W-1:0] field1_mrv_ch0;
  reg [PDM_MRV_W-1:0] field1_mrv_ch1;

  always @(*) begin
    {ct_field_mrf0, field0_mrv_ch0} = pdm_slot_field(
        field0_q, fsw_slot_index, field0_mr, cfg_tgt_vref_default[PDM_VREFCA_RANK0+:PDM_VREF_W]);
    {ct_field_mrf1, field1_mrv_ch0} = pdm_slot_field(
        field1_q, fsw_slot_index, field1_mr, cfg_tgt_vref_default[PDM_VREFCA_RANK1+:PDM_VREF_W]);
    field0_mrv_ch1 = (field0_q == PDM_SLOT_FIELD_VREF_DQ) ? {1'b0, field0_dq_ch1} : field0_mrv_ch0;
    field1_mrv_ch1 = (field1_q == PDM_SLOT_FIELD_VREF_DQ) ? {1'b0, field1_dq_ch1} : field1_mrv_ch0;
  end

  assign ct_field_mrv0 = {field0_mrv_ch1, field0_mrv_ch0};
  assign ct_field_mrv1 = {field1_mrv_ch1, field1_mrv_ch0};

  // Bit 31 of MR_RANKn and bits 7 and 15 of VREF_CA are reserved, and
  // VREF_DQ comes with the select.
  /* verilator lint_off UNUSEDSIGNAL */
  wire train_unused = |{
    cfg_tgt_mr_rank0[31:PDM_MR_VREF_DQ],
    cfg_tgt_mr_rank1[31:PDM_MR_VREF_DQ],
    cfg_tgt_vref_default[15],
    cfg_tgt_vref_default[7]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
