// =============================================================================
// pdm_fsw.v : initialization and set-point sequencer
// =============================================================================

module pdm_fsw (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        regs_init_start,
    input  wire        cfg_two_ranks,
    input  wire [ 1:0] cfg_boot_sp,
    input  wire [23:0] cfg_init_reset,
    input  wire [23:0] cfg_init_cke,
    input  wire [23:0] cfg_init_cmd,
    input  wire [ 7:0] cfg_tmrw,
    input  wire [ 7:0] cfg_tmrd,
    input  wire [ 7:0] cfg_tzqlat,
    input  wire [15:0] cfg_tzqcal,
    input  wire [31:0] cfg_tgt_mr_rank0,
    input  wire [31:0] cfg_tgt_mr_rank1,
    input  wire [15:0] cfg_tgt_vref_ca,
    output reg  [ 1:0] fsw_run_sp,
    output reg  [ 1:0] fsw_tgt_sp,
    output reg         fsw_tim_load,
    output reg         fsw_traffic_en,
    output reg         fsw_init_done,
    output reg         fsw_init_busy,
    output wire        fsw_pullin_req,
    output reg         seq_cmd_valid,
    output reg  [ 3:0] seq_cmd,
    output reg         seq_cmd_rank,
    output reg  [ 3:0] seq_cmd_mrf,
    output reg  [ 7:0] seq_cmd_mrv,
    output reg         fsw_reset_n,
    output reg  [ 1:0] fsw_cke,
    output wire        phy_freq_req,
    output wire [ 1:0] phy_freq_sp,
    input  wire        phy_freq_ack,
    input  wire        phy_freq_ready,
    input  wire [ 1:0] phy_freq_ready_sp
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

  reg [STATE_W-1:0] fsw_state_q;
  reg [PDM_INIT_W-1:0] fsw_wait_q;
  reg [STEP_W-1:0] fsw_step_q;
  reg fsw_rank_q;
  reg [PDM_TIM_W-1:0] fsw_tmrw_q;
  reg [PDM_TIM_W-1:0] fsw_tmrd_q;
  reg [PDM_TIM_W-1:0] fsw_tzqlat_q;
  reg [PDM_TZQCAL_W-1:0] fsw_tzqcal_q;

  // A wait of T loaded in cycle n lets the next step act in cycle n + T, and
  // never sooner than the next cycle.
  wire fsw_wait_done = (fsw_wait_q <= 24'd1);
  wire fsw_last_rank = !(cfg_two_ranks && !fsw_rank_q);

  // ===========================================================================
  // Mode-register writes of one rank
  // ===========================================================================
  reg [PDM_MRF_W-1:0] fsw_mrw_field;
  reg [PDM_MRV_W-1:0] fsw_mrw_value;
  wire [31:0] fsw_mr_rank = fsw_rank_q ? cfg_tgt_mr_rank1 : cfg_tgt_mr_rank0;
  wire [  PDM_VREF_W-1:0] fsw_vref_ca = fsw_rank_q ?
      cfg_tgt_vref_ca[PDM_VREFCA_RANK1+:PDM_VREF_W] : cfg_tgt_vref_ca[PDM_VREFCA_RANK0+:PDM_VREF_W];

  always @(*) begin
    case (fsw_step_q)
      3'd0: begin
        fsw_mrw_field = PDM_MRF_FSP_WR;
        fsw_mrw_value = 8'd0;
      end
      3'd1: begin
        fsw_mrw_field = PDM_MRF_FSP_OP;
        fsw_mrw_value = 8'd0;
      end
      3'd2: begin
        fsw_mrw_field = PDM_MRF_LATENCY;
        fsw_mrw_value = fsw_mr_rank[PDM_MR_LATENCY+:8];
      end
      3'd3: begin
        fsw_mrw_field = PDM_MRF_NWR;
        fsw_mrw_value = fsw_mr_rank[PDM_MR_NWR+:8];
      end
      3'd4: begin
        fsw_mrw_field = PDM_MRF_ODT_DQ;
        fsw_mrw_value = {4'd0, fsw_mr_rank[PDM_MR_ODT_DQ+:4]};
      end
      3'd5: begin
        fsw_mrw_field = PDM_MRF_ODT_CA;
        fsw_mrw_value = {4'd0, fsw_mr_rank[PDM_MR_ODT_CA+:4]};
      end
      3'd6: begin
        fsw_mrw_field = PDM_MRF_VREF_DQ;
        fsw_mrw_value = {1'b0, fsw_mr_rank[PDM_MR_VREF_DQ+:PDM_VREF_W]};
      end
      default: begin
        fsw_mrw_field = PDM_MRF_VREF_CA;
        fsw_mrw_value = {1'b0, fsw_vref_ca};
      end
    endcase
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsw_state_q    <= ST_IDLE;
      fsw_wait_q     <= {PDM_INIT_W{1'b0}};
      fsw_step_q     <= {STEP_W{1'b0}};
      fsw_rank_q     <= 1'b0;
      fsw_tmrw_q     <= {PDM_TIM_W{1'b1}};
      fsw_tmrd_q     <= {PDM_TIM_W{1'b1}};
      fsw_tzqlat_q   <= {PDM_TIM_W{1'b1}};
      fsw_tzqcal_q   <= {PDM_TZQCAL_W{1'b1}};
      fsw_run_sp     <= {PDM_SP_W{1'b0}};
      fsw_tgt_sp     <= {PDM_SP_W{1'b0}};
      fsw_tim_load   <= 1'b0;
      fsw_traffic_en <= 1'b0;
      fsw_init_done  <= 1'b0;
      fsw_init_busy  <= 1'b0;
      fsw_reset_n    <= 1'b0;
      fsw_cke        <= 2'b00;
      seq_cmd_valid  <= 1'b0;
      seq_cmd        <= PDM_CMD_NOP;
      seq_cmd_rank   <= 1'b0;
      seq_cmd_mrf    <= {PDM_MRF_W{1'b0}};
      seq_cmd_mrv    <= {PDM_MRV_W{1'b0}};
    end else begin
      fsw_tim_load  <= 1'b0;
      seq_cmd_valid <= 1'b0;
      if (!fsw_wait_done) begin
        fsw_wait_q <= fsw_wait_q - 1'b1;
      end

      case (fsw_state_q)
        // Start, also after a completed sequence
        ST_IDLE: begin
          if (regs_init_start) begin
            fsw_run_sp     <= cfg_boot_sp;
            fsw_tgt_sp     <= cfg_boot_sp;
            fsw_traffic_en <= 1'b0;
            fsw_init_done  <= 1'b0;
            fsw_init_busy  <= 1'b1;
            fsw_reset_n    <= 1'b0;
            fsw_cke        <= 2'b00;
            fsw_wait_q     <= SETTLE_CYCLES;
            fsw_state_q    <= ST_SETTLE;
          end
        end

        // Timing copy of the boot set point
        ST_SETTLE: begin
          if (fsw_wait_done) begin
            fsw_tim_load <= 1'b1;
            fsw_tmrw_q   <= cfg_tmrw;
            fsw_tmrd_q   <= cfg_tmrd;
            fsw_tzqlat_q <= cfg_tzqlat;
            fsw_tzqcal_q <= cfg_tzqcal;
            fsw_wait_q   <= cfg_init_reset;
            fsw_state_q  <= ST_RESET;
          end
        end

        // DRAM reset release
        ST_RESET: begin
          if (fsw_wait_done) begin
            fsw_reset_n <= 1'b1;
            fsw_wait_q  <= cfg_init_cke;
            fsw_state_q <= ST_CKE;
          end
        end

        // CKE of every rank in use
        ST_CKE: begin
          if (fsw_wait_done) begin
            fsw_cke     <= {cfg_two_ranks, 1'b1};
            fsw_rank_q  <= 1'b0;
            fsw_step_q  <= {STEP_W{1'b0}};
            fsw_wait_q  <= cfg_init_cmd;
            fsw_state_q <= ST_MRW;
          end
        end

        // Boot set point into FSP slot 0
        // Every gap is applied whatever the rank, which is never shorter than
        // the rule between two commands to one rank.
        ST_MRW: begin
          if (fsw_wait_done) begin
            seq_cmd_valid <= 1'b1;
            seq_cmd       <= PDM_CMD_MRW;
            seq_cmd_rank  <= fsw_rank_q;
            seq_cmd_mrf   <= fsw_mrw_field;
            seq_cmd_mrv   <= fsw_mrw_value;
            if (fsw_step_q != LAST_STEP) begin
              fsw_step_q <= fsw_step_q + 1'b1;
              fsw_wait_q <= {16'd0, fsw_tmrw_q};
            end else if (!fsw_last_rank) begin
              fsw_step_q <= {STEP_W{1'b0}};
              fsw_rank_q <= 1'b1;
              fsw_wait_q <= {16'd0, fsw_tmrw_q};
            end else begin
              fsw_rank_q  <= 1'b0;
              fsw_wait_q  <= {16'd0, fsw_tmrd_q};
              fsw_state_q <= ST_ZQSTART;
            end
          end
        end

        // ZQ calibration per rank
        ST_ZQSTART: begin
          if (fsw_wait_done) begin
            seq_cmd_valid <= 1'b1;
            seq_cmd       <= PDM_CMD_ZQSTART;
            seq_cmd_rank  <= fsw_rank_q;
            seq_cmd_mrf   <= {PDM_MRF_W{1'b0}};
            seq_cmd_mrv   <= {PDM_MRV_W{1'b0}};
            fsw_wait_q    <= {8'd0, fsw_tzqcal_q};
            fsw_state_q   <= ST_ZQLATCH;
          end
        end

        ST_ZQLATCH: begin
          if (fsw_wait_done) begin
            seq_cmd_valid <= 1'b1;
            seq_cmd       <= PDM_CMD_ZQLATCH;
            seq_cmd_rank  <= fsw_rank_q;
            fsw_wait_q    <= {16'd0, fsw_tzqlat_q};
            if (!fsw_last_rank) begin
              fsw_rank_q  <= 1'b1;
              fsw_state_q <= ST_ZQSTART;
            end else begin
              fsw_state_q <= ST_FINAL;
            end
          end
        end

        // Traffic on once tZQLAT has passed
        default: begin
          if (fsw_wait_done) begin
            fsw_init_done  <= 1'b1;
            fsw_traffic_en <= 1'b1;
            fsw_init_busy  <= 1'b0;
            fsw_rank_q     <= 1'b0;
            fsw_state_q    <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Frequency handshake
  // ===========================================================================
  // The controller stays at the boot set point, so no switch or refresh
  // pull-in is ever requested and the PHY handshake inputs are not read.
  assign phy_freq_req   = 1'b0;
  assign phy_freq_sp    = fsw_run_sp;
  assign fsw_pullin_req = 1'b0;

  // Besides the handshake, bit 31 of MR_RANKn and bits 7 and 15 of VREF_CA are
  // reserved and read as zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fsw_unused = |{
    phy_freq_ack,
    phy_freq_ready,
    phy_freq_ready_sp,
    fsw_mr_rank[31],
    cfg_tgt_vref_ca[15],
    cfg_tgt_vref_ca[7]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
