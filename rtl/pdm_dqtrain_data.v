// =============================================================================
// pdm_dqtrain_data.v : DQ training read-line check per lane
// =============================================================================

module pdm_dqtrain_data (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         chk_fifo,
    input  wire [  7:0] cfg_rd_pat_a,
    input  wire [  7:0] cfg_rd_pat_b,
    input  wire         dfi_train_rd_valid,
    input  wire [127:0] dfi_train_rd_data,
    output reg          chk_line_valid,
    output reg  [  1:0] chk_line_miss,
    output wire [  7:0] chk_seed
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "pdm_dqt_seed.vh"

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================
  localparam integer BEAT_W = 128;
  localparam integer WORD_W = 16;
  localparam integer WORDS = BEAT_W / WORD_W;
  localparam integer BYTE_W = 8;
  localparam integer SEED_W = 8;
  localparam [1:0] BEAT_LAST = 2'd3;

  // FIFO pattern, one step per 16-bit word
  function [WORD_W-1:0] word_next;
    input [WORD_W-1:0] value;
    begin
      word_next = (value >> 1) ^ (value[0] ? PDM_FIFO_LFSR_TAPS : {WORD_W{1'b0}});
    end
  endfunction

  // ===========================================================================
  // Input stage
  // ===========================================================================
  reg              chk_valid_s1;
  reg [BEAT_W-1:0] chk_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_s1 <= 1'b0;
      chk_data_s1  <= {BEAT_W{1'b0}};
    end else begin
      chk_valid_s1 <= dfi_train_rd_valid;
      chk_data_s1  <= dfi_train_rd_data;
    end
  end

  // ===========================================================================
  // Expected beat
  // ===========================================================================
  reg     [       1:0] chk_beat_q;
  reg     [SEED_W-1:0] chk_seed_q;
  reg     [WORD_W-1:0] chk_word_q;
  reg     [       1:0] chk_miss_q;

  wire    [WORD_W-1:0] chk_word_first = {chk_seed_q, ~chk_seed_q};
  wire    [WORD_W-1:0] chk_word_base = (chk_beat_q == 2'd0) ? chk_word_first : chk_word_q;

  reg     [BEAT_W-1:0] chk_expect;
  reg     [WORD_W-1:0] chk_word_run;
  integer              word;

  always @(*) begin
    chk_word_run = chk_word_base;
    for (word = 0; word < WORDS; word = word + 1) begin
      if (chk_fifo) begin
        chk_expect[WORD_W*word+:WORD_W] = chk_word_run;
      end else begin
        chk_expect[WORD_W*word+:WORD_W] = {2{{BYTE_W{cfg_rd_pat_a[word]}} ^ cfg_rd_pat_b}};
      end
      chk_word_run = word_next(chk_word_run);
    end
  end

  // Mismatch per lane, lane 0 in the low byte of every word
  reg [1:0] chk_beat_miss;
  integer lane;
  integer miss_word;

  always @(*) begin
    chk_beat_miss = 2'b00;
    for (lane = 0; lane < PDM_LANES; lane = lane + 1) begin
      for (miss_word = 0; miss_word < WORDS; miss_word = miss_word + 1) begin
        if (chk_data_s1[WORD_W*miss_word+BYTE_W*lane+:BYTE_W] !=
            chk_expect[WORD_W*miss_word+BYTE_W*lane+:BYTE_W]) begin
          chk_beat_miss[lane] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Line result
  // ===========================================================================
  wire chk_last = (chk_beat_q == BEAT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_beat_q     <= 2'd0;
      chk_seed_q     <= PDM_DQT_SEED_INIT;
      chk_word_q     <= {WORD_W{1'b0}};
      chk_miss_q     <= 2'b00;
      chk_line_valid <= 1'b0;
      chk_line_miss  <= 2'b00;
    end else begin
      chk_line_valid <= 1'b0;
      if (chk_valid_s1) begin
        chk_beat_q <= chk_beat_q + 1'b1;
        chk_word_q <= chk_word_run;
        if (chk_last) begin
          chk_miss_q     <= 2'b00;
          chk_line_valid <= 1'b1;
          chk_line_miss  <= chk_miss_q | chk_beat_miss;
          if (chk_fifo) begin
            chk_seed_q <= pdm_dqt_seed_next(chk_seed_q);
          end
        end else begin
          chk_miss_q <= chk_miss_q | chk_beat_miss;
        end
      end
    end
  end

  assign chk_seed = chk_seed_q;

endmodule
