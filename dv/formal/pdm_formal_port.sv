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

  // ===========================================================================
  // Channel assumptions
  // ===========================================================================
  // A channel returns each beat of a requested slot exactly once, in any
  // order and at any time after the request, and beats of other ports pass
  // by. The data of a beat carries the marks of the request's QoS.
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
  // after A, to shorten the search.
  always @(*) begin
    if (!first_q) begin
      assume (init_done);
      assume (!cfg_ecc_on && !cfg_two_ranks);
      assume ((araddr & ~32'h40) == 32'd0);
      assume (arsize == 3'd4 && arburst == BURST_INCR);
      assume (arlen == {7'd0, arqos[1]});
      assume (!ar_take || (arqos[2:0] != 3'd0) || (a_phase_q == PHASE_NONE));
      assume (cfg_row_bits == 2'd0 && !cfg_bank_xor);
      assume (ret_port == 4'd0 && ret_err == 2'd0);
      assume (rready && (req_ready == 2'b11));
    end
  end

`endif
`ifndef PDM_FORMAL_START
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

endmodule
