// =============================================================================
// pdm_fsw_init.v : DRAM initialization sequence
// =============================================================================

module pdm_fsw_init (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_init_go,
    input  wire [ 1:0] chan_drained,
    input  wire        cfg_two_ranks,
    input  wire [23:0] cfg_init_reset,
    input  wire [23:0] cfg_init_cke,
    input  wire [23:0] cfg_init_cmd,
    input  wire [ 7:0] cfg_tmrw,
    input  wire [ 7:0] cfg_tmrd,
    input  wire [ 7:0] cfg_tzqlat,
    input  wire [15:0] cfg_tzqcal,
    input  wire [31:0] cfg_tgt_mr_rank0,
    input  wire [31:0] cfg_tgt_mr_rank1,
    input  wire [27:0] fsw_vref_ca,
    input  wire [27:0] fsw_vref_dq,
    output wire        fsw_init_load,
    output wire        fsw_init_cmd_valid,
    output reg  [ 3:0] fsw_init_cmd,
    output wire        fsw_init_cmd_rank,
    output wire [ 3:0] fsw_init_cmd_mrf,
    output wire [15:0] fsw_init_cmd_mrv,
    output wire        fsw_init_end,
    output reg         fsw_init_done,
    output reg         fsw_init_busy,
    output reg         fsw_reset_n,
    output reg  [ 1:0] fsw_cke
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // States
  // ===========================================================================
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SETTLE = 3'd1;
  localparam [STATE_W-1:0] ST_RESET = 3'd2;
  localparam [STATE_W-1:0] ST_CKE = 3'd3;
  localparam [STATE_W-1:0] ST_MRW = 3'd4;
  localparam [STATE_W-1:0] ST_ZQSTART = 3'd5;
  localparam [STATE_W-1:0] ST_ZQLATCH = 3'd6;
  localparam [STATE_W-1:0] ST_FINAL = 3'd7;

  // The register views are registered behind fsw_run_sp, so the timing copy
  // waits three cycles for them to follow a set-point change.
  localparam [PDM_INIT_W-1:0] SETTLE_CYCLES = 24'd3;

  localparam integer STEP_W = 3;
  localparam [STEP_W-1:0] LAST_STEP = 3'd7;

  reg [STATE_W-1:0] init_state_q;
  reg [PDM_INIT_W-1:0] init_wait_q;
  reg [STEP_W-1:0] init_step_q;
  reg init_rank_q;
  reg [PDM_TIM_W-1:0] init_tmrw_q;
  reg [PDM_TIM_W-1:0] init_tmrd_q;
  reg [PDM_TIM_W-1:0] init_tzqlat_q;
  reg [PDM_TZQCAL_W-1:0] init_tzqcal_q;

  // A wait of T loaded in cycle n lets the next step act in cycle n + T, and
  // never sooner than the next cycle.
  wire init_wait_done = (init_wait_q <= 24'd1);

  // An MRR issued before a later start still owes its response, which the
  // DRAM reset would swallow, so the reset waits for both channels to drain.
  wire init_settled = init_wait_done && (&chan_drained);
  wire init_last_rank = !(cfg_two_ranks && !init_rank_q);

  // ===========================================================================
  // Mode-register writes of one rank
  // ===========================================================================
  // Every field but VREF_DQ and VREF_CA is the same on both channels.
  reg [PDM_MRF_W-1:0] init_mrw_field;
  reg [PDM_MRV_W-1:0] init_mrw_value;
  reg [PDM_MRV_W-1:0] init_mrw_value_ch1;
  wire [31:0] init_mr_rank = init_rank_q ? cfg_tgt_mr_rank1 : cfg_tgt_mr_rank0;

  wire [PDM_VREF_W-1:0] init_vref_ca_ch0 = fsw_vref_ca[PDM_VREF_W*{1'b0, init_rank_q}+:PDM_VREF_W];
  wire [PDM_VREF_W-1:0] init_vref_ca_ch1 = fsw_vref_ca[PDM_VREF_W*{1'b1, init_rank_q}+:PDM_VREF_W];
  wire [PDM_VREF_W-1:0] init_vref_dq_ch0 = fsw_vref_dq[PDM_VREF_W*{1'b0, init_rank_q}+:PDM_VREF_W];
  wire [PDM_VREF_W-1:0] init_vref_dq_ch1 = fsw_vref_dq[PDM_VREF_W*{1'b1, init_rank_q}+:PDM_VREF_W];

  always @(*) begin
    case (init_step_q)
      3'd0: begin
        init_mrw_field = PDM_MRF_FSP_WR;
        init_mrw_value = 8'd0;
      end
      3'd1: begin
        init_mrw_field = PDM_MRF_FSP_OP;
        init_mrw_value = 8'd0;
      end
      3'd2: begin
        init_mrw_field = PDM_MRF_LATENCY;
        init_mrw_value = init_mr_rank[PDM_MR_LATENCY+:8];
      end
      3'd3: begin
        init_mrw_field = PDM_MRF_NWR;
        init_mrw_value = init_mr_rank[PDM_MR_NWR+:8];
      end
      3'd4: begin
        init_mrw_field = PDM_MRF_ODT_DQ;
        init_mrw_value = {4'd0, init_mr_rank[PDM_MR_ODT_DQ+:4]};
      end
      3'd5: begin
        init_mrw_field = PDM_MRF_ODT_CA;
        init_mrw_value = {4'd0, init_mr_rank[PDM_MR_ODT_CA+:4]};
      end
      3'd6: begin
        init_mrw_field = PDM_MRF_VREF_DQ;
        init_mrw_value = {1'b0, init_vref_dq_ch0};
      end
      default: begin
        init_mrw_field = PDM_MRF_VREF_CA;
        init_mrw_value = {1'b0, init_vref_ca_ch0};
      end
    endcase
    case (init_step_q)
      3'd6:    init_mrw_value_ch1 = {1'b0, init_vref_dq_ch1};
      3'd7:    init_mrw_value_ch1 = {1'b0, init_vref_ca_ch1};
      default: init_mrw_value_ch1 = init_mrw_value;
    endcase
  end

  // ===========================================================================
  // Requests to the sequencer
  // ===========================================================================
  // The sequencer registers these in the cycle they are raised, so its
  // outputs change exactly when a sequence of its own would change them.
  wire init_cmd_state = (init_state_q == ST_MRW) || (init_state_q == ST_ZQSTART) ||
      (init_state_q == ST_ZQLATCH);

  wire [2*PDM_MRV_W-1:0] init_mrw_pair = {init_mrw_value_ch1, init_mrw_value};

  assign fsw_init_load      = (init_state_q == ST_SETTLE) && init_settled;
  assign fsw_init_cmd_valid = init_cmd_state && init_wait_done;
  assign fsw_init_cmd_rank  = init_rank_q;
  assign fsw_init_cmd_mrf   = (init_state_q == ST_MRW) ? init_mrw_field : {PDM_MRF_W{1'b0}};
  assign fsw_init_cmd_mrv   = (init_state_q == ST_MRW) ? init_mrw_pair : {(2 * PDM_MRV_W) {1'b0}};
  assign fsw_init_end       = (init_state_q == ST_FINAL) && init_wait_done;

  always @(*) begin
    case (init_state_q)
      ST_ZQSTART: fsw_init_cmd = PDM_CMD_ZQSTART;
      ST_ZQLATCH: fsw_init_cmd = PDM_CMD_ZQLATCH;
      default:    fsw_init_cmd = PDM_CMD_MRW;
    endcase
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state_q  <= ST_IDLE;
      init_wait_q   <= {PDM_INIT_W{1'b0}};
      init_step_q   <= {STEP_W{1'b0}};
      init_rank_q   <= 1'b0;
      init_tmrw_q   <= {PDM_TIM_W{1'b1}};
      init_tmrd_q   <= {PDM_TIM_W{1'b1}};
      init_tzqlat_q <= {PDM_TIM_W{1'b1}};
      init_tzqcal_q <= {PDM_TZQCAL_W{1'b1}};
      fsw_init_done <= 1'b0;
      fsw_init_busy <= 1'b0;
      fsw_reset_n   <= 1'b0;
      fsw_cke       <= 2'b00;
    end else begin
      if (!init_wait_done) begin
        init_wait_q <= init_wait_q - 1'b1;
      end

      case (init_state_q)
        // Start, also after a completed sequence
        ST_IDLE: begin
          if (fsw_init_go) begin
            fsw_init_done <= 1'b0;
            fsw_init_busy <= 1'b1;
            init_wait_q   <= SETTLE_CYCLES;
            init_state_q  <= ST_SETTLE;
          end
        end

        // Timing copy of the boot set point, then the DRAM reset
        // A later start finds refresh and maintenance commands still in the
        // channels' issue pipelines, so RESET_n and CKE fall only here, three
        // cycles after INIT_BUSY at the earliest, once the last of them has
        // left the PHY port and every MRR has had its response.
        ST_SETTLE: begin
          if (init_settled) begin
            fsw_reset_n   <= 1'b0;
            fsw_cke       <= 2'b00;
            init_tmrw_q   <= cfg_tmrw;
            init_tmrd_q   <= cfg_tmrd;
            init_tzqlat_q <= cfg_tzqlat;
            init_tzqcal_q <= cfg_tzqcal;
            init_wait_q   <= cfg_init_reset;
            init_state_q  <= ST_RESET;
          end
        end

        // DRAM reset release
        ST_RESET: begin
          if (init_wait_done) begin
            fsw_reset_n  <= 1'b1;
            init_wait_q  <= cfg_init_cke;
            init_state_q <= ST_CKE;
          end
        end

        // CKE of every rank in use
        ST_CKE: begin
          if (init_wait_done) begin
            fsw_cke      <= {cfg_two_ranks, 1'b1};
            init_rank_q  <= 1'b0;
            init_step_q  <= {STEP_W{1'b0}};
            init_wait_q  <= cfg_init_cmd;
            init_state_q <= ST_MRW;
          end
        end

        // Boot set point into FSP slot 0
        // Every gap is applied whatever the rank, which is never shorter than
        // the rule between two commands to one rank.
        ST_MRW: begin
          if (init_wait_done) begin
            if (init_step_q != LAST_STEP) begin
              init_step_q <= init_step_q + 1'b1;
              init_wait_q <= {16'd0, init_tmrw_q};
            end else if (!init_last_rank) begin
              init_step_q <= {STEP_W{1'b0}};
              init_rank_q <= 1'b1;
              init_wait_q <= {16'd0, init_tmrw_q};
            end else begin
              init_rank_q  <= 1'b0;
              init_wait_q  <= {16'd0, init_tmrd_q};
              init_state_q <= ST_ZQSTART;
            end
          end
        end

        // ZQ calibration per rank
        ST_ZQSTART: begin
          if (init_wait_done) begin
            init_wait_q  <= {8'd0, init_tzqcal_q};
            init_state_q <= ST_ZQLATCH;
          end
        end

        ST_ZQLATCH: begin
          if (init_wait_done) begin
            init_wait_q <= {16'd0, init_tzqlat_q};
            if (!init_last_rank) begin
              init_rank_q  <= 1'b1;
              init_state_q <= ST_ZQSTART;
            end else begin
              init_state_q <= ST_FINAL;
            end
          end
        end

        // Traffic on once tZQLAT has passed
        default: begin
          if (init_wait_done) begin
            fsw_init_done <= 1'b1;
            fsw_init_busy <= 1'b0;
            init_rank_q   <= 1'b0;
            init_state_q  <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Bit 31 of MR_RANKn is reserved, and VREF_DQ comes with the trained codes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire init_unused = |{init_mr_rank[31], init_mr_rank[PDM_MR_VREF_DQ+:PDM_VREF_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
