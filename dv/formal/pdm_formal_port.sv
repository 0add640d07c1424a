// =============================================================================
// pdm_formal_port.sv : port read path same-ID order proof
// =============================================================================

module pdm_formal_port (
    input wire         clk,
    input wire         rst_n,
    input wire         arid,
    input wire [ 31:0] araddr,
    input wire [  7:0] arlen,
    input wire [  2:0] arsize,
    input wire [  1:0] arburst,
    input wire [  3:0] arqos,
    input wire         arvalid,
    input wire         rready,
    input wire         cfg_two_ranks,
    input wire [  1:0] cfg_row_bits,
    input wire         cfg_bank_xor,
    input wire         cfg_ecc_on,
    input wire         init_done,
    input wire [  1:0] req_ready,
    input wire [  1:0] ret_valid,
    input wire [  3:0] ret_port,
    input wire [  7:0] ret_slot,
    input wire [  3:0] ret_beat,
    input wire [255:0] ret_data,
    input wire [  1:0] ret_err,
    input wire         decerr_taken
);

  localparam integer IDS = 2;
  localparam integer SHADOW_DEPTH = 32;
  localparam integer PTR_W = 5;
  localparam integer SEQ_W = 6;
  localparam integer SLOTS = 16;
  localparam [1:0] BURST_INCR = 2'd1;
  localparam [1:0] BURST_RESERVED = 2'd3;
  localparam [1:0] BURST_WRAP = 2'd2;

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
  wire       arready;
  wire       rid;
  wire [1:0] rresp;
  wire       rlast;
  wire       rvalid;
  wire [1:0] req_valid;
  wire [7:0] req_slot;
  wire       decerr_valid;
  wire       idle;

  pdm_port_rd #(
      .AXI_ID_WIDTH(1),
      .PORT_INDEX  (0)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_arid     (arid),
      .s_axi_araddr   (araddr),
      .s_axi_arlen    (arlen),
      .s_axi_arsize   (arsize),
      .s_axi_arburst  (arburst),
      .s_axi_arqos    (arqos),
      .s_axi_arvalid  (arvalid),
      .s_axi_arready  (arready),
      .s_axi_rid      (rid),
      .s_axi_rdata    (),
      .s_axi_rresp    (rresp),
      .s_axi_rlast    (rlast),
      .s_axi_rvalid   (rvalid),
      .s_axi_rready   (rready),
      .cfg_two_ranks  (cfg_two_ranks),
      .cfg_row_bits   (cfg_row_bits),
      .cfg_bank_xor   (cfg_bank_xor),
      .cfg_ecc_on     (cfg_ecc_on),
      .fsw_init_done  (init_done),
      .rd_valid       (req_valid),
      .rd_ready       (req_ready),
      .rd_rank        (),
      .rd_bank        (),
      .rd_row         (),
      .rd_col         (),
      .rd_qos         (),
      .rd_slot        (req_slot),
      .ret_valid      (ret_valid),
      .ret_port       (ret_port),
      .ret_slot       (ret_slot),
      .ret_beat       (ret_beat),
      .ret_data       (ret_data),
      .ret_err        (ret_err),
      .rd_decerr_valid(decerr_valid),
      .rd_decerr_addr (),
      .rd_decerr_taken(decerr_taken),
      .rd_idle        (idle)
  );

  // ===========================================================================
  // Host assumptions
  // ===========================================================================
  // Legal AXI4 reads of a 128-bit port: no beat wider than the bus, no
  // reserved burst type, wrap bursts of 2, 4, 8 or 16 aligned beats, and no
  // burst across a 4 KB boundary. The configuration holds still after reset.
  wire [12:0] ar_low = (13'd1 << arsize) - 13'd1;
  wire [12:0] ar_start = {1'b0, araddr[11:0]} & ~ar_low;
  wire [12:0] ar_bytes = ({5'd0, arlen} + 13'd1) << arsize;
  wire ar_wrap_len = (arlen == 8'd1) || (arlen == 8'd3) || (arlen == 8'd7) || (arlen == 8'd15);

  always @(*) begin
    if (!first_q) begin
      assume (arsize <= 3'd4);
      assume (arburst != BURST_RESERVED);
      assume (arburst != BURST_WRAP || (ar_wrap_len && (ar_start == {1'b0, araddr[11:0]})));
      assume (arburst != BURST_INCR || (ar_start + ar_bytes <= 13'd4096));
    end
  end

  reg [4:0] cfg_last_q;

  always @(posedge clk) begin
    cfg_last_q <= {cfg_two_ranks, cfg_row_bits, cfg_bank_xor, cfg_ecc_on};
  end

  always @(*) begin
    if (!first_q) begin
      assume (cfg_last_q == {cfg_two_ranks, cfg_row_bits, cfg_bank_xor, cfg_ecc_on});
    end
  end

  // ===========================================================================
  // Channel assumptions
  // ===========================================================================
  // A channel returns each beat of a requested slot exactly once, in any
  // order and at any time after the request, and beats of other ports pass by.
  reg  [  SLOTS-1:0] chan_sent_q[0:1];
  reg  [SLOTS*4-1:0] chan_back_q[0:1];
  wire [        1:0] ret_own;

  genvar chan;
  generate
    for (chan = 0; chan < 2; chan = chan + 1) begin : g_chan
      wire [3:0] slot = ret_slot[chan*4+:4];
      wire [1:0] beat = ret_beat[chan*2+:2];
      wire [3:0] sent_slot = req_slot[chan*4+:4];
      wire       send = req_valid[chan] && req_ready[chan];
      wire [3:0] slot_back = chan_back_q[chan][slot*4+:4] | (4'd1 << beat);

      assign ret_own[chan] = ret_valid[chan] && (ret_port[chan*2+:2] == 2'd0);

      always @(*) begin
        if (!first_q && rst_n) begin
          assume (!ret_own[chan] || (chan_sent_q[chan][slot] && !chan_back_q[chan][{slot, beat}]));
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chan_sent_q[chan] <= {SLOTS{1'b0}};
          chan_back_q[chan] <= {(SLOTS * 4) {1'b0}};
        end else begin
          if (ret_own[chan]) begin
            chan_back_q[chan][{slot, beat}] <= 1'b1;
            if (&slot_back) begin
              chan_sent_q[chan][slot] <= 1'b0;
            end
          end
          if (send) begin
            chan_sent_q[chan][sent_slot] <= 1'b1;
            chan_back_q[chan][sent_slot*4+:4] <= 4'd0;
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Shadow of accepted reads per ID
  // ===========================================================================
  // Each ID keeps the lengths of its accepted bursts in AR order, with a
  // sequence number over both IDs for the covers.
  reg     [      7:0] shadow_len_q                 [0:IDS-1] [0:SHADOW_DEPTH-1];
  reg     [SEQ_W-1:0] shadow_seq_q                 [0:IDS-1] [0:SHADOW_DEPTH-1];
  reg     [PTR_W-1:0] shadow_wr_q                  [0:IDS-1];
  reg     [PTR_W-1:0] shadow_rd_q                  [0:IDS-1];
  reg     [  PTR_W:0] shadow_count_q               [0:IDS-1];
  reg     [      8:0] shadow_beat_q                [0:IDS-1];
  reg     [SEQ_W-1:0] shadow_next_q;
  wire                ar_take = arvalid && arready;
  wire                r_take = rvalid && rready;
  wire                r_end = r_take && rlast;

  integer             id;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_next_q <= {SEQ_W{1'b0}};
      for (id = 0; id < IDS; id = id + 1) begin
        shadow_wr_q[id]    <= {PTR_W{1'b0}};
        shadow_rd_q[id]    <= {PTR_W{1'b0}};
        shadow_count_q[id] <= {(PTR_W + 1) {1'b0}};
        shadow_beat_q[id]  <= 9'd0;
      end
    end else begin
      if (ar_take) begin
        shadow_len_q[arid][shadow_wr_q[arid]] <= arlen;
        shadow_seq_q[arid][shadow_wr_q[arid]] <= shadow_next_q;
        shadow_wr_q[arid] <= shadow_wr_q[arid] + 1'b1;
        shadow_next_q <= shadow_next_q + 1'b1;
      end
      if (r_take) begin
        shadow_beat_q[rid] <= rlast ? 9'd0 : shadow_beat_q[rid] + 9'd1;
      end
      if (r_end) begin
        shadow_rd_q[rid] <= shadow_rd_q[rid] + 1'b1;
      end
      for (id = 0; id < IDS; id = id + 1) begin
        shadow_count_q[id] <= shadow_count_q[id]
                            + {{PTR_W{1'b0}}, ar_take && (arid == id[0])}
                            - {{PTR_W{1'b0}}, r_end && (rid == id[0])};
      end
    end
  end

  wire [7:0] expect_len = shadow_len_q[rid][shadow_rd_q[rid]];
  wire [SEQ_W-1:0] head_seq_zero = shadow_seq_q[0][shadow_rd_q[0]];
  wire [SEQ_W-1:0] head_seq_one = shadow_seq_q[1][shadow_rd_q[1]];

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Every R beat belongs to the oldest open burst of its ID, and that burst
  // ends exactly on its own length. Lengths are free, so two bursts of one ID
  // that swapped places would show as an early or late RLAST.
  always @(*) begin
    if (!first_q && rst_n) begin
      if (rvalid) begin
        a_r_id_open : assert (shadow_count_q[rid] != {(PTR_W + 1) {1'b0}});
        a_r_last_in_order : assert (rlast == (shadow_beat_q[rid] == {1'b0, expect_len}));
        a_r_within_len : assert (shadow_beat_q[rid] <= {1'b0, expect_len});
      end
      a_shadow_room_zero : assert (shadow_count_q[0] < SHADOW_DEPTH);
      a_shadow_room_one : assert (shadow_count_q[1] < SHADOW_DEPTH);
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // A burst of one ID overtakes an older burst of the other ID, two bursts of
  // one ID complete back to back with the other ID open, both channels return
  // beats in one cycle, and a beat of channel data rather than a DECERR
  // leaves on R.
  wire both_open = (shadow_count_q[0] != 0) && (shadow_count_q[1] != 0);
  wire overtake = r_end && both_open
               && (rid ? (head_seq_one - head_seq_zero) : (head_seq_zero - head_seq_one))
                  < {1'b1, {(SEQ_W - 1) {1'b0}}}
               && (head_seq_one != head_seq_zero);

  always @(*) begin
    if (!first_q && rst_n) begin
      c_overtake : cover (overtake);
      c_data_beat : cover (r_take && (rresp != 2'b11));
      c_same_id_pair : cover (r_end && both_open && (shadow_count_q[rid] >= 2));
      c_both_channels : cover (ret_own == 2'b11);
    end
  end

endmodule
