// =============================================================================
// pdm_train_sweep.v : eye windows, centre and code choice of a sweep
// =============================================================================

module pdm_train_sweep (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       swp_restart,
    input  wire       swp_window_clear,
    input  wire       swp_point,
    input  wire       swp_pass,
    input  wire [5:0] swp_tap,
    input  wire       swp_store,
    input  wire [4:0] swp_index,
    input  wire       swp_scan_start,
    input  wire       swp_scan,
    input  wire [4:0] swp_last,
    input  wire       swp_peer_pass,
    input  wire       swp_grid,
    input  wire [6:0] cfg_code_base,
    input  wire [3:0] cfg_code_step,
    input  wire [5:0] cfg_min_width,
    output wire       swp_found,
    output wire       swp_entry_pass,
    output wire       swp_scan_done,
    output wire       swp_choice_found,
    output wire [6:0] swp_choice,
    output wire [5:0] swp_res_tap,
    output wire [5:0] swp_res_width,
    output wire       swp_width_ok,
    output wire [5:0] swp_run_first,
    output wire [6:0] swp_run_len
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================
  localparam integer INDEX_W = 5;
  localparam integer CODES = 32;
  localparam integer LEN_W = PDM_TAP_W + 1;
  localparam integer VLEN_W = INDEX_W + 1;
  localparam integer ENTRY_W = 1 + 2 * PDM_TAP_W;

  localparam [PDM_TAP_W-1:0] TAP_ZERO = {PDM_TAP_W{1'b0}};
  localparam [PDM_TAP_W-1:0] WIDTH_MAX = {PDM_TAP_W{1'b1}};
  localparam [LEN_W-1:0] LEN_ZERO = {LEN_W{1'b0}};
  localparam [VLEN_W-1:0] VLEN_ZERO = {VLEN_W{1'b0}};

  // ===========================================================================
  // State
  // ===========================================================================
  // Tap runs, window of the code or of the fine pass, widest coarse window
  reg [PDM_TAP_W-1:0] swp_run_first_q;
  reg [LEN_W-1:0] swp_run_len_q;
  reg [PDM_TAP_W-1:0] swp_win_s_q;
  reg [PDM_TAP_W-1:0] swp_win_e_q;
  reg [LEN_W-1:0] swp_win_len_q;
  reg [PDM_TAP_W-1:0] swp_best_s_q;
  reg [PDM_TAP_W-1:0] swp_best_e_q;
  reg [LEN_W-1:0] swp_best_len_q;

  // Code choice
  reg [PDM_TAP_W-1:0] swp_centre_q;
  reg swp_scan_issue_q;
  reg swp_scan_data_q;
  reg [INDEX_W-1:0] swp_scan_addr_q;
  reg [INDEX_W-1:0] swp_scan_index_q;
  reg [PDM_VREF_W-1:0] swp_scan_code_q;
  reg [PDM_VREF_W-1:0] swp_vrun_first_q;
  reg [VLEN_W-1:0] swp_vrun_len_q;
  reg [PDM_VREF_W-1:0] swp_vbest_lo_q;
  reg [PDM_VREF_W-1:0] swp_vbest_hi_q;
  reg [VLEN_W-1:0] swp_vbest_len_q;

  // ===========================================================================
  // Runs and windows
  // ===========================================================================
  wire [LEN_W-1:0] swp_run_len_next = swp_run_len_q + 1'b1;
  wire [PDM_TAP_W-1:0] swp_run_first_next = (swp_run_len_q == LEN_ZERO) ? swp_tap : swp_run_first_q;
  wire swp_run_wider = (swp_run_len_next > swp_win_len_q);
  wire swp_win_wider = (swp_win_len_q > swp_best_len_q);

  // Window table, one entry per coarse code
  wire [ENTRY_W-1:0] swp_tab_wr_data = {(swp_win_len_q != LEN_ZERO), swp_win_s_q, swp_win_e_q};
  wire swp_tab_rd_en = swp_scan && swp_scan_issue_q;
  wire [ENTRY_W-1:0] swp_tab_rd_data;

  pdm_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (CODES),
      .ADDR_W(INDEX_W)
  ) u_window_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (swp_store),
      .wr_addr(swp_index),
      .wr_data(swp_tab_wr_data),
      .rd_en  (swp_tab_rd_en),
      .rd_addr(swp_scan_addr_q),
      .rd_data(swp_tab_rd_data)
  );

  // Codes passing at the centre tap
  wire swp_entry_valid = swp_tab_rd_data[ENTRY_W-1];
  wire [PDM_TAP_W-1:0] swp_entry_s = swp_tab_rd_data[PDM_TAP_W+:PDM_TAP_W];
  wire [PDM_TAP_W-1:0] swp_entry_e = swp_tab_rd_data[0+:PDM_TAP_W];
  wire swp_code_pass = swp_entry_pass && swp_peer_pass;
  wire [VLEN_W-1:0] swp_vrun_len_next = swp_vrun_len_q + 1'b1;
  wire [PDM_VREF_W-1:0] swp_vrun_first_next = (swp_vrun_len_q == VLEN_ZERO) ?
      swp_scan_code_q : swp_vrun_first_q;
  wire swp_vrun_longer = (swp_vrun_len_next > swp_vbest_len_q);
  wire [PDM_VREF_W-1:0] swp_scan_code_next = swp_scan_code_q + {3'd0, cfg_code_step};

  assign swp_entry_pass = swp_entry_valid && (swp_entry_s <= swp_centre_q) &&
      (swp_centre_q <= swp_entry_e);
  assign swp_scan_done = swp_scan_data_q && (swp_scan_index_q == swp_last);

  // Midpoints
  wire [LEN_W-1:0] swp_centre_sum = {1'b0, swp_best_s_q} + {1'b0, swp_best_e_q};
  wire [PDM_VREF_W:0] swp_choice_sum = {1'b0, swp_vbest_lo_q} + {1'b0, swp_vbest_hi_q};

  // On the grid an even run takes its lower middle code, which is one step
  // below the midpoint of its first and last codes.
  wire swp_choice_down = swp_grid && !swp_vbest_len_q[0];
  wire [PDM_VREF_W:0] swp_choice_grid = swp_choice_sum -
      (swp_choice_down ? {4'd0, cfg_code_step} : {(PDM_VREF_W + 1) {1'b0}});
  wire [LEN_W-1:0] swp_result_sum = {1'b0, swp_win_s_q} + {1'b0, swp_win_e_q};

  // The sums lose their low bit to the halving shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire swp_unused_sums = swp_centre_sum[0] ^ swp_choice_grid[0] ^ swp_result_sum[0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Results
  // A width of 64 does not fit the result field, so it reads 63.
  assign swp_found = (swp_best_len_q != LEN_ZERO);
  assign swp_choice_found = (swp_vbest_len_q != VLEN_ZERO);
  assign swp_choice = swp_choice_grid[PDM_VREF_W:1];
  assign swp_res_tap = swp_result_sum[LEN_W-1:1];
  assign swp_res_width = swp_win_len_q[LEN_W-1] ? WIDTH_MAX : swp_win_len_q[PDM_TAP_W-1:0];
  assign swp_width_ok = (swp_win_len_q != LEN_ZERO) && (swp_win_len_q >= {1'b0, cfg_min_width});
  assign swp_run_first = swp_run_first_q;
  assign swp_run_len = swp_run_len_q;

  // ===========================================================================
  // Window tracking
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swp_run_first_q <= TAP_ZERO;
      swp_run_len_q   <= LEN_ZERO;
      swp_win_s_q     <= TAP_ZERO;
      swp_win_e_q     <= TAP_ZERO;
      swp_win_len_q   <= LEN_ZERO;
      swp_best_s_q    <= TAP_ZERO;
      swp_best_e_q    <= TAP_ZERO;
      swp_best_len_q  <= LEN_ZERO;
    end else if (swp_restart) begin
      swp_run_len_q  <= LEN_ZERO;
      swp_win_len_q  <= LEN_ZERO;
      swp_best_len_q <= LEN_ZERO;
    end else if (swp_store) begin
      if (swp_win_wider) begin
        swp_best_s_q   <= swp_win_s_q;
        swp_best_e_q   <= swp_win_e_q;
        swp_best_len_q <= swp_win_len_q;
      end
      swp_run_len_q <= LEN_ZERO;
      swp_win_len_q <= LEN_ZERO;
    end else if (swp_window_clear) begin
      swp_run_len_q <= LEN_ZERO;
      swp_win_len_q <= LEN_ZERO;
    end else if (swp_point) begin
      if (swp_pass) begin
        swp_run_first_q <= swp_run_first_next;
        swp_run_len_q   <= swp_run_len_next;
        if (swp_run_wider) begin
          swp_win_s_q   <= swp_run_first_next;
          swp_win_e_q   <= swp_tap;
          swp_win_len_q <= swp_run_len_next;
        end
      end else begin
        swp_run_len_q <= LEN_ZERO;
      end
    end
  end

  // ===========================================================================
  // Table scan
  // ===========================================================================
  // The scan rebuilds the code of every entry from its base and step, which
  // must therefore hold still for the whole training.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swp_centre_q     <= TAP_ZERO;
      swp_scan_issue_q <= 1'b0;
      swp_scan_data_q  <= 1'b0;
      swp_scan_addr_q  <= {INDEX_W{1'b0}};
      swp_scan_index_q <= {INDEX_W{1'b0}};
      swp_scan_code_q  <= {PDM_VREF_W{1'b0}};
      swp_vrun_first_q <= {PDM_VREF_W{1'b0}};
      swp_vrun_len_q   <= VLEN_ZERO;
      swp_vbest_lo_q   <= {PDM_VREF_W{1'b0}};
      swp_vbest_hi_q   <= {PDM_VREF_W{1'b0}};
      swp_vbest_len_q  <= VLEN_ZERO;
    end else begin
      swp_scan_data_q <= swp_tab_rd_en;
      if (swp_scan_start) begin
        swp_centre_q     <= swp_centre_sum[LEN_W-1:1];
        swp_scan_issue_q <= 1'b1;
        swp_scan_addr_q  <= {INDEX_W{1'b0}};
        swp_scan_index_q <= {INDEX_W{1'b0}};
        swp_scan_code_q  <= cfg_code_base;
        swp_vrun_len_q   <= VLEN_ZERO;
        swp_vbest_len_q  <= VLEN_ZERO;
      end else if (swp_scan) begin
        if (swp_scan_issue_q) begin
          if (swp_scan_addr_q == swp_last) begin
            swp_scan_issue_q <= 1'b0;
          end else begin
            swp_scan_addr_q <= swp_scan_addr_q + 1'b1;
          end
        end
        if (swp_scan_data_q) begin
          swp_scan_index_q <= swp_scan_index_q + 1'b1;
          swp_scan_code_q  <= swp_scan_code_next;
          if (swp_code_pass) begin
            swp_vrun_first_q <= swp_vrun_first_next;
            swp_vrun_len_q   <= swp_vrun_len_next;
            if (swp_vrun_longer) begin
              swp_vbest_lo_q  <= swp_vrun_first_next;
              swp_vbest_hi_q  <= swp_scan_code_q;
              swp_vbest_len_q <= swp_vrun_len_next;
            end
          end else begin
            swp_vrun_len_q <= VLEN_ZERO;
          end
        end
      end
    end
  end

endmodule
