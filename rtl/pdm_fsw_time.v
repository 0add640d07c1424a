// =============================================================================
// pdm_fsw_time.v : switch time base, tFC timer and step time-out
// =============================================================================

module pdm_fsw_time (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fsw_period_start,
    input  wire [15:0] fsw_period_cur,
    input  wire        fsw_period_req_load,
    input  wire [15:0] fsw_period_req,
    input  wire        fsw_period_known,
    input  wire        fsw_period_unknown,
    input  wire        fsw_period_window,
    input  wire        fsw_period_ack_now,
    input  wire        fsw_tfc_load,
    input  wire [16:0] fsw_tfc_value,
    input  wire        fsw_out_load,
    input  wire [ 7:0] fsw_out_value,
    input  wire        fsw_out_stop,
    output wire        fsw_tfc_done,
    output wire        fsw_out_expired
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  `include "pdm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TFC_W = PDM_NS_W + 1;

  // ===========================================================================
  // Running period
  // ===========================================================================
  // The current period is the clock known to run, or the shorter of the two
  // candidates while the clock is not known.
  reg [PDM_NS_W-1:0] time_cur_q;
  reg [PDM_NS_W-1:0] time_req_q;
  reg [PDM_NS_W-1:0] time_min_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_cur_q <= {PDM_NS_W{1'b1}};
      time_req_q <= {PDM_NS_W{1'b1}};
      time_min_q <= {PDM_NS_W{1'b1}};
    end else begin
      if (fsw_period_start) begin
        time_cur_q <= fsw_period_cur;
      end else if (fsw_period_known) begin
        time_cur_q <= time_req_q;
      end else if (fsw_period_unknown) begin
        time_cur_q <= time_min_q;
      end
      if (fsw_period_start || fsw_period_req_load) begin
        time_req_q <= fsw_period_req;
      end
      time_min_q <= (time_req_q < time_cur_q) ? time_req_q : time_cur_q;
    end
  end

  // The acknowledge is taken straight from the port in its own cycle, since
  // the new clock may already run in it. Both sums are formed and the late
  // select sits behind the adders.
  wire [PDM_NS_W-1:0] time_base = fsw_period_window ? time_min_q : time_cur_q;

  // ===========================================================================
  // Time base
  // ===========================================================================
  reg  [PDM_NS_W-1:0] time_acc_q;
  reg                 time_tick_q;

  wire [  PDM_NS_W:0] time_sum_base = {1'b0, time_acc_q} + {1'b0, time_base};
  wire [  PDM_NS_W:0] time_sum_min = {1'b0, time_acc_q} + {1'b0, time_min_q};
  wire [  PDM_NS_W:0] time_sum = fsw_period_ack_now ? time_sum_min : time_sum_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_acc_q  <= {PDM_NS_W{1'b0}};
      time_tick_q <= 1'b0;
    end else begin
      time_acc_q  <= time_sum[PDM_NS_W-1:0];
      time_tick_q <= time_sum[PDM_NS_W];
    end
  end

  // ===========================================================================
  // tFC timer
  // ===========================================================================
  // The timer is loaded with tFC less one, so it has run out once a subtract
  // goes negative and the sign bit alone decides.
  reg  [TFC_W-1:0] time_tfc_q;
  reg              time_tfc_done_q;

  wire [TFC_W-1:0] time_tfc_base = time_tfc_q - {1'b0, time_base};
  wire [TFC_W-1:0] time_tfc_min = time_tfc_q - {1'b0, time_min_q};
  wire [TFC_W-1:0] time_tfc_next = fsw_period_ack_now ? time_tfc_min : time_tfc_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_tfc_q      <= {TFC_W{1'b0}};
      time_tfc_done_q <= 1'b1;
    end else if (fsw_tfc_load) begin
      time_tfc_q      <= fsw_tfc_value;
      time_tfc_done_q <= 1'b0;
    end else if (!time_tfc_done_q) begin
      time_tfc_q      <= time_tfc_next;
      time_tfc_done_q <= time_tfc_next[TFC_W-1];
    end
  end

  // A load in flight hides the old timer.
  assign fsw_tfc_done = (time_tfc_done_q || time_tfc_next[TFC_W-1]) && !fsw_tfc_load;

  // ===========================================================================
  // Step time-out
  // ===========================================================================
  // A tick in the load cycle belongs to the time before the step.
  reg [PDM_FSW_TO_W-1:0] time_out_cnt_q;
  reg                    time_out_armed_q;
  reg                    time_out_expired_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_out_cnt_q     <= {PDM_FSW_TO_W{1'b0}};
      time_out_armed_q   <= 1'b0;
      time_out_expired_q <= 1'b0;
    end else if (fsw_out_load) begin
      time_out_cnt_q     <= fsw_out_value;
      time_out_armed_q   <= 1'b1;
      time_out_expired_q <= 1'b0;
    end else if (fsw_out_stop) begin
      time_out_armed_q   <= 1'b0;
      time_out_expired_q <= 1'b0;
    end else if (time_out_armed_q && time_tick_q && !time_out_expired_q) begin
      if (time_out_cnt_q == {PDM_FSW_TO_W{1'b0}}) begin
        time_out_expired_q <= 1'b1;
      end else begin
        time_out_cnt_q <= time_out_cnt_q - 1'b1;
      end
    end
  end

  // A load or stop in flight hides the expiry of the step before.
  assign fsw_out_expired = time_out_expired_q && !fsw_out_load && !fsw_out_stop;

endmodule
