// =============================================================================
// pdm_formal_sched.sv : scheduler entry loss and duplication proof
// =============================================================================

module pdm_formal_sched #(
    parameter integer ENTRIES      = 10,
    parameter integer CHAN_ENTRIES = 8,
    parameter integer INDEX_W      = 4,
    parameter integer COVERS       = 1
) (
    input wire               clk,
    input wire               rst_n,
    input wire [        5:0] cfg_wr_high,
    input wire [        5:0] cfg_wr_low,
    input wire [       15:0] cfg_starve,
    input wire [        3:0] cfg_high_qos,
    input wire               fsw_traffic_en,
    input wire               ecc_on,
    input wire               req_valid,
    input wire [        2:0] req_kind,
    input wire [        1:0] req_port,
    input wire [        3:0] req_slot,
    input wire [        3:0] req_qos,
    input wire               req_rank,
    input wire               req_bank,
    input wire               req_row,
    input wire               req_col,
    input wire               arb_scrub_aged,
    input wire               adm_use,
    input wire [        5:0] adm_line,
    input wire               adm_fill,
    input wire               adm_fill_bank,
    input wire               adm_fill_row,
    input wire               adm_wait,
    input wire [INDEX_W-1:0] adm_wait_entry,
    input wire               adm_wb,
    input wire               adm_wb_full,
    input wire               adm_wb_bank,
    input wire               adm_wb_row,
    input wire               ecc_room,
    input wire               fill_done_valid,
    input wire [INDEX_W-1:0] fill_done_entry,
    input wire               copy_done_valid,
    input wire [INDEX_W-1:0] copy_done_entry,
    input wire               ecc_col_hold,
    input wire [       63:0] ecc_copy_lines,
    input wire [       15:0] tim_act_ready,
    input wire [       15:0] tim_pre_ready,
    input wire [       15:0] tim_rd_ready,
    input wire [       15:0] tim_wr_ready,
    input wire [       15:0] tim_bank_open,
    input wire [       15:0] tim_bank_row_low,
    input wire [       15:0] ref_block,
    input wire [        1:0] ref_urgent,
    input wire               dfi_sched_accept,
    input wire [        1:0] wr_hold,
    input wire               other_valid,
    input wire [        3:0] other_cmd,
    input wire               other_rank,
    input wire [        2:0] other_bank,
    input wire               wr_done_valid,
    input wire [INDEX_W-1:0] wr_done_entry,
    input wire               merge_valid,
    input wire [        2:0] merge_line,
    input wire               merge_fixed,
    input wire               flush
);

  `include "pdm_defs.vh"

  localparam integer CHAN_FIRST = ENTRIES - CHAN_ENTRIES;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================
  reg first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !first_q);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire               ready_rd;
  wire               ready_wr;
  wire               ready_rmw;
  wire               ready_scrub;
  wire               ready_ecc;
  wire [INDEX_W-1:0] adm_entry;
  // The merge line of an admitted RMW or scrub is not a port, so it is read
  // from the allocator.
  wire [        2:0] adm_merge = u_sched.sched_adm_line;
  wire [INDEX_W-1:0] adm_fill_entry;
  wire [INDEX_W-1:0] adm_wb_entry;
  wire [        2:0] adm_wb_merge;
  wire               cmd_valid;
  wire [        3:0] cmd;
  wire               cmd_rank;
  wire [        2:0] cmd_bank;
  wire [INDEX_W-1:0] cmd_entry;
  wire [        2:0] cmd_kind;
  wire [        2:0] cmd_merge;
  wire               beat_valid;
  wire [        1:0] beat_index;
  wire               acc_valid;
  wire [        3:0] acc_cmd;
  wire               acc_rank;
  wire [        2:0] acc_bank;
  wire [      255:0] bank_row;

  genvar bank;
  generate
    for (bank = 0; bank < 16; bank = bank + 1) begin : g_row
      assign bank_row[16*bank+:16] = {15'd0, tim_bank_row_low[bank]};
    end
  endgenerate

  pdm_sched #(
      .ENTRIES     (ENTRIES),
      .CHAN_ENTRIES(CHAN_ENTRIES),
      .INDEX_W     (INDEX_W)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_wr_high         (cfg_wr_high),
      .cfg_wr_low          (cfg_wr_low),
      .cfg_starve          (cfg_starve),
      .cfg_high_qos        (cfg_high_qos),
      .fsw_traffic_en      (fsw_traffic_en),
      .arb_req_valid       (req_valid),
      .arb_req_kind        (req_kind),
      .arb_req_port        (req_port),
      .arb_req_slot        (req_slot),
      .arb_req_qos         (req_qos),
      .arb_req_rank        (req_rank),
      .arb_req_bank        ({2'b00, req_bank}),
      .arb_req_row         ({15'd0, req_row}),
      .arb_req_col         ({4'd0, req_col}),
      .arb_beat_valid      (beat_valid),
      .arb_beat_index      (beat_index),
      .sched_ready_rd      (ready_rd),
      .sched_ready_wr      (ready_wr),
      .sched_ready_rmw     (ready_rmw),
      .sched_ready_scrub   (ready_scrub),
      .arb_scrub_aged      (arb_scrub_aged),
      .sched_adm_valid     (),
      .sched_adm_entry     (adm_entry),
      .sched_adm_ecc       (),
      .ecc_on              (ecc_on),
      .ecc_adm_use         (adm_use),
      .ecc_adm_line        (adm_line),
      .ecc_adm_fill        (adm_fill),
      .ecc_adm_fill_rank   (req_rank),
      .ecc_adm_fill_bank   ({2'b00, adm_fill_bank}),
      .ecc_adm_fill_row    ({15'd0, adm_fill_row}),
      .ecc_adm_fill_col    (5'd0),
      .ecc_adm_wait        (adm_wait),
      .ecc_adm_wait_entry  (adm_wait_entry),
      .ecc_adm_wb          (adm_wb),
      .ecc_adm_wb_full     (adm_wb_full),
      .ecc_adm_wb_rank     (1'b0),
      .ecc_adm_wb_bank     ({2'b00, adm_wb_bank}),
      .ecc_adm_wb_row      ({15'd0, adm_wb_row}),
      .ecc_adm_wb_col      (5'd0),
      .ecc_room            (ecc_room),
      .sched_adm_fill_entry(adm_fill_entry),
      .sched_adm_wb_entry  (adm_wb_entry),
      .sched_adm_wb_merge  (adm_wb_merge),
      .sched_ready_ecc     (ready_ecc),
      .ecc_fill_done_valid (fill_done_valid),
      .ecc_fill_done_entry (fill_done_entry),
      .ecc_copy_done_valid (copy_done_valid),
      .ecc_copy_done_entry (copy_done_entry),
      .ecc_col_hold        (ecc_col_hold),
      .ecc_copy_lines      (ecc_copy_lines),
      .tim_act_ready       (tim_act_ready),
      .tim_pre_ready       (tim_pre_ready),
      .tim_rd_ready        (tim_rd_ready),
      .tim_wr_ready        (tim_wr_ready),
      .tim_bank_open       (tim_bank_open),
      .tim_bank_row        (bank_row),
      .ref_block           (ref_block),
      .ref_urgent          (ref_urgent),
      .sched_bank_busy     (),
      .sched_cmd_valid     (cmd_valid),
      .sched_cmd           (cmd),
      .sched_cmd_rank      (cmd_rank),
      .sched_cmd_bank      (cmd_bank),
      .sched_cmd_row       (),
      .sched_cmd_col       (),
      .sched_cmd_entry     (cmd_entry),
      .sched_cmd_kind      (cmd_kind),
      .sched_cmd_port      (),
      .sched_cmd_slot      (),
      .sched_cmd_merge     (cmd_merge),
      .sched_cmd_ecc       (),
      .sched_cmd_eline     (),
      .dfi_sched_accept    (dfi_sched_accept),
      .dfi_acc_valid       (acc_valid),
      .dfi_acc_cmd         (acc_cmd),
      .dfi_acc_rank        (acc_rank),
      .dfi_acc_bank        (acc_bank),
      .dfi_wr_hold         (wr_hold),
      .dfi_wr_done_valid   (wr_done_valid),
      .dfi_wr_done_entry   (wr_done_entry),
      .dfi_merge_valid     (merge_valid),
      .dfi_merge_line      (merge_line),
      .dfi_merge_fixed     (merge_fixed),
      .sched_scrub_done    (),
      .sched_scrub_fixed   (),
      .sched_idle          (),
      .sched_count         ()
  );

  // ===========================================================================
  // Accepted commands
  // ===========================================================================
  // A refresh PRE travels on the scheduler port without an entry. Commands of
  // the other sources are never ACT, RD or WR.
  wire sched_refresh = u_sched.sched_cmd_refresh;
  wire issue = cmd_valid && dfi_sched_accept && !sched_refresh;
  wire issue_rd = issue && (cmd == PDM_CMD_RD);
  wire issue_wr = issue && (cmd == PDM_CMD_WR);
  wire sched_taken = cmd_valid && dfi_sched_accept;

  assign acc_valid = sched_taken || other_valid;
  assign acc_cmd   = sched_taken ? cmd : other_cmd;
  assign acc_rank  = sched_taken ? cmd_rank : other_rank;
  assign acc_bank  = sched_taken ? cmd_bank : other_bank;

  always @(*) begin
    if (!sched_taken && other_valid) begin
      assume ((other_cmd != PDM_CMD_ACT) && (other_cmd != PDM_CMD_RD) && (other_cmd != PDM_CMD_WR));
    end
  end

  // ===========================================================================
  // Write hold
  // ===========================================================================
  // The hold of each rank is left free in every cycle. An update request, a
  // drift limit and the ECC write queue can each raise it in any cycle, and
  // the hold after a drift limit has no bound, so no pattern is excluded.
  always @(*) begin
    if (!first_q && rst_n && issue_wr) begin
      a_sched_wr_hold : assert (!wr_hold[cmd_rank]);
    end
  end

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  // A line arrives one cycle after a grant against the credit of its kind.
  // Beat 0 of a write comes with the request and beats 1 to 3 follow in the
  // next three cycles, with no other write granted in that time.
  reg ready_rd_q;
  reg ready_wr_q;
  reg ready_rmw_q;
  reg ready_scrub_q;
  reg ready_ecc_q;
  reg [1:0] train_q;
  reg ecc_on_q;
  reg [5:0] wr_high_q;
  reg [5:0] wr_low_q;
  reg [15:0] starve_q;
  reg [3:0] high_qos_q;

  wire req_write = (req_kind == PDM_KIND_WRITE) || (req_kind == PDM_KIND_RMW);
  wire req_data = (req_kind == PDM_KIND_READ) || req_write || (req_kind == PDM_KIND_SCRUB);
  wire req_fill_kind = (req_kind == PDM_KIND_READ) || (req_kind == PDM_KIND_RMW) ||
      (req_kind == PDM_KIND_SCRUB);

  assign beat_valid = (req_valid && req_write) || (train_q != 2'd0);
  assign beat_index = train_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_rd_q    <= 1'b0;
      ready_wr_q    <= 1'b0;
      ready_rmw_q   <= 1'b0;
      ready_scrub_q <= 1'b0;
      ready_ecc_q   <= 1'b0;
      train_q       <= 2'd0;
    end else begin
      ready_rd_q    <= ready_rd;
      ready_wr_q    <= ready_wr;
      ready_rmw_q   <= ready_rmw;
      ready_scrub_q <= ready_scrub;
      ready_ecc_q   <= ready_ecc;
      train_q       <= (req_valid && req_write) ? 2'd1 : (train_q != 2'd0) ? train_q + 2'd1 : 2'd0;
    end
  end

  always @(posedge clk) begin
    ecc_on_q   <= ecc_on;
    wr_high_q  <= cfg_wr_high;
    wr_low_q   <= cfg_wr_low;
    starve_q   <= cfg_starve;
    high_qos_q <= cfg_high_qos;
  end

  // Registers and the ECC mode hold still, because both change only while
  // the channel is idle.
  always @(*) begin
    assume (cfg_wr_low < cfg_wr_high);
    if (!first_q) begin
      assume (ecc_on == ecc_on_q);
      assume (cfg_wr_high == wr_high_q);
      assume (cfg_wr_low == wr_low_q);
      assume (cfg_starve == starve_q);
      assume (cfg_high_qos == high_qos_q);
    end
    if (req_valid) begin
      assume (req_data);
      assume ((req_kind != PDM_KIND_READ) || ready_rd_q);
      assume ((req_kind != PDM_KIND_WRITE) || ready_wr_q);
      assume ((req_kind != PDM_KIND_RMW) || ready_rmw_q);
      assume ((req_kind != PDM_KIND_SCRUB) || ready_scrub_q);
      assume (!req_write || (train_q == 2'd0));
    end
  end

  // ===========================================================================
  // Shadow entries
  // ===========================================================================
  // Each entry index has its own shadow of the admission it holds, written
  // from the interface alone: kind, merge line, final command seen, and the
  // completions the channel still owes it.
  reg  [ENTRIES-1:0] live_q;
  reg  [ENTRIES-1:0] final_q;
  reg  [ENTRIES-1:0] merges_q;
  reg  [ENTRIES-1:0] owns_line_q;
  reg  [ENTRIES-1:0] wr_wait_q;
  reg  [ENTRIES-1:0] merge_wait_q;
  reg  [ENTRIES-1:0] fill_wait_q;
  reg  [ENTRIES-1:0] copy_wait_q;
  reg  [ENTRIES-1:0] scrub_q;
  reg  [ENTRIES-1:0] read_q;
  reg  [ENTRIES-1:0] fill_q;
  reg  [ENTRIES-1:0] write_q;
  reg  [        2:0] line_q                                               [0:ENTRIES-1];
  reg  [        2:0] kind_q                                               [0:ENTRIES-1];
  reg  [ENTRIES-1:0] ever_q;
  wire [ENTRIES-1:0] adm_line_vec;
  wire [ENTRIES-1:0] adm_fill_vec;
  wire [ENTRIES-1:0] adm_wb_vec;
  wire [ENTRIES-1:0] named_vec;
  wire [ENTRIES-1:0] merge_here;
  wire [ENTRIES-1:0] free_vec = u_sched.sched_free;
  wire [ENTRIES-1:0] valid_vec = u_sched.sched_valid_q;
  wire               take_fill = ecc_on && req_valid && adm_fill;
  wire               take_wb = ecc_on && adm_wb;
  wire               req_scrub = (req_kind == PDM_KIND_SCRUB);
  wire               req_merges = (req_kind == PDM_KIND_RMW) || req_scrub;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_shadow
      localparam [INDEX_W-1:0] INDEX = e;
      wire adm_here = adm_line_vec[e] || adm_fill_vec[e] || adm_wb_vec[e];
      wire ended = merge_here[e] && scrub_q[e] && !merge_fixed;

      assign adm_line_vec[e] = req_valid && (adm_entry == INDEX);
      assign adm_fill_vec[e] = take_fill && (adm_fill_entry == INDEX);
      assign adm_wb_vec[e] = take_wb && (adm_wb_entry == INDEX);
      assign named_vec[e] = issue && (cmd_entry == INDEX);
      assign merge_here[e] = merge_valid && merge_wait_q[e] && (line_q[e] == merge_line);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q[e]       <= 1'b0;
          final_q[e]      <= 1'b0;
          merges_q[e]     <= 1'b0;
          owns_line_q[e]  <= 1'b0;
          wr_wait_q[e]    <= 1'b0;
          merge_wait_q[e] <= 1'b0;
          fill_wait_q[e]  <= 1'b0;
          copy_wait_q[e]  <= 1'b0;
          scrub_q[e]      <= 1'b0;
          read_q[e]       <= 1'b0;
          fill_q[e]       <= 1'b0;
          write_q[e]      <= 1'b0;
          line_q[e]       <= 3'd0;
          kind_q[e]       <= PDM_KIND_READ;
          ever_q[e]       <= 1'b0;
        end else if (adm_here) begin
          live_q[e] <= 1'b1;
          final_q[e] <= 1'b0;
          merges_q[e] <= adm_wb_vec[e] ? !adm_wb_full : (adm_line_vec[e] && req_merges);
          owns_line_q[e] <= adm_wb_vec[e] || (adm_line_vec[e] && req_merges);
          wr_wait_q[e] <= 1'b0;
          merge_wait_q[e] <= 1'b0;
          fill_wait_q[e] <= 1'b0;
          copy_wait_q[e] <= adm_wb_vec[e];
          scrub_q[e] <= adm_line_vec[e] && req_scrub;
          read_q[e] <= adm_line_vec[e] && (req_kind == PDM_KIND_READ);
          fill_q[e] <= adm_fill_vec[e];
          write_q[e] <= adm_wb_vec[e] || (adm_line_vec[e] && (req_kind != PDM_KIND_READ));
          line_q[e] <= adm_wb_vec[e] ? adm_wb_merge : adm_merge;
          kind_q[e]       <= adm_wb_vec[e] ? PDM_KIND_ECC_WB :
                             adm_fill_vec[e] ? PDM_KIND_ECC_FILL : req_kind;
          ever_q[e] <= 1'b1;
        end else begin
          if (free_vec[e]) begin
            live_q[e] <= 1'b0;
          end
          if (issue_wr && named_vec[e]) begin
            final_q[e]   <= 1'b1;
            wr_wait_q[e] <= 1'b1;
          end
          if (issue_rd && named_vec[e]) begin
            if (merges_q[e]) begin
              merge_wait_q[e] <= 1'b1;
            end else begin
              final_q[e]     <= 1'b1;
              fill_wait_q[e] <= fill_q[e];
            end
          end
          if (merge_here[e]) begin
            merge_wait_q[e] <= 1'b0;
            merges_q[e]     <= 1'b0;
            if (ended) begin
              final_q[e] <= 1'b1;
            end
          end
          if (wr_done_valid && (wr_done_entry == INDEX)) begin
            wr_wait_q[e] <= 1'b0;
          end
          if (fill_done_valid && (fill_done_entry == INDEX)) begin
            fill_wait_q[e] <= 1'b0;
          end
          if (copy_done_valid && (copy_done_entry == INDEX)) begin
            copy_wait_q[e] <= 1'b0;
          end
        end
      end

      // =======================================================================
      // Properties of one entry
      // =======================================================================
      always @(*) begin
        if (!first_q && rst_n) begin
          // Never reallocated while valid
          if (adm_here) begin
            a_sched_adm_free : assert (!live_q[e]);
          end

          // Every command names a held entry whose final command is still due,
          // so the final command issues at most once.
          if (named_vec[e]) begin
            a_sched_cmd_held : assert (live_q[e] && !final_q[e]);
          end
          if (issue_wr && named_vec[e]) begin
            a_sched_wr_kind : assert (write_q[e] && !merges_q[e] && !merge_wait_q[e]);
          end
          if (issue_rd && named_vec[e]) begin
            a_sched_rd_kind : assert ((read_q[e] || fill_q[e] || merges_q[e]) && !merge_wait_q[e]);
          end

          // Freed once, and only after its final command
          if (free_vec[e]) begin
            a_sched_free_once :
            assert (live_q[e] && (final_q[e] || ended || (issue_rd && named_vec[e] && read_q[e])));
          end

          // The entry's valid bit is the shadow's
          a_sched_valid : assert (valid_vec[e] == live_q[e]);
        end
      end

      // Merge lines are held by one entry at a time
      genvar f;
      for (f = e + 1; f < ENTRIES; f = f + 1) begin : g_pair
        always @(*) begin
          if (!first_q && rst_n && live_q[e] && live_q[f] && owns_line_q[e] && owns_line_q[f]) begin
            a_sched_merge_owner : assert (line_q[e] != line_q[f]);
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // ECC unit
  // ===========================================================================
  // The lookup answers in the admission cycle. A write-back comes with a line
  // that evicts, or alone after sched_ready_ecc.
  // A write-back alone comes only in a flush. The ECC mode change starts a
  // flush with the channel idle and holds every port and the scrubber until
  // the cache is clean and the channel idle again.
  reg flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else if ((live_q == {ENTRIES{1'b0}}) && !req_valid && !adm_wb) begin
      flush_q <= flush;
    end
  end

  always @(*) begin
    assume (!req_valid || !flush_q);
    assume (!adm_wb || req_valid || flush_q);
    if (!ecc_on) begin
      assume (!adm_use && !adm_fill && !adm_wait && !adm_wb);
    end
    assume (!adm_use || (req_valid && ecc_on));
    assume (!adm_fill || (adm_use && req_fill_kind));
    assume (!adm_wait || (adm_use && req_fill_kind && !adm_fill));
    assume (!adm_wb || (req_valid ? adm_use : ready_ecc_q));
  end

  // ===========================================================================
  // Completions the channel owes
  // ===========================================================================
  // Write done, merge report, fill done and copy done each name an entry that
  // waits for it.
  always @(*) begin
    if (!first_q) begin
      assume (!wr_done_valid || ((wr_done_entry < ENTRIES) && wr_wait_q[wr_done_entry]));
      assume (!fill_done_valid || ((fill_done_entry < ENTRIES) && fill_wait_q[fill_done_entry]));
      assume (!copy_done_valid || ((copy_done_entry < ENTRIES) && copy_wait_q[copy_done_entry]));
      assume (!merge_valid || (merge_here != {ENTRIES{1'b0}}));
    end
  end

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================
  // Entry fields, phases, pool counts, merge line flags, the write count and
  // the age order agree with the shadow, so the induction step starts only
  // from states that reset can reach. Pipeline registers of one or two
  // cycles are covered by the induction depth instead.
  localparam integer HOST = ENTRIES - CHAN_ENTRIES;

  wire [2*ENTRIES-1:0] phase_vec = u_sched.sched_phase_q;
  wire [3*ENTRIES-1:0] kind_vec = u_sched.sched_kind_q;
  wire [3*ENTRIES-1:0] merge_vec = u_sched.sched_merge_q;
  wire [ENTRIES-1:0] fill_vec = u_sched.sched_fill_q;
  wire [ENTRIES-1:0] write_vec = u_sched.sched_write_q;
  wire [ENTRIES-1:0] copied_vec = u_sched.sched_copied_q;
  wire [ENTRIES*ENTRIES-1:0] older = u_sched.sched_older;
  wire [7:0] line_busy = u_sched.u_adm.adm_line_busy_q;

  reg [INDEX_W:0] host_live;
  reg [INDEX_W:0] chan_live;
  reg [5:0] writes_due;
  reg [7:0] lines_held;
  integer n;

  always @(*) begin
    host_live  = {(INDEX_W + 1) {1'b0}};
    chan_live  = {(INDEX_W + 1) {1'b0}};
    writes_due = 6'd0;
    lines_held = 8'd0;
    for (n = 0; n < ENTRIES; n = n + 1) begin
      if (n < HOST) begin
        host_live = host_live + {{INDEX_W{1'b0}}, live_q[n]};
      end else begin
        chan_live = chan_live + {{INDEX_W{1'b0}}, live_q[n]};
      end
      writes_due = writes_due + {5'd0, live_q[n] && write_q[n] && !final_q[n]};
      if (live_q[n] && owns_line_q[n]) begin
        lines_held[line_q[n]] = 1'b1;
      end
    end
  end

  always @(*) begin
    if (!first_q && rst_n) begin
      a_sched_host_used : assert (u_sched.u_adm.adm_host_used_q == host_live);
      a_sched_chan_used : assert (u_sched.u_adm.adm_chan_used_q == chan_live);
      a_sched_wr_count : assert (u_sched.sched_wr_count_q == writes_due);
      a_sched_line_busy : assert (line_busy == lines_held);
    end
  end

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_strength
      wire [1:0] phase = phase_vec[2*e+:2];
      wire [1:0] phase_due = final_q[e] ? 2'd3 : merge_wait_q[e] ? 2'd1 :
          (read_q[e] || fill_q[e] || merges_q[e]) ? 2'd0 : 2'd2;

      always @(*) begin
        if (!first_q && rst_n) begin
          a_sched_kind : assert (kind_vec[3*e+:3] == kind_q[e]);
          a_sched_fill : assert (fill_vec[e] == fill_q[e]);
          a_sched_write : assert (write_vec[e] == write_q[e]);
          a_sched_copied : assert (copied_vec[e] == !copy_wait_q[e]);
          a_sched_ever : assert (!live_q[e] || ever_q[e]);
          if (e < HOST) begin
            a_sched_host_kind :
            assert ((kind_q[e] == PDM_KIND_READ) ||
                                        (kind_q[e] == PDM_KIND_WRITE) ||
                                        (kind_q[e] == PDM_KIND_RMW));
          end else begin
            a_sched_chan_kind :
            assert (!ever_q[e] || (kind_q[e] == PDM_KIND_ECC_FILL) ||
                                        (kind_q[e] == PDM_KIND_ECC_WB) ||
                                        (kind_q[e] == PDM_KIND_SCRUB));
          end
          a_sched_idle_waits :
          assert (live_q[e] ||
                                       !(wr_wait_q[e] || fill_wait_q[e] || merge_wait_q[e] ||
                                         copy_wait_q[e]));
          if (live_q[e]) begin
            a_sched_phase : assert (phase == phase_due);
            a_sched_wr_wait : assert (wr_wait_q[e] == (final_q[e] && write_q[e]));
            a_sched_fill_wait : assert (fill_wait_q[e] == (final_q[e] && fill_q[e]));
            a_sched_merge_wait : assert (!merge_wait_q[e] || merges_q[e]);
            a_sched_copy_final : assert (!copy_wait_q[e] || !final_q[e]);
            a_sched_copy_kind :
            assert (!copy_wait_q[e] || ((kind_q[e] == PDM_KIND_ECC_WB) && !merge_wait_q[e]));
            a_sched_read_final : assert (!read_q[e] || !final_q[e]);
            a_sched_merges_final : assert (!merges_q[e] || !final_q[e]);
            a_sched_merges_owner : assert (!merges_q[e] || owns_line_q[e]);
            a_sched_owner_kind :
            assert (owns_line_q[e] == ((kind_q[e] == PDM_KIND_RMW) ||
                                         (kind_q[e] == PDM_KIND_SCRUB) ||
                                         (kind_q[e] == PDM_KIND_ECC_WB)));
            a_sched_read_kind : assert (read_q[e] == (kind_q[e] == PDM_KIND_READ));
            a_sched_fill_kind : assert (fill_q[e] == (kind_q[e] == PDM_KIND_ECC_FILL));
            a_sched_scrub_kind : assert (scrub_q[e] == (kind_q[e] == PDM_KIND_SCRUB));
            a_sched_write_kind : assert (write_q[e] == !(read_q[e] || fill_q[e]));
          end
          if (live_q[e] && owns_line_q[e]) begin
            a_sched_line : assert (merge_vec[3*e+:3] == line_q[e]);
          end
        end
      end

      // Age order is total over the entries ever admitted
      genvar f;
      genvar h;
      for (f = 0; f < ENTRIES; f = f + 1) begin : g_other
        if (f != e) begin : g_pair
          always @(*) begin
            if (!first_q && rst_n && (ever_q[e] || ever_q[f])) begin
              a_sched_age_pair : assert (older[ENTRIES*e+f] != older[ENTRIES*f+e]);
            end
          end
          for (h = 0; h < ENTRIES; h = h + 1) begin : g_third
            if ((h != e) && (h != f)) begin : g_chain
              always @(*) begin
                if (!first_q && rst_n && older[ENTRIES*e+f] && older[ENTRIES*f+h]) begin
                  a_sched_age_chain : assert (older[ENTRIES*e+h]);
                end
              end
            end
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Properties of one admission cycle
  // ===========================================================================
  always @(*) begin
    if (!first_q && rst_n) begin
      // No two entries take one admission, and no admission takes two
      a_sched_adm_line_fill : assert ((adm_line_vec & adm_fill_vec) == {ENTRIES{1'b0}});
      a_sched_adm_line_wb : assert ((adm_line_vec & adm_wb_vec) == {ENTRIES{1'b0}});
      a_sched_adm_fill_wb : assert ((adm_fill_vec & adm_wb_vec) == {ENTRIES{1'b0}});
      a_sched_adm_range : assert (!req_valid || (adm_entry < ENTRIES));
      a_sched_adm_fill_range : assert (!take_fill || (adm_fill_entry < ENTRIES));
      a_sched_adm_wb_range : assert (!take_wb || (adm_wb_entry < ENTRIES));
      a_sched_cmd_range : assert (!issue || (cmd_entry < ENTRIES));
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // The proof is only as strong as the states it reaches, so these covers
  // show index reuse, both pools busy, every kind of release and a WR
  // withdrawn by the write hold.
  wire [ENTRIES-1:0] reuse_vec = (adm_line_vec | adm_fill_vec | adm_wb_vec) & ever_q;
  wire [ENTRIES-1:0] rmw_wr_vec;
  wire [ENTRIES-1:0] wb_wr_vec;
  wire [ENTRIES-1:0] fill_free_vec;
  wire [ENTRIES-1:0] scrub_end_vec;
  wire [ENTRIES-1:0] scrub_wr_vec;

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_reach
      assign rmw_wr_vec[e] = issue_wr && named_vec[e] && (kind_q[e] == PDM_KIND_RMW);
      assign wb_wr_vec[e] = issue_wr && named_vec[e] && (kind_q[e] == PDM_KIND_ECC_WB);
      assign scrub_wr_vec[e] = issue_wr && named_vec[e] && scrub_q[e];
      assign fill_free_vec[e] = free_vec[e] && fill_q[e];
      assign scrub_end_vec[e] = free_vec[e] && scrub_q[e] && !final_q[e];
    end
  endgenerate

  // A harness of fewer entries cannot fill the channel pool or admit a
  // scrub, so its covers are left out.
  generate
    if (COVERS) begin : g_covers
      always @(*) begin
        if (!first_q && rst_n) begin
          c_sched_host_reuse : cover (|reuse_vec[HOST-1:0]);
          c_sched_chan_reuse : cover (|reuse_vec[ENTRIES-1:HOST]);
          c_sched_host_full : cover (host_live == HOST[INDEX_W:0]);
          c_sched_chan_four : cover (chan_live >= 4);
          c_sched_three_adm : cover (req_valid && take_fill && take_wb);
          c_sched_rmw_wr : cover (|rmw_wr_vec);
          c_sched_wb_wr : cover (|wb_wr_vec);
          c_sched_scrub_wr : cover (|scrub_wr_vec);
          c_sched_scrub_end : cover (|scrub_end_vec);
          c_sched_fill_free : cover (|fill_free_vec);
          c_sched_two_free : cover ((free_vec & (free_vec - 1'b1)) != {ENTRIES{1'b0}});
          c_sched_wr_withdrawn : cover (u_sched.sched_cmd_valid_q && u_sched.sched_cmd_wr_held);
        end
      end
    end
  endgenerate

endmodule
