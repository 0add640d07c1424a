// =============================================================================
// pdm_port_rd.v : host read path, reorder buffer and R order
// =============================================================================

module pdm_port_rd #(
    parameter integer AXI_ID_WIDTH = 6,
    parameter integer PORT_INDEX   = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [AXI_ID_WIDTH-1:0] s_axi_arid,
    input  wire [            31:0] s_axi_araddr,
    input  wire [             7:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    input  wire [             3:0] s_axi_arqos,
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    output wire [AXI_ID_WIDTH-1:0] s_axi_rid,
    output wire [           127:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,
    input  wire                    cfg_two_ranks,
    input  wire [             1:0] cfg_row_bits,
    input  wire                    cfg_bank_xor,
    input  wire                    cfg_ecc_on,
    input  wire                    fsw_init_done,
    output wire [             1:0] rd_valid,
    input  wire [             1:0] rd_ready,
    output wire [             1:0] rd_rank,
    output wire [             5:0] rd_bank,
    output wire [            31:0] rd_row,
    output wire [             9:0] rd_col,
    output wire [             7:0] rd_qos,
    output wire [             7:0] rd_slot,
    input  wire [             1:0] ret_valid,
    input  wire [             3:0] ret_port,
    input  wire [             7:0] ret_slot,
    input  wire [             3:0] ret_beat,
    input  wire [           255:0] ret_data,
    input  wire [             1:0] ret_err,
    output wire                    rd_decerr_valid,
    output wire [            31:0] rd_decerr_addr,
    input  wire                    rd_decerr_taken,
    output wire                    rd_idle
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer AR_DEPTH = 4;
  localparam integer AR_ADDR_W = 2;
  localparam integer REQ_DEPTH = 2;
  localparam integer REQ_ADDR_W = 1;
  localparam integer BURSTS = 8;
  localparam integer TAG_W = 3;
  localparam integer LINK_W = 1 + PDM_SLOT_W;
  localparam integer ALL_SLOTS = PDM_NUM_CHANNELS * PDM_ROB_SLOTS;
  localparam integer COUNT_W = 6;

  localparam integer AR_W = PDM_QOS_W + 2 + 3 + 8 + PDM_ADDR_W + AXI_ID_WIDTH;
  localparam integer REQ_W = 1 + PDM_BANK_W + PDM_ROW_W + PDM_COL_W + PDM_QOS_W + PDM_SLOT_W;

  localparam [BURSTS-1:0] BURST_ONE = {{(BURSTS - 1) {1'b0}}, 1'b1};

  // ===========================================================================
  // AR buffer
  // ===========================================================================
  wire               port_ar_push;
  wire               port_ar_pop;
  wire [   AR_W-1:0] port_ar_head;
  wire               port_ar_empty;
  wire               port_ar_full;
  wire [AR_ADDR_W:0] port_ar_count;

  assign s_axi_arready = fsw_init_done && !port_ar_full;
  assign port_ar_push  = s_axi_arvalid && s_axi_arready;

  pdm_fifo #(
      .WIDTH (AR_W),
      .DEPTH (AR_DEPTH),
      .ADDR_W(AR_ADDR_W)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(port_ar_push),
      .push_data({s_axi_arqos, s_axi_arburst, s_axi_arsize, s_axi_arlen, s_axi_araddr, s_axi_arid}),
      .pop(port_ar_pop),
      .pop_data(port_ar_head),
      .empty(port_ar_empty),
      .full(port_ar_full),
      .count(port_ar_count)
  );

  wire [AXI_ID_WIDTH-1:0] port_ar_id;
  wire [  PDM_ADDR_W-1:0] port_ar_addr;
  wire [             7:0] port_ar_len;
  wire [             2:0] port_ar_size;
  wire [             1:0] port_ar_burst;
  wire [   PDM_QOS_W-1:0] port_ar_qos;
  wire [            11:0] port_ar_region;

  assign port_ar_id    = port_ar_head[AXI_ID_WIDTH-1:0];
  assign port_ar_addr  = port_ar_head[AXI_ID_WIDTH+:PDM_ADDR_W];
  assign port_ar_len   = port_ar_head[AXI_ID_WIDTH+PDM_ADDR_W+:8];
  assign port_ar_size  = port_ar_head[AXI_ID_WIDTH+PDM_ADDR_W+8+:3];
  assign port_ar_burst = port_ar_head[AXI_ID_WIDTH+PDM_ADDR_W+11+:2];
  assign port_ar_qos   = port_ar_head[AXI_ID_WIDTH+PDM_ADDR_W+13+:PDM_QOS_W];

  // A wrap over several lines is split from the start of the line it starts
  // in, so each line of its window is read once. When it starts inside that
  // line, R comes back to the line for its last beats.
  wire port_ar_multi;
  wire port_ar_reenter;

  pdm_port_wrap u_ar_wrap (
      .wrap_burst  (port_ar_burst),
      .wrap_len    (port_ar_len),
      .wrap_size   (port_ar_size),
      .wrap_addr   (port_ar_addr[5:0]),
      .wrap_region (port_ar_region),
      .wrap_multi  (port_ar_multi),
      .wrap_reenter(port_ar_reenter)
  );

  // ===========================================================================
  // Burst table state
  // ===========================================================================
  reg  [      BURSTS-1:0] port_bt_valid_q;
  reg  [      BURSTS-1:0] port_bt_started_q;
  reg  [      BURSTS-1:0] port_bt_done_q;
  reg  [      BURSTS-1:0] port_bt_split_q;
  reg  [      BURSTS-1:0] port_bt_reenter_q;
  reg  [       TAG_W-1:0] port_bt_head_q;
  reg  [       TAG_W-1:0] port_bt_tail_q;
  reg  [AXI_ID_WIDTH-1:0] port_bt_id_q          [0:BURSTS-1];
  reg  [            11:0] port_bt_addr_q        [0:BURSTS-1];
  reg  [             7:0] port_bt_len_q         [0:BURSTS-1];
  reg  [             2:0] port_bt_size_q        [0:BURSTS-1];
  reg  [             1:0] port_bt_burst_q       [0:BURSTS-1];
  reg  [      BURSTS-1:0] port_bt_dep_q         [0:BURSTS-1];
  reg  [      LINK_W-1:0] port_bt_lhead_q       [0:BURSTS-1];
  reg  [      LINK_W-1:0] port_bt_ltail_q       [0:BURSTS-1];
  reg  [     COUNT_W-1:0] port_bt_lcount_q      [0:BURSTS-1];

  // Slots over both channel banks, indexed {channel, slot}
  wire [   ALL_SLOTS-1:0] port_slot_free;
  wire [   ALL_SLOTS-1:0] port_slot_ready;

  // ===========================================================================
  // Line split
  // ===========================================================================
  reg                     port_split_active_q;
  reg  [  PDM_ADDR_W-1:0] port_split_addr_q;
  reg  [             8:0] port_split_left_q;
  reg  [             2:0] port_split_size_q;
  reg  [             1:0] port_split_burst_q;
  reg  [            11:0] port_split_wrap_q;
  reg                     port_split_single_q;
  reg  [   PDM_QOS_W-1:0] port_split_qos_q;
  reg  [       TAG_W-1:0] port_split_tag_q;

  // Beats of the current line
  wire [             5:0] port_split_low_mask;
  wire [             6:0] port_split_offset;
  wire [             6:0] port_split_room;
  wire [             8:0] port_split_room_beats;
  wire [             8:0] port_split_beats;
  wire                    port_split_last;
  wire [            11:0] port_split_line_next;
  reg  [            11:0] port_split_next_low;

  assign port_split_low_mask = ~(6'h3f << port_split_size_q);
  assign port_split_offset = {1'b0, port_split_addr_q[5:0] & ~port_split_low_mask};
  assign port_split_room = 7'd64 - port_split_offset;
  assign port_split_room_beats = {2'd0, port_split_room >> port_split_size_q};
  assign port_split_last       = port_split_single_q || (port_split_burst_q != PDM_BURST_FIXED
                                 && port_split_left_q <= port_split_room_beats)
                               || (port_split_left_q == 9'd1);
  assign port_split_beats      = (port_split_burst_q == PDM_BURST_FIXED) ? 9'd1
                               : port_split_last ? port_split_left_q : port_split_room_beats;
  assign port_split_line_next = {port_split_addr_q[11:6] + 6'd1, 6'd0};

  always @(*) begin
    case (port_split_burst_q)
      PDM_BURST_FIXED: port_split_next_low = port_split_addr_q[11:0];
      PDM_BURST_WRAP:
      port_split_next_low = (port_split_addr_q[11:0] & ~port_split_wrap_q)
                          | (port_split_line_next & port_split_wrap_q);
      default: port_split_next_low = port_split_line_next;
    endcase
  end

  // Line coordinates
  wire                  port_split_chan;
  wire                  port_split_rank;
  wire [PDM_BANK_W-1:0] port_split_bank;
  wire [ PDM_ROW_W-1:0] port_split_row;
  wire [ PDM_COL_W-1:0] port_split_col;
  wire                  port_split_decerr;

  pdm_port_decode u_split_decode (
      .line_addr    (port_split_addr_q[31:6]),
      .cfg_two_ranks(cfg_two_ranks),
      .cfg_row_bits (cfg_row_bits),
      .cfg_bank_xor (cfg_bank_xor),
      .cfg_ecc_on   (cfg_ecc_on),
      .line_chan    (port_split_chan),
      .line_rank    (port_split_rank),
      .line_bank    (port_split_bank),
      .line_row     (port_split_row),
      .line_col     (port_split_col),
      .line_decerr  (port_split_decerr)
  );

  // Lowest free slot of each channel bank
  reg     [      PDM_SLOT_W-1:0] port_slot_pick[0:PDM_NUM_CHANNELS-1];
  reg     [PDM_NUM_CHANNELS-1:0] port_slot_any;
  integer                        pick_chan;
  integer                        pick_slot;
  always @(*) begin
    for (pick_chan = 0; pick_chan < PDM_NUM_CHANNELS; pick_chan = pick_chan + 1) begin
      port_slot_pick[pick_chan] = {PDM_SLOT_W{1'b0}};
      port_slot_any[pick_chan]  = 1'b0;
      for (pick_slot = PDM_ROB_SLOTS - 1; pick_slot >= 0; pick_slot = pick_slot - 1) begin
        if (port_slot_free[pick_chan*PDM_ROB_SLOTS+pick_slot]) begin
          port_slot_pick[pick_chan] = pick_slot[PDM_SLOT_W-1:0];
          port_slot_any[pick_chan]  = 1'b1;
        end
      end
    end
  end

  // Emit one line per cycle, in line order across the port
  wire [           1:0] port_req_full;
  wire                  port_split_emit;
  wire                  port_split_room_ok;
  wire                  port_split_load;
  wire [    LINK_W-1:0] port_split_link;
  reg                   port_rdec_valid_q;
  reg  [PDM_ADDR_W-1:0] port_rdec_addr_q;

  assign port_split_room_ok = port_split_decerr ? (!port_rdec_valid_q || rd_decerr_taken)
                                                : !port_req_full[port_split_chan];
  assign port_split_emit    = port_split_active_q && port_slot_any[port_split_chan]
                           && port_split_room_ok;
  assign port_split_link = {port_split_chan, port_slot_pick[port_split_chan]};
  assign port_split_load    = (!port_split_active_q || (port_split_emit && port_split_last))
                           && !port_ar_empty && !port_bt_valid_q[port_bt_tail_q];
  assign port_ar_pop = port_split_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_split_active_q <= 1'b0;
      port_split_addr_q   <= {PDM_ADDR_W{1'b0}};
      port_split_left_q   <= 9'd0;
      port_split_size_q   <= 3'd0;
      port_split_burst_q  <= 2'd0;
      port_split_wrap_q   <= 12'd0;
      port_split_single_q <= 1'b0;
      port_split_qos_q    <= {PDM_QOS_W{1'b0}};
      port_split_tag_q    <= {TAG_W{1'b0}};
    end else if (port_split_load) begin
      port_split_active_q <= 1'b1;
      port_split_addr_q   <= port_ar_multi ? {port_ar_addr[31:6], 6'd0} : port_ar_addr;
      port_split_left_q   <= {1'b0, port_ar_len} + 9'd1;
      port_split_size_q   <= port_ar_size;
      port_split_burst_q  <= port_ar_burst;
      port_split_wrap_q   <= port_ar_region - 12'd1;
      port_split_single_q <= (port_ar_burst == PDM_BURST_WRAP) && (port_ar_region <= 12'd64);
      port_split_qos_q    <= port_ar_qos;
      port_split_tag_q    <= port_bt_tail_q;
    end else if (port_split_emit) begin
      port_split_active_q <= !port_split_last;
      port_split_addr_q   <= {port_split_addr_q[31:12], port_split_next_low};
      port_split_left_q   <= port_split_left_q - port_split_beats;
    end
  end

  // DECERR line report, held until the top takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rdec_valid_q <= 1'b0;
      port_rdec_addr_q  <= {PDM_ADDR_W{1'b0}};
    end else if (port_split_emit && port_split_decerr) begin
      port_rdec_valid_q <= 1'b1;
      port_rdec_addr_q  <= {port_split_addr_q[31:6], 6'd0};
    end else if (rd_decerr_taken) begin
      port_rdec_valid_q <= 1'b0;
    end
  end

  assign rd_decerr_valid = port_rdec_valid_q;
  assign rd_decerr_addr  = port_rdec_addr_q;

  // ===========================================================================
  // Line requests, one queue and output register per channel
  // ===========================================================================
  genvar chan;
  generate
    for (chan = 0; chan < PDM_NUM_CHANNELS; chan = chan + 1) begin : g_req
      wire                req_push;
      wire                req_pop;
      wire [   REQ_W-1:0] req_head;
      wire                req_empty;
      wire [REQ_ADDR_W:0] req_count;
      reg                 req_valid_q;
      reg  [   REQ_W-1:0] req_line_q;

      assign req_push = port_split_emit && !port_split_decerr && (port_split_chan == chan);
      assign req_pop  = !req_empty && (!req_valid_q || rd_ready[chan]);

      pdm_fifo #(
          .WIDTH (REQ_W),
          .DEPTH (REQ_DEPTH),
          .ADDR_W(REQ_ADDR_W)
      ) u_req_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .push(req_push),
          .push_data({
            port_split_rank,
            port_split_bank,
            port_split_row,
            port_split_col,
            port_split_qos_q,
            port_slot_pick[port_split_chan]
          }),
          .pop(req_pop),
          .pop_data(req_head),
          .empty(req_empty),
          .full(port_req_full[chan]),
          .count(req_count)
      );

      /* verilator lint_off UNUSEDSIGNAL */
      wire [REQ_ADDR_W:0] req_unused_count = req_count;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_valid_q <= 1'b0;
          req_line_q  <= {REQ_W{1'b0}};
        end else if (req_pop) begin
          req_valid_q <= 1'b1;
          req_line_q  <= req_head;
        end else if (rd_ready[chan]) begin
          req_valid_q <= 1'b0;
        end
      end

      assign rd_valid[chan] = req_valid_q;
      assign rd_slot[chan*PDM_SLOT_W+:PDM_SLOT_W] = req_line_q[PDM_SLOT_W-1:0];
      assign rd_qos[chan*PDM_QOS_W+:PDM_QOS_W] = req_line_q[PDM_SLOT_W+:PDM_QOS_W];
      assign rd_col[chan*PDM_COL_W+:PDM_COL_W] = req_line_q[PDM_SLOT_W+PDM_QOS_W+:PDM_COL_W];
      assign rd_row[chan*PDM_ROW_W+:PDM_ROW_W]
          = req_line_q[PDM_SLOT_W+PDM_QOS_W+PDM_COL_W+:PDM_ROW_W];
      assign rd_bank[chan*PDM_BANK_W+:PDM_BANK_W]
          = req_line_q[PDM_SLOT_W+PDM_QOS_W+PDM_COL_W+PDM_ROW_W+:PDM_BANK_W];
      assign rd_rank[chan] = req_line_q[REQ_W-1];
    end
  endgenerate

  // ===========================================================================
  // R burst engine
  // ===========================================================================
  reg                     port_r_active_q;
  reg  [       TAG_W-1:0] port_r_tag_q;
  reg  [            11:0] port_r_addr_q;
  reg  [             7:0] port_r_left_q;
  reg  [             7:0] port_r_len_q;
  reg  [             2:0] port_r_size_q;
  reg  [             1:0] port_r_burst_q;
  reg  [AXI_ID_WIDTH-1:0] port_r_id_q;
  reg                     port_r_reenter_q;
  reg                     port_r_first_q;
  reg                     port_r_tail_q;
  reg  [             5:0] port_r_start_q;
  reg  [      LINK_W-1:0] port_r_hold_q;

  // Current line and beat
  wire [      LINK_W-1:0] port_r_line;
  wire                    port_r_have_line;
  wire [  PDM_BEAT_W-1:0] port_r_beat;
  wire                    port_r_beat_ready;
  wire [      LINK_W-1:0] port_r_line_next;
  wire [            11:0] port_r_next_low;
  wire                    port_r_last;
  wire                    port_r_line_end;
  wire                    port_r_credit;
  wire                    port_r_issue;
  wire                    port_r_keep;
  wire                    port_r_advance;
  wire                    port_r_consume;
  wire                    port_r_finish;

  // The first line of a burst that wraps back into it leaves the line list
  // after its first beats but keeps its slot for the beats at the end of the
  // burst, which are read from the same slot.
  assign port_r_keep      = port_r_reenter_q && port_r_first_q;
  assign port_r_line      = port_r_tail_q ? port_r_hold_q : port_bt_lhead_q[port_r_tag_q];
  assign port_r_have_line = port_r_tail_q || (port_bt_lcount_q[port_r_tag_q] != {COUNT_W{1'b0}});
  assign port_r_beat      = port_r_addr_q[5:4];

  pdm_port_beat u_r_beat (
      .beat_addr (port_r_addr_q),
      .beat_size (port_r_size_q),
      .beat_burst(port_r_burst_q),
      .beat_len  (port_r_len_q),
      .beat_next (port_r_next_low)
  );

  assign port_r_last = (port_r_left_q == 8'd0);
  assign port_r_line_end = port_r_last || (port_r_burst_q == PDM_BURST_FIXED)
                        || (port_r_next_low[11:6] != port_r_addr_q[11:6]);
  assign port_r_issue = port_r_active_q && port_r_have_line && port_r_credit && port_r_beat_ready;
  assign port_r_advance = port_r_issue && port_r_line_end && !port_r_tail_q;
  assign port_r_consume = port_r_issue && port_r_line_end && !port_r_keep;
  assign port_r_finish = port_r_issue && port_r_last;

  // Next burst: the oldest candidate whose first line is complete, else the
  // oldest candidate
  wire    [BURSTS-1:0] port_r_active_mask;
  reg     [BURSTS-1:0] port_r_cand;
  reg     [BURSTS-1:0] port_r_warm;
  reg     [ TAG_W-1:0] port_r_pick;
  reg     [ TAG_W-1:0] port_r_pick_cold;
  reg     [ TAG_W-1:0] port_r_pick_warm;
  reg                  port_r_pick_any;
  reg                  port_r_pick_hot;
  wire                 port_r_load;
  integer              cand;
  integer              age;
  reg     [ TAG_W-1:0] age_tag;

  assign port_r_active_mask = port_r_active_q ? (BURST_ONE << port_r_tag_q) : {BURSTS{1'b0}};

  always @(*) begin
    for (cand = 0; cand < BURSTS; cand = cand + 1) begin
      port_r_cand[cand] = port_bt_valid_q[cand] && !port_bt_started_q[cand]
                       && ((port_bt_dep_q[cand] & ~port_r_active_mask) == {BURSTS{1'b0}})
                       && ((cand[TAG_W-1:0] == port_bt_head_q) || port_bt_split_q[cand]);
      port_r_warm[cand] = port_r_cand[cand]
                       && (port_bt_lcount_q[cand] != {COUNT_W{1'b0}})
                       && port_slot_ready[port_bt_lhead_q[cand]];
    end
    port_r_pick_cold = {TAG_W{1'b0}};
    port_r_pick_warm = {TAG_W{1'b0}};
    port_r_pick_any  = 1'b0;
    port_r_pick_hot  = 1'b0;
    for (age = BURSTS - 1; age >= 0; age = age - 1) begin
      age_tag = port_bt_head_q + age[TAG_W-1:0];
      if (port_r_cand[age_tag]) begin
        port_r_pick_cold = age_tag;
        port_r_pick_any  = 1'b1;
      end
      if (port_r_warm[age_tag]) begin
        port_r_pick_warm = age_tag;
        port_r_pick_hot  = 1'b1;
      end
    end
    port_r_pick = port_r_pick_hot ? port_r_pick_warm : port_r_pick_cold;
  end

  assign port_r_load = port_r_pick_any && (!port_r_active_q || port_r_finish);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_r_active_q  <= 1'b0;
      port_r_tag_q     <= {TAG_W{1'b0}};
      port_r_addr_q    <= 12'd0;
      port_r_left_q    <= 8'd0;
      port_r_len_q     <= 8'd0;
      port_r_size_q    <= 3'd0;
      port_r_burst_q   <= 2'd0;
      port_r_id_q      <= {AXI_ID_WIDTH{1'b0}};
      port_r_reenter_q <= 1'b0;
      port_r_first_q   <= 1'b0;
      port_r_tail_q    <= 1'b0;
      port_r_start_q   <= 6'd0;
      port_r_hold_q    <= {LINK_W{1'b0}};
    end else if (port_r_load) begin
      port_r_active_q  <= 1'b1;
      port_r_tag_q     <= port_r_pick;
      port_r_addr_q    <= port_bt_addr_q[port_r_pick];
      port_r_left_q    <= port_bt_len_q[port_r_pick];
      port_r_len_q     <= port_bt_len_q[port_r_pick];
      port_r_size_q    <= port_bt_size_q[port_r_pick];
      port_r_burst_q   <= port_bt_burst_q[port_r_pick];
      port_r_id_q      <= port_bt_id_q[port_r_pick];
      port_r_reenter_q <= port_bt_reenter_q[port_r_pick];
      port_r_first_q   <= 1'b1;
      port_r_tail_q    <= 1'b0;
      port_r_start_q   <= port_bt_addr_q[port_r_pick][11:6];
    end else if (port_r_issue) begin
      port_r_active_q <= !port_r_last;
      port_r_addr_q   <= port_r_next_low;
      port_r_left_q   <= port_r_left_q - 8'd1;
      if (port_r_line_end) begin
        port_r_first_q <= 1'b0;
      end
      if (port_r_line_end && port_r_keep) begin
        port_r_hold_q <= port_r_line;
      end
      if (port_r_line_end && !port_r_last && port_r_reenter_q
          && (port_r_next_low[11:6] == port_r_start_q)) begin
        port_r_tail_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Burst table updates
  // ===========================================================================
  reg     [BURSTS-1:0] port_ar_dep;
  wire    [BURSTS-1:0] port_r_finish_mask;
  wire                 port_bt_retire;
  integer              burst;

  assign port_r_finish_mask = port_r_finish ? (BURST_ONE << port_r_tag_q) : {BURSTS{1'b0}};
  assign port_bt_retire     = port_bt_valid_q[port_bt_head_q] && port_bt_done_q[port_bt_head_q];

  // Older bursts of the same ID that have not finished on R
  always @(*) begin
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin
      port_ar_dep[burst] = port_bt_valid_q[burst] && !port_bt_done_q[burst]
                        && !port_r_finish_mask[burst] && (port_bt_id_q[burst] == port_ar_id);
    end
  end

  integer entry;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_bt_valid_q   <= {BURSTS{1'b0}};
      port_bt_started_q <= {BURSTS{1'b0}};
      port_bt_done_q    <= {BURSTS{1'b0}};
      port_bt_split_q   <= {BURSTS{1'b0}};
      port_bt_reenter_q <= {BURSTS{1'b0}};
      port_bt_head_q    <= {TAG_W{1'b0}};
      port_bt_tail_q    <= {TAG_W{1'b0}};
      for (entry = 0; entry < BURSTS; entry = entry + 1) begin
        port_bt_id_q[entry]     <= {AXI_ID_WIDTH{1'b0}};
        port_bt_addr_q[entry]   <= 12'd0;
        port_bt_len_q[entry]    <= 8'd0;
        port_bt_size_q[entry]   <= 3'd0;
        port_bt_burst_q[entry]  <= 2'd0;
        port_bt_dep_q[entry]    <= {BURSTS{1'b0}};
        port_bt_lhead_q[entry]  <= {LINK_W{1'b0}};
        port_bt_ltail_q[entry]  <= {LINK_W{1'b0}};
        port_bt_lcount_q[entry] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < BURSTS; entry = entry + 1) begin
        port_bt_dep_q[entry] <= port_bt_dep_q[entry] & ~port_r_finish_mask;

        // Line list of the burst: appended by the split, drained by R
        if (port_split_emit && (port_split_tag_q == entry[TAG_W-1:0])) begin
          port_bt_ltail_q[entry] <= port_split_link;
          if ((port_bt_lcount_q[entry] == {COUNT_W{1'b0}})
              || ((port_bt_lcount_q[entry] == {{(COUNT_W - 1) {1'b0}}, 1'b1})
                  && port_r_advance && (port_r_tag_q == entry[TAG_W-1:0]))) begin
            port_bt_lhead_q[entry] <= port_split_link;
          end else if (port_r_advance && (port_r_tag_q == entry[TAG_W-1:0])) begin
            port_bt_lhead_q[entry] <= port_r_line_next;
          end
          if (!(port_r_advance && (port_r_tag_q == entry[TAG_W-1:0]))) begin
            port_bt_lcount_q[entry] <= port_bt_lcount_q[entry] + 1'b1;
          end
        end else if (port_r_advance && (port_r_tag_q == entry[TAG_W-1:0])) begin
          port_bt_lhead_q[entry]  <= port_r_line_next;
          port_bt_lcount_q[entry] <= port_bt_lcount_q[entry] - 1'b1;
        end
      end

      if (port_split_emit && port_split_last) begin
        port_bt_split_q[port_split_tag_q] <= 1'b1;
      end

      if (port_r_load) begin
        port_bt_started_q[port_r_pick] <= 1'b1;
      end

      if (port_r_finish) begin
        port_bt_done_q[port_r_tag_q] <= 1'b1;
      end

      if (port_split_load) begin
        port_bt_valid_q[port_bt_tail_q]   <= 1'b1;
        port_bt_started_q[port_bt_tail_q] <= 1'b0;
        port_bt_done_q[port_bt_tail_q]    <= 1'b0;
        port_bt_split_q[port_bt_tail_q]   <= 1'b0;
        port_bt_reenter_q[port_bt_tail_q] <= port_ar_reenter;
        port_bt_id_q[port_bt_tail_q]      <= port_ar_id;
        port_bt_addr_q[port_bt_tail_q]    <= port_ar_addr[11:0];
        port_bt_len_q[port_bt_tail_q]     <= port_ar_len;
        port_bt_size_q[port_bt_tail_q]    <= port_ar_size;
        port_bt_burst_q[port_bt_tail_q]   <= port_ar_burst;
        port_bt_dep_q[port_bt_tail_q]     <= port_ar_dep;
        port_bt_lcount_q[port_bt_tail_q]  <= {COUNT_W{1'b0}};
        port_bt_tail_q                    <= port_bt_tail_q + 1'b1;
      end

      if (port_bt_retire) begin
        port_bt_valid_q[port_bt_head_q] <= 1'b0;
        port_bt_head_q                  <= port_bt_head_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reorder buffer
  // ===========================================================================
  wire port_rob_idle;

  // The tail of an empty list is stale and may name a slot that now belongs
  // to another burst, so a link is written only behind a line on the list.
  pdm_port_rob #(
      .AXI_ID_WIDTH(AXI_ID_WIDTH),
      .PORT_INDEX  (PORT_INDEX)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .rob_take       (port_split_emit),
      .rob_take_link  (port_split_link),
      .rob_take_decerr(port_split_decerr),
      .rob_link_write (port_split_emit && (port_bt_lcount_q[port_split_tag_q] != {COUNT_W{1'b0}})),
      .rob_link_addr  (port_bt_ltail_q[port_split_tag_q]),
      .rob_free       (port_slot_free),
      .rob_ready      (port_slot_ready),
      .rob_line       (port_r_line),
      .rob_beat       (port_r_beat),
      .rob_beat_ready (port_r_beat_ready),
      .rob_line_next  (port_r_line_next),
      .rob_credit     (port_r_credit),
      .rob_read       (port_r_issue),
      .rob_consume    (port_r_consume),
      .rob_read_id    (port_r_id_q),
      .rob_read_last  (port_r_last),
      .ret_valid      (ret_valid),
      .ret_port       (ret_port),
      .ret_slot       (ret_slot),
      .ret_beat       (ret_beat),
      .ret_data       (ret_data),
      .ret_err        (ret_err),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .rob_idle       (port_rob_idle)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [AR_ADDR_W:0] port_unused_count = port_ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_idle = !(|port_bt_valid_q) && port_ar_empty && port_rob_idle;

endmodule
