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

  localparam integer SLOTS = 16;
  localparam integer TAG_W = 3;
  localparam integer COUNT_W = 5;
  localparam [1:0] BURST_INCR = 2'd1;
  localparam [1:0] BURST_RESERVED = 2'd3;
  localparam [1:0] BURST_WRAP = 2'd2;
  localparam [1:0] RESP_DECERR = 2'd3;

  // Tracked read phases
  localparam [1:0] PHASE_NONE = 2'd0;
  localparam [1:0] PHASE_WAIT = 2'd1;
  localparam [1:0] PHASE_R = 2'd2;
  localparam [1:0] PHASE_DONE = 2'd3;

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

  wire         live = !first_q && rst_n;

  // ===========================================================================
  // Unit
  // ===========================================================================
  wire         arready;
  wire         rid;
  wire [127:0] rdata;
  wire [  1:0] rresp;
  wire         rlast;
  wire         rvalid;
  wire [  1:0] req_valid;
  wire [  7:0] req_slot;
  wire [  7:0] req_qos;
  wire         decerr_valid;
  wire         idle;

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
      .s_axi_rdata    (rdata),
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
      .rd_qos         (req_qos),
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
  // Tracked reads
  // ===========================================================================
  // QoS only travels with the line requests, so its low bits can mark reads
  // without loss of generality. Bit 0 marks read A, bit 1 a later read B of
  // the ID of A and bit 2 a read C of the other ID taken after A. Each is
  // taken at most once, and every other read carries none of the bits.
  wire       ar_take = arvalid && arready;
  wire       r_take = rvalid && rready;
  wire       r_end = r_take && rlast;

  reg  [1:0] a_phase_q;
  reg  [1:0] b_phase_q;
  reg  [1:0] c_phase_q;
  reg        a_id_q;

`ifndef PDM_FORMAL_DATA
  always @(*) begin
    if (live && ar_take) begin
      assume (!arqos[0] || (a_phase_q == PHASE_NONE));
      assume (!arqos[1] || ((a_phase_q != PHASE_NONE) && (b_phase_q == PHASE_NONE)
                            && (arid == a_id_q)));
      assume (!arqos[2] || ((a_phase_q != PHASE_NONE) && (c_phase_q == PHASE_NONE)
                            && (arid != a_id_q)));
      assume (arqos[0] + arqos[1] + arqos[2] <= 2'd1);
    end
  end

`endif

  // ===========================================================================
  // Channel assumptions
  // ===========================================================================
  // A channel returns each beat of a requested slot exactly once, in any
  // order and at any time after the request, and beats of other ports pass
  // by. The data of a beat carries the marks of the request's QoS, and in
  // the data proof also its beat number.
  reg  [  SLOTS-1:0] chan_sent_q [0:1];
  reg  [SLOTS*4-1:0] chan_back_q [0:1];
  reg  [  TAG_W-1:0] chan_tag_q  [0:1] [0:SLOTS-1];
  wire [        1:0] ret_own;
  wire [        1:0] send;
  wire [        1:0] ret_b_early;
  wire [        1:0] a_lines_due;

  genvar chan;
  generate
    for (chan = 0; chan < 2; chan = chan + 1) begin : g_chan
      wire    [      3:0] slot = ret_slot[chan*4+:4];
      wire    [      1:0] beat = ret_beat[chan*2+:2];
      wire    [      3:0] sent_slot = req_slot[chan*4+:4];
      wire    [      3:0] slot_back = chan_back_q[chan][slot*4+:4] | (4'd1 << beat);
      wire    [TAG_W-1:0] ret_tag = ret_data[chan*128+:TAG_W];
      reg     [SLOTS-1:0] sent_a;
      integer             index;
      integer             entry;

      assign send[chan] = req_valid[chan] && req_ready[chan];
      assign ret_own[chan] = ret_valid[chan] && (ret_port[chan*2+:2] == 2'd0);

      always @(*) begin
        for (entry = 0; entry < SLOTS; entry = entry + 1) begin
          sent_a[entry] = chan_sent_q[chan][entry] && chan_tag_q[chan][entry][0];
        end
      end

      assign a_lines_due[chan] = |sent_a;

      // A beat of B while a line of A waits on either channel
      assign ret_b_early[chan] = ret_own[chan] && ret_tag[1] && (|a_lines_due);

      always @(*) begin
        if (live && ret_own[chan]) begin
          assume (chan_sent_q[chan][slot] && !chan_back_q[chan][{slot, beat}]);
          assume (ret_tag == chan_tag_q[chan][slot]);
`ifdef PDM_FORMAL_DATA
          assume (ret_data[chan*128+TAG_W+:2] == beat);
`endif
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chan_sent_q[chan] <= {SLOTS{1'b0}};
          chan_back_q[chan] <= {(SLOTS * 4) {1'b0}};
          for (index = 0; index < SLOTS; index = index + 1) begin
            chan_tag_q[chan][index] <= {TAG_W{1'b0}};
          end
        end else begin
          if (ret_own[chan]) begin
            chan_back_q[chan][{slot, beat}] <= 1'b1;
            if (&slot_back) begin
              chan_sent_q[chan][slot] <= 1'b0;
            end
          end
          if (send[chan]) begin
            chan_sent_q[chan][sent_slot] <= 1'b1;
            chan_back_q[chan][sent_slot*4+:4] <= 4'd0;
            chan_tag_q[chan][sent_slot] <= req_qos[chan*4+:TAG_W];
          end
        end
      end

`ifndef PDM_FORMAL_START
      // No slot is requested again while its beats are still due
      always @(*) begin
        if (live && send[chan]) begin
          a_request_free_slot : assert (!chan_sent_q[chan][sent_slot]);
        end
      end
`endif
    end
  endgenerate

  // ===========================================================================
  // Open reads per ID and the place of A and B
  // ===========================================================================
  // Each ID counts its reads taken and not yet ended on R. A and B keep the
  // number of reads of their ID ahead of them, so the read of that ID that
  // starts on R when the count is zero must be the tracked one.
  reg [COUNT_W-1:0] open_q[0:1];
  reg [COUNT_W-1:0] a_ahead_q;
  reg [COUNT_W-1:0] b_ahead_q;
  reg [7:0] a_len_q;
  reg [7:0] b_len_q;
  reg [7:0] a_beat_q;
  reg [7:0] b_beat_q;
  reg c_id_q;
  reg a_data_q;
  reg b_data_q;
  reg b_early_q;
  reg c_first_q;

  wire [COUNT_W-1:0] open_ar = open_q[arid] - {{(COUNT_W - 1) {1'b0}}, r_end && (rid == arid)};
  wire a_turn = (a_phase_q == PHASE_WAIT) && (a_ahead_q == {COUNT_W{1'b0}});
  wire b_turn = (b_phase_q == PHASE_WAIT) && (b_ahead_q == {COUNT_W{1'b0}});
  wire a_beat = rvalid && (rid == a_id_q) && (a_turn || (a_phase_q == PHASE_R));
  wire b_beat = rvalid && (rid == a_id_q) && (b_turn || (b_phase_q == PHASE_R));
  wire c_beat = rvalid && (c_phase_q != PHASE_NONE) && rdata[2] && (rresp != RESP_DECERR);
  wire has_data = rresp != RESP_DECERR;

  integer id;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (id = 0; id < 2; id = id + 1) begin
        open_q[id] <= {COUNT_W{1'b0}};
      end
      a_phase_q <= PHASE_NONE;
      b_phase_q <= PHASE_NONE;
      c_phase_q <= PHASE_NONE;
      a_id_q    <= 1'b0;
      c_id_q    <= 1'b0;
      a_ahead_q <= {COUNT_W{1'b0}};
      b_ahead_q <= {COUNT_W{1'b0}};
      a_len_q   <= 8'd0;
      b_len_q   <= 8'd0;
      a_beat_q  <= 8'd0;
      b_beat_q  <= 8'd0;
      a_data_q  <= 1'b0;
      b_data_q  <= 1'b0;
      b_early_q <= 1'b0;
      c_first_q <= 1'b0;
    end else begin
      for (id = 0; id < 2; id = id + 1) begin
        open_q[id] <= open_q[id]
                    + {{(COUNT_W - 1) {1'b0}}, ar_take && (arid == id[0])}
                    - {{(COUNT_W - 1) {1'b0}}, r_end && (rid == id[0])};
      end

      // Reads ahead of A and B leave
      if (r_end && (rid == a_id_q) && (a_phase_q == PHASE_WAIT) && !a_turn) begin
        a_ahead_q <= a_ahead_q - 1'b1;
      end
      if (r_end && (rid == a_id_q) && (b_phase_q == PHASE_WAIT) && !b_turn) begin
        b_ahead_q <= b_ahead_q - 1'b1;
      end

      // Taken
      if (ar_take && arqos[0]) begin
        a_phase_q <= PHASE_WAIT;
        a_id_q    <= arid;
        a_ahead_q <= open_ar;
        a_len_q   <= arlen;
      end
      if (ar_take && arqos[1]) begin
        b_phase_q <= PHASE_WAIT;
        b_ahead_q <= open_ar;
        b_len_q   <= arlen;
      end
      if (ar_take && arqos[2]) begin
        c_phase_q <= PHASE_WAIT;
        c_id_q    <= arid;
      end

      // Beats on R
      if (r_take && a_beat) begin
        a_phase_q <= rlast ? PHASE_DONE : PHASE_R;
        a_beat_q  <= a_beat_q + 8'd1;
        a_data_q  <= a_data_q || has_data;
      end
      if (r_take && b_beat) begin
        b_phase_q <= rlast ? PHASE_DONE : PHASE_R;
        b_beat_q  <= b_beat_q + 8'd1;
        b_data_q  <= b_data_q || has_data;
      end
      if (r_end && c_beat) begin
        c_phase_q <= PHASE_DONE;
        c_first_q <= (a_phase_q == PHASE_WAIT);
      end
      if (|ret_b_early) begin
        b_early_q <= 1'b1;
      end
    end
  end

`ifdef PDM_FORMAL_START
  // ===========================================================================
  // Start order inside the unit
  // ===========================================================================
  // A and B are followed through the AR FIFO, the burst table, the R engine
  // and the R output queue. The R engine must not start B before it finishes
  // A and must issue exactly ARLEN + 1 beats for each, the last beat of A
  // must reach R with RLAST and its ID, and no beat of B may leave R before
  // it. The other assertions tie the followed reads to the unit state, so
  // that k-induction closes.
  localparam integer AR_DEPTH = 4;
  localparam integer AR_W = 50;
  localparam [1:0] WHERE_NONE = 2'd0;
  localparam [1:0] WHERE_FIFO = 2'd1;
  localparam [1:0] WHERE_TABLE = 2'd2;
  localparam [1:0] WHERE_DONE = 2'd3;

  wire [       2:0] ar_count = u_rd.u_ar_fifo.fifo_count_q;
  wire [       1:0] ar_rd_ptr = u_rd.u_ar_fifo.fifo_rd_ptr_q;
  wire [       1:0] ar_wr_ptr = u_rd.u_ar_fifo.fifo_wr_ptr_q;
  wire [AR_W*4-1:0] ar_store = u_rd.u_ar_fifo.fifo_store;
  wire              ar_pop = u_rd.port_ar_pop;
  wire [       2:0] bt_tail = u_rd.port_bt_tail_q;
  wire [       7:0] bt_valid = u_rd.port_bt_valid_q;
  wire [       7:0] bt_started = u_rd.port_bt_started_q;
  wire [       7:0] bt_done = u_rd.port_bt_done_q;
  wire              r_active = u_rd.port_r_active_q;
  wire [       2:0] r_tag = u_rd.port_r_tag_q;
  wire              r_issue = u_rd.port_r_issue;
  wire              r_finish = u_rd.port_r_finish;
  wire              r_load = u_rd.port_r_load;
  wire [       2:0] r_pick = u_rd.port_r_pick;

  reg  [       1:0] a_where_q;
  reg  [       1:0] b_where_q;
  reg  [       1:0] a_pos_q;
  reg  [       1:0] b_pos_q;
  reg  [       2:0] a_tag_q;
  reg  [       2:0] b_tag_q;
  reg  [       7:0] a_issued_q;
  reg  [       7:0] b_issued_q;
  reg               pair_id_q;
  reg  [       7:0] a_arlen_q;
  reg  [       7:0] b_arlen_q;

  // Last beat of A and first beat of B in the R output queue, counted from
  // its head (FIFO entries first, then the pipeline register)
  localparam integer OUT_W = 132;
  localparam [1:0] OUT_NONE = 2'd0;
  localparam [1:0] OUT_QUEUED = 2'd1;
  localparam [1:0] OUT_GONE = 2'd2;

  wire               pipe_valid = u_rd.u_rob.port_pipe_valid_q;
  wire               pipe_last = u_rd.u_rob.port_pipe_last_q;
  wire               pipe_id = u_rd.u_rob.port_pipe_id_q;
  wire [        2:0] out_count = u_rd.u_rob.u_out_fifo.fifo_count_q;
  wire [        1:0] out_rd_ptr = u_rd.u_rob.u_out_fifo.fifo_rd_ptr_q;
  wire [        1:0] out_wr_ptr = u_rd.u_rob.u_out_fifo.fifo_wr_ptr_q;
  wire [OUT_W*4-1:0] out_store = u_rd.u_rob.u_out_fifo.fifo_store;
  wire               out_pop = u_rd.u_rob.port_out_pop;
  wire [        2:0] out_held = out_count + {2'd0, pipe_valid};
  wire [        2:0] out_pos_new = out_held - {2'd0, out_pop};

  reg  [        1:0] a_out_q;
  reg  [        1:0] b_out_q;
  reg  [        2:0] a_out_pos_q;
  reg  [        2:0] b_out_pos_q;

  wire [        1:0] ar_pos_new = ar_count[1:0] - {1'b0, ar_pop};
  wire               a_finish = r_finish && (r_tag == a_tag_q) && (a_where_q == WHERE_TABLE);
  wire               b_finish = r_finish && (r_tag == b_tag_q) && (b_where_q == WHERE_TABLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_where_q  <= WHERE_NONE;
      b_where_q  <= WHERE_NONE;
      a_pos_q    <= 2'd0;
      b_pos_q    <= 2'd0;
      a_tag_q    <= 3'd0;
      b_tag_q    <= 3'd0;
      a_issued_q <= 8'd0;
      b_issued_q <= 8'd0;
      a_out_q    <= OUT_NONE;
      b_out_q    <= OUT_NONE;
      a_out_pos_q <= 3'd0;
      b_out_pos_q <= 3'd0;
      pair_id_q  <= 1'b0;
      a_arlen_q  <= 8'd0;
      b_arlen_q  <= 8'd0;
    end else begin
      // Taken into the FIFO
      if (ar_take && arqos[0]) begin
        a_where_q <= WHERE_FIFO;
        a_pos_q   <= ar_pos_new;
        pair_id_q <= arid;
        a_arlen_q <= arlen;
      end
      if (ar_take && arqos[1]) begin
        b_where_q <= WHERE_FIFO;
        b_pos_q   <= ar_pos_new;
        b_arlen_q <= arlen;
      end

      // FIFO to burst table
      if (ar_pop && (a_where_q == WHERE_FIFO)) begin
        a_pos_q <= a_pos_q - 2'd1;
        if (a_pos_q == 2'd0) begin
          a_where_q  <= WHERE_TABLE;
          a_tag_q    <= bt_tail;
          a_issued_q <= 8'd0;
        end
      end
      if (ar_pop && (b_where_q == WHERE_FIFO)) begin
        b_pos_q <= b_pos_q - 2'd1;
        if (b_pos_q == 2'd0) begin
          b_where_q  <= WHERE_TABLE;
          b_tag_q    <= bt_tail;
          b_issued_q <= 8'd0;
        end
      end

      // Beats issued and finish
      if (r_issue && (r_tag == a_tag_q) && (a_where_q == WHERE_TABLE)) begin
        a_issued_q <= a_issued_q + 8'd1;
      end
      if (r_issue && (r_tag == b_tag_q) && (b_where_q == WHERE_TABLE)) begin
        b_issued_q <= b_issued_q + 8'd1;
      end
      if (a_finish) begin
        a_where_q <= WHERE_DONE;
      end
      if (b_finish) begin
        b_where_q <= WHERE_DONE;
      end

      // Output queue
      if (a_finish) begin
        a_out_q     <= OUT_QUEUED;
        a_out_pos_q <= out_pos_new;
      end else if ((a_out_q == OUT_QUEUED) && out_pop) begin
        a_out_pos_q <= a_out_pos_q - 3'd1;
        if (a_out_pos_q == 3'd0) begin
          a_out_q <= OUT_GONE;
        end
      end
      if (r_issue && (r_tag == b_tag_q) && (b_where_q == WHERE_TABLE) && (b_issued_q == 8'd0)) begin
        b_out_q     <= OUT_QUEUED;
        b_out_pos_q <= out_pos_new;
      end else if ((b_out_q == OUT_QUEUED) && out_pop) begin
        b_out_pos_q <= b_out_pos_q - 3'd1;
        if (b_out_pos_q == 3'd0) begin
          b_out_q <= OUT_GONE;
        end
      end
    end
  end

  // FIFO entry fields at a position behind the read pointer
  function automatic [AR_W-1:0] ar_entry(input [1:0] pos);
    reg [1:0] index;
    index    = ar_rd_ptr + pos;
    ar_entry = ar_store[index*AR_W+:AR_W];
  endfunction

  // Last flag and ID of the output queue at a position from its head
  function automatic [1:0] out_entry(input [2:0] pos);
    reg [1:0] index;
    reg [OUT_W-1:0] word;
    index = out_rd_ptr + pos[1:0];
    word = out_store[index*OUT_W+:OUT_W];
    out_entry = (pos == out_count) ? {pipe_id, pipe_last} : {word[OUT_W-1], word[128]};
  endfunction

  wire [1:0] a_out_entry = out_entry(a_out_pos_q);
  wire [AR_W-1:0] a_entry = ar_entry(a_pos_q);
  wire [AR_W-1:0] b_entry = ar_entry(b_pos_q);

  always @(*) begin
    if (live) begin
      // Properties
      a_start_b_after_a :
      assert (!(r_load && (r_pick == b_tag_q) && (b_where_q == WHERE_TABLE))
                                  || (a_where_q == WHERE_DONE) || a_finish);
      a_issue_b_after_a :
      assert (!(r_issue && (r_tag == b_tag_q) && (b_where_q == WHERE_TABLE))
                                  || (a_where_q == WHERE_DONE));
      a_a_beats : assert (!a_finish || (a_issued_q == a_arlen_q));
      a_r_b_after_a :
      assert ((b_out_q != OUT_QUEUED) || (b_out_pos_q != 3'd0) || !out_pop
                              || (a_out_q == OUT_GONE));
      a_r_a_last :
      assert ((a_out_q != OUT_QUEUED) || (a_out_pos_q != 3'd0) || !rvalid
                           || (rlast && (rid == pair_id_q)));

      // Output queue
      a_out_room : assert (out_held <= 3'd4);
      a_out_ptr : assert (out_wr_ptr == out_rd_ptr + out_count[1:0]);
      a_a_out : assert ((a_out_q != 2'd3) && ((a_out_q == OUT_NONE) == (a_where_q != WHERE_DONE)));
      a_a_out_entry :
      assert ((a_out_q != OUT_QUEUED)
                              || ((a_out_pos_q < out_held) && (a_out_entry == {pair_id_q, 1'b1})));
      a_b_out : assert ((b_out_q == OUT_NONE) || (a_out_q != OUT_NONE));
      a_b_out_order :
      assert ((b_out_q != OUT_QUEUED)
                              || ((b_out_pos_q < out_held)
                                  && ((a_out_q == OUT_GONE) || (a_out_pos_q < b_out_pos_q))));
      a_b_out_none :
      assert ((b_out_q != 2'd3)
                             && ((b_out_q == OUT_NONE)
                                 == !((b_where_q == WHERE_DONE)
                                      || ((b_where_q == WHERE_TABLE) && (b_issued_q != 8'd0)))));
      a_b_beats : assert (!b_finish || (b_issued_q == b_arlen_q));

      // Marks of the host assumptions
      a_a_marked :
      assert (((a_phase_q == PHASE_NONE) == (a_where_q == WHERE_NONE)) && (a_id_q == pair_id_q));
      a_b_marked : assert ((b_phase_q == PHASE_NONE) == (b_where_q == WHERE_NONE));

      // FIFO
      a_fifo_count : assert (ar_count <= AR_DEPTH);
      a_fifo_ptr : assert (ar_wr_ptr == ar_rd_ptr + ar_count[1:0]);
      a_a_in_fifo :
      assert ((a_where_q != WHERE_FIFO)
                            || ((a_pos_q < ar_count) && (a_entry[0] == pair_id_q)
                                && (a_entry[40:33] == a_arlen_q)));
      a_b_in_fifo :
      assert ((b_where_q != WHERE_FIFO)
                            || ((b_pos_q < ar_count) && (b_entry[0] == pair_id_q)
                                && (b_entry[40:33] == b_arlen_q)));

      // Pair
      a_pair_taken : assert ((b_where_q == WHERE_NONE) || (a_where_q != WHERE_NONE));
      a_pair_fifo :
      assert ((b_where_q != WHERE_FIFO) || (a_where_q != WHERE_FIFO) || (a_pos_q < b_pos_q));
      a_pair_table : assert ((b_where_q != WHERE_TABLE) || (a_where_q >= WHERE_TABLE));
      a_pair_dep :
      assert ((a_where_q != WHERE_TABLE) || (b_where_q != WHERE_TABLE)
                           || ((a_tag_q != b_tag_q) && u_rd.port_bt_dep_q[b_tag_q][a_tag_q]
                               && !bt_started[b_tag_q]));

      // Burst table entries
      a_a_entry :
      assert ((a_where_q != WHERE_TABLE)
                          || (bt_valid[a_tag_q] && !bt_done[a_tag_q]
                              && (u_rd.port_bt_id_q[a_tag_q] == pair_id_q)
                              && (u_rd.port_bt_len_q[a_tag_q] == a_arlen_q)));
      a_b_entry :
      assert ((b_where_q != WHERE_TABLE)
                          || (bt_valid[b_tag_q] && !bt_done[b_tag_q]
                              && (u_rd.port_bt_id_q[b_tag_q] == pair_id_q)
                              && (u_rd.port_bt_len_q[b_tag_q] == b_arlen_q)));

      // R engine
      a_done_started : assert ((bt_valid & bt_done & ~bt_started) == 8'd0);
      a_r_engine : assert (!r_active || (bt_valid[r_tag] && bt_started[r_tag] && !bt_done[r_tag]));
      a_a_engine :
      assert ((a_where_q != WHERE_TABLE)
                           || (bt_started[a_tag_q]
                               ? (r_active && (r_tag == a_tag_q)
                                  && (u_rd.port_r_len_q == a_arlen_q)
                                  && (u_rd.port_r_id_q == pair_id_q)
                                  && (a_issued_q <= a_arlen_q)
                                  && (a_issued_q + u_rd.port_r_left_q == a_arlen_q))
                               : (a_issued_q == 8'd0)));
      a_b_engine :
      assert ((b_where_q != WHERE_TABLE)
                           || (bt_started[b_tag_q]
                               ? (r_active && (r_tag == b_tag_q)
                                  && (u_rd.port_r_len_q == b_arlen_q)
                                  && (u_rd.port_r_id_q == pair_id_q)
                                  && (b_issued_q <= b_arlen_q)
                                  && (b_issued_q + u_rd.port_r_left_q == b_arlen_q))
                               : (b_issued_q == 8'd0)));
    end
  end

  // B starts after A and its first beat leaves R, with its first line back
  // while A was still open and a length other than that of A
  wire b_line_back = (b_where_q == WHERE_TABLE) && u_rd.port_bt_split_q[b_tag_q]
                  && (u_rd.port_bt_lcount_q[b_tag_q] != 6'd0)
                  && u_rd.port_slot_ready[u_rd.port_bt_lhead_q[b_tag_q]];
  reg b_back_early_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_back_early_q <= 1'b0;
    end else if (b_line_back && (a_where_q == WHERE_TABLE)) begin
      b_back_early_q <= 1'b1;
    end
  end

  always @(*) begin
    if (live) begin
      c_b_leaves :
      cover (out_pop && (b_out_q == OUT_QUEUED) && (b_out_pos_q == 3'd0)
                          && b_back_early_q && (a_arlen_q != b_arlen_q));
      c_b_start :
      cover (r_load && (r_pick == b_tag_q) && (b_where_q == WHERE_TABLE)
                         && b_back_early_q && (a_arlen_q != b_arlen_q));
    end
  end

`elsif PDM_FORMAL_DATA
  // ===========================================================================
  // Data of every R beat
  // ===========================================================================
  // The QoS marks of a read are free here. They are followed from AR through
  // the AR FIFO into the burst table, and each line taken for a burst is
  // given the burst tag as owner and its place in the burst. Every R beat
  // with data must then carry the marks of the burst that the R engine
  // issued it for and the number of the beat it read. The other assertions
  // tie the slots, line lists, requests, channel returns and RAM words to
  // the owner as strengthening for k-induction. Line counts are checked
  // against the number of lines the burst covers, so no slot outlives its
  // burst. The bounded run removes all but the property.
  localparam integer BURSTS = 8;
  localparam integer ALL_SLOTS = 2 * SLOTS;
  localparam integer SEQ_W = 9;
  localparam integer MARK_W = 3;
  localparam integer DATA_W = MARK_W + 2;
  localparam integer AR_W = 50;
  localparam integer REQ_W = 33;
  localparam integer OUT_W = 132;
  localparam [1:0] BURST_FIXED = 2'd0;

  // Unit state
  wire ar_push = u_rd.u_ar_fifo.fifo_push;
  wire [1:0] ar_wr_ptr = u_rd.u_ar_fifo.fifo_wr_ptr_q;
  wire [1:0] ar_rd_ptr = u_rd.u_ar_fifo.fifo_rd_ptr_q;
  wire [2:0] ar_count = u_rd.u_ar_fifo.fifo_count_q;
  wire [AR_W*4-1:0] ar_store = u_rd.u_ar_fifo.fifo_store;

  wire split_load = u_rd.port_split_load;
  wire split_emit = u_rd.port_split_emit;
  wire split_active = u_rd.port_split_active_q;
  wire [2:0] split_tag = u_rd.port_split_tag_q;
  wire [4:0] split_link = u_rd.port_split_link;
  wire [8:0] split_left = u_rd.port_split_left_q;
  wire [2:0] split_size = u_rd.port_split_size_q;
  wire [1:0] split_burst = u_rd.port_split_burst_q;
  wire [31:0] split_addr = u_rd.port_split_addr_q;
  wire [11:0] split_wrap = u_rd.port_split_wrap_q;
  wire split_single = u_rd.port_split_single_q;
  wire [3:0] split_qos = u_rd.port_split_qos_q;

  wire [2:0] bt_tail = u_rd.port_bt_tail_q;
  wire [7:0] bt_valid = u_rd.port_bt_valid_q;
  wire [7:0] bt_started = u_rd.port_bt_started_q;
  wire [7:0] bt_done = u_rd.port_bt_done_q;
  wire [7:0] bt_split = u_rd.port_bt_split_q;

  wire r_active = u_rd.port_r_active_q;
  wire [2:0] r_tag = u_rd.port_r_tag_q;
  wire r_issue = u_rd.port_r_issue;
  wire r_advance = u_rd.port_r_advance;
  wire r_reenter = u_rd.port_r_reenter_q;
  wire r_first = u_rd.port_r_first_q;
  wire [4:0] r_hold = u_rd.port_r_hold_q;
  wire [4:0] r_line = u_rd.port_r_line;
  wire [1:0] r_beat = u_rd.port_r_beat;
  wire [11:0] r_addr = u_rd.port_r_addr_q;
  wire [7:0] r_left = u_rd.port_r_left_q;
  wire [7:0] r_len = u_rd.port_r_len_q;
  wire [2:0] r_size = u_rd.port_r_size_q;
  wire [1:0] r_burst = u_rd.port_r_burst_q;

  wire [ALL_SLOTS-1:0] slot_free = u_rd.u_rob.port_slot_free_q;
  wire [ALL_SLOTS-1:0] slot_spent = u_rd.u_rob.port_slot_spent_q;
  wire [ALL_SLOTS-1:0] slot_decerr = u_rd.u_rob.port_slot_decerr_q;
  wire [ALL_SLOTS*4-1:0] slot_arrived = u_rd.u_rob.port_rob_arrived_q;
  wire [ALL_SLOTS-1:0] slot_live = ~slot_free & ~slot_spent;

  wire pipe_valid = u_rd.u_rob.port_pipe_valid_q;
  wire pipe_zero = u_rd.u_rob.port_pipe_zero_q;
  wire pipe_chan = u_rd.u_rob.port_pipe_chan_q;
  wire [1:0] pipe_resp = u_rd.u_rob.port_pipe_resp_q;
  wire out_push = u_rd.u_rob.u_out_fifo.fifo_push;
  wire [2:0] out_count = u_rd.u_rob.u_out_fifo.fifo_count_q;
  wire [1:0] out_rd_ptr = u_rd.u_rob.u_out_fifo.fifo_rd_ptr_q;
  wire [1:0] out_wr_ptr = u_rd.u_rob.u_out_fifo.fifo_wr_ptr_q;
  wire [OUT_W*4-1:0] out_store = u_rd.u_rob.u_out_fifo.fifo_store;
  wire [DATA_W*2-1:0] ram_rd_tag = {
    u_rd.u_rob.g_rob[1].u_rob_ram.ram_rd_tag_q, u_rd.u_rob.g_rob[0].u_rob_ram.ram_rd_tag_q
  };
  wire [DATA_W*64-1:0] ram_bits[0:1];

  assign ram_bits[0] = u_rd.u_rob.g_rob[0].u_rob_ram.ram_bits_q;
  assign ram_bits[1] = u_rd.u_rob.g_rob[1].u_rob_ram.ram_bits_q;

  // Lines a run of beats covers from a line offset, counted on the offset
  // of the first beat rounded down to the beat size
  function automatic [SEQ_W-1:0] span_lines(input [5:0] offset, input [8:0] beats,
                                            input [2:0] size);
    reg [15:0] low;
    reg [15:0] bytes;
    begin
      low        = {10'd0, offset} & ~((16'd1 << size) - 16'd1);
      bytes      = {7'd0, beats} << size;
      span_lines = SEQ_W'((low + bytes + 16'd63) >> 6);
    end
  endfunction

  // A fixed burst takes one line a beat and a wrap of at most a line one line
  function automatic [SEQ_W-1:0] burst_lines(input [5:0] offset, input [8:0] beats,
                                             input [2:0] size, input [1:0] kind, input [7:0] len);
    reg [12:0] region;
    begin
      region = ({5'd0, len} + 13'd1) << size;
      if (kind == BURST_FIXED) begin
        burst_lines = beats;
      end else if ((kind == BURST_WRAP) && (region <= 13'd64)) begin
        burst_lines = 9'd1;
      end else begin
        burst_lines = span_lines(offset, beats, size);
      end
    end
  endfunction

  function automatic legal_shape(input [2:0] size, input [1:0] kind, input [7:0] len);
    legal_shape = (size <= 3'd4)
               && ((kind != BURST_WRAP)
                   || (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15));
  endfunction

  // ===========================================================================
  // Marks, owners and places
  // ===========================================================================
  reg     [MARK_W-1:0] ar_mark_q     [          0:3];
  reg     [MARK_W-1:0] bt_mark_q     [   0:BURSTS-1];
  reg     [ SEQ_W-1:0] emitted_q     [   0:BURSTS-1];
  reg     [ SEQ_W-1:0] consumed_q    [   0:BURSTS-1];
  reg     [       2:0] owner_q       [0:ALL_SLOTS-1];
  reg     [ SEQ_W-1:0] place_q       [0:ALL_SLOTS-1];
  reg     [DATA_W-1:0] pipe_tag_q;
  reg     [DATA_W-1:0] out_tag_q     [          0:3];
  reg                  second_line_q;
  integer              reset_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (reset_index = 0; reset_index < 4; reset_index = reset_index + 1) begin
        ar_mark_q[reset_index] <= {MARK_W{1'b0}};
        out_tag_q[reset_index] <= {DATA_W{1'b0}};
      end
      for (reset_index = 0; reset_index < BURSTS; reset_index = reset_index + 1) begin
        bt_mark_q[reset_index]  <= {MARK_W{1'b0}};
        emitted_q[reset_index]  <= {SEQ_W{1'b0}};
        consumed_q[reset_index] <= {SEQ_W{1'b0}};
      end
      for (reset_index = 0; reset_index < ALL_SLOTS; reset_index = reset_index + 1) begin
        owner_q[reset_index] <= 3'd0;
        place_q[reset_index] <= {SEQ_W{1'b0}};
      end
      pipe_tag_q    <= {DATA_W{1'b0}};
      second_line_q <= 1'b0;
    end else begin
      if (ar_push) begin
        ar_mark_q[ar_wr_ptr] <= arqos[MARK_W-1:0];
      end
      if (split_load) begin
        bt_mark_q[bt_tail]  <= ar_mark_q[ar_rd_ptr];
        emitted_q[bt_tail]  <= {SEQ_W{1'b0}};
        consumed_q[bt_tail] <= {SEQ_W{1'b0}};
      end
      if (split_emit) begin
        emitted_q[split_tag] <= emitted_q[split_tag] + 1'b1;
        owner_q[split_link]  <= split_tag;
        place_q[split_link]  <= emitted_q[split_tag];
      end
      // Lines taken off the list
      if (r_advance) begin
        consumed_q[r_tag] <= consumed_q[r_tag] + 1'b1;
      end
      if (r_issue) begin
        pipe_tag_q <= {r_beat, bt_mark_q[r_tag]};
      end
      if (out_push) begin
        out_tag_q[out_wr_ptr] <= pipe_tag_q;
      end
      if (r_issue && !slot_decerr[r_line] && !u_rd.port_r_tail_q
          && (consumed_q[r_tag] != {SEQ_W{1'b0}})) begin
        second_line_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Property
  // ===========================================================================
  always @(*) begin
    if (live && rvalid && (rresp != RESP_DECERR)) begin
      a_r_own_data : assert (rdata[DATA_W-1:0] == out_tag_q[out_rd_ptr]);
    end
  end

  // ===========================================================================
  // AR FIFO, line split and R engine
  // ===========================================================================
  genvar ar_entry;
  generate
    for (ar_entry = 0; ar_entry < 4; ar_entry = ar_entry + 1) begin : g_ar_entry
      wire [AR_W-1:0] word = ar_store[ar_entry*AR_W+:AR_W];
      wire [     1:0] place = 2'(ar_entry) - ar_rd_ptr;

      always @(*) begin
        if (live && ({1'b0, place} < ar_count)) begin
          a_ar_word :
          assert ((word[48:46] == ar_mark_q[ar_entry]) && legal_shape(
              word[43:41], word[45:44], word[40:33]
          ));
        end
      end
    end
  endgenerate

  wire [SEQ_W-1:0] split_lines = split_single ? 9'd1
                               : (split_burst == BURST_FIXED) ? split_left
                               : span_lines(
      split_addr[5:0], split_left, split_size
  );
  // A burst that wraps back into its first line reads the last beats from
  // the slot it kept, so the line it comes back to is not taken again.
  wire [SEQ_W-1:0] r_lines = burst_lines(
      r_addr[5:0], {1'b0, r_left} + 9'd1, r_size, r_burst, r_len
  ) - {8'd0, r_reenter};

  // The kept slot holds place 0 of the running burst until the burst ends
  wire r_held = r_active && r_reenter && !r_first;

  always @(*) begin
    if (live && r_held) begin
      a_held :
      assert (slot_live[r_hold] && (owner_q[r_hold] == r_tag)
              && (place_q[r_hold] == {SEQ_W{1'b0}}));
    end
  end

  always @(*) begin
    if (live) begin
      a_ar_fifo : assert ((ar_count <= 3'd4) && (ar_wr_ptr == ar_rd_ptr + ar_count[1:0]));
      a_split :
      assert (!split_active
              || (bt_valid[split_tag] && !bt_split[split_tag] && (split_left != 9'd0)
                  && (split_size <= 3'd4) && (split_qos[MARK_W-1:0] == bt_mark_q[split_tag])
                  && ((split_burst != BURST_WRAP) || split_single || (split_wrap[5:0] == 6'h3f))));
      a_r_engine :
      assert (!r_active || (bt_valid[r_tag] && bt_started[r_tag] && !bt_done[r_tag] && legal_shape(
          r_size, r_burst, r_len
      )));
    end
  end

  // ===========================================================================
  // Burst table entries and their line lists
  // ===========================================================================
  reg     [8:0] live_total;
  reg     [8:0] list_total;
  integer       sum_index;

  always @(*) begin
    live_total = 9'd0;
    list_total = 9'd0;
    for (sum_index = 0; sum_index < ALL_SLOTS; sum_index = sum_index + 1) begin
      live_total = live_total + {8'd0, slot_live[sum_index]};
    end
    for (sum_index = 0; sum_index < BURSTS; sum_index = sum_index + 1) begin
      list_total = list_total + {3'd0, u_rd.port_bt_lcount_q[sum_index]};
    end
  end

  always @(*) begin
    if (live) begin
      a_slots_listed : assert (live_total == list_total + {8'd0, r_held});
    end
  end

  genvar burst;
  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_burst
      wire [5:0] count = u_rd.port_bt_lcount_q[burst];
      wire [4:0] head = u_rd.port_bt_lhead_q[burst];
      wire [4:0] tail = u_rd.port_bt_ltail_q[burst];
      wire [SEQ_W-1:0] emitted = emitted_q[burst];
      wire [SEQ_W-1:0] consumed = consumed_q[burst];
      // A wrap over several lines takes each line of its window once, as a
      // run from the start of its first line does.
      wire [SEQ_W-1:0] lines = burst_lines(
          (u_rd.port_bt_burst_q[burst] == BURST_WRAP) ? 6'd0 : u_rd.port_bt_addr_q[burst][5:0],
          {1'b0, u_rd.port_bt_len_q[burst]} + 9'd1,
          u_rd.port_bt_size_q[burst],
          u_rd.port_bt_burst_q[burst],
          u_rd.port_bt_len_q[burst]
      );
      wire splitting = split_active && (split_tag == burst);

      always @(*) begin
        if (live && !bt_valid[burst]) begin
          a_idle : assert (count == 6'd0);
        end
        if (live && bt_valid[burst]) begin
          a_shape :
          assert (legal_shape(
              u_rd.port_bt_size_q[burst], u_rd.port_bt_burst_q[burst], u_rd.port_bt_len_q[burst]
          ));
          a_splitting : assert (bt_split[burst] != splitting);
          a_split_lines : assert (!splitting || (emitted + split_lines == lines));
          a_split_all : assert (!bt_split[burst] || (emitted == lines));
          a_count :
          assert ((consumed <= emitted) && (emitted <= lines)
                  && ({3'd0, count} == emitted - consumed));
          a_unstarted : assert (bt_started[burst] || (consumed == {SEQ_W{1'b0}}));
          a_running :
          assert (!bt_started[burst] || bt_done[burst]
                  || (r_active && (r_tag == burst) && (consumed + r_lines == lines)));
          a_finished : assert (!bt_done[burst] || (bt_started[burst] && (consumed == lines)));
          a_head :
          assert ((count == 6'd0)
                  || (slot_live[head] && (owner_q[head] == burst) && (place_q[head] == consumed)));
          a_tail :
          assert ((count == 6'd0)
                  || (slot_live[tail] && (owner_q[tail] == burst)
                      && (place_q[tail] + 1'b1 == emitted)));
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Slots, channel returns and RAM words
  // ===========================================================================
  genvar slot;
  generate
    for (slot = 0; slot < ALL_SLOTS; slot = slot + 1) begin : g_slot
      localparam integer CHAN = slot / SLOTS;
      localparam integer INDEX = slot % SLOTS;
      wire [       2:0] owner = owner_q[slot];
      wire [ SEQ_W-1:0] place = place_q[slot];
      wire [       4:0] next = u_rd.u_rob.port_slot_link_q[slot];
      wire [       3:0] arrived = slot_arrived[slot*4+:4];
      wire              sent = chan_sent_q[CHAN][INDEX];
      wire [       3:0] back = chan_back_q[CHAN][INDEX*4+:4];
      wire [MARK_W-1:0] mark = bt_mark_q[owner];
      wire [ SEQ_W-1:0] emitted = emitted_q[owner];
      wire [ SEQ_W-1:0] consumed = consumed_q[owner];
      wire              held = r_held && (r_hold == slot);
      genvar beat;
      genvar other;

      always @(*) begin
        if (live && slot_free[slot]) begin
          a_free : assert ((arrived == 4'd0) && !sent && !slot_spent[slot]);
        end
        if (live && slot_spent[slot]) begin
          a_spent : assert (!sent);
        end
        if (live && slot_live[slot]) begin
          a_owner : assert (bt_valid[owner] && !bt_done[owner]);
          a_place : assert (((place >= consumed) || held) && (place < emitted));
          a_first : assert ((place != consumed) || (u_rd.port_bt_lhead_q[owner] == slot));
          a_last : assert ((place + 1'b1 != emitted) || (u_rd.port_bt_ltail_q[owner] == slot));
          a_link :
          assert ((place + 1'b1 >= emitted) || held
                  || (slot_live[next] && (owner_q[next] == owner)
                      && (place_q[next] == place + 1'b1)));
          a_decerr : assert (!slot_decerr[slot] || (!sent && (arrived == 4'd0)));
        end
        if (live && sent) begin
          a_sent :
          assert (slot_live[slot] && !slot_decerr[slot] && (chan_tag_q[CHAN][INDEX] == mark)
                  && (back == arrived) && (back != 4'hf));
        end
      end

      // No two held slots take the same place of one burst
      for (other = slot + 1; other < ALL_SLOTS; other = other + 1) begin : g_other
        always @(*) begin
          if (live && slot_live[slot] && slot_live[other] && (owner_q[other] == owner)) begin
            a_apart : assert (place_q[other] != place);
          end
        end
      end

      for (beat = 0; beat < 4; beat = beat + 1) begin : g_beat
        wire [DATA_W-1:0] word = ram_bits[CHAN][(INDEX*4+beat)*DATA_W+:DATA_W];

        always @(*) begin
          if (live && slot_live[slot] && !slot_decerr[slot] && arrived[beat]) begin
            a_word : assert (word == {2'(beat), mark});
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Line requests
  // ===========================================================================
  genvar req_chan;
  generate
    for (req_chan = 0; req_chan < 2; req_chan = req_chan + 1) begin : g_req
      wire [REQ_W*2-1:0] store = u_rd.g_req[req_chan].u_req_fifo.fifo_store;
      wire [        1:0] count = u_rd.g_req[req_chan].u_req_fifo.fifo_count_q;
      wire               rd_ptr = u_rd.g_req[req_chan].u_req_fifo.fifo_rd_ptr_q;
      wire               wr_ptr = u_rd.g_req[req_chan].u_req_fifo.fifo_wr_ptr_q;
      wire [  REQ_W-1:0] first = store[rd_ptr*REQ_W+:REQ_W];
      wire [  REQ_W-1:0] second = store[(!rd_ptr)*REQ_W+:REQ_W];
      wire [  REQ_W-1:0] held = u_rd.g_req[req_chan].req_line_q;
      wire               held_valid = u_rd.g_req[req_chan].req_valid_q;
      wire [        2:0] queued = {held_valid, count >= 2'd2, count != 2'd0};
      wire [       11:0] words = {held[3:0], second[3:0], first[3:0]};
      genvar queued_index;

      always @(*) begin
        if (live) begin
          a_req_fifo : assert ((count <= 2'd2) && (wr_ptr == (rd_ptr ^ count[0])));
          a_req_apart :
          assert ((!queued[0] || !queued[1] || (first[3:0] != second[3:0]))
                  && (!queued[0] || !queued[2] || (first[3:0] != held[3:0]))
                  && (!queued[1] || !queued[2] || (second[3:0] != held[3:0])));
        end
      end

      for (queued_index = 0; queued_index < 3; queued_index = queued_index + 1) begin : g_queued
        wire [3:0] index = words[queued_index*4+:4];
        wire [4:0] link = {req_chan[0], index};
        wire [2:0] qos = (queued_index == 0) ? first[6:4] : (queued_index == 1) ? second[6:4]
                       : held[6:4];

        always @(*) begin
          if (live && queued[queued_index]) begin
            a_req_line :
            assert (slot_live[link] && !slot_decerr[link] && !chan_sent_q[req_chan][index]
                    && (slot_arrived[link*4+:4] == 4'd0) && (qos == bt_mark_q[owner_q[link]]));
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Read pipeline and R output queue
  // ===========================================================================
  wire [2:0] out_held = out_count + {2'd0, pipe_valid};

  always @(*) begin
    if (live) begin
      a_out_room : assert ((out_count <= 3'd4) && (out_held <= 3'd4));
      a_out_ptr : assert (out_wr_ptr == out_rd_ptr + out_count[1:0]);
      a_pipe_zero : assert (!pipe_valid || (pipe_zero == (pipe_resp == RESP_DECERR)));
      a_pipe_word :
      assert (!pipe_valid || pipe_zero || (ram_rd_tag[pipe_chan*DATA_W+:DATA_W] == pipe_tag_q));
    end
  end

  genvar out_entry;
  generate
    for (out_entry = 0; out_entry < 4; out_entry = out_entry + 1) begin : g_out
      wire [OUT_W-1:0] word = out_store[out_entry*OUT_W+:OUT_W];
      wire [      1:0] place = 2'(out_entry) - out_rd_ptr;

      always @(*) begin
        if (live && ({1'b0, place} < out_count) && (word[130:129] != RESP_DECERR)) begin
          a_out_word : assert (word[DATA_W-1:0] == out_tag_q[out_entry]);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Reach
  // ===========================================================================
  // A marked beat of a later line of its burst leaves R
  always @(*) begin
    if (live) begin
      c_later_line :
      cover (r_take && (rresp != RESP_DECERR) && (rdata[MARK_W-1:0] != 3'd0)
                            && second_line_q && !rlast);
    end
  end

`else
  // ===========================================================================
  // Properties
  // ===========================================================================
  // Every R beat has an open read of its ID. Beats of A come exactly in the
  // place of A among the reads of its ID, run without a beat of another read
  // between them and end with RLAST on the length of A, and the same holds
  // for B. Data beats carry the mark of A or B exactly when they are beats of
  // A or B, so a read that took the place of A or B is caught even at the
  // same length. DECERR beats carry zero data and are checked by place and
  // length alone. The last assertion is the pair order itself.
  always @(*) begin
    if (live && rvalid) begin
      a_r_id_open : assert (open_q[rid] != {COUNT_W{1'b0}});
      a_a_last : assert (!a_beat || (rlast == (a_beat_q == a_len_q)));
      a_b_last : assert (!b_beat || (rlast == (b_beat_q == b_len_q)));
      a_a_whole : assert ((a_phase_q != PHASE_R) || a_beat);
      a_b_whole : assert ((b_phase_q != PHASE_R) || b_beat);
`ifndef PDM_FORMAL_NO_DATA
      a_a_data : assert (!has_data || (rdata[0] == a_beat));
      a_b_data : assert (!has_data || (rdata[1] == b_beat));
      a_c_data : assert (!c_beat || (rid == c_id_q));
`endif
      a_pair_order : assert (!b_beat || (a_phase_q == PHASE_DONE));
    end
  end

`endif

`ifdef PDM_FORMAL_REACH
  // ===========================================================================
  // Reach guide
  // ===========================================================================
  // The cover run only looks for a witness, so it fixes the configuration,
  // keeps every read to one aligned line of data and takes no unmarked read
  // after A, to shorten the search. The data proof instead reads four beats
  // from the middle of a line, so every read spans two lines.
  always @(*) begin
    if (!first_q) begin
      assume (init_done);
      assume (!cfg_ecc_on && !cfg_two_ranks);
      assume (arsize == 3'd4 && arburst == BURST_INCR);
      assume (cfg_row_bits == 2'd0 && !cfg_bank_xor);
      assume (ret_port == 4'd0 && ret_err == 2'd0);
      assume (rready && (req_ready == 2'b11));
`ifdef PDM_FORMAL_DATA
      assume (araddr == 32'h20 && arlen == 8'd3);
`else
      assume ((araddr & ~32'h40) == 32'd0);
      assume (arlen == {7'd0, arqos[1]});
      assume (!ar_take || (arqos[2:0] != 3'd0) || (a_phase_q == PHASE_NONE));
`endif
    end
  end

`endif
`ifndef PDM_FORMAL_START
`ifndef PDM_FORMAL_DATA
  // ===========================================================================
  // Reach
  // ===========================================================================
  // B ends on R with data in both reads and lengths apart, also with a beat
  // of B back from a channel while a line of A was still due, and C of the
  // other ID ends on R while A still waits.
  wire pair_data = r_end && b_beat && a_data_q && (b_data_q || has_data) && (a_len_q != b_len_q);

  always @(*) begin
    if (live) begin
      c_pair_data : cover (pair_data);
      c_pair_reorder : cover (pair_data && b_early_q);
      c_other_id_first : cover (c_first_q);
    end
  end

`endif
`endif

endmodule
