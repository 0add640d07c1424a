// =============================================================================
// pdm_formal_rdret.sv : read tracking FIFO loss and duplication proof
// =============================================================================

module pdm_formal_rdret (
    input wire clk,
    input wire rst_n,
    input wire acc_valid,
    input wire [2:0] acc_kind,
    input wire [1:0] acc_port,
    input wire [3:0] acc_slot,
    input wire [2:0] acc_merge,
    input wire [5:0] acc_eline,
    input wire acc_ecc,
    input wire acc_rank,
    input wire [2:0] acc_bank,
    input wire [15:0] acc_row,
    input wire [4:0] acc_col,
    input wire [63:0] rd_bytes,
    input wire mrr_acc_valid,
    input wire phy_rd_valid,
    input wire [127:0] phy_rd_data,
    input wire phy_mrr_valid,
    input wire [7:0] phy_mrr_value,
    input wire [7:0] sv_bits
);

  localparam integer DEPTH = 16;
  localparam integer SEQ_W = 5;
  localparam integer COUNT_W = 6;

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
  // Shadow order of the accepted reads
  // ===========================================================================
  // Every accepted RD carries the next sequence number in its entry field.
  // The FIFO never looks at a record's contents, so one tagged field stands
  // for all of them, and 32 numbers cannot wrap within 17 records.
  reg  [  SEQ_W-1:0] shadow_push_seq_q;
  reg  [  SEQ_W-1:0] shadow_pop_seq_q;
  reg  [        1:0] shadow_beat_q;
  reg  [COUNT_W-1:0] shadow_count_q;
  reg                shadow_push_q;
  reg                shadow_beat_valid_q;
  reg  [  SEQ_W-1:0] shadow_beat_seq_q;
  reg  [        1:0] shadow_beat_index_q;
  wire               shadow_pop;

  assign shadow_pop = phy_rd_valid && (shadow_beat_q == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_push_seq_q   <= {SEQ_W{1'b0}};
      shadow_pop_seq_q    <= {SEQ_W{1'b0}};
      shadow_beat_q       <= 2'd0;
      shadow_count_q      <= {COUNT_W{1'b0}};
      shadow_push_q       <= 1'b0;
      shadow_beat_valid_q <= 1'b0;
      shadow_beat_seq_q   <= {SEQ_W{1'b0}};
      shadow_beat_index_q <= 2'd0;
    end else begin
      shadow_push_q       <= acc_valid;
      shadow_beat_valid_q <= phy_rd_valid;
      shadow_beat_seq_q   <= shadow_pop_seq_q;
      shadow_beat_index_q <= shadow_beat_q;
      if (acc_valid) begin
        shadow_push_seq_q <= shadow_push_seq_q + 1'b1;
      end
      if (phy_rd_valid) begin
        shadow_beat_q <= shadow_beat_q + 1'b1;
      end
      if (shadow_pop) begin
        shadow_pop_seq_q <= shadow_pop_seq_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + {{(COUNT_W - 1) {1'b0}}, shadow_push_q}
                      - {{(COUNT_W - 1) {1'b0}}, shadow_pop};
    end
  end

  // ===========================================================================
  // Interface assumptions
  // ===========================================================================
  // Read data follows its record's push. The PHY read latency limit and the
  // tCCD spacing keep at most DEPTH reads in flight, which the bound checker
  // asserts in simulation.
  always @(*) begin
    if (!first_q) begin
      assume (!phy_rd_valid || (shadow_count_q != {COUNT_W{1'b0}}));
      assume (!acc_valid || ((shadow_count_q + {{(COUNT_W - 1) {1'b0}}, shadow_push_q})
                             < DEPTH[COUNT_W-1:0]));
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire [4:0] fill_entry;
  wire [1:0] fill_beat;
  wire       busy;

  pdm_dfi_rdret u_rdret (
      .clk               (clk),
      .rst_n             (rst_n),
      .dfi_rd_acc_valid  (acc_valid),
      .dfi_rd_acc_kind   (acc_kind),
      .dfi_rd_acc_port   (acc_port),
      .dfi_rd_acc_slot   (acc_slot),
      .dfi_rd_acc_merge  (acc_merge),
      .dfi_rd_acc_entry  (shadow_push_seq_q),
      .dfi_rd_acc_eline  (acc_eline),
      .dfi_rd_acc_ecc    (acc_ecc),
      .dfi_rd_acc_rank   (acc_rank),
      .dfi_rd_acc_bank   (acc_bank),
      .dfi_rd_acc_row    (acc_row),
      .dfi_rd_acc_col    (acc_col),
      .ecc_rd_bytes      (rd_bytes),
      .dfi_mrr_acc_valid (mrr_acc_valid),
      .dfi_mrr_acc_src   (1'b0),
      .phy_rd_valid      (phy_rd_valid),
      .phy_rd_data       (phy_rd_data),
      .phy_mrr_valid     (phy_mrr_valid),
      .phy_mrr_value     (phy_mrr_value),
      .chan_ret_valid    (),
      .chan_ret_port     (),
      .chan_ret_slot     (),
      .chan_ret_beat     (),
      .chan_ret_data     (),
      .chan_ret_err      (),
      .dfi_fill_valid    (),
      .dfi_fill_line     (),
      .dfi_fill_beat     (fill_beat),
      .dfi_fill_entry    (fill_entry),
      .dfi_fill_data     (),
      .merge_ret_valid   (),
      .merge_ret_line    (),
      .merge_ret_beat    (),
      .merge_ret_sectors (),
      .merge_ret_data    (),
      .merge_sv_line     (),
      .merge_sv_bits     (sv_bits),
      .chk_rmw_valid_s1  (),
      .chk_rmw_scrub_s1  (),
      .chk_rmw_entry_s1  (),
      .chk_rmw_beat_s1   (),
      .chk_rmw_data_s2   (),
      .chk_rmw_ue_s2     (),
      .dfi_merge_valid   (),
      .dfi_merge_line    (),
      .dfi_merge_fixed   (),
      .dfi_merge_uncorr  (),
      .dfi_merge_scrub   (),
      .dfi_ce_valid      (),
      .dfi_ce_count      (),
      .dfi_ce_addr       (),
      .dfi_ce_synd       (),
      .dfi_ce_word       (),
      .dfi_ce_rmw        (),
      .dfi_ce_scrub      (),
      .dfi_ue_valid      (),
      .dfi_ue_count      (),
      .dfi_ue_addr       (),
      .dfi_ue_synd       (),
      .dfi_ue_word       (),
      .dfi_ue_rmw        (),
      .dfi_ue_scrub      (),
      .dfi_mrr_valid     (),
      .dfi_mrr_value     (),
      .dfi_mrr_src       (),
      .dfi_train_rd_valid(),
      .dfi_train_rd_data (),
      .dfi_rdret_busy    (busy)
  );

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================
  // The stored records, pointers and beat count agree with the shadow, so the
  // induction step never starts from a state reset cannot reach.
  // Check bytes, address, ECC flag and cache line sit below the entry
  localparam integer ENTRY_LSB = 64 + 25 + 1 + 6;

  wire [3:0] fifo_rd_ptr = u_rdret.u_track_fifo.fifo_rd_ptr_q;
  wire [3:0] fifo_wr_ptr = u_rdret.u_track_fifo.fifo_wr_ptr_q;
  wire [4:0] fifo_count = u_rdret.u_track_fifo.fifo_count_q;
  wire [1:0] unit_beat = u_rdret.rd_beat_q;
  wire       unit_push = u_rdret.track_push_s1;
  wire [4:0] unit_push_entry = u_rdret.track_fields_s1[ENTRY_LSB-64+:5];

  always @(*) begin
    if (!first_q && rst_n) begin
      a_track_count : assert ({1'b0, fifo_count} == shadow_count_q);
      a_track_count_range : assert (fifo_count <= DEPTH[4:0]);
      a_track_wr_ptr : assert (fifo_wr_ptr == fifo_rd_ptr + fifo_count[3:0]);
      a_track_beat : assert (unit_beat == shadow_beat_q);
      a_track_push : assert (unit_push == shadow_push_q);
      a_track_push_entry : assert (!unit_push || (unit_push_entry == shadow_push_seq_q - 1'b1));
      a_track_order :
      assert (shadow_push_seq_q - shadow_pop_seq_q
                              == shadow_count_q[SEQ_W-1:0] + {{(SEQ_W - 1) {1'b0}}, shadow_push_q});
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
      localparam [3:0] SLOT_INDEX = slot;
      wire [3:0] place = SLOT_INDEX - fifo_rd_ptr;
      wire [4:0] stored = u_rdret.u_track_fifo.g_entry[slot].fifo_entry_q[ENTRY_LSB+:5];

      always @(*) begin
        if (!first_q && rst_n && ({1'b0, place} < fifo_count)) begin
          a_track_slot : assert (stored == shadow_pop_seq_q + {1'b0, place});
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Each beat is routed with the record of the oldest read still owed data,
  // so no record is skipped, read twice or read out of order.
  always @(posedge clk) begin
    if (!first_q && rst_n && shadow_beat_valid_q) begin
      a_track_beat_record : assert (fill_entry == shadow_beat_seq_q);
      a_track_beat_index : assert (fill_beat == shadow_beat_index_q);
    end
  end

  // A record still owed data keeps the unit busy
  always @(*) begin
    if (!first_q && rst_n && (shadow_count_q != {COUNT_W{1'b0}})) begin
      a_track_owed_busy : assert (busy);
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // Covers of a full FIFO, a push with a pop and a record read after the
  // pointers wrapped
  always @(*) begin
    if (!first_q && rst_n) begin
      c_track_full : cover (fifo_count == DEPTH[4:0]);
      c_track_push_pop : cover (unit_push && shadow_pop);
      c_track_wrapped : cover (shadow_pop && (fifo_wr_ptr < fifo_rd_ptr));
    end
  end

endmodule
