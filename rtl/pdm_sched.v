// =============================================================================
// pdm_sched.v : reordering scheduler of one channel
// =============================================================================

module pdm_sched #(
    parameter integer ENTRIES      = 32,
    parameter integer CHAN_ENTRIES = 8,
    parameter integer INDEX_W      = $clog2(ENTRIES)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [        5:0] cfg_wr_high,
    input  wire [        5:0] cfg_wr_low,
    input  wire [       15:0] cfg_starve,
    input  wire [        3:0] cfg_high_qos,
    input  wire               fsw_traffic_en,
    input  wire               arb_req_valid,
    input  wire [        2:0] arb_req_kind,
    input  wire [        1:0] arb_req_port,
    input  wire [        3:0] arb_req_slot,
    input  wire [        3:0] arb_req_qos,
    input  wire               arb_req_rank,
    input  wire [        2:0] arb_req_bank,
    input  wire [       15:0] arb_req_row,
    input  wire [        4:0] arb_req_col,
    input  wire               arb_beat_valid,
    input  wire [        1:0] arb_beat_index,
    output wire               sched_ready_rd,
    output wire               sched_ready_wr,
    output wire               sched_ready_rmw,
    output wire               sched_ready_scrub,
    input  wire               arb_scrub_aged,
    output wire               sched_adm_valid,
    output wire [INDEX_W-1:0] sched_adm_entry,
    output wire               sched_adm_ecc,
    input  wire               ecc_on,
    input  wire               ecc_adm_use,
    input  wire [        5:0] ecc_adm_line,
    input  wire               ecc_adm_fill,
    input  wire               ecc_adm_fill_rank,
    input  wire [        2:0] ecc_adm_fill_bank,
    input  wire [       15:0] ecc_adm_fill_row,
    input  wire [        4:0] ecc_adm_fill_col,
    input  wire               ecc_adm_wait,
    input  wire [INDEX_W-1:0] ecc_adm_wait_entry,
    input  wire               ecc_adm_wb,
    input  wire               ecc_adm_wb_full,
    input  wire               ecc_adm_wb_rank,
    input  wire [        2:0] ecc_adm_wb_bank,
    input  wire [       15:0] ecc_adm_wb_row,
    input  wire [        4:0] ecc_adm_wb_col,
    input  wire               ecc_room,
    output wire [INDEX_W-1:0] sched_adm_fill_entry,
    output wire [INDEX_W-1:0] sched_adm_wb_entry,
    output wire [        2:0] sched_adm_wb_merge,
    output wire               sched_ready_ecc,
    input  wire               ecc_fill_done_valid,
    input  wire [INDEX_W-1:0] ecc_fill_done_entry,
    input  wire               ecc_copy_done_valid,
    input  wire [INDEX_W-1:0] ecc_copy_done_entry,
    input  wire               ecc_col_hold,
    input  wire [       63:0] ecc_copy_lines,
    input  wire [       15:0] tim_act_ready,
    input  wire [       15:0] tim_pre_ready,
    input  wire [       15:0] tim_rd_ready,
    input  wire [       15:0] tim_wr_ready,
    input  wire [       15:0] tim_bank_open,
    input  wire [      255:0] tim_bank_row,
    input  wire [       15:0] ref_block,
    input  wire [        1:0] ref_urgent,
    output reg  [       15:0] sched_bank_busy,
    output wire               sched_head_valid,
    output wire               sched_head_rank,
    output wire               sched_cmd_valid,
    output wire [        3:0] sched_cmd,
    output wire               sched_cmd_rank,
    output wire [        2:0] sched_cmd_bank,
    output wire [       15:0] sched_cmd_row,
    output wire [        4:0] sched_cmd_col,
    output wire [INDEX_W-1:0] sched_cmd_entry,
    output wire [        2:0] sched_cmd_kind,
    output wire [        1:0] sched_cmd_port,
    output wire [        3:0] sched_cmd_slot,
    output wire [        2:0] sched_cmd_merge,
    output wire               sched_cmd_ecc,
    output wire [        5:0] sched_cmd_eline,
    input  wire               dfi_sched_accept,
    input  wire               dfi_acc_valid,
    input  wire [        3:0] dfi_acc_cmd,
    input  wire               dfi_acc_rank,
    input  wire [        2:0] dfi_acc_bank,
    input  wire [        1:0] dfi_wr_hold,
    input  wire               dfi_wr_done_valid,
    input  wire [INDEX_W-1:0] dfi_wr_done_entry,
    input  wire               dfi_merge_valid,
    input  wire [        2:0] dfi_merge_line,
    input  wire               dfi_merge_fixed,
    output wire               sched_scrub_done,
    output wire               sched_scrub_fixed,
    output wire               sched_idle,
    output wire [  INDEX_W:0] sched_count
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HOST = ENTRIES - CHAN_ENTRIES;
  localparam integer CHAN_FIRST = HOST;
  localparam integer ADDR_W = 1 + PDM_BANK_W + PDM_ROW_W + PDM_COL_W;
  localparam integer ID_LSB = PDM_COL_W + PDM_ROW_W;
  localparam integer BEAT_LAST = PDM_BEATS - 1;
  localparam [PDM_BEAT_W-1:0] SCHED_BEAT_LAST = BEAT_LAST[PDM_BEAT_W-1:0];
  localparam integer ELINE_W = PDM_ECC_LINE_W;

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
      f_has_merge = (kind == PDM_KIND_RMW) || (kind == PDM_KIND_ECC_WB) || (kind == PDM_KIND_SCRUB);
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
      f_first_phase = (kind == PDM_KIND_WRITE) ? PH_WR : PH_RD;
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
  reg  [             ENTRIES-1:0] sched_fill_q;
  reg  [             ENTRIES-1:0] sched_copied_q;
  reg  [             ENTRIES-1:0] sched_ecc_q;
  reg  [     ELINE_W*ENTRIES-1:0] sched_eline_q;
  reg  [PDM_STARVE_W*ENTRIES-1:0] sched_wait_q;

  wire [              ADDR_W-1:0] sched_req_addr;
  wire [              ADDR_W-1:0] sched_fill_addr;
  wire [              ADDR_W-1:0] sched_wb_addr;
  wire [             INDEX_W-1:0] sched_adm_index;
  wire [             INDEX_W-1:0] sched_scrub_index;
  wire [             INDEX_W-1:0] sched_line_index;
  wire                            sched_req_scrub;
  wire [             INDEX_W-1:0] sched_fill_index;
  wire [             INDEX_W-1:0] sched_wb_index;
  wire [         PDM_MERGE_W-1:0] sched_adm_line;
  wire [         PDM_MERGE_W-1:0] sched_wb_line;
  wire                            sched_adm_fill;
  wire                            sched_adm_wait;
  wire                            sched_adm_wb;
  wire                            sched_adm_use;
  wire [           PDM_QOS_W-1:0] sched_chan_qos;
  wire                            sched_cmd_valid_q;
  wire                            sched_cmd_refresh;
  // Read only by the bound checker and kept as named nets for it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             ENTRIES-1:0] sched_head;
  wire                            sched_dir_write;
  wire [     ENTRIES*ENTRIES-1:0] sched_blocker;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sched_req_addr = {arb_req_rank, arb_req_bank, arb_req_row, arb_req_col};
  assign sched_req_scrub = (arb_req_kind == PDM_KIND_SCRUB);
  assign sched_line_index = sched_req_scrub ? sched_scrub_index : sched_adm_index;
  assign sched_fill_addr = {
    ecc_adm_fill_rank, ecc_adm_fill_bank, ecc_adm_fill_row, ecc_adm_fill_col
  };
  assign sched_wb_addr = {ecc_adm_wb_rank, ecc_adm_wb_bank, ecc_adm_wb_row, ecc_adm_wb_col};

  // ECC admissions, quiet while ECC is off. A named fill that is no longer
  // held has completed, so its wait is dropped.
  assign sched_adm_use = ecc_on && ecc_adm_use;
  assign sched_adm_fill = ecc_on && arb_req_valid && ecc_adm_fill;
  assign sched_adm_wait = ecc_on && arb_req_valid && ecc_adm_wait &&
      sched_valid_q[ecc_adm_wait_entry] && sched_fill_q[ecc_adm_wait_entry];
  assign sched_adm_wb = ecc_on && ecc_adm_wb;
  assign sched_chan_qos = arb_req_valid ? arb_req_qos : {PDM_QOS_W{1'b0}};

  assign sched_adm_valid = arb_req_valid;
  assign sched_adm_entry = sched_line_index;
  assign sched_adm_ecc = arb_req_valid && sched_adm_use;
  assign sched_adm_fill_entry = sched_fill_index;
  assign sched_adm_wb_entry = sched_wb_index;
  assign sched_adm_wb_merge = sched_wb_line;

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
  wire [        ENTRIES-1:0] sched_row_use;
  wire [        ENTRIES-1:0] sched_wr_phase;
  wire [        ENTRIES-1:0] sched_row_write;
  wire [        ENTRIES-1:0] sched_urgent;
  wire [PDM_MERGE_LINES-1:0] sched_line_free;
  wire [        ENTRIES-1:0] sched_scrub_end;
  wire [        ENTRIES-1:0] sched_scrub;

  assign sched_beat_last = arb_beat_valid && (arb_beat_index == SCHED_BEAT_LAST);

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
      wire                   ent_adm_line;
      wire                   ent_adm_fill;
      wire                   ent_adm_wb;
      wire                   ent_adm;
      wire                   ent_cmd;
      wire                   ent_rd;
      wire                   ent_wr;
      wire                   ent_merge;
      wire                   ent_done;
      wire                   ent_fill_done;
      wire                   ent_copy_done;
      wire [            1:0] ent_phase;
      reg  [     ADDR_W-1:0] ent_addr_d;
      reg  [ PDM_KIND_W-1:0] ent_kind_d;
      reg  [ PDM_PORT_W-1:0] ent_port_d;
      reg  [ PDM_SLOT_W-1:0] ent_slot_d;
      reg  [  PDM_QOS_W-1:0] ent_qos_d;
      reg  [PDM_MERGE_W-1:0] ent_merge_d;
      reg  [            1:0] ent_phase_d;
      reg                    ent_data_ok_d;
      reg                    ent_copied_d;
      reg                    ent_ecc_d;

      // Host lines take entries below the channel pool. Fills, write-backs
      // and scrubs take the entries of the pool.
      if (g < CHAN_FIRST) begin : g_host
        assign ent_adm_line = arb_req_valid && !sched_req_scrub && (sched_adm_index == g);
        assign ent_adm_fill = 1'b0;
        assign ent_adm_wb   = 1'b0;
      end else begin : g_chan
        assign ent_adm_line = arb_req_valid && sched_req_scrub && (sched_scrub_index == g);
        assign ent_adm_fill = sched_adm_fill && (sched_fill_index == g);
        assign ent_adm_wb   = sched_adm_wb && (sched_wb_index == g);
      end

      assign ent_adm = ent_adm_line || ent_adm_fill || ent_adm_wb;
      assign ent_cmd = (sched_cmd_entry == g);
      assign ent_rd = sched_acc_rd && ent_cmd;
      assign ent_wr = sched_acc_wr && ent_cmd;
      assign ent_phase = sched_phase_q[2*g+:2];
      assign ent_merge = dfi_merge_valid && (ent_phase == PH_MERGE) &&
          (sched_merge_q[PDM_MERGE_W*g+:PDM_MERGE_W] == dfi_merge_line);
      assign ent_done = dfi_wr_done_valid && (dfi_wr_done_entry == g);
      assign ent_fill_done = ecc_fill_done_valid && (ecc_fill_done_entry == g) &&
          sched_valid_q[g] && sched_fill_q[g];
      assign ent_copy_done = ecc_copy_done_valid && (ecc_copy_done_entry == g);
      assign sched_scrub[g] = sched_valid_q[g] &&
          (sched_kind_q[PDM_KIND_W*g+:PDM_KIND_W] == PDM_KIND_SCRUB);

      // A scrub whose line had no corrected word ends at its merge report
      assign sched_scrub_end[g] = sched_scrub[g] && ent_merge && !dfi_merge_fixed;

      // Final column command and release. A fill keeps its entry and its
      // blocker bits after its RD until its data is in the cache, so the
      // index cannot be reused while a clear for it is still due.
      assign sched_clear[g] = ent_wr || (ent_rd && !sched_write_q[g] && !sched_fill_q[g]) ||
          ent_fill_done || sched_scrub_end[g];
      assign sched_free[g] = (ent_rd && !sched_write_q[g] && !sched_fill_q[g]) ||
          (ent_done && sched_valid_q[g]) || ent_fill_done || sched_scrub_end[g];

      assign sched_open[g] = sched_valid_q[g] && (ent_phase != PH_DONE);
      assign sched_active[g] = sched_open[g] && !sched_settling[g] && !sched_blocked[g] &&
          sched_copied_q[g] &&
          ((ent_phase == PH_RD) || ((ent_phase == PH_WR) && sched_data_ok_q[g]));
      assign sched_row_ok[g] = sched_open[g] && !sched_settling[g] && !sched_blocked[g] &&
          sched_copied_q[g];
      assign sched_row_use[g] = sched_open[g] && !sched_blocked[g];
      assign sched_wr_phase[g] = (ent_phase == PH_WR);
      assign sched_row_write[g] = (ent_phase == PH_WR) || (ent_phase == PH_MERGE);
      assign sched_urgent[g] = sched_valid_q[g] &&
          (sched_wait_q[PDM_STARVE_W*g+:PDM_STARVE_W] == {PDM_STARVE_W{1'b0}});

      // Fields of the admitted entry
      always @(*) begin
        if (ent_adm_fill) begin
          ent_addr_d    = sched_fill_addr;
          ent_kind_d    = PDM_KIND_ECC_FILL;
          ent_port_d    = {PDM_PORT_W{1'b0}};
          ent_slot_d    = {PDM_SLOT_W{1'b0}};
          ent_qos_d     = sched_chan_qos;
          ent_merge_d   = {PDM_MERGE_W{1'b0}};
          ent_phase_d   = PH_RD;
          ent_data_ok_d = 1'b1;
          ent_copied_d  = 1'b1;
          ent_ecc_d     = 1'b0;
        end else if (ent_adm_wb) begin
          ent_addr_d    = sched_wb_addr;
          ent_kind_d    = PDM_KIND_ECC_WB;
          ent_port_d    = {PDM_PORT_W{1'b0}};
          ent_slot_d    = {PDM_SLOT_W{1'b0}};
          ent_qos_d     = sched_chan_qos;
          ent_merge_d   = sched_wb_line;
          ent_phase_d   = ecc_adm_wb_full ? PH_WR : PH_RD;
          ent_data_ok_d = 1'b1;
          ent_copied_d  = 1'b0;
          ent_ecc_d     = 1'b0;
        end else begin
          ent_addr_d    = sched_req_addr;
          ent_kind_d    = arb_req_kind;
          ent_port_d    = arb_req_port;
          ent_slot_d    = arb_req_slot;
          ent_qos_d     = arb_req_qos;
          ent_merge_d   = sched_adm_line;
          ent_phase_d   = f_first_phase(arb_req_kind);
          ent_data_ok_d = !f_has_beats(arb_req_kind);
          ent_copied_d  = 1'b1;
          ent_ecc_d     = sched_adm_use;
        end
      end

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
          sched_fill_q[g]                           <= 1'b0;
          sched_ecc_q[g]                            <= 1'b0;
          sched_eline_q[ELINE_W*g+:ELINE_W]         <= {ELINE_W{1'b0}};
        end else if (ent_adm) begin
          sched_addr_q[ADDR_W*g+:ADDR_W]            <= ent_addr_d;
          sched_kind_q[PDM_KIND_W*g+:PDM_KIND_W]    <= ent_kind_d;
          sched_port_q[PDM_PORT_W*g+:PDM_PORT_W]    <= ent_port_d;
          sched_slot_q[PDM_SLOT_W*g+:PDM_SLOT_W]    <= ent_slot_d;
          sched_qos_q[PDM_QOS_W*g+:PDM_QOS_W]       <= ent_qos_d;
          sched_merge_q[PDM_MERGE_W*g+:PDM_MERGE_W] <= ent_merge_d;
          sched_write_q[g]                          <= f_is_write(ent_kind_d);
          sched_fill_q[g]                           <= ent_adm_fill;
          sched_ecc_q[g]                            <= ent_ecc_d;
          sched_eline_q[ELINE_W*g+:ELINE_W]         <= ecc_adm_line;
        end
      end

      // A fill waits for its data after the RD, outside every compare
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_phase_q[2*g+:2] <= PH_RD;
        end else if (ent_adm) begin
          sched_phase_q[2*g+:2] <= ent_phase_d;
        end else if (ent_rd && sched_fill_q[g]) begin
          sched_phase_q[2*g+:2] <= PH_DONE;
        end else if (ent_rd && sched_write_q[g]) begin
          sched_phase_q[2*g+:2] <= PH_MERGE;
        end else if (sched_scrub_end[g]) begin
          sched_phase_q[2*g+:2] <= PH_DONE;
        end else if (ent_merge) begin
          sched_phase_q[2*g+:2] <= PH_WR;
        end else if (ent_wr) begin
          sched_phase_q[2*g+:2] <= PH_DONE;
        end
      end

      // A write-back offers no command until its victim is in the merge line
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_copied_q[g] <= 1'b1;
        end else if (ent_adm) begin
          sched_copied_q[g] <= ent_copied_d;
        end else if (ent_copy_done) begin
          sched_copied_q[g] <= 1'b1;
        end
      end

      // Beat 3 follows the request by three cycles and no other write is
      // admitted in between, so one pointer tracks the line being filled.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_data_ok_q[g] <= 1'b0;
        end else if (ent_adm) begin
          sched_data_ok_q[g] <= ent_data_ok_d;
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

  localparam integer HOST_LAST = HOST - 1;

  reg  [PDM_WM_W-1:0] sched_wr_count_q;
  wire [         1:0] sched_host_free_count;
  wire [         1:0] sched_wr_adm_count;
  wire [         1:0] sched_wr_dec;

  wire                sched_scrub_held;

  // The scrub credit counts a scrub until the cycle of its free
  assign sched_scrub_held = |(sched_scrub & ~sched_free);

  // Scrub free, at its merge report or at the write done of its WR
  assign sched_scrub_done = |(sched_scrub & sched_free);
  assign sched_scrub_fixed = !(|sched_scrub_end);

  // A host read frees at its RD and a host write at its done, at most one each
  assign sched_host_free_count =
      {1'b0, |(sched_free[HOST_LAST:0] & ~sched_write_q[HOST_LAST:0])} +
      {1'b0, |(sched_free[HOST_LAST:0] & sched_write_q[HOST_LAST:0])};

  assign sched_wr_adm_count = {1'b0, arb_req_valid && f_is_write(
      arb_req_kind
  )} + {1'b0, sched_adm_wb};
  // A scrub that ends at its merge report leaves the count without a WR
  assign sched_wr_dec = {1'b0, sched_acc_wr} + {1'b0, |sched_scrub_end};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_wr_count_q <= {PDM_WM_W{1'b0}};
    end else begin
      sched_wr_count_q <= sched_wr_count_q + {{(PDM_WM_W - 2) {1'b0}}, sched_wr_adm_count} -
          {{(PDM_WM_W - 2) {1'b0}}, sched_wr_dec};
    end
  end

  assign sched_idle = (sched_count == {(INDEX_W + 1) {1'b0}}) && !sched_cmd_valid_q;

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
      .ENTRIES   (ENTRIES),
      .INDEX_W   (INDEX_W),
      .ADDR_W    (ADDR_W),
      .LINES     (PDM_MERGE_LINES),
      .LINE_W    (PDM_MERGE_W),
      .HOST      (HOST),
      .CHAN_FIRST(CHAN_FIRST)
  ) u_adm (
      .clk                (clk),
      .rst_n              (rst_n),
      .adm_ecc_on         (ecc_on),
      .adm_ecc_room       (ecc_room),
      .adm_req_valid      (arb_req_valid),
      .adm_req_write      (f_is_write(arb_req_kind)),
      .adm_req_merge      (f_has_merge(arb_req_kind)),
      .adm_req_scrub      (sched_req_scrub),
      .adm_req_addr       (sched_req_addr),
      .adm_fill_valid     (sched_adm_fill),
      .adm_fill_addr      (sched_fill_addr),
      .adm_wait_valid     (sched_adm_wait),
      .adm_wait_entry     (ecc_adm_wait_entry),
      .adm_wb_valid       (sched_adm_wb),
      .adm_wb_addr        (sched_wb_addr),
      .adm_valid          (sched_valid_q),
      .adm_open           (sched_open),
      .adm_write          (sched_write_q),
      .adm_addr           (sched_addr_q),
      .adm_clear          (sched_clear),
      .adm_free           (sched_free),
      .adm_host_free_count(sched_host_free_count),
      .adm_line_free      (sched_line_free),
      .adm_scrub_held     (sched_scrub_held),
      .adm_scrub_aged     (arb_scrub_aged),
      .adm_ready_rd       (sched_ready_rd),
      .adm_ready_wr       (sched_ready_wr),
      .adm_ready_rmw      (sched_ready_rmw),
      .adm_ready_ecc      (sched_ready_ecc),
      .adm_ready_scrub    (sched_ready_scrub),
      .adm_entry          (sched_adm_index),
      .adm_scrub_entry    (sched_scrub_index),
      .adm_line           (sched_adm_line),
      .adm_fill_entry     (sched_fill_index),
      .adm_wb_entry       (sched_wb_index),
      .adm_wb_line        (sched_wb_line),
      .adm_used           (sched_count),
      .adm_settling       (sched_settling),
      .adm_blocker        (sched_blocker),
      .adm_blocked        (sched_blocked)
  );

  // ===========================================================================
  // Age order
  // ===========================================================================

  wire [ENTRIES*ENTRIES-1:0] sched_older;

  // Write-back oldest, then the fill, then the line
  pdm_age_matrix #(
      .ENTRIES(ENTRIES),
      .INDEX_W(INDEX_W),
      .SLOTS  (3)
  ) u_age (
      .clk            (clk),
      .rst_n          (rst_n),
      .age_alloc      ({arb_req_valid, sched_adm_fill, sched_adm_wb}),
      .age_alloc_index({sched_line_index, sched_fill_index, sched_wb_index}),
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
      .pick_row_use    (sched_row_use),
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
      .pick_gone       (sched_free),
      .tim_act_ready   (tim_act_ready),
      .tim_pre_ready   (tim_pre_ready),
      .tim_rd_ready    (tim_rd_ready),
      .tim_wr_ready    (tim_wr_ready),
      .tim_bank_open   (tim_bank_open),
      .tim_bank_row    (tim_bank_row),
      .ref_block       (ref_block),
      .ref_urgent      (ref_urgent),
      .dfi_acc_valid   (dfi_acc_valid),
      .dfi_acc_cmd     (dfi_acc_cmd),
      .dfi_acc_rank    (dfi_acc_rank),
      .dfi_acc_bank    (dfi_acc_bank),
      .dfi_wr_hold     (dfi_wr_hold),
      .pick_cmd_taken  (dfi_sched_accept),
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
      .pick_head       (sched_head),
      .pick_head_valid (sched_head_valid),
      .pick_head_rank  (sched_head_rank)
  );

  // ===========================================================================
  // Command ECC fields and withdrawal
  // ===========================================================================

  wire sched_cmd_act_blocked;
  wire sched_cmd_col_held;
  wire sched_cmd_ref_held;
  wire sched_cmd_wr_held;

  // Entry fields do not change while the entry holds a presented command
  assign sched_cmd_ecc = sched_ecc_q[sched_cmd_entry] && !sched_cmd_refresh;
  assign sched_cmd_eline = sched_eline_q[ELINE_W*sched_cmd_entry+:ELINE_W];

  // A pick made before traffic stopped, before refresh claimed the bank or
  // during a cache copy is withdrawn, because these inputs can change inside
  // the two-cycle loop. A copy holds every RD for the cache read ports, and
  // only the WRs of the lines it copies.
  assign sched_cmd_act_blocked = (sched_cmd == PDM_CMD_ACT) &&
      (ref_block[{sched_cmd_rank, sched_cmd_bank}] || ref_urgent[sched_cmd_rank]);
  // Hits on a held bank of an urgent rank stop too, or they could keep
  // putting off the PRE that its REFPB needs.
  assign sched_cmd_ref_held = ((sched_cmd == PDM_CMD_RD) || (sched_cmd == PDM_CMD_WR)) &&
      ref_block[{sched_cmd_rank, sched_cmd_bank}] && ref_urgent[sched_cmd_rank];
  // A fill's RD is held while its cache line is still being copied out, so
  // its data cannot reach the line first.
  assign sched_cmd_col_held =
      ((sched_cmd == PDM_CMD_RD) && sched_cmd_ecc && ecc_col_hold) ||
      ((sched_cmd == PDM_CMD_RD) && (sched_cmd_kind == PDM_KIND_ECC_FILL) &&
       ecc_copy_lines[sched_cmd_eline]) ||
      ((sched_cmd == PDM_CMD_WR) && sched_cmd_ecc && ecc_copy_lines[sched_cmd_eline]);
  // The write hold of the issue unit can rise inside the loop, at a window
  // request, so a WR picked before it is withdrawn here.
  assign sched_cmd_wr_held = (sched_cmd == PDM_CMD_WR) && dfi_wr_hold[sched_cmd_rank];
  assign sched_cmd_valid = sched_cmd_valid_q && fsw_traffic_en && !sched_cmd_act_blocked &&
      !sched_cmd_col_held && !sched_cmd_ref_held && !sched_cmd_wr_held;

endmodule
