// =============================================================================
// pdm_sched.v : 32-entry reordering scheduler of one channel
// =============================================================================

module pdm_sched (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  5:0] cfg_wr_high,
    input  wire [  5:0] cfg_wr_low,
    input  wire [ 15:0] cfg_starve,
    input  wire [  3:0] cfg_high_qos,
    input  wire         fsw_traffic_en,
    input  wire         arb_req_valid,
    input  wire [  2:0] arb_req_kind,
    input  wire [  1:0] arb_req_port,
    input  wire [  3:0] arb_req_slot,
    input  wire [  3:0] arb_req_qos,
    input  wire         arb_req_rank,
    input  wire [  2:0] arb_req_bank,
    input  wire [ 15:0] arb_req_row,
    input  wire [  4:0] arb_req_col,
    input  wire         arb_beat_valid,
    input  wire [  1:0] arb_beat_index,
    output wire         sched_ready_rd,
    output wire         sched_ready_wr,
    output wire         sched_ready_rmw,
    output wire         sched_adm_valid,
    output wire [  4:0] sched_adm_entry,
    input  wire [ 15:0] tim_act_ready,
    input  wire [ 15:0] tim_pre_ready,
    input  wire [ 15:0] tim_rd_ready,
    input  wire [ 15:0] tim_wr_ready,
    input  wire [ 15:0] tim_bank_open,
    input  wire [255:0] tim_bank_row,
    input  wire [ 15:0] ref_block,
    output reg  [ 15:0] sched_bank_busy,
    output wire         sched_cmd_valid,
    output wire [  3:0] sched_cmd,
    output wire         sched_cmd_rank,
    output wire [  2:0] sched_cmd_bank,
    output wire [ 15:0] sched_cmd_row,
    output wire [  4:0] sched_cmd_col,
    output wire [  4:0] sched_cmd_entry,
    output wire [  2:0] sched_cmd_kind,
    output wire [  1:0] sched_cmd_port,
    output wire [  3:0] sched_cmd_slot,
    output wire [  2:0] sched_cmd_merge,
    input  wire         dfi_sched_accept,
    input  wire         dfi_acc_valid,
    input  wire [  3:0] dfi_acc_cmd,
    input  wire         dfi_acc_rank,
    input  wire [  2:0] dfi_acc_bank,
    input  wire         dfi_wr_done_valid,
    input  wire [  4:0] dfi_wr_done_entry,
    input  wire         dfi_merge_valid,
    input  wire [  2:0] dfi_merge_line,
    output wire         sched_idle,
    output wire [  5:0] sched_count
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = PDM_ENTRIES;
  localparam integer INDEX_W = PDM_ENTRY_W;
  localparam integer ADDR_W = 1 + PDM_BANK_W + PDM_ROW_W + PDM_COL_W;
  localparam integer ID_LSB = PDM_COL_W + PDM_ROW_W;
  localparam integer BEAT_LAST = PDM_BEATS - 1;
  localparam [PDM_BEAT_W-1:0] SCHED_BEAT_LAST = BEAT_LAST[PDM_BEAT_W-1:0];

  // Entry phases
  localparam [1:0] PH_RD = 2'd0;
  localparam [1:0] PH_MERGE = 2'd1;
  localparam [1:0] PH_WR = 2'd2;
  localparam [1:0] PH_DONE = 2'd3;

  // ===========================================================================
  // Entry kinds
  // ===========================================================================

  function automatic f_is_write;
    input [PDM_KIND_W-1:0] kind;
    begin
      f_is_write = (kind == PDM_KIND_WRITE) || (kind == PDM_KIND_RMW) ||
          (kind == PDM_KIND_ECC_WB) || (kind == PDM_KIND_SCRUB);
    end
  endfunction

  function automatic f_has_merge;
    input [PDM_KIND_W-1:0] kind;
    begin
      f_has_merge = (kind == PDM_KIND_RMW) || (kind == PDM_KIND_SCRUB);
    end
  endfunction

  function automatic f_has_beats;
    input [PDM_KIND_W-1:0] kind;
    begin
      f_has_beats = (kind == PDM_KIND_WRITE) || (kind == PDM_KIND_RMW);
    end
  endfunction

  function automatic [1:0] f_first_phase;
    input [PDM_KIND_W-1:0] kind;
    begin
      f_first_phase = ((kind == PDM_KIND_WRITE) || (kind == PDM_KIND_ECC_WB)) ? PH_WR : PH_RD;
    end
  endfunction

  // ===========================================================================
  // Entry storage
  // ===========================================================================

  reg  [             ENTRIES-1:0] sched_valid_q;
  reg  [      ADDR_W*ENTRIES-1:0] sched_addr_q;
  reg  [  PDM_KIND_W*ENTRIES-1:0] sched_kind_q;
  reg  [  PDM_PORT_W*ENTRIES-1:0] sched_port_q;
  reg  [  PDM_SLOT_W*ENTRIES-1:0] sched_slot_q;
  reg  [   PDM_QOS_W*ENTRIES-1:0] sched_qos_q;
  reg  [ PDM_MERGE_W*ENTRIES-1:0] sched_merge_q;
  reg  [           2*ENTRIES-1:0] sched_phase_q;
  reg  [             ENTRIES-1:0] sched_data_ok_q;
  reg  [             ENTRIES-1:0] sched_write_q;
  reg  [PDM_STARVE_W*ENTRIES-1:0] sched_wait_q;

  wire [              ADDR_W-1:0] sched_req_addr;
  wire [             INDEX_W-1:0] sched_adm_index;
  wire [         PDM_MERGE_W-1:0] sched_adm_line;
  wire                            sched_cmd_valid_q;
  wire                            sched_cmd_refresh;
  // Read only by the bound checker and kept as named nets for it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             ENTRIES-1:0] sched_head;
  wire                            sched_dir_write;
  wire [     ENTRIES*ENTRIES-1:0] sched_blocker;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sched_req_addr  = {arb_req_rank, arb_req_bank, arb_req_row, arb_req_col};
  assign sched_adm_valid = arb_req_valid;
  assign sched_adm_entry = sched_adm_index;

  // ===========================================================================
  // Accepted scheduler command
  // ===========================================================================

  wire sched_acc_entry;
  wire sched_acc_rd;
  wire sched_acc_wr;

  assign sched_acc_entry = dfi_sched_accept && sched_cmd_valid && !sched_cmd_refresh;
  assign sched_acc_rd    = sched_acc_entry && (sched_cmd == PDM_CMD_RD);
  assign sched_acc_wr    = sched_acc_entry && (sched_cmd == PDM_CMD_WR);

  // ===========================================================================
  // Per-entry events
  // ===========================================================================

  reg  [        INDEX_W-1:0] sched_beat_entry_q;
  wire                       sched_beat_last;
  wire [        ENTRIES-1:0] sched_clear;
  wire [        ENTRIES-1:0] sched_free;
  wire [        ENTRIES-1:0] sched_open;
  wire [        ENTRIES-1:0] sched_settling;
  wire [        ENTRIES-1:0] sched_blocked;
  wire [        ENTRIES-1:0] sched_active;
  wire [        ENTRIES-1:0] sched_row_ok;
  wire [        ENTRIES-1:0] sched_wr_phase;
  wire [        ENTRIES-1:0] sched_row_write;
  wire [        ENTRIES-1:0] sched_urgent;
  wire [PDM_MERGE_LINES-1:0] sched_line_free;

  assign sched_beat_last = arb_beat_valid && (arb_beat_index == SCHED_BEAT_LAST);

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
      wire       ent_adm;
      wire       ent_cmd;
      wire       ent_rd;
      wire       ent_wr;
      wire       ent_merge;
      wire       ent_done;
      wire [1:0] ent_phase;

      assign ent_adm = arb_req_valid && (sched_adm_index == g);
      assign ent_cmd = (sched_cmd_entry == g);
      assign ent_rd = sched_acc_rd && ent_cmd;
      assign ent_wr = sched_acc_wr && ent_cmd;
      assign ent_phase = sched_phase_q[2*g+:2];
      assign ent_merge = dfi_merge_valid && (ent_phase == PH_MERGE) &&
          (sched_merge_q[PDM_MERGE_W*g+:PDM_MERGE_W] == dfi_merge_line);
      assign ent_done = dfi_wr_done_valid && (dfi_wr_done_entry == g);

      // Final column command and release
      assign sched_clear[g] = ent_wr || (ent_rd && !sched_write_q[g]);
      assign sched_free[g] = (ent_rd && !sched_write_q[g]) || (ent_done && sched_valid_q[g]);

      assign sched_open[g] = sched_valid_q[g] && (ent_phase != PH_DONE);
      assign sched_active[g] = sched_open[g] && !sched_settling[g] && !sched_blocked[g] &&
          ((ent_phase == PH_RD) || ((ent_phase == PH_WR) && sched_data_ok_q[g]));
      assign sched_row_ok[g] = sched_open[g] && !sched_settling[g] && !sched_blocked[g];
      assign sched_wr_phase[g] = (ent_phase == PH_WR);
      assign sched_row_write[g] = (ent_phase == PH_WR) || (ent_phase == PH_MERGE);
      assign sched_urgent[g] = sched_valid_q[g] &&
          (sched_wait_q[PDM_STARVE_W*g+:PDM_STARVE_W] == {PDM_STARVE_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_valid_q[g] <= 1'b0;
        end else if (ent_adm) begin
          sched_valid_q[g] <= 1'b1;
        end else if (sched_free[g]) begin
          sched_valid_q[g] <= 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_addr_q[ADDR_W*g+:ADDR_W]            <= {ADDR_W{1'b0}};
          sched_kind_q[PDM_KIND_W*g+:PDM_KIND_W]    <= PDM_KIND_READ;
          sched_port_q[PDM_PORT_W*g+:PDM_PORT_W]    <= {PDM_PORT_W{1'b0}};
          sched_slot_q[PDM_SLOT_W*g+:PDM_SLOT_W]    <= {PDM_SLOT_W{1'b0}};
          sched_qos_q[PDM_QOS_W*g+:PDM_QOS_W]       <= {PDM_QOS_W{1'b0}};
          sched_merge_q[PDM_MERGE_W*g+:PDM_MERGE_W] <= {PDM_MERGE_W{1'b0}};
          sched_write_q[g]                          <= 1'b0;
        end else if (ent_adm) begin
          sched_addr_q[ADDR_W*g+:ADDR_W]            <= sched_req_addr;
          sched_kind_q[PDM_KIND_W*g+:PDM_KIND_W]    <= arb_req_kind;
          sched_port_q[PDM_PORT_W*g+:PDM_PORT_W]    <= arb_req_port;
          sched_slot_q[PDM_SLOT_W*g+:PDM_SLOT_W]    <= arb_req_slot;
          sched_qos_q[PDM_QOS_W*g+:PDM_QOS_W]       <= arb_req_qos;
          sched_merge_q[PDM_MERGE_W*g+:PDM_MERGE_W] <= sched_adm_line;
          sched_write_q[g]                          <= f_is_write(arb_req_kind);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_phase_q[2*g+:2] <= PH_RD;
        end else if (ent_adm) begin
          sched_phase_q[2*g+:2] <= f_first_phase(arb_req_kind);
        end else if (ent_rd && sched_write_q[g]) begin
          sched_phase_q[2*g+:2] <= PH_MERGE;
        end else if (ent_merge) begin
          sched_phase_q[2*g+:2] <= PH_WR;
        end else if (ent_wr) begin
          sched_phase_q[2*g+:2] <= PH_DONE;
        end
      end

      // Beat 3 follows the request by three cycles and no other write is
      // admitted in between, so one pointer tracks the line being filled.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_data_ok_q[g] <= 1'b0;
        end else if (ent_adm) begin
          sched_data_ok_q[g] <= !f_has_beats(arb_req_kind);
        end else if (sched_beat_last && (sched_beat_entry_q == g)) begin
          sched_data_ok_q[g] <= 1'b1;
        end
      end

      // Starvation timer, held while traffic is stopped
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_wait_q[PDM_STARVE_W*g+:PDM_STARVE_W] <= {PDM_STARVE_W{1'b0}};
        end else if (ent_adm) begin
          sched_wait_q[PDM_STARVE_W*g+:PDM_STARVE_W] <= cfg_starve;
        end else if (fsw_traffic_en && !sched_urgent[g] && sched_valid_q[g]) begin
          sched_wait_q[PDM_STARVE_W*g+:PDM_STARVE_W] <=
              sched_wait_q[PDM_STARVE_W*g+:PDM_STARVE_W] - {{(PDM_STARVE_W - 1) {1'b0}}, 1'b1};
        end
      end
    end

    for (g = 0; g < PDM_MERGE_LINES; g = g + 1) begin : g_line
      reg line_free;
      integer n;

      always @(*) begin
        line_free = 1'b0;
        for (n = 0; n < ENTRIES; n = n + 1) begin
          if (sched_free[n] && f_has_merge(
                  sched_kind_q[PDM_KIND_W*n+:PDM_KIND_W]
              ) && (sched_merge_q[PDM_MERGE_W*n+:PDM_MERGE_W] == g)) begin
            line_free = 1'b1;
          end
        end
      end

      assign sched_line_free[g] = line_free;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_beat_entry_q <= {INDEX_W{1'b0}};
    end else if (arb_req_valid && f_has_beats(arb_req_kind)) begin
      sched_beat_entry_q <= sched_adm_index;
    end
  end

  // ===========================================================================
  // Queue counts
  // ===========================================================================

  reg  [PDM_WM_W-1:0] sched_wr_count_q;
  wire [         1:0] sched_free_count;
  wire [   INDEX_W:0] sched_used;

  assign sched_free_count = {1'b0, |(sched_free & ~sched_write_q)} +
      {1'b0, |(sched_free & sched_write_q)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_wr_count_q <= {PDM_WM_W{1'b0}};
    end else begin
      sched_wr_count_q <=
          sched_wr_count_q + {{(PDM_WM_W - 1) {1'b0}}, arb_req_valid && f_is_write(arb_req_kind)} -
          {{(PDM_WM_W - 1) {1'b0}}, sched_acc_wr};
    end
  end

  assign sched_count = sched_used;
  assign sched_idle  = (sched_used == {(INDEX_W + 1) {1'b0}}) && !sched_cmd_valid_q;

  // ===========================================================================
  // Bank use for refresh
  // ===========================================================================

  reg     [PDM_RANK_BANKS-1:0] sched_bank_busy_d;
  integer                      b;

  always @(*) begin
    sched_bank_busy_d = {PDM_RANK_BANKS{1'b0}};
    for (b = 0; b < ENTRIES; b = b + 1) begin
      if (sched_open[b]) begin
        sched_bank_busy_d[sched_addr_q[ADDR_W*b+ID_LSB+:PDM_RANK_BANK_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_bank_busy <= {PDM_RANK_BANKS{1'b0}};
    end else begin
      sched_bank_busy <= sched_bank_busy_d;
    end
  end

  // ===========================================================================
  // Admission and hazards
  // ===========================================================================

  pdm_sched_adm #(
      .ENTRIES(ENTRIES),
      .INDEX_W(INDEX_W),
      .ADDR_W (ADDR_W),
      .LINES  (PDM_MERGE_LINES),
      .LINE_W (PDM_MERGE_W),
      .HOST   (PDM_HOST_ENTRIES)
  ) u_adm (
      .clk           (clk),
      .rst_n         (rst_n),
      .adm_req_valid (arb_req_valid),
      .adm_req_write (f_is_write(arb_req_kind)),
      .adm_req_merge (f_has_merge(arb_req_kind)),
      .adm_req_addr  (sched_req_addr),
      .adm_valid     (sched_valid_q),
      .adm_open      (sched_open),
      .adm_write     (sched_write_q),
      .adm_addr      (sched_addr_q),
      .adm_clear     (sched_clear),
      .adm_free_count(sched_free_count),
      .adm_line_free (sched_line_free),
      .adm_ready_rd  (sched_ready_rd),
      .adm_ready_wr  (sched_ready_wr),
      .adm_ready_rmw (sched_ready_rmw),
      .adm_entry     (sched_adm_index),
      .adm_line      (sched_adm_line),
      .adm_used      (sched_used),
      .adm_settling  (sched_settling),
      .adm_blocker   (sched_blocker),
      .adm_blocked   (sched_blocked)
  );

  // ===========================================================================
  // Age order
  // ===========================================================================

  wire [ENTRIES*ENTRIES-1:0] sched_older;

  pdm_age_matrix #(
      .ENTRIES(ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_age (
      .clk            (clk),
      .rst_n          (rst_n),
      .age_alloc      (arb_req_valid),
      .age_alloc_index(sched_adm_index),
      .age_older      (sched_older)
  );

  // ===========================================================================
  // Pick
  // ===========================================================================

  pdm_sched_pick #(
      .ENTRIES(ENTRIES),
      .INDEX_W(INDEX_W),
      .ADDR_W (ADDR_W)
  ) u_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_wr_high     (cfg_wr_high),
      .cfg_wr_low      (cfg_wr_low),
      .cfg_high_qos    (cfg_high_qos),
      .fsw_traffic_en  (fsw_traffic_en),
      .pick_active     (sched_active),
      .pick_row_ok     (sched_row_ok),
      .pick_queued     (sched_open),
      .pick_wr_phase   (sched_wr_phase),
      .pick_row_write  (sched_row_write),
      .pick_urgent     (sched_urgent),
      .pick_qos        (sched_qos_q),
      .pick_addr       (sched_addr_q),
      .pick_kind       (sched_kind_q),
      .pick_port       (sched_port_q),
      .pick_slot       (sched_slot_q),
      .pick_merge      (sched_merge_q),
      .pick_wr_count   (sched_wr_count_q),
      .pick_older      (sched_older),
      .tim_act_ready   (tim_act_ready),
      .tim_pre_ready   (tim_pre_ready),
      .tim_rd_ready    (tim_rd_ready),
      .tim_wr_ready    (tim_wr_ready),
      .tim_bank_open   (tim_bank_open),
      .tim_bank_row    (tim_bank_row),
      .ref_block       (ref_block),
      .dfi_acc_valid   (dfi_acc_valid),
      .dfi_acc_cmd     (dfi_acc_cmd),
      .dfi_acc_rank    (dfi_acc_rank),
      .dfi_acc_bank    (dfi_acc_bank),
      .pick_cmd_valid  (sched_cmd_valid_q),
      .pick_cmd        (sched_cmd),
      .pick_cmd_rank   (sched_cmd_rank),
      .pick_cmd_bank   (sched_cmd_bank),
      .pick_cmd_row    (sched_cmd_row),
      .pick_cmd_col    (sched_cmd_col),
      .pick_cmd_entry  (sched_cmd_entry),
      .pick_cmd_kind   (sched_cmd_kind),
      .pick_cmd_port   (sched_cmd_port),
      .pick_cmd_slot   (sched_cmd_slot),
      .pick_cmd_merge  (sched_cmd_merge),
      .pick_cmd_refresh(sched_cmd_refresh),
      .pick_dir_write  (sched_dir_write),
      .pick_head       (sched_head)
  );

  // A pick made before traffic stopped or before refresh claimed the bank is
  // withdrawn, because both inputs can change inside the two-cycle loop.
  wire sched_cmd_act_blocked;

  assign sched_cmd_act_blocked = (sched_cmd == PDM_CMD_ACT) &&
      ref_block[{sched_cmd_rank, sched_cmd_bank}];
  assign sched_cmd_valid = sched_cmd_valid_q && fsw_traffic_en && !sched_cmd_act_blocked;

endmodule
