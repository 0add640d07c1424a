// =============================================================================
// pdm_fsw_slot.v : FSP slot write through the channel port
// =============================================================================

module pdm_fsw_slot (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_slot_start,
    input  wire        fsw_slot_abort,
    input  wire        fsw_slot_index,
    input  wire        fsw_slot_vref_start,
    input  wire        fsw_slot_vref_rank,
    input  wire [ 1:0] fsw_slot_vref_chan,
    input  wire [13:0] chan_cat_res_vref,
    input  wire        fsw_slot_dq_start,
    input  wire [27:0] fsw_vref_dq,
    input  wire        cfg_two_ranks,
    input  wire [31:0] cfg_tgt_mr_rank0,
    input  wire [31:0] cfg_tgt_mr_rank1,
    input  wire [27:0] fsw_vref_ca,
    input  wire [ 1:0] chan_seq_accept,
    output reg  [ 1:0] fsw_seq_valid,
    output reg  [ 3:0] fsw_seq_cmd,
    output reg         fsw_seq_rank,
    output reg  [ 3:0] fsw_seq_mrf,
    output reg  [15:0] fsw_seq_mrv,
    output reg         fsw_slot_done
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "pdm_slot_field.vh"

  localparam integer FIELD_W = 3;
  localparam [FIELD_W-1:0] FIELD_LAST = 3'd6;
  localparam integer CHANNELS = 2;

  reg slot_busy_q;
  reg [FIELD_W-1:0] slot_field_q;
  reg slot_rank_q;
  reg slot_vref_q;
  reg slot_dq_q;
  reg [CHANNELS-1:0] slot_taken_q;

  // ===========================================================================
  // Field of the next write
  // ===========================================================================
  // VREF_CA differs between the channels, and so does VREF_DQ once the set
  // point has DQ results.
  reg [FIELD_W-1:0] slot_next_field;
  reg slot_next_rank;
  reg [PDM_MRF_W-1:0] slot_mrf;
  reg [PDM_MRV_W-1:0] slot_mrv_ch0;
  reg [PDM_MRV_W-1:0] slot_mrv_ch1;

  wire [31:0] slot_mr = slot_next_rank ? cfg_tgt_mr_rank1 : cfg_tgt_mr_rank0;
  wire [PDM_VREF_W-1:0] slot_dq_ch0 = fsw_vref_dq[PDM_VREF_W*{1'b0, slot_next_rank}+:PDM_VREF_W];
  wire [PDM_VREF_W-1:0] slot_dq_ch1 = fsw_vref_dq[PDM_VREF_W*{1'b1, slot_next_rank}+:PDM_VREF_W];
  wire [30:0] slot_mr_ch0 = {slot_dq_ch0, slot_mr[PDM_MR_VREF_DQ-1:0]};
  wire [PDM_VREF_W-1:0] slot_vref_ch0 = fsw_vref_ca[PDM_VREF_W*{1'b0, slot_next_rank}+:PDM_VREF_W];
  wire [PDM_VREF_W-1:0] slot_vref_ch1 = fsw_vref_ca[PDM_VREF_W*{1'b1, slot_next_rank}+:PDM_VREF_W];

  always @(*) begin
    {slot_mrf, slot_mrv_ch0} =
        pdm_slot_field(slot_next_field, fsw_slot_index, slot_mr_ch0, slot_vref_ch0);
    slot_mrv_ch1 = slot_mrv_ch0;
    if (slot_next_field == FIELD_LAST) begin
      slot_mrv_ch1 = {1'b0, slot_vref_ch1};
    end
    if (slot_next_field == PDM_SLOT_FIELD_VREF_DQ) begin
      slot_mrv_ch1 = {1'b0, slot_dq_ch1};
    end

    // Trained code of each channel after a training session
    if (fsw_slot_vref_start) begin
      slot_mrf     = PDM_MRF_VREF_CA;
      slot_mrv_ch0 = {1'b0, chan_cat_res_vref[0+:PDM_VREF_W]};
      slot_mrv_ch1 = {1'b0, chan_cat_res_vref[PDM_VREF_W+:PDM_VREF_W]};
    end
  end

  // ===========================================================================
  // Port handshake
  // ===========================================================================
  // A channel that takes the write lowers its valid in the next cycle. The
  // next write goes out once both channels have taken this one, so valid is
  // always low for at least one cycle between two writes.
  wire [CHANNELS-1:0] slot_taken = slot_taken_q | chan_seq_accept;
  wire slot_all_taken = slot_busy_q && (slot_taken_q == {CHANNELS{1'b1}});
  wire slot_last_field = (slot_field_q == FIELD_LAST);
  wire slot_rank_last = !(cfg_two_ranks && !slot_rank_q);
  wire slot_last = slot_vref_q || ((slot_dq_q || slot_last_field) && slot_rank_last);
  wire slot_present = fsw_slot_start || fsw_slot_vref_start || fsw_slot_dq_start ||
      (slot_all_taken && !slot_last);

  always @(*) begin
    if (fsw_slot_start) begin
      slot_next_field = 3'd0;
      slot_next_rank  = 1'b0;
    end else if (fsw_slot_vref_start) begin
      slot_next_field = FIELD_LAST;
      slot_next_rank  = fsw_slot_vref_rank;
    end else if (fsw_slot_dq_start) begin
      slot_next_field = PDM_SLOT_FIELD_VREF_DQ;
      slot_next_rank  = 1'b0;
    end else if (slot_dq_q) begin
      slot_next_field = PDM_SLOT_FIELD_VREF_DQ;
      slot_next_rank  = 1'b1;
    end else if (slot_last_field) begin
      slot_next_field = 3'd0;
      slot_next_rank  = 1'b1;
    end else begin
      slot_next_field = slot_field_q + 1'b1;
      slot_next_rank  = slot_rank_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q   <= 1'b0;
      slot_field_q  <= {FIELD_W{1'b0}};
      slot_rank_q   <= 1'b0;
      slot_vref_q   <= 1'b0;
      slot_dq_q     <= 1'b0;
      slot_taken_q  <= {CHANNELS{1'b0}};
      fsw_seq_valid <= {CHANNELS{1'b0}};
      fsw_seq_cmd   <= PDM_CMD_NOP;
      fsw_seq_rank  <= 1'b0;
      fsw_seq_mrf   <= {PDM_MRF_W{1'b0}};
      fsw_seq_mrv   <= {(2 * PDM_MRV_W) {1'b0}};
      fsw_slot_done <= 1'b0;
    end else begin
      fsw_slot_done <= 1'b0;
      fsw_seq_valid <= fsw_seq_valid & ~chan_seq_accept;
      slot_taken_q  <= slot_taken;

      if (fsw_slot_abort) begin
        slot_busy_q   <= 1'b0;
        fsw_seq_valid <= {CHANNELS{1'b0}};
      end else if (slot_present) begin
        slot_busy_q <= 1'b1;
        slot_vref_q   <= fsw_slot_vref_start || (slot_vref_q && !fsw_slot_start && !fsw_slot_dq_start);
        slot_dq_q <= fsw_slot_dq_start || (slot_dq_q && !fsw_slot_start && !fsw_slot_vref_start);
        slot_field_q <= slot_next_field;
        slot_rank_q <= slot_next_rank;
        slot_taken_q <= {CHANNELS{1'b0}};
        fsw_seq_valid <= {CHANNELS{1'b1}};
        fsw_seq_cmd <= PDM_CMD_MRW;
        fsw_seq_rank <= slot_next_rank;
        fsw_seq_mrf <= slot_mrf;
        fsw_seq_mrv <= {slot_mrv_ch1, slot_mrv_ch0};

        // Trained code only on the channels whose rank passed
        if (fsw_slot_vref_start) begin
          slot_taken_q  <= ~fsw_slot_vref_chan;
          fsw_seq_valid <= fsw_slot_vref_chan;
        end
      end else if (slot_all_taken) begin
        slot_busy_q   <= 1'b0;
        fsw_slot_done <= 1'b1;
      end
    end
  end

  // Bit 31 of MR_RANKn is reserved, and VREF_DQ comes with the trained codes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire slot_unused = |{slot_mr[31], slot_mr[PDM_MR_VREF_DQ+:PDM_VREF_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
