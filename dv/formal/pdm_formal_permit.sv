// =============================================================================
// pdm_formal_permit.sv : timing permit response and hold contract
// =============================================================================

module pdm_formal_permit #(
    parameter integer        ASSUME     = 0,
    parameter integer        SINCE_W    = 4,
    parameter         [15:0] BANKS      = 16'hffff,
    parameter         [ 2:0] KINDS      = 3'b111,
    parameter integer        COVERS     = 0,
    parameter integer        REACH_SPAN = 0
) (
    input wire               clk,
    input wire               rst_n,
    input wire               armed,
    input wire               acc_valid,
    input wire [        3:0] acc_cmd,
    input wire               acc_rank,
    input wire [        2:0] acc_bank,
    input wire [        3:0] acc_mrf,
    input wire [       15:0] bank_open,
    input wire [       15:0] act_ready,
    input wire [       15:0] pre_ready,
    input wire [       15:0] rd_ready,
    input wire [       15:0] wr_ready,
    input wire [SINCE_W-1:0] act_lo,
    input wire [SINCE_W-1:0] act_hi,
    input wire [SINCE_W-1:0] pre_lo,
    input wire [SINCE_W-1:0] pre_hi,
    input wire [SINCE_W-1:0] col_lo,
    input wire [SINCE_W-1:0] col_hi
);

  `include "pdm_defs.vh"

  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};

  // ===========================================================================
  // Clearing commands
  // ===========================================================================
  // A ready bit of cycle c covers the accepts up to c-2, so every count below
  // is zero two cycles after the accept that clears it. The lower and upper
  // figures are the shortest and longest load value of the rules that hold
  // the permit back, in cycles of that count.
  wire [3:0] acc_id = {acc_rank, acc_bank};
  wire acc_act = acc_valid && (acc_cmd == PDM_CMD_ACT);
  wire acc_pre = acc_valid && (acc_cmd == PDM_CMD_PRE);
  wire acc_rd = acc_valid && (acc_cmd == PDM_CMD_RD);
  wire acc_wr = acc_valid && (acc_cmd == PDM_CMD_WR);
  wire acc_refpb = acc_valid && (acc_cmd == PDM_CMD_REFPB);
  wire acc_mrr = acc_valid && (acc_cmd == PDM_CMD_MRR);
  wire acc_mpc = acc_valid && (acc_cmd == PDM_CMD_MPC);
  wire acc_wide = acc_valid && ((acc_cmd == PDM_CMD_REFAB) || (acc_cmd == PDM_CMD_MRW) ||
                                (acc_cmd == PDM_CMD_MRR) || (acc_cmd == PDM_CMD_ZQLATCH) ||
                                (acc_cmd == PDM_CMD_PREA));

  // MPC operations, timed as RD, WR or MRW of the rank
  wire acc_mpc_rd = acc_mpc && ((acc_mrf == PDM_MPC_RDDQ_CAL) || (acc_mrf == PDM_MPC_RD_FIFO));
  wire acc_mpc_wr = acc_mpc && (acc_mrf == PDM_MPC_WR_FIFO);
  wire acc_mpc_osc = acc_mpc && ((acc_mrf == PDM_MPC_OSC_START) || (acc_mrf == PDM_MPC_OSC_STOP));
  wire acc_col = acc_rd || acc_wr || acc_mrr || acc_mpc_rd || acc_mpc_wr;

  reg [15:0] open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 16'd0;
    end else begin
      open_q <= bank_open;
    end
  end

  genvar b;
  generate
    for (b = 0; b < 16; b = b + 1) begin : g_bank
      if (BANKS[b]) begin : g_used
        wire here = (acc_id == b);
        wire rank_here = (acc_rank == b[3]);
        wire wide = (acc_wide || acc_mpc_osc) && rank_here;
        wire act_clear = wide || ((acc_act || acc_refpb) && rank_here) || (acc_pre && here);
        wire pre_clear = wide || ((acc_act || acc_pre || acc_rd || acc_wr) && here);
        wire col_clear = wide || ((acc_act || acc_pre) && here) || acc_col;
        reg act_clear_q;
        reg pre_clear_q;
        reg col_clear_q;
        reg [SINCE_W-1:0] act_since_q;
        reg [SINCE_W-1:0] pre_since_q;
        reg [SINCE_W-1:0] col_since_q;
        reg act_ready_q;
        reg pre_ready_q;
        reg rd_ready_q;
        reg wr_ready_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            act_clear_q <= 1'b0;
            pre_clear_q <= 1'b0;
            col_clear_q <= 1'b0;
            act_since_q <= SINCE_MAX;
            pre_since_q <= SINCE_MAX;
            col_since_q <= SINCE_MAX;
            act_ready_q <= 1'b0;
            pre_ready_q <= 1'b0;
            rd_ready_q  <= 1'b0;
            wr_ready_q  <= 1'b0;
          end else begin
            act_clear_q <= act_clear;
            pre_clear_q <= pre_clear;
            col_clear_q <= col_clear;
            act_since_q <= act_clear_q ? {SINCE_W{1'b0}} :
                (act_since_q != SINCE_MAX) ? act_since_q + 1'b1 : act_since_q;
            pre_since_q <= pre_clear_q ? {SINCE_W{1'b0}} :
                (pre_since_q != SINCE_MAX) ? pre_since_q + 1'b1 : pre_since_q;
            col_since_q <= col_clear_q ? {SINCE_W{1'b0}} :
                (col_since_q != SINCE_MAX) ? col_since_q + 1'b1 : col_since_q;
            act_ready_q <= act_ready[b];
            pre_ready_q <= pre_ready[b];
            rd_ready_q <= rd_ready[b];
            wr_ready_q <= wr_ready[b];
          end
        end

        // Rise: up once the longest rule has run out from the last clear
        wire act_rise = !(!open_q[b] && (act_since_q >= act_hi)) || act_ready[b];
        wire pre_rise = !(open_q[b] && (pre_since_q >= pre_hi)) || pre_ready[b];
        wire rd_rise = !(open_q[b] && (col_since_q >= col_hi)) || rd_ready[b];
        wire wr_rise = !(open_q[b] && (col_since_q >= col_hi)) || wr_ready[b];

        // Floor: never up before the shortest rule has run out, nor in the
        // wrong bank state
        wire act_floor = !act_ready[b] || (!open_q[b] && (act_since_q >= act_lo));
        wire pre_floor = !pre_ready[b] || (open_q[b] && (pre_since_q >= pre_lo));
        wire rd_floor = !rd_ready[b] || (open_q[b] && (col_since_q >= col_lo));
        wire wr_floor = !wr_ready[b] || (open_q[b] && (col_since_q >= col_lo));

        // Hold: a permit falls only two cycles after a command that clears it
        wire act_hold = !(act_ready_q && !act_ready[b]) || (act_since_q == {SINCE_W{1'b0}});
        wire pre_hold = !(pre_ready_q && !pre_ready[b]) || (pre_since_q == {SINCE_W{1'b0}});
        wire rd_hold = !(rd_ready_q && !rd_ready[b]) || (col_since_q == {SINCE_W{1'b0}});
        wire wr_hold = !(wr_ready_q && !wr_ready[b]) || (col_since_q == {SINCE_W{1'b0}});

        if (ASSUME) begin : g_assume
          always @(*) begin
            if (armed) begin
              assume (act_rise && pre_rise && rd_rise && wr_rise);
              assume (act_floor && pre_floor && rd_floor && wr_floor);
              assume (act_hold && pre_hold && rd_hold && wr_hold);
            end
          end
        end else begin : g_assert
          always @(*) begin
            if (armed && KINDS[0]) begin
              a_permit_act_rise : assert (act_rise);
              a_permit_act_floor : assert (act_floor);
              a_permit_act_hold : assert (act_hold);
            end
            if (armed && KINDS[1]) begin
              a_permit_pre_rise : assert (pre_rise);
              a_permit_pre_floor : assert (pre_floor);
              a_permit_pre_hold : assert (pre_hold);
            end
            if (armed && KINDS[2]) begin
              a_permit_rd_rise : assert (rd_rise);
              a_permit_wr_rise : assert (wr_rise);
              a_permit_rd_floor : assert (rd_floor);
              a_permit_wr_floor : assert (wr_floor);
              a_permit_rd_hold : assert (rd_hold);
              a_permit_wr_hold : assert (wr_hold);
            end
          end
        end

        // Reach: a rise at the longest figure and a fall, on bank 0 of each
        // rank, which stand for the others by symmetry
        if (COVERS && (b[2:0] == 3'd0)) begin : g_covers
          always @(*) begin
            if (armed) begin
              c_permit_act_late :
              cover (act_ready[b] && !act_ready_q && (act_since_q == act_hi) && (act_hi > act_lo) &&
                    (act_hi >= REACH_SPAN));
              c_permit_pre_late :
              cover (pre_ready[b] && !pre_ready_q && (pre_since_q == pre_hi) && (pre_hi > pre_lo) &&
                    (pre_hi >= REACH_SPAN));
              c_permit_rd_late :
              cover (rd_ready[b] && !rd_ready_q && (col_since_q == col_hi) && (col_hi > col_lo) &&
                    (col_hi >= REACH_SPAN));
              c_permit_wr_late :
              cover (wr_ready[b] && !wr_ready_q && (col_since_q == col_hi) && (col_hi > col_lo) &&
                    (col_hi >= REACH_SPAN));
              c_permit_act_fall : cover (act_ready_q && !act_ready[b]);
              c_permit_pre_fall : cover (pre_ready_q && !pre_ready[b]);
              c_permit_col_fall : cover (rd_ready_q && !rd_ready[b] && wr_ready_q && !wr_ready[b]);
            end
          end
        end
      end
    end
  endgenerate

endmodule
