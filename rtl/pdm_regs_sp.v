// =============================================================================
// pdm_regs_sp.v : set-point blocks, training results and views
// =============================================================================

module pdm_regs_sp (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          regs_write,
    input  wire [  31:0] regs_byte_mask,
    input  wire [  31:0] apb_pwdata,
    input  wire [  63:0] regs_sp_sel,
    input  wire [  15:0] regs_cat_sel,
    input  wire [   1:0] fsw_run_sp,
    input  wire [   1:0] fsw_tgt_sp,
    input  wire          cfg_two_ranks,
    input  wire          fsw_cat_commit,
    input  wire [   1:0] fsw_cat_sp,
    input  wire          fsw_cat_rank,
    input  wire [   1:0] chan_cat_rank_fail,
    input  wire [  11:0] chan_cat_res_tap,
    input  wire [  13:0] chan_cat_res_vref,
    input  wire [  11:0] chan_cat_res_width,
    output wire [2047:0] regs_sp_words,
    output wire [ 511:0] regs_cat_words,
    output reg  [   3:0] regs_usable_clear,
    output wire [   3:0] cfg_cat_trained,
    output wire [   7:0] cfg_trcd,
    output wire [   7:0] cfg_trppb,
    output wire [   7:0] cfg_trpab,
    output wire [   7:0] cfg_tras,
    output wire [   7:0] cfg_trc,
    output wire [   7:0] cfg_trrd,
    output wire [   7:0] cfg_tfaw,
    output wire [   7:0] cfg_trtp,
    output wire [   7:0] cfg_twrpre,
    output wire [   7:0] cfg_tccd,
    output wire [   7:0] cfg_trtrs,
    output wire [   7:0] cfg_trtw,
    output wire [   7:0] cfg_twtr,
    output wire [   7:0] cfg_twtrr,
    output wire [   7:0] cfg_tmrw,
    output wire [   7:0] cfg_tmrd,
    output wire [   7:0] cfg_trfcpb,
    output wire [   7:0] cfg_trfcab,
    output wire [   7:0] cfg_tpbr2pbr,
    output wire [   7:0] cfg_tmrr,
    output wire [   7:0] cfg_tzqlat,
    output wire [   7:0] cfg_derate,
    output wire [   7:0] cfg_wl,
    output wire [  15:0] cfg_tzqcal,
    output wire [  15:0] cfg_trefi,
    output wire          cfg_ref_all_bank,
    output wire [  23:0] cfg_mr4_interval,
    output wire [  23:0] cfg_zq_interval,
    output wire [  15:0] cfg_period,
    output wire [  15:0] cfg_tfc,
    output wire [  31:0] cfg_tgt_mr_rank0,
    output wire [  31:0] cfg_tgt_mr_rank1,
    output wire [  31:0] cfg_tgt_vref_ca,
    output wire [  15:0] cfg_tgt_vref_default,
    output wire [  15:0] cfg_tgt_period,
    output wire [  15:0] cfg_tgt_tfc,
    output wire [  15:0] cfg_tgt_trefi,
    output wire [  23:0] cfg_ca_delay
);

  // The shared includes declare every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Register tables
  // ===========================================================================
  localparam integer SP_SLOTS = 16;
  localparam integer SP_BLOCK_W = 32 * SP_SLOTS;
  localparam integer CAT_WORDS = 4;

  // Word slots inside a set-point block
  localparam integer SLOT_TIM0 = {28'd0, PDM_SP_TIM0[5:2]};
  localparam integer SLOT_TIM1 = {28'd0, PDM_SP_TIM1[5:2]};
  localparam integer SLOT_TIM2 = {28'd0, PDM_SP_TIM2[5:2]};
  localparam integer SLOT_TIM3 = {28'd0, PDM_SP_TIM3[5:2]};
  localparam integer SLOT_TIM4 = {28'd0, PDM_SP_TIM4[5:2]};
  localparam integer SLOT_TIM5 = {28'd0, PDM_SP_TIM5[5:2]};
  localparam integer SLOT_TZQCAL = {28'd0, PDM_SP_TZQCAL[5:2]};
  localparam integer SLOT_TREFI = {28'd0, PDM_SP_TREFI[5:2]};
  localparam integer SLOT_MR4_INTERVAL = {28'd0, PDM_SP_MR4_INTERVAL[5:2]};
  localparam integer SLOT_ZQ_INTERVAL = {28'd0, PDM_SP_ZQ_INTERVAL[5:2]};
  localparam integer SLOT_PERIOD = {28'd0, PDM_SP_PERIOD[5:2]};
  localparam integer SLOT_TFC = {28'd0, PDM_SP_TFC[5:2]};
  localparam integer SLOT_MR_RANK0 = {28'd0, PDM_SP_MR_RANK0[5:2]};
  localparam integer SLOT_MR_RANK1 = {28'd0, PDM_SP_MR_RANK1[5:2]};
  localparam integer SLOT_VREF_CA = {28'd0, PDM_SP_VREF_CA[5:2]};
  localparam integer SLOT_CA_DELAY = {28'd0, PDM_SP_CA_DELAY[5:2]};

  // Set-point registers by word slot
  function automatic [31:0] sp_mask(input integer word);
    case (word)
      0, 1, 2, 3, 4: sp_mask = 32'hFFFF_FFFF;
      5:             sp_mask = 32'h00FF_FFFF;
      6:             sp_mask = 32'h0000_FFFF;
      7:             sp_mask = 32'h0001_FFFF;
      8, 9:          sp_mask = 32'h00FF_FFFF;
      10, 11:        sp_mask = 32'h0000_FFFF;
      12, 13:        sp_mask = 32'h7FFF_FFFF;
      14:            sp_mask = 32'h0000_7F7F;
      15:            sp_mask = 32'h3F3F_3F3F;
      default:       sp_mask = 32'h0000_0000;
    endcase
  endfunction

  // Timing fields reset to all ones, mode-register values, delays and the
  // refresh mode to zero.
  function automatic [31:0] sp_reset(input integer word);
    if (word == SLOT_TREFI) begin
      sp_reset = 32'h0000_FFFF;
    end else begin
      sp_reset = (word < 12) ? sp_mask(word) : 32'h0000_0000;
    end
  endfunction

  // ===========================================================================
  // Training commit
  // ===========================================================================
  // Each channel stores the results of fsw_cat_rank, or marks the rank failed
  // and clears USABLE of the set point. The commit wins over a software write
  // of the same fields in the same cycle.
  reg [31:0] regs_commit_vref;
  reg [31:0] regs_commit_width;
  reg [31:0] regs_commit_flags;
  reg [31:0] regs_commit_delay;
  reg [31:0] regs_commit_vref_mask;
  reg [31:0] regs_commit_width_mask;
  reg [31:0] regs_commit_flags_mask;
  reg [31:0] regs_commit_delay_mask;

  integer commit_chan;
  always @(*) begin
    regs_commit_vref       = 32'd0;
    regs_commit_width      = 32'd0;
    regs_commit_flags      = 32'd0;
    regs_commit_delay      = 32'd0;
    regs_commit_vref_mask  = 32'd0;
    regs_commit_width_mask = 32'd0;
    regs_commit_flags_mask = 32'd0;
    regs_commit_delay_mask = 32'd0;
    regs_usable_clear      = {PDM_NUM_SP{1'b0}};
    for (commit_chan = 0; commit_chan < PDM_NUM_CHANNELS; commit_chan = commit_chan + 1) begin
      if (fsw_cat_commit) begin
        regs_commit_flags_mask[PDM_CAT_TRAINED+2*commit_chan+fsw_cat_rank] = 1'b1;
        regs_commit_flags_mask[PDM_CAT_FAILED+2*commit_chan+fsw_cat_rank]  = 1'b1;
        if (chan_cat_rank_fail[commit_chan]) begin
          regs_commit_flags[PDM_CAT_FAILED+2*commit_chan+fsw_cat_rank] = 1'b1;
          regs_usable_clear[fsw_cat_sp] = 1'b1;
        end else begin
          regs_commit_flags[PDM_CAT_TRAINED+2*commit_chan+fsw_cat_rank] = 1'b1;
          regs_commit_vref[16*commit_chan+8*fsw_cat_rank+:PDM_VREF_W] =
              chan_cat_res_vref[PDM_VREF_W*commit_chan+:PDM_VREF_W];
          regs_commit_vref_mask[16*commit_chan+8*fsw_cat_rank+:PDM_VREF_W] = {PDM_VREF_W{1'b1}};
          regs_commit_width[16*commit_chan+8*fsw_cat_rank+:PDM_TAP_W] =
              chan_cat_res_width[PDM_TAP_W*commit_chan+:PDM_TAP_W];
          regs_commit_width_mask[16*commit_chan+8*fsw_cat_rank+:PDM_TAP_W] = {PDM_TAP_W{1'b1}};
          regs_commit_delay[PDM_CA_DELAY_CH1*commit_chan+PDM_CA_DELAY_RANK1*fsw_cat_rank+:PDM_TAP_W] =
              chan_cat_res_tap[PDM_TAP_W*commit_chan+:PDM_TAP_W];
          regs_commit_delay_mask[PDM_CA_DELAY_CH1*commit_chan+PDM_CA_DELAY_RANK1*fsw_cat_rank+:PDM_TAP_W] =
              {PDM_TAP_W{1'b1}};
        end
      end
    end
  end

  // ===========================================================================
  // Set-point blocks
  // ===========================================================================
  wire [SP_BLOCK_W*PDM_NUM_SP-1:0] regs_sp_flat;

  genvar sp;
  genvar slot;
  generate
    for (sp = 0; sp < PDM_NUM_SP; sp = sp + 1) begin : g_sp
      for (slot = 0; slot < SP_SLOTS; slot = slot + 1) begin : g_slot
        localparam [31:0] MASK = sp_mask(slot);
        localparam [31:0] RESET = sp_reset(slot);
        reg [31:0] sp_q;
        wire [31:0] sp_we = regs_byte_mask & MASK;
        wire [31:0] sp_sw = (regs_write && regs_sp_sel[SP_SLOTS*sp+slot]) ?
            ((sp_q & ~sp_we) | (apb_pwdata & sp_we)) : sp_q;
        wire sp_commit = (slot == SLOT_CA_DELAY) && (fsw_cat_sp == sp);
        wire [31:0] sp_hw_mask = sp_commit ? regs_commit_delay_mask : 32'd0;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            sp_q <= RESET;
          end else begin
            sp_q <= (sp_sw & ~sp_hw_mask) | (regs_commit_delay & sp_hw_mask);
          end
        end

        assign regs_sp_flat[SP_BLOCK_W*sp+32*slot+:32] = sp_q;
      end
    end
  endgenerate

  // ===========================================================================
  // Training results
  // ===========================================================================
  localparam integer CAT_BLOCK_W = 32 * 3;

  wire [CAT_BLOCK_W*PDM_NUM_SP-1:0] regs_cat_flat;
  wire [PDM_NUM_SP-1:0] regs_cat_trained;

  genvar cat_sp;
  genvar cat_word;
  generate
    for (cat_sp = 0; cat_sp < PDM_NUM_SP; cat_sp = cat_sp + 1) begin : g_cat
      wire cat_commit = (fsw_cat_sp == cat_sp);
      wire [31:0] cat_flags;

      for (cat_word = 0; cat_word < 3; cat_word = cat_word + 1) begin : g_word
        localparam [31:0] MASK = (cat_word == 0) ? 32'h7F7F_7F7F :
            (cat_word == 1) ? 32'h3F3F_3F3F : 32'h0000_00FF;
        reg [31:0] cat_q;
        wire [31:0] cat_we = regs_byte_mask & MASK;
        wire [31:0] cat_sw = (regs_write && regs_cat_sel[CAT_WORDS*cat_sp+cat_word]) ?
            ((cat_q & ~cat_we) | (apb_pwdata & cat_we)) : cat_q;
        wire [31:0] cat_hw = (cat_word == 0) ? regs_commit_vref :
            (cat_word == 1) ? regs_commit_width : regs_commit_flags;
        wire [31:0] cat_hw_mask = !cat_commit ? 32'd0 : (cat_word == 0) ? regs_commit_vref_mask :
            (cat_word == 1) ? regs_commit_width_mask : regs_commit_flags_mask;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cat_q <= 32'd0;
          end else begin
            cat_q <= (cat_sw & ~cat_hw_mask) | (cat_hw & cat_hw_mask);
          end
        end

        assign regs_cat_flat[CAT_BLOCK_W*cat_sp+32*cat_word+:32] = cat_q;
      end

      // Every rank in use of both channels, index 2c + r
      assign cat_flags = regs_cat_flat[CAT_BLOCK_W*cat_sp+64+:32];
      assign regs_cat_trained[cat_sp] = cat_flags[PDM_CAT_TRAINED+0] &&
          cat_flags[PDM_CAT_TRAINED+2] && (!cfg_two_ranks ||
          (cat_flags[PDM_CAT_TRAINED+1] && cat_flags[PDM_CAT_TRAINED+3]));
    end
  endgenerate

  assign cfg_cat_trained = regs_cat_trained;

  // Read words, four per block with the fourth unmapped
  genvar read_sp;
  generate
    for (read_sp = 0; read_sp < PDM_NUM_SP; read_sp = read_sp + 1) begin : g_cat_read
      assign regs_cat_words[32*CAT_WORDS*read_sp+:32*CAT_WORDS] = {
        32'd0, regs_cat_flat[CAT_BLOCK_W*read_sp+:CAT_BLOCK_W]
      };
    end
  endgenerate

  assign regs_sp_words = regs_sp_flat;

  // ---------------------------------------------------------------------------
  // Running and target views
  // ---------------------------------------------------------------------------
  localparam integer RUN_SLOTS = 12;
  localparam integer TGT_SLOT = 10;
  localparam integer TGT_SLOTS = 5;
  localparam integer RUN_W = 32 * RUN_SLOTS;
  localparam integer TGT_W = 32 * TGT_SLOTS;
  localparam [RUN_W-1:0] RUN_RESET = {
    sp_reset(11),
    sp_reset(10),
    sp_reset(9),
    sp_reset(8),
    sp_reset(7),
    sp_reset(6),
    sp_reset(5),
    sp_reset(4),
    sp_reset(3),
    sp_reset(2),
    sp_reset(1),
    sp_reset(0)
  };
  localparam [TGT_W-1:0] TGT_RESET = {
    sp_reset(14), sp_reset(13), sp_reset(12), sp_reset(11), sp_reset(10)
  };

  localparam integer CA_DELAY_W = 2 * PDM_NUM_CHANNELS * PDM_TAP_W;
  localparam [PDM_TREFI_W-1:0] TREFI_RESET = {PDM_TREFI_W{1'b1}};

  // Only the view slots of a block are registered, and their reserved bits
  // are constant zero with no load.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SP_BLOCK_W-1:0] regs_run_block = regs_sp_flat[SP_BLOCK_W*fsw_run_sp+:SP_BLOCK_W];
  wire [ SP_BLOCK_W-1:0] regs_tgt_block = regs_sp_flat[SP_BLOCK_W*fsw_tgt_sp+:SP_BLOCK_W];
  reg  [      RUN_W-1:0] regs_run_q;
  reg  [ CA_DELAY_W-1:0] regs_run_ca_delay_q;
  reg  [      TGT_W-1:0] regs_tgt_q;
  reg  [PDM_TREFI_W-1:0] regs_tgt_trefi_q;
  reg  [           31:0] regs_tgt_vref_q;
  reg  [           31:0] regs_tgt_vref;
  wire [           31:0] regs_tgt_cat_vref;
  wire [           31:0] regs_tgt_cat_flags;
  wire [           31:0] regs_tgt_vref_word;
  wire [           31:0] regs_run_ca_word;
  wire [ CA_DELAY_W-1:0] regs_run_ca_delay;

  // CA delay taps, channel 1 rank 1 down to channel 0 rank 0
  assign regs_run_ca_word = regs_run_block[32*SLOT_CA_DELAY+:32];
  assign regs_run_ca_delay = {
    regs_run_ca_word[PDM_CA_DELAY_CH1+PDM_CA_DELAY_RANK1+:PDM_TAP_W],
    regs_run_ca_word[PDM_CA_DELAY_CH1+:PDM_TAP_W],
    regs_run_ca_word[PDM_CA_DELAY_RANK1+:PDM_TAP_W],
    regs_run_ca_word[0+:PDM_TAP_W]
  };

  // Trained codes replace the VREF_CA default rank by rank, channel c in the
  // half at 16 * c.
  assign regs_tgt_cat_vref = regs_cat_flat[CAT_BLOCK_W*fsw_tgt_sp+:32];
  assign regs_tgt_cat_flags = regs_cat_flat[CAT_BLOCK_W*fsw_tgt_sp+64+:32];
  assign regs_tgt_vref_word = regs_tgt_block[32*SLOT_VREF_CA+:32];

  integer vref_index;
  always @(*) begin
    regs_tgt_vref = 32'd0;
    for (vref_index = 0; vref_index < 2 * PDM_NUM_CHANNELS; vref_index = vref_index + 1) begin
      regs_tgt_vref[8*vref_index+:PDM_VREF_W] =
          regs_tgt_cat_flags[PDM_CAT_TRAINED+vref_index] ?
          regs_tgt_cat_vref[8*vref_index+:PDM_VREF_W] :
          regs_tgt_vref_word[8*(vref_index%2)+:PDM_VREF_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_run_q          <= RUN_RESET;
      regs_run_ca_delay_q <= {CA_DELAY_W{1'b0}};
      regs_tgt_q          <= TGT_RESET;
      regs_tgt_trefi_q    <= TREFI_RESET;
      regs_tgt_vref_q     <= 32'd0;
    end else begin
      regs_tgt_vref_q     <= regs_tgt_vref;
      regs_run_q          <= regs_run_block[RUN_W-1:0];
      regs_run_ca_delay_q <= regs_run_ca_delay;
      regs_tgt_q          <= regs_tgt_block[32*TGT_SLOT+:TGT_W];
      regs_tgt_trefi_q    <= regs_tgt_block[32*SLOT_TREFI+:PDM_TREFI_W];
    end
  end

  wire [31:0] regs_run_tim0 = regs_run_q[32*SLOT_TIM0+:32];
  wire [31:0] regs_run_tim1 = regs_run_q[32*SLOT_TIM1+:32];
  wire [31:0] regs_run_tim2 = regs_run_q[32*SLOT_TIM2+:32];
  wire [31:0] regs_run_tim3 = regs_run_q[32*SLOT_TIM3+:32];
  wire [31:0] regs_run_tim4 = regs_run_q[32*SLOT_TIM4+:32];
  wire [31:0] regs_run_tim5 = regs_run_q[32*SLOT_TIM5+:32];
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_trcd             = regs_run_tim0[7:0];
  assign cfg_trppb            = regs_run_tim0[15:8];
  assign cfg_trpab            = regs_run_tim0[23:16];
  assign cfg_tras             = regs_run_tim0[31:24];
  assign cfg_trc              = regs_run_tim1[7:0];
  assign cfg_trrd             = regs_run_tim1[15:8];
  assign cfg_tfaw             = regs_run_tim1[23:16];
  assign cfg_trtp             = regs_run_tim1[31:24];
  assign cfg_twrpre           = regs_run_tim2[7:0];
  assign cfg_tccd             = regs_run_tim2[15:8];
  assign cfg_trtrs            = regs_run_tim2[23:16];
  assign cfg_trtw             = regs_run_tim2[31:24];
  assign cfg_twtr             = regs_run_tim3[7:0];
  assign cfg_twtrr            = regs_run_tim3[15:8];
  assign cfg_tmrw             = regs_run_tim3[23:16];
  assign cfg_tmrd             = regs_run_tim3[31:24];
  assign cfg_trfcpb           = regs_run_tim4[7:0];
  assign cfg_trfcab           = regs_run_tim4[15:8];
  assign cfg_tpbr2pbr         = regs_run_tim4[23:16];
  assign cfg_tmrr             = regs_run_tim4[31:24];
  assign cfg_tzqlat           = regs_run_tim5[7:0];
  assign cfg_wl               = regs_run_tim5[15:8];
  assign cfg_derate           = regs_run_tim5[23:16];
  assign cfg_tzqcal           = regs_run_q[32*SLOT_TZQCAL+:PDM_TZQCAL_W];
  assign cfg_trefi            = regs_run_q[32*SLOT_TREFI+:PDM_TREFI_W];
  assign cfg_ref_all_bank     = regs_run_q[32*SLOT_TREFI+PDM_TREFI_ALL_BANK];
  assign cfg_mr4_interval     = regs_run_q[32*SLOT_MR4_INTERVAL+:PDM_INTERVAL_W];
  assign cfg_zq_interval      = regs_run_q[32*SLOT_ZQ_INTERVAL+:PDM_INTERVAL_W];
  assign cfg_period           = regs_run_q[32*SLOT_PERIOD+:PDM_NS_W];
  assign cfg_tfc              = regs_run_q[32*SLOT_TFC+:PDM_NS_W];
  assign cfg_ca_delay         = regs_run_ca_delay_q;

  assign cfg_tgt_mr_rank0     = regs_tgt_q[32*(SLOT_MR_RANK0-TGT_SLOT)+:32];
  assign cfg_tgt_mr_rank1     = regs_tgt_q[32*(SLOT_MR_RANK1-TGT_SLOT)+:32];
  assign cfg_tgt_vref_ca      = regs_tgt_vref_q;
  assign cfg_tgt_vref_default = regs_tgt_q[32*(SLOT_VREF_CA-TGT_SLOT)+:16];
  assign cfg_tgt_period       = regs_tgt_q[32*(SLOT_PERIOD-TGT_SLOT)+:PDM_NS_W];
  assign cfg_tgt_tfc          = regs_tgt_q[32*(SLOT_TFC-TGT_SLOT)+:PDM_NS_W];
  assign cfg_tgt_trefi        = regs_tgt_trefi_q;


endmodule
