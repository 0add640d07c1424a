// =============================================================================
// pdm_regs_dq.v : DQ training, drift and lane result registers
// =============================================================================

module pdm_regs_dq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        apb_setup,
    input  wire [11:0] apb_paddr,
    input  wire        regs_write,
    input  wire [31:0] regs_byte_mask,
    input  wire [31:0] apb_pwdata,
    input  wire [ 1:0] fsw_run_sp,
    input  wire [ 1:0] fsw_tgt_sp,
    input  wire        cfg_two_ranks,
    input  wire        fsw_dqt_hold,
    input  wire        fsw_dqt_commit,
    input  wire        fsw_dqt_stale,
    input  wire [ 1:0] fsw_dqt_sp,
    input  wire [23:0] chan_dqt_res_wl,
    input  wire [23:0] chan_dqt_res_wr,
    input  wire [23:0] chan_dqt_res_rd,
    input  wire [27:0] chan_dqt_res_rd_vref,
    input  wire [13:0] chan_dqt_res_vref_dq,
    input  wire [31:0] chan_dqt_res_base,
    input  wire        fsw_dqt_fail_valid,
    input  wire [ 1:0] fsw_dqt_fail_sp,
    input  wire        fsw_dqt_fail_chan,
    input  wire        fsw_dqt_fail_rank,
    input  wire [ 1:0] fsw_dqt_fail_step,
    input  wire        fsw_dqt_fail_lane,
    input  wire        fsw_dqt_fail_retry,
    input  wire [ 1:0] chan_drift_count_valid,
    input  wire [ 1:0] chan_drift_count_rank,
    input  wire [31:0] chan_drift_count,
    input  wire [31:0] chan_drift_corr,
    input  wire [ 1:0] chan_drift_limit,
    output wire        regs_dq_hit,
    output reg  [31:0] regs_dq_word,
    output reg         regs_dqt_retrain,
    output wire        cfg_dqt_en,
    output wire        cfg_drift_en,
    output wire [ 3:0] cfg_lev_samples,
    output wire [ 3:0] cfg_lev_run,
    output wire [ 7:0] cfg_lev_settle,
    output wire [ 7:0] cfg_delay_settle,
    output wire [ 7:0] cfg_vref_settle,
    output wire [ 6:0] cfg_rd_vref_min,
    output wire [ 6:0] cfg_rd_vref_max,
    output wire [ 3:0] cfg_rd_vref_step,
    output wire [ 3:0] cfg_tap_step,
    output wire [ 5:0] cfg_min_width,
    output wire [ 6:0] cfg_wr_vref_min,
    output wire [ 6:0] cfg_wr_vref_max,
    output wire [ 3:0] cfg_wr_vref_step,
    output wire [ 3:0] cfg_patterns,
    output wire [ 7:0] cfg_rd_pat_a,
    output wire [ 7:0] cfg_rd_pat_b,
    output wire [ 3:0] cfg_dqt_valid,
    output wire [ 3:0] cfg_dqt_stale,
    output reg  [23:0] cfg_drift_interval,
    output reg  [15:0] cfg_drift_run,
    output reg  [ 7:0] cfg_drift_tpc,
    output reg  [ 6:0] cfg_drift_limit,
    output reg  [47:0] cfg_run_wl,
    output reg  [47:0] cfg_run_wr,
    output reg  [47:0] cfg_run_rd,
    output reg  [55:0] cfg_run_rd_vref,
    output reg  [63:0] cfg_run_base,
    output reg  [27:0] cfg_tgt_vref_dq,
    output reg         cfg_tgt_dq_valid
);

  // The shared includes declare every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer CHANNELS = PDM_NUM_CHANNELS;
  localparam integer RANKS = PDM_NUM_RANKS;
  localparam integer ENTRIES = PDM_NUM_SP * CHANNELS * RANKS;
  localparam integer LANE_DELAY_W = PDM_LANES * PDM_TAP_W;
  localparam integer LANE_VREF_W = PDM_LANES * PDM_VREF_W;
  localparam integer DRIFT_WORDS = 3;
  localparam integer STATUS_W = 2 * PDM_NUM_SP;

  // ===========================================================================
  // Decode
  // ===========================================================================
  // Set point s of the drift block sits at 0x260 + 0x10 * s, so s is the
  // block number less two.
  wire dq_ctrl_hit = (apb_paddr[11:5] == 7'h12) && (apb_paddr[4:2] != 3'd7);
  wire dq_drift_hit = (apb_paddr[11:4] >= 8'h26) && (apb_paddr[11:4] <= 8'h29) &&
      (apb_paddr[3:2] != 2'b11);
  wire dq_dstat_hit = (apb_paddr[11:4] == 8'h2A);
  wire dq_res_hit = (apb_paddr[11:8] == 4'h4);

  wire [1:0] dq_drift_sp = apb_paddr[5:4] - 2'd2;
  wire [3:0] dq_drift_index = {1'b0, dq_drift_sp, 1'b0} + {2'b00, dq_drift_sp} +
      {2'b00, apb_paddr[3:2]};
  assign regs_dq_hit = dq_ctrl_hit || dq_drift_hit || dq_dstat_hit || dq_res_hit;

  reg [5:0] dq_sel_ctrl_q;
  reg [PDM_NUM_SP*DRIFT_WORDS-1:0] dq_sel_drift_q;
  reg [4*ENTRIES-1:0] dq_sel_res_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_sel_ctrl_q  <= 6'd0;
      dq_sel_drift_q <= {(PDM_NUM_SP * DRIFT_WORDS) {1'b0}};
      dq_sel_res_q   <= {(4 * ENTRIES) {1'b0}};
    end else if (apb_setup) begin
      dq_sel_ctrl_q  <= 6'd0;
      dq_sel_drift_q <= {(PDM_NUM_SP * DRIFT_WORDS) {1'b0}};
      dq_sel_res_q   <= {(4 * ENTRIES) {1'b0}};
      if (dq_ctrl_hit && (apb_paddr[4:2] != 3'd6)) begin
        dq_sel_ctrl_q[apb_paddr[4:2]] <= 1'b1;
      end
      if (dq_drift_hit) begin
        dq_sel_drift_q[dq_drift_index] <= 1'b1;
      end
      if (dq_res_hit) begin
        dq_sel_res_q[apb_paddr[7:2]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Control and configuration
  // ===========================================================================
  // DQT_CTRL and DQT_CFG0 to DQT_CFG3, word w at 0x240 + 4w
  localparam integer CTRL_WORDS = 5;
  localparam [32*CTRL_WORDS-1:0] CTRL_MASKS = {
    PDM_REG_DQT_CFG3_RW,
    PDM_REG_DQT_CFG2_RW,
    PDM_REG_DQT_CFG1_RW,
    PDM_REG_DQT_CFG0_RW,
    PDM_REG_DQT_CTRL_RW
  };
  localparam [32*CTRL_WORDS-1:0] CTRL_RESETS = {
    PDM_REG_DQT_CFG3_RESET,
    PDM_REG_DQT_CFG2_RESET,
    PDM_REG_DQT_CFG1_RESET,
    PDM_REG_DQT_CFG0_RESET,
    PDM_REG_DQT_CTRL_RESET
  };

  wire [32*CTRL_WORDS-1:0] dq_ctrl_flat;
  wire [31:0] dq_ctrl_q = dq_ctrl_flat[0+:32];
  wire [31:0] dq_cfg0_q = dq_ctrl_flat[32+:32];
  wire [31:0] dq_cfg1_q = dq_ctrl_flat[64+:32];
  wire [31:0] dq_cfg2_q = dq_ctrl_flat[96+:32];
  wire [31:0] dq_cfg3_q = dq_ctrl_flat[128+:32];
  reg [STATUS_W-1:0] dq_status_q;
  reg [8:0] dq_fail_log_q;

  wire [31:0] dq_wdata = apb_pwdata & regs_byte_mask;
  wire [STATUS_W-1:0] dq_status_mask = regs_byte_mask[STATUS_W-1:0];

  // Written bits of a stored word
  function automatic [31:0] dq_merge(input [31:0] old, input [31:0] data, input [31:0] mask);
    dq_merge = (old & ~mask) | (data & mask);
  endfunction

  // Hardware events follow the software write, so an event in the cycle of
  // the write is never lost.
  wire [PDM_NUM_SP-1:0] dq_commit_bit = fsw_dqt_commit ? (4'b0001 << fsw_dqt_sp) : 4'b0000;
  wire [PDM_NUM_SP-1:0] dq_stale_bit = fsw_dqt_stale ? (4'b0001 << fsw_dqt_sp) : 4'b0000;
  wire [PDM_NUM_SP-1:0] dq_drift_bit = (|chan_drift_limit) ? (4'b0001 << fsw_run_sp) : 4'b0000;
  wire [STATUS_W-1:0] dq_status_sw = (regs_write && dq_sel_ctrl_q[5]) ?
      ((dq_status_q & ~dq_status_mask) | (apb_pwdata[STATUS_W-1:0] & dq_status_mask)) :
      dq_status_q;
  wire [PDM_NUM_SP-1:0] dq_valid_next = dq_status_sw[PDM_DQT_ST_VALID+:PDM_NUM_SP] | dq_commit_bit;
  wire [PDM_NUM_SP-1:0] dq_stale_next = (dq_status_sw[PDM_DQT_ST_STALE+:PDM_NUM_SP] &
      ~dq_commit_bit) | dq_stale_bit | dq_drift_bit;

  genvar ctrl_word;
  generate
    for (ctrl_word = 0; ctrl_word < CTRL_WORDS; ctrl_word = ctrl_word + 1) begin : g_ctrl
      localparam [31:0] MASK = CTRL_MASKS[32*ctrl_word+:32];
      reg [31:0] word_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_q <= CTRL_RESETS[32*ctrl_word+:32];
        end else if (regs_write && dq_sel_ctrl_q[ctrl_word]) begin
          word_q <= dq_merge(word_q, apb_pwdata, regs_byte_mask & MASK);
        end
      end

      assign dq_ctrl_flat[32*ctrl_word+:32] = word_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_status_q      <= {STATUS_W{1'b0}};
      dq_fail_log_q    <= 9'd0;
      regs_dqt_retrain <= 1'b0;
    end else begin
      regs_dqt_retrain <= regs_write && dq_sel_ctrl_q[0] && dq_wdata[PDM_DQT_CTRL_RETRAIN];
      dq_status_q <= {dq_stale_next, dq_valid_next};
      if (fsw_dqt_fail_valid) begin
        dq_fail_log_q <= {
          fsw_dqt_fail_retry,
          fsw_dqt_fail_lane,
          fsw_dqt_fail_step,
          fsw_dqt_fail_rank,
          fsw_dqt_fail_chan,
          fsw_dqt_fail_sp,
          1'b1
        };
      end
    end
  end

  assign cfg_dqt_en       = dq_ctrl_q[PDM_DQT_CTRL_DQT_EN];
  assign cfg_drift_en     = dq_ctrl_q[PDM_DQT_CTRL_DRIFT_EN];
  assign cfg_lev_samples  = dq_cfg0_q[PDM_DQT_LEV_SAMPLES+:4];
  assign cfg_lev_run      = dq_cfg0_q[PDM_DQT_LEV_RUN+:4];
  assign cfg_lev_settle   = dq_cfg0_q[PDM_DQT_LEV_SETTLE+:8];
  assign cfg_delay_settle = dq_cfg0_q[PDM_DQT_DELAY_SETTLE+:8];
  assign cfg_vref_settle  = dq_cfg0_q[PDM_DQT_VREF_SETTLE+:8];
  assign cfg_rd_vref_min  = dq_cfg1_q[PDM_DQT_RD_VREF_MIN+:PDM_VREF_W];
  assign cfg_rd_vref_max  = dq_cfg1_q[PDM_DQT_RD_VREF_MAX+:PDM_VREF_W];
  assign cfg_rd_vref_step = dq_cfg1_q[PDM_DQT_RD_VREF_STEP+:4];
  assign cfg_tap_step     = dq_cfg1_q[PDM_DQT_TAP_STEP+:4];
  assign cfg_min_width    = dq_cfg1_q[PDM_DQT_MIN_WIDTH+:PDM_TAP_W];
  assign cfg_wr_vref_min  = dq_cfg2_q[PDM_DQT_WR_VREF_MIN+:PDM_VREF_W];
  assign cfg_wr_vref_max  = dq_cfg2_q[PDM_DQT_WR_VREF_MAX+:PDM_VREF_W];
  assign cfg_wr_vref_step = dq_cfg2_q[PDM_DQT_WR_VREF_STEP+:4];
  assign cfg_patterns     = dq_cfg2_q[PDM_DQT_PATTERNS+:4];
  assign cfg_rd_pat_a     = dq_cfg3_q[PDM_DQT_RD_PAT_A+:8];
  assign cfg_rd_pat_b     = dq_cfg3_q[PDM_DQT_RD_PAT_B+:8];
  assign cfg_dqt_valid    = dq_status_q[PDM_DQT_ST_VALID+:PDM_NUM_SP];
  assign cfg_dqt_stale    = dq_status_q[PDM_DQT_ST_STALE+:PDM_NUM_SP];

  // ===========================================================================
  // Drift registers per set point
  // ===========================================================================
  wire [32*PDM_NUM_SP-1:0] dq_interval_flat;
  wire [32*PDM_NUM_SP-1:0] dq_run_flat;
  wire [32*PDM_NUM_SP-1:0] dq_limit_flat;

  genvar sp;
  generate
    for (sp = 0; sp < PDM_NUM_SP; sp = sp + 1) begin : g_drift
      reg [31:0] interval_q;
      reg [31:0] run_q;
      reg [31:0] limit_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          interval_q <= PDM_DRIFT_INTERVAL_RESET;
          run_q      <= PDM_DRIFT_RUN_RESET;
          limit_q    <= PDM_DRIFT_LIMIT_RESET;
        end else if (regs_write) begin
          if (dq_sel_drift_q[DRIFT_WORDS*sp+0]) begin
            interval_q <= dq_merge(interval_q, apb_pwdata, regs_byte_mask & PDM_DRIFT_INTERVAL_RW);
          end
          if (dq_sel_drift_q[DRIFT_WORDS*sp+1]) begin
            run_q <= dq_merge(run_q, apb_pwdata, regs_byte_mask & PDM_DRIFT_RUN_RW);
          end
          if (dq_sel_drift_q[DRIFT_WORDS*sp+2]) begin
            limit_q <= dq_merge(limit_q, apb_pwdata, regs_byte_mask & PDM_DRIFT_LIMIT_RW);
          end
        end
      end

      assign dq_interval_flat[32*sp+:32] = interval_q;
      assign dq_run_flat[32*sp+:32]      = run_q;
      assign dq_limit_flat[32*sp+:32]    = limit_q;
    end
  endgenerate

  // ===========================================================================
  // Drift status per rank
  // ===========================================================================
  reg [CHANNELS*RANKS*PDM_OSC_W-1:0] dq_count_q;

  integer count_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_count_q <= {(CHANNELS * RANKS * PDM_OSC_W) {1'b0}};
    end else begin
      for (count_index = 0; count_index < CHANNELS * RANKS; count_index = count_index + 1) begin
        if (chan_drift_count_valid[count_index/RANKS] &&
            (chan_drift_count_rank[count_index/RANKS] == count_index[0])) begin
          dq_count_q[PDM_OSC_W*count_index+:PDM_OSC_W] <=
              chan_drift_count[PDM_OSC_W*(count_index/RANKS)+:PDM_OSC_W];
        end
      end
    end
  end

  // ===========================================================================
  // Lane results
  // ===========================================================================
  // A committed training writes every rank in use on both channels. Rank 0
  // of a two-rank device is taken from the copy made when it passed, since
  // the trainers then hold the results of rank 1.
  reg [CHANNELS*LANE_DELAY_W-1:0] hold_wl_q;
  reg [CHANNELS*LANE_DELAY_W-1:0] hold_wr_q;
  reg [CHANNELS*LANE_DELAY_W-1:0] hold_rd_q;
  reg [CHANNELS*LANE_VREF_W-1:0] hold_rd_vref_q;
  reg [CHANNELS*PDM_VREF_W-1:0] hold_vref_dq_q;
  reg [CHANNELS*PDM_OSC_W-1:0] hold_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wl_q      <= {(CHANNELS * LANE_DELAY_W) {1'b0}};
      hold_wr_q      <= {(CHANNELS * LANE_DELAY_W) {1'b0}};
      hold_rd_q      <= {(CHANNELS * LANE_DELAY_W) {1'b0}};
      hold_rd_vref_q <= {(CHANNELS * LANE_VREF_W) {1'b0}};
      hold_vref_dq_q <= {(CHANNELS * PDM_VREF_W) {1'b0}};
      hold_base_q    <= {(CHANNELS * PDM_OSC_W) {1'b0}};
    end else if (fsw_dqt_hold) begin
      hold_wl_q      <= chan_dqt_res_wl;
      hold_wr_q      <= chan_dqt_res_wr;
      hold_rd_q      <= chan_dqt_res_rd;
      hold_rd_vref_q <= chan_dqt_res_rd_vref;
      hold_vref_dq_q <= chan_dqt_res_vref_dq;
      hold_base_q    <= chan_dqt_res_base;
    end
  end

  wire [32*ENTRIES-1:0] dq_wl_flat;
  wire [32*ENTRIES-1:0] dq_wr_flat;
  wire [32*ENTRIES-1:0] dq_rd_flat;
  wire [32*ENTRIES-1:0] dq_vref_flat;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_res
      localparam integer ENTRY_INDEX = entry / (CHANNELS * RANKS);
      localparam [PDM_SP_W-1:0] ENTRY_SP = ENTRY_INDEX[PDM_SP_W-1:0];
      localparam integer ENTRY_CHAN = (entry / RANKS) % CHANNELS;
      localparam integer ENTRY_RANK = entry % RANKS;

      reg [31:0] wl_q;
      reg [31:0] wr_q;
      reg [31:0] rd_q;
      reg [31:0] vref_q;

      wire from_hold = cfg_two_ranks && (ENTRY_RANK == 0);
      wire        commit = fsw_dqt_commit && (fsw_dqt_sp == ENTRY_SP) &&
          (cfg_two_ranks || (ENTRY_RANK == 0));
      wire [LANE_DELAY_W-1:0] res_wl = from_hold ? hold_wl_q[LANE_DELAY_W*ENTRY_CHAN+:LANE_DELAY_W] :
          chan_dqt_res_wl[LANE_DELAY_W*ENTRY_CHAN+:LANE_DELAY_W];
      wire [LANE_DELAY_W-1:0] res_wr = from_hold ? hold_wr_q[LANE_DELAY_W*ENTRY_CHAN+:LANE_DELAY_W] :
          chan_dqt_res_wr[LANE_DELAY_W*ENTRY_CHAN+:LANE_DELAY_W];
      wire [LANE_DELAY_W-1:0] res_rd = from_hold ? hold_rd_q[LANE_DELAY_W*ENTRY_CHAN+:LANE_DELAY_W] :
          chan_dqt_res_rd[LANE_DELAY_W*ENTRY_CHAN+:LANE_DELAY_W];
      wire [LANE_VREF_W-1:0] res_rd_vref = from_hold ?
          hold_rd_vref_q[LANE_VREF_W*ENTRY_CHAN+:LANE_VREF_W] :
          chan_dqt_res_rd_vref[LANE_VREF_W*ENTRY_CHAN+:LANE_VREF_W];
      wire [PDM_VREF_W-1:0] res_vref_dq = from_hold ?
          hold_vref_dq_q[PDM_VREF_W*ENTRY_CHAN+:PDM_VREF_W] :
          chan_dqt_res_vref_dq[PDM_VREF_W*ENTRY_CHAN+:PDM_VREF_W];
      wire [PDM_OSC_W-1:0] res_base = from_hold ? hold_base_q[PDM_OSC_W*ENTRY_CHAN+:PDM_OSC_W] :
          chan_dqt_res_base[PDM_OSC_W*ENTRY_CHAN+:PDM_OSC_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wl_q   <= PDM_DQ_WL_RESET;
          wr_q   <= PDM_DQ_WR_RESET;
          rd_q   <= PDM_DQ_RD_RESET;
          vref_q <= PDM_DQ_VREF_RESET;
        end else if (commit) begin
          wl_q <= {18'd0, res_wl[PDM_TAP_W+:PDM_TAP_W], 2'd0, res_wl[0+:PDM_TAP_W]};
          wr_q <= {18'd0, res_wr[PDM_TAP_W+:PDM_TAP_W], 2'd0, res_wr[0+:PDM_TAP_W]};
          rd_q <= {
            1'b0,
            res_rd_vref[PDM_VREF_W+:PDM_VREF_W],
            1'b0,
            res_rd_vref[0+:PDM_VREF_W],
            2'd0,
            res_rd[PDM_TAP_W+:PDM_TAP_W],
            2'd0,
            res_rd[0+:PDM_TAP_W]
          };
          vref_q <= {res_base, 9'd0, res_vref_dq};
        end else if (regs_write) begin
          if (dq_sel_res_q[4*entry+0]) begin
            wl_q <= dq_merge(wl_q, apb_pwdata, regs_byte_mask & PDM_DQ_WL_RW);
          end
          if (dq_sel_res_q[4*entry+1]) begin
            wr_q <= dq_merge(wr_q, apb_pwdata, regs_byte_mask & PDM_DQ_WR_RW);
          end
          if (dq_sel_res_q[4*entry+2]) begin
            rd_q <= dq_merge(rd_q, apb_pwdata, regs_byte_mask & PDM_DQ_RD_RW);
          end
          if (dq_sel_res_q[4*entry+3]) begin
            vref_q <= dq_merge(vref_q, apb_pwdata, regs_byte_mask & PDM_DQ_VREF_RW);
          end
        end
      end

      assign dq_wl_flat[32*entry+:32]   = wl_q;
      assign dq_wr_flat[32*entry+:32]   = wr_q;
      assign dq_rd_flat[32*entry+:32]   = rd_q;
      assign dq_vref_flat[32*entry+:32] = vref_q;
    end
  endgenerate

  // ===========================================================================
  // Views of the running and target set points
  // ===========================================================================
  // The views are registered, as are those of the set-point blocks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_drift_interval <= PDM_DRIFT_INTERVAL_RESET[23:0];
      cfg_drift_run      <= PDM_DRIFT_RUN_RESET[15:0];
      cfg_drift_tpc      <= PDM_DRIFT_RUN_RESET[PDM_DRIFT_TPC+:PDM_TPC_W];
      cfg_drift_limit    <= PDM_DRIFT_LIMIT_RESET[6:0];
      cfg_tgt_dq_valid   <= 1'b0;
    end else begin
      cfg_drift_interval <= dq_interval_flat[32*fsw_run_sp+:24];
      cfg_drift_run      <= dq_run_flat[32*fsw_run_sp+:16];
      cfg_drift_tpc      <= dq_run_flat[32*fsw_run_sp+PDM_DRIFT_TPC+:PDM_TPC_W];
      cfg_drift_limit    <= dq_limit_flat[32*fsw_run_sp+:7];
      cfg_tgt_dq_valid   <= cfg_dqt_valid[fsw_tgt_sp];
    end
  end

  // Channel c rank r of each view at index 2c + r
  genvar view;
  generate
    for (view = 0; view < CHANNELS * RANKS; view = view + 1) begin : g_view
      localparam [8:0] LANE1 = PDM_DQ_LANE1[8:0];
      localparam [8:0] VREF1 = PDM_DQ_RD_VREF1[8:0];
      localparam [8:0] VREF0 = PDM_DQ_RD_VREF0[8:0];
      localparam [8:0] BASELINE = PDM_DQ_BASELINE[8:0];
      localparam [8:0] VREF_DQ = PDM_DQ_VREF_DQ[8:0];
      localparam [1:0] VIEW = view;

      wire [8:0] run_base = {fsw_run_sp, VIEW, 5'd0};
      wire [8:0] tgt_base = {fsw_tgt_sp, VIEW, 5'd0};
      wire [LANE_DELAY_W-1:0] run_wl = {
        dq_wl_flat[run_base+LANE1+:PDM_TAP_W], dq_wl_flat[run_base+:PDM_TAP_W]
      };
      wire [LANE_DELAY_W-1:0] run_wr = {
        dq_wr_flat[run_base+LANE1+:PDM_TAP_W], dq_wr_flat[run_base+:PDM_TAP_W]
      };
      wire [LANE_DELAY_W-1:0] run_rd = {
        dq_rd_flat[run_base+LANE1+:PDM_TAP_W], dq_rd_flat[run_base+:PDM_TAP_W]
      };
      wire [LANE_VREF_W-1:0] run_rd_vref = {
        dq_rd_flat[run_base+VREF1+:PDM_VREF_W], dq_rd_flat[run_base+VREF0+:PDM_VREF_W]
      };
      wire [PDM_OSC_W-1:0] run_osc = dq_vref_flat[run_base+BASELINE+:PDM_OSC_W];
      wire [PDM_VREF_W-1:0] tgt_vref = dq_vref_flat[tgt_base+VREF_DQ+:PDM_VREF_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_run_wl[LANE_DELAY_W*view+:LANE_DELAY_W]    <= {LANE_DELAY_W{1'b0}};
          cfg_run_wr[LANE_DELAY_W*view+:LANE_DELAY_W]    <= {LANE_DELAY_W{1'b0}};
          cfg_run_rd[LANE_DELAY_W*view+:LANE_DELAY_W]    <= {LANE_DELAY_W{1'b0}};
          cfg_run_rd_vref[LANE_VREF_W*view+:LANE_VREF_W] <= {LANE_VREF_W{1'b0}};
          cfg_run_base[PDM_OSC_W*view+:PDM_OSC_W]        <= {PDM_OSC_W{1'b0}};
          cfg_tgt_vref_dq[PDM_VREF_W*view+:PDM_VREF_W]   <= {PDM_VREF_W{1'b0}};
        end else begin
          cfg_run_wl[LANE_DELAY_W*view+:LANE_DELAY_W]    <= run_wl;
          cfg_run_wr[LANE_DELAY_W*view+:LANE_DELAY_W]    <= run_wr;
          cfg_run_rd[LANE_DELAY_W*view+:LANE_DELAY_W]    <= run_rd;
          cfg_run_rd_vref[LANE_VREF_W*view+:LANE_VREF_W] <= run_rd_vref;
          cfg_run_base[PDM_OSC_W*view+:PDM_OSC_W]        <= run_osc;
          cfg_tgt_vref_dq[PDM_VREF_W*view+:PDM_VREF_W]   <= tgt_vref;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Read data
  // ===========================================================================
  wire [3:0] rd_res = apb_paddr[7:4];
  wire [1:0] rd_rank_index = apb_paddr[3:2];

  always @(*) begin
    regs_dq_word = 32'd0;
    if (dq_ctrl_hit) begin
      case (apb_paddr[4:2])
        3'd0:    regs_dq_word = dq_ctrl_q;
        3'd1:    regs_dq_word = dq_cfg0_q;
        3'd2:    regs_dq_word = dq_cfg1_q;
        3'd3:    regs_dq_word = dq_cfg2_q;
        3'd4:    regs_dq_word = dq_cfg3_q;
        3'd5:    regs_dq_word = {24'd0, dq_status_q};
        default: regs_dq_word = {23'd0, dq_fail_log_q};
      endcase
    end
    if (dq_drift_hit) begin
      case (apb_paddr[3:2])
        2'd0:    regs_dq_word = dq_interval_flat[32*dq_drift_sp+:32];
        2'd1:    regs_dq_word = dq_run_flat[32*dq_drift_sp+:32];
        default: regs_dq_word = dq_limit_flat[32*dq_drift_sp+:32];
      endcase
    end
    if (dq_dstat_hit) begin
      regs_dq_word = {
        8'd0,
        chan_drift_corr[PDM_CORR_W*rd_rank_index+:PDM_CORR_W],
        dq_count_q[PDM_OSC_W*rd_rank_index+:PDM_OSC_W]
      };
    end
    if (dq_res_hit) begin
      case (apb_paddr[3:2])
        2'd0:    regs_dq_word = dq_wl_flat[32*rd_res+:32];
        2'd1:    regs_dq_word = dq_wr_flat[32*rd_res+:32];
        2'd2:    regs_dq_word = dq_rd_flat[32*rd_res+:32];
        default: regs_dq_word = dq_vref_flat[32*rd_res+:32];
      endcase
    end
  end

  // The byte offset of a word is ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire dq_unused_addr = |apb_paddr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
