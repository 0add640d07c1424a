// =============================================================================
// pdm_catrain.v : CA training sweep of one channel
// =============================================================================

module pdm_catrain (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       fsw_cat_start,
    input  wire       fsw_cat_rank,
    input  wire       fsw_cat_run,
    input  wire       ref_margin_ok,
    input  wire [6:0] cfg_vref_min,
    input  wire [6:0] cfg_vref_max,
    input  wire [3:0] cfg_vref_step,
    input  wire [3:0] cfg_tap_step,
    input  wire [5:0] cfg_min_width,
    input  wire [7:0] cfg_vref_settle,
    input  wire [7:0] cfg_delay_settle,
    input  wire [3:0] cfg_patterns,
    output reg        cat_session_end,
    output reg        cat_rank_done,
    output reg        cat_rank_fail,
    output reg        cat_attempt_fail,
    output reg  [5:0] cat_res_tap,
    output reg  [6:0] cat_res_vref,
    output reg  [5:0] cat_res_width,
    output reg        cat_delay_valid,
    output reg  [5:0] cat_delay,
    output reg        phy_ca_valid,
    output reg        phy_ca_rank,
    output reg  [5:0] phy_ca_pattern,
    output reg  [6:0] phy_ca_vref,
    input  wire       phy_ca_sample_valid,
    input  wire [5:0] phy_ca_sample
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "pdm_cat_limits.vh"

  // ===========================================================================
  // States
  // ===========================================================================
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_BEGIN = 4'd1;
  localparam [STATE_W-1:0] ST_SETTLE = 4'd2;
  localparam [STATE_W-1:0] ST_POINT = 4'd3;
  localparam [STATE_W-1:0] ST_EVAL = 4'd4;
  localparam [STATE_W-1:0] ST_STEP = 4'd5;
  localparam [STATE_W-1:0] ST_CENTRE = 4'd6;
  localparam [STATE_W-1:0] ST_SCAN = 4'd7;
  localparam [STATE_W-1:0] ST_CHOOSE = 4'd8;
  localparam [STATE_W-1:0] ST_FINAL = 4'd9;
  localparam [STATE_W-1:0] ST_RETRY = 4'd10;
  localparam [STATE_W-1:0] ST_DONE = 4'd11;

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================
  localparam integer INDEX_W = 5;
  localparam integer LEN_W = PDM_TAP_W + 1;
  localparam integer SETTLE_W = 9;
  localparam integer COUNT_W = 4;
  localparam integer STEP_W = 4;

  localparam [INDEX_W-1:0] INDEX_LAST = {INDEX_W{1'b1}};
  localparam [PDM_TAP_W-1:0] TAP_ZERO = {PDM_TAP_W{1'b0}};
  localparam [SETTLE_W-1:0] SETTLE_ZERO = {SETTLE_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [STEP_W-1:0] STEP_ONE = 4'd1;
  localparam [PDM_CA_W-1:0] LFSR_SEED = 6'b000001;

  // Maximal-length x^6 + x^5 + 1 sequence, one step per pattern
  function [PDM_CA_W-1:0] lfsr_next;
    input [PDM_CA_W-1:0] state;
    begin
      lfsr_next = {state[4:0], state[5] ^ state[4]};
    end
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  reg [STATE_W-1:0] cat_state_q;
  reg cat_run_q;
  reg cat_stop_q;
  reg cat_retry_q;
  reg cat_fine_q;
  reg [SETTLE_W-1:0] cat_settle_q;
  reg [SETTLE_W-1:0] cat_wake_q;

  // Sessions of the attempt without a completed point
  reg cat_progress_q;
  reg [PDM_CAT_STALL_W-1:0] cat_stall_q;

  // Point in progress
  reg [COUNT_W-1:0] cat_sent_q;
  reg [COUNT_W-1:0] cat_recv_q;
  reg cat_miss_q;
  reg cat_pass_q;
  reg [PDM_CA_W-1:0] cat_send_lfsr_q;
  reg [PDM_CA_W-1:0] cat_check_lfsr_q;
  reg cat_sample_valid_q;
  reg [PDM_CA_W-1:0] cat_sample_q;

  // Coarse code index and the last code of the pass
  reg [INDEX_W-1:0] cat_index_q;
  reg [INDEX_W-1:0] cat_last_q;

  // ===========================================================================
  // Sweep steps
  // ===========================================================================
  wire cat_run_rise = fsw_cat_run && !cat_run_q;
  wire cat_settled = (cat_settle_q == SETTLE_ZERO) && (cat_wake_q == SETTLE_ZERO);
  wire cat_point_go = fsw_cat_run && ref_margin_ok && !cat_stop_q && cat_settled && !cat_run_rise;
  wire [SETTLE_W-1:0] cat_delay_wait = {1'b0, cfg_delay_settle};
  wire cat_run_fall = !fsw_cat_run && cat_run_q;
  wire cat_sweeping = (cat_state_q == ST_SETTLE) || (cat_state_q == ST_POINT);
  wire cat_stalled = (cat_stall_q == PDM_CAT_STALL_SESSIONS);

  // A code step also moves the tap back to zero, so both settle times are
  // waited one after the other, as they are when the run rises.
  wire [SETTLE_W-1:0] cat_both_wait = {1'b0, cfg_vref_settle} + {1'b0, cfg_delay_settle};

  // A tap step of zero is taken as one, so that the coarse pass always ends.
  wire [STEP_W-1:0] cat_tap_step = (cat_fine_q || (cfg_tap_step == 4'd0)) ? STEP_ONE : cfg_tap_step;
  wire [LEN_W-1:0] cat_tap_next = {1'b0, cat_delay} + {3'd0, cat_tap_step};
  wire cat_tap_end = cat_tap_next[LEN_W-1];

  wire [PDM_VREF_W:0] cat_code_next = {1'b0, phy_ca_vref} + {4'd0, cfg_vref_step};
  wire cat_code_end = (cat_index_q == INDEX_LAST) || (cat_code_next > {1'b0, cfg_vref_max});

  // ===========================================================================
  // Sample check
  // ===========================================================================
  wire cat_mismatch = (cat_sample_q != cat_check_lfsr_q);
  wire [COUNT_W-1:0] cat_recv_next = cat_recv_q + 1'b1;
  wire cat_send_more = (cat_sent_q != cfg_patterns);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cat_sample_valid_q <= 1'b0;
      cat_sample_q       <= {PDM_CA_W{1'b0}};
    end else begin
      cat_sample_valid_q <= phy_ca_sample_valid;
      cat_sample_q       <= phy_ca_sample;
    end
  end

  // ===========================================================================
  // Windows and code choice
  // ===========================================================================
  wire cat_found;
  wire cat_entry_pass;
  wire cat_scan_done;
  wire cat_choice_found;
  wire [PDM_VREF_W-1:0] cat_choice;
  wire [PDM_TAP_W-1:0] cat_result_tap;
  wire [PDM_TAP_W-1:0] cat_result_width;
  wire cat_width_ok;

  // A start takes the cycle from every step of the sweep.
  wire cat_step = !fsw_cat_start;
  wire cat_sweep_restart = cat_step && (cat_state_q == ST_BEGIN);
  wire cat_sweep_clear = cat_step && (cat_state_q == ST_CHOOSE);
  wire cat_sweep_point = cat_step && (cat_state_q == ST_EVAL);
  wire cat_sweep_store = cat_step && (cat_state_q == ST_STEP) && !cat_fine_q && cat_tap_end;
  wire cat_sweep_scan_start = cat_step && (cat_state_q == ST_CENTRE) && cat_found;
  wire cat_sweep_scan = cat_step && (cat_state_q == ST_SCAN);

  // Run tracking outputs serve the leveling of the DQ trainer only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PDM_TAP_W-1:0] cat_run_first;
  wire [LEN_W-1:0] cat_run_len;
  /* verilator lint_on UNUSEDSIGNAL */

  pdm_train_sweep u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .swp_restart     (cat_sweep_restart),
      .swp_window_clear(cat_sweep_clear),
      .swp_point       (cat_sweep_point),
      .swp_pass        (cat_pass_q),
      .swp_tap         (cat_delay),
      .swp_store       (cat_sweep_store),
      .swp_index       (cat_index_q),
      .swp_scan_start  (cat_sweep_scan_start),
      .swp_scan        (cat_sweep_scan),
      .swp_last        (cat_last_q),
      .swp_peer_pass   (1'b1),
      .swp_grid        (1'b0),
      .cfg_code_base   (cfg_vref_min),
      .cfg_code_step   (cfg_vref_step),
      .cfg_min_width   (cfg_min_width),
      .swp_found       (cat_found),
      .swp_entry_pass  (cat_entry_pass),
      .swp_scan_done   (cat_scan_done),
      .swp_choice_found(cat_choice_found),
      .swp_choice      (cat_choice),
      .swp_res_tap     (cat_result_tap),
      .swp_res_width   (cat_result_width),
      .swp_width_ok    (cat_width_ok),
      .swp_run_first   (cat_run_first),
      .swp_run_len     (cat_run_len)
  );

  // The widest window always passes at its own centre, so a scan that ran
  // has found a code, and the code pass is taken inside the sweep unit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cat_unused_scan = cat_entry_pass ^ cat_choice_found;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cat_state_q      <= ST_IDLE;
      cat_stop_q       <= 1'b0;
      cat_retry_q      <= 1'b0;
      cat_fine_q       <= 1'b0;
      cat_settle_q     <= SETTLE_ZERO;
      cat_wake_q       <= SETTLE_ZERO;
      cat_progress_q   <= 1'b0;
      cat_stall_q      <= {PDM_CAT_STALL_W{1'b0}};
      cat_sent_q       <= COUNT_ZERO;
      cat_recv_q       <= COUNT_ZERO;
      cat_miss_q       <= 1'b0;
      cat_pass_q       <= 1'b0;
      cat_send_lfsr_q  <= LFSR_SEED;
      cat_check_lfsr_q <= LFSR_SEED;
      cat_index_q      <= {INDEX_W{1'b0}};
      cat_last_q       <= {INDEX_W{1'b0}};
      cat_rank_done    <= 1'b0;
      cat_rank_fail    <= 1'b0;
      cat_attempt_fail <= 1'b0;
      cat_res_tap      <= TAP_ZERO;
      cat_res_vref     <= {PDM_VREF_W{1'b0}};
      cat_res_width    <= TAP_ZERO;
      cat_delay        <= TAP_ZERO;
      phy_ca_valid     <= 1'b0;
      phy_ca_pattern   <= {PDM_CA_W{1'b0}};
      phy_ca_vref      <= {PDM_VREF_W{1'b0}};
    end else begin
      // Pulses
      phy_ca_valid     <= 1'b0;
      cat_attempt_fail <= 1'b0;

      // Settle counters
      // The first pattern reaches the port one cycle after a counter reads
      // zero, so every settle time holds one spare cycle for the path from
      // cat_delay to the PHY delay.
      if (cat_settle_q != SETTLE_ZERO) begin
        cat_settle_q <= cat_settle_q - 1'b1;
      end
      if (cat_run_rise) begin
        cat_wake_q <= cat_both_wait;
      end else if (cat_wake_q != SETTLE_ZERO) begin
        cat_wake_q <= cat_wake_q - 1'b1;
      end

      // Session stop
      // The stop is taken between points only, and the bookkeeping of the
      // last point and the table scan carry on behind it, since neither
      // reaches the DRAM.
      if (!fsw_cat_run) begin
        cat_stop_q <= 1'b0;
      end else if (!ref_margin_ok && (cat_state_q != ST_POINT)) begin
        cat_stop_q <= 1'b1;
      end

      // Stalled sessions
      // A run that ends with no point completed since it rose counts once, and
      // a completed point or a new attempt clears the count.
      if (cat_run_rise) begin
        cat_progress_q <= 1'b0;
      end else if (cat_state_q == ST_EVAL) begin
        cat_progress_q <= 1'b1;
      end
      if (cat_state_q == ST_EVAL) begin
        cat_stall_q <= {PDM_CAT_STALL_W{1'b0}};
      end else if (cat_run_fall && cat_sweeping && !cat_progress_q && !cat_stalled) begin
        cat_stall_q <= cat_stall_q + 1'b1;
      end

      if (fsw_cat_start) begin
        // New training of the rank
        cat_state_q     <= ST_BEGIN;
        cat_stall_q     <= {PDM_CAT_STALL_W{1'b0}};
        cat_retry_q     <= 1'b0;
        cat_stop_q      <= 1'b0;
        cat_send_lfsr_q <= cat_check_lfsr_q;
        cat_rank_done   <= 1'b0;
        cat_rank_fail   <= 1'b0;
        cat_res_tap     <= TAP_ZERO;
        cat_res_vref    <= {PDM_VREF_W{1'b0}};
        cat_res_width   <= TAP_ZERO;
      end else begin
        case (cat_state_q)
          // Start of an attempt at the first coarse code
          ST_BEGIN: begin
            cat_stall_q  <= {PDM_CAT_STALL_W{1'b0}};
            phy_ca_vref  <= cfg_vref_min;
            cat_delay    <= TAP_ZERO;
            cat_index_q  <= {INDEX_W{1'b0}};
            cat_fine_q   <= 1'b0;
            cat_settle_q <= cat_both_wait;
            if (cfg_vref_min > cfg_vref_max) begin
              cat_state_q <= ST_RETRY;
            end else begin
              cat_state_q <= ST_SETTLE;
            end
          end

          // Settle, then start a point if the refresh margin allows
          // An attempt whose sessions keep ending without a point fails as
          // the next run rises, so the rank end falls inside a session.
          ST_SETTLE: begin
            if (cat_stalled && fsw_cat_run) begin
              cat_state_q <= ST_RETRY;
            end else if (cat_point_go) begin
              cat_recv_q <= COUNT_ZERO;
              cat_miss_q <= 1'b0;
              if (cfg_patterns == COUNT_ZERO) begin
                cat_pass_q  <= 1'b1;
                cat_state_q <= ST_EVAL;
              end else begin
                phy_ca_valid    <= 1'b1;
                phy_ca_pattern  <= cat_send_lfsr_q;
                cat_send_lfsr_q <= lfsr_next(cat_send_lfsr_q);
                cat_sent_q      <= COUNT_ONE;
                cat_state_q     <= ST_POINT;
              end
            end
          end

          // Patterns out, samples checked
          // A point cut off by the run falling is dropped and sent again in
          // full, and its late samples are ignored outside this state.
          ST_POINT: begin
            if (!fsw_cat_run) begin
              cat_send_lfsr_q <= cat_check_lfsr_q;
              cat_state_q     <= ST_SETTLE;
            end else begin
              if (cat_send_more) begin
                phy_ca_valid    <= 1'b1;
                phy_ca_pattern  <= cat_send_lfsr_q;
                cat_send_lfsr_q <= lfsr_next(cat_send_lfsr_q);
                cat_sent_q      <= cat_sent_q + 1'b1;
              end
              if (cat_sample_valid_q) begin
                cat_check_lfsr_q <= lfsr_next(cat_check_lfsr_q);
                cat_recv_q       <= cat_recv_next;
                cat_miss_q       <= cat_miss_q || cat_mismatch;
                if (cat_recv_next == cfg_patterns) begin
                  cat_pass_q  <= !(cat_miss_q || cat_mismatch);
                  cat_state_q <= ST_EVAL;
                end
              end
            end
          end

          // Run and window update
          ST_EVAL: begin
            cat_state_q <= ST_STEP;
          end

          // Next tap, next code or end of pass
          ST_STEP: begin
            if (!cat_tap_end) begin
              cat_delay    <= cat_tap_next[PDM_TAP_W-1:0];
              cat_settle_q <= cat_delay_wait;
              cat_state_q  <= ST_SETTLE;
            end else if (cat_fine_q) begin
              cat_state_q <= ST_FINAL;
            end else begin
              cat_delay <= TAP_ZERO;
              if (cat_code_end) begin
                cat_last_q  <= cat_index_q;
                cat_state_q <= ST_CENTRE;
              end else begin
                cat_index_q  <= cat_index_q + 1'b1;
                phy_ca_vref  <= cat_code_next[PDM_VREF_W-1:0];
                cat_settle_q <= cat_both_wait;
                cat_state_q  <= ST_SETTLE;
              end
            end
          end

          // Centre tap of the widest coarse window
          ST_CENTRE: begin
            if (!cat_found) begin
              cat_state_q <= ST_RETRY;
            end else begin
              cat_state_q <= ST_SCAN;
            end
          end

          // Table scan, one entry per cycle
          ST_SCAN: begin
            if (cat_scan_done) begin
              cat_state_q <= ST_CHOOSE;
            end
          end

          // Fine pass at the chosen code
          ST_CHOOSE: begin
            phy_ca_vref  <= cat_choice;
            cat_delay    <= TAP_ZERO;
            cat_fine_q   <= 1'b1;
            cat_settle_q <= cat_both_wait;
            cat_state_q  <= ST_SETTLE;
          end

          // Width check and result
          ST_FINAL: begin
            if (cat_width_ok) begin
              cat_res_tap   <= cat_result_tap;
              cat_res_vref  <= phy_ca_vref;
              cat_res_width <= cat_result_width;
              cat_rank_done <= 1'b1;
              cat_state_q   <= ST_DONE;
            end else begin
              cat_state_q <= ST_RETRY;
            end
          end

          // One more attempt, then the rank fails
          ST_RETRY: begin
            if (!cat_retry_q) begin
              cat_retry_q      <= 1'b1;
              cat_attempt_fail <= 1'b1;
              cat_state_q      <= ST_BEGIN;
            end else begin
              cat_rank_fail <= 1'b1;
              cat_rank_done <= 1'b1;
              cat_state_q   <= ST_DONE;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Session status
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cat_run_q       <= 1'b0;
      cat_session_end <= 1'b0;
      cat_delay_valid <= 1'b0;
      phy_ca_rank     <= 1'b0;
    end else begin
      cat_run_q       <= fsw_cat_run;
      cat_session_end <= fsw_cat_run && (cat_stop_q || (cat_state_q == ST_DONE));
      cat_delay_valid <= fsw_cat_run && (cat_state_q != ST_IDLE);
      phy_ca_rank     <= fsw_cat_rank;
    end
  end

endmodule
