// =============================================================================
// pdm_port_checker.sv : host port reorder and ordering assertions
// =============================================================================

module pdm_port_checker #(
    parameter integer AXI_ID_WIDTH = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axi_awvalid,
    input logic                    s_axi_awready,
    input logic [AXI_ID_WIDTH-1:0] s_axi_awid,
    input logic                    s_axi_bvalid,
    input logic                    s_axi_bready,
    input logic [AXI_ID_WIDTH-1:0] s_axi_bid,
    input logic                    s_axi_rvalid,
    input logic                    port_rd0_valid,
    input logic [             3:0] port_rd0_slot,
    input logic                    port_rd1_valid,
    input logic [             3:0] port_rd1_slot,
    input logic                    port_wr0_valid,
    input logic                    arb_wr0_ready,
    input logic                    port_wr1_valid,
    input logic                    arb_wr1_ready,
    input logic                    port_idle
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  localparam integer BURSTS = 8;
  localparam integer SLOTS = 32;
  localparam integer B_DEPTH = 16;

  // ===========================================================================
  // Read side
  // ===========================================================================
  logic [SLOTS-1:0] free;
  logic [SLOTS*4-1:0] arrived;
  logic emit;
  logic [4:0] emit_link;
  logic issue;
  logic consume;
  logic [SLOTS-1:0] spent;
  logic [SLOTS-1:0] give;
  logic [4:0] r_line;
  logic [1:0] r_beat;
  logic r_decerr;
  logic [1:0] ret_own;
  logic [7:0] ret_slot;
  logic [3:0] ret_beat;

  assign free      = pdm_port.u_rd.u_rob.port_slot_free_q;
  assign arrived   = pdm_port.u_rd.u_rob.port_rob_arrived_q;
  assign emit      = pdm_port.u_rd.port_split_emit;
  assign emit_link = pdm_port.u_rd.port_split_link;
  assign issue     = pdm_port.u_rd.port_r_issue;
  assign consume   = pdm_port.u_rd.port_r_consume;
  assign spent     = pdm_port.u_rd.u_rob.port_slot_spent_q;
  assign give      = pdm_port.u_rd.u_rob.port_slot_give;
  assign r_line    = pdm_port.u_rd.port_r_line;
  assign r_beat    = pdm_port.u_rd.port_r_beat;
  assign r_decerr  = pdm_port.u_rd.u_rob.rob_line_decerr;
  assign ret_own   = pdm_port.u_rd.u_rob.port_ret_own;
  assign ret_slot  = pdm_port.u_rd.ret_slot;
  assign ret_beat  = pdm_port.u_rd.ret_beat;

  // Slot allocation and release
  a_take_free_slot :
  assert property (@(posedge clk) disable iff (!armed) emit |-> free[emit_link]);

  a_release_held_slot :
  assert property (@(posedge clk) disable iff (!armed) consume |-> !free[r_line] && !spent[r_line]);

  a_release_spent_only :
  assert property (@(posedge clk) disable iff (!armed) (give & ~spent) == '0);

  a_release_after_all_beats :
  assert property (@(posedge clk) disable iff (!armed)
      (give & ~pdm_port.u_rd.u_rob.port_slot_decerr_q & ~pdm_port.u_rd.u_rob.port_slot_filled) == '0);

  a_spent_not_free :
  assert property (@(posedge clk) disable iff (!armed) (spent & free) == '0);

  a_request_held_slot0 :
  assert property (@(posedge clk) disable iff (!armed) port_rd0_valid |-> !free[{
    1'b0, port_rd0_slot
  }]);

  a_request_held_slot1 :
  assert property (@(posedge clk) disable iff (!armed) port_rd1_valid |-> !free[{
    1'b1, port_rd1_slot
  }]);

  // Return data lands once in a held slot
  genvar chan;
  generate
    for (chan = 0; chan < 2; chan = chan + 1) begin : g_ret
      wire [4:0] ret_link = {chan[0], ret_slot[chan*4+:4]};

      a_return_to_held_slot :
      assert property (@(posedge clk) disable iff (!armed) ret_own[chan] |-> !free[ret_link]);

      a_return_once :
      assert property (@(posedge clk) disable iff (!armed) ret_own[chan] |-> !arrived[{
        ret_link, ret_beat[chan*2+:2]
      }]);
    end
  endgenerate

  // A beat is read only after it arrived
  a_read_after_arrival :
  assert property (@(posedge clk) disable iff (!armed) issue && !r_decerr |-> arrived[{
    r_line, r_beat
  }]);

  // No beat of a line leaves before the last beat of the line is back
  a_read_after_line :
  assert property (@(posedge clk) disable iff (!armed) issue && !r_decerr |-> &arrived[r_line*4+:4]);

  // Every held slot is on exactly one burst's line list, except the first
  // line of a wrap that the R engine keeps off the list for its last beats
  int unsigned listed;
  logic r_kept;
  assign r_kept = pdm_port.u_rd.port_r_active_q && pdm_port.u_rd.port_r_reenter_q
               && !pdm_port.u_rd.port_r_first_q;

  always_comb begin
    listed = 0;
    for (int entry = 0; entry < BURSTS; entry++) begin
      listed += int'(pdm_port.u_rd.port_bt_lcount_q[entry]);
    end
  end

  a_slots_accounted :
  assert property (@(posedge clk) disable iff (!armed) listed + int'(r_kept) + $countones(
      free
  ) + $countones(
      spent
  ) == SLOTS);

  a_kept_slot_held :
  assert property (@(posedge clk) disable iff (!armed)
      r_kept |-> !free[pdm_port.u_rd.port_r_hold_q] && !spent[pdm_port.u_rd.port_r_hold_q]);

  // R start order: no older unfinished burst of the same ID, and either the
  // oldest burst of the port or every line already split
  logic load;
  logic [2:0] pick;
  logic [2:0] head;
  logic older_same_id;
  assign load = pdm_port.u_rd.port_r_load;
  assign pick = pdm_port.u_rd.port_r_pick;
  assign head = pdm_port.u_rd.port_bt_head_q;

  // Position behind the oldest burst of the port
  function automatic logic [2:0] age(input logic [2:0] entry);
    return entry - head;
  endfunction

  always_comb begin
    older_same_id = 1'b0;
    for (int entry = 0; entry < BURSTS; entry++) begin
      if (pdm_port.u_rd.port_bt_valid_q[entry] && !pdm_port.u_rd.port_bt_done_q[entry]
          && !(pdm_port.u_rd.port_r_finish && (pdm_port.u_rd.port_r_tag_q == 3'(entry)))
          && (pdm_port.u_rd.port_bt_id_q[entry] == pdm_port.u_rd.port_bt_id_q[pick])
          && (age(
              3'(entry)
          ) < age(
              pick
          ))) begin
        older_same_id = 1'b1;
      end
    end
  end

  a_r_start_id_order :
  assert property (@(posedge clk) disable iff (!armed) load |-> !older_same_id)
  else
    $error(
        "R start of burst %0d (head %0d) with an older burst of its ID open: valid %b done %b",
        pick,
        head,
        pdm_port.u_rd.port_bt_valid_q,
        pdm_port.u_rd.port_bt_done_q
    );

  a_r_start_escape :
  assert property (@(posedge clk) disable iff (!armed)
      load |-> (pick == head) || pdm_port.u_rd.port_bt_split_q[pick]);

  // ===========================================================================
  // Own data on R (twins of the formal data harness)
  // ===========================================================================
  // Every returned beat is kept by slot and beat, and every line taken for a
  // burst notes the burst as owner. A read beat must come from a line of the
  // burst on the R engine, and every R beat with data must carry exactly the
  // data returned for the slot and beat it was issued from.
  typedef struct packed {
    logic         zero;
    logic [127:0] data;
  } issued_beat_t;

  logic         [127:0] returned    [SLOTS*4];
  logic         [  2:0] slot_owner  [  SLOTS];
  issued_beat_t         issued_beats[      $];
  logic         [  2:0] r_tag;
  logic         [  2:0] split_tag;
  logic                 r_take_data;
  logic                 own_data_ok;

  assign r_tag       = pdm_port.u_rd.port_r_tag_q;
  assign split_tag   = pdm_port.u_rd.port_split_tag_q;
  assign r_take_data = pdm_port.s_axi_rvalid && pdm_port.s_axi_rready;

  always_comb begin
    own_data_ok = 1'b1;
    if (pdm_port.s_axi_rvalid && (pdm_port.u_rd.s_axi_rresp != 2'd3)) begin
      own_data_ok = (issued_beats.size() != 0) && !issued_beats[0].zero
                 && (pdm_port.u_rd.s_axi_rdata == issued_beats[0].data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_beats.delete();
    end else begin
      for (int ret_chan = 0; ret_chan < 2; ret_chan++) begin
        if (ret_own[ret_chan]) begin
          returned[{
            ret_chan[0], ret_slot[ret_chan*4+:4], ret_beat[ret_chan*2+:2]
          }] <= pdm_port.u_rd.ret_data[ret_chan*128+:128];
        end
      end
      if (emit) begin
        slot_owner[emit_link] <= split_tag;
      end
      if (r_take_data && (issued_beats.size() != 0)) begin
        void'(issued_beats.pop_front());
      end
      if (issue) begin
        issued_beats.push_back('{zero: r_decerr, data: returned[{r_line, r_beat}]});
      end
    end
  end

  a_read_own_line :
  assert property (@(posedge clk) disable iff (!armed) issue |-> slot_owner[r_line] == r_tag);

  a_r_own_data :
  assert property (@(posedge clk) disable iff (!armed) own_data_ok);

  // A burst leaves the table with no line left on its list
  a_retire_no_lines :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.u_rd.port_bt_retire
      |-> pdm_port.u_rd.port_bt_lcount_q[pdm_port.u_rd.port_bt_head_q] == '0);

  // ===========================================================================
  // Write side
  // ===========================================================================
  // Shadow queue of AW IDs: B must come back in exactly this order
  logic [AXI_ID_WIDTH-1:0] aw_ids[B_DEPTH];
  logic [3:0] aw_wr_ptr;
  logic [3:0] aw_rd_ptr;
  int unsigned aw_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wr_ptr <= '0;
      aw_rd_ptr <= '0;
      aw_count  <= 0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        aw_ids[aw_wr_ptr] <= s_axi_awid;
        aw_wr_ptr <= aw_wr_ptr + 1'b1;
      end
      if (s_axi_bvalid && s_axi_bready) begin
        aw_rd_ptr <= aw_rd_ptr + 1'b1;
      end
      aw_count <= aw_count + ((s_axi_awvalid && s_axi_awready) ? 1 : 0)
                - ((s_axi_bvalid && s_axi_bready) ? 1 : 0);
    end
  end

  a_b_in_aw_order :
  assert property (@(posedge clk) disable iff (!armed)
      s_axi_bvalid |-> (aw_count != 0) && (s_axi_bid == aw_ids[aw_rd_ptr]));

  a_aw_shadow_bound :
  assert property (@(posedge clk) disable iff (!armed) aw_count <= B_DEPTH);

  // No all-zero line reaches a channel
  a_no_empty_line :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.u_wr.port_asm_go && pdm_port.u_wr.port_asm_send
      |-> (pdm_port.u_wr.port_asm_mask != 64'd0));

  // Beats 1 to 3 follow a grant with no new request
  a_wr0_beats :
  assert property (@(posedge clk) disable iff (!armed)
      port_wr0_valid && arb_wr0_ready |=> !port_wr0_valid [* 3]);

  a_wr1_beats :
  assert property (@(posedge clk) disable iff (!armed)
      port_wr1_valid && arb_wr1_ready |=> !port_wr1_valid [* 3]);

  a_wr0_beat_count :
  assert property (@(posedge clk) disable iff (!armed)
      port_wr0_valid && arb_wr0_ready |=> (pdm_port.u_wr.g_send[0].send_beat_q == 2'd1)
      ##1 (pdm_port.u_wr.g_send[0].send_beat_q == 2'd2)
      ##1 (pdm_port.u_wr.g_send[0].send_beat_q == 2'd3));

  a_wr1_beat_count :
  assert property (@(posedge clk) disable iff (!armed)
      port_wr1_valid && arb_wr1_ready |=> (pdm_port.u_wr.g_send[1].send_beat_q == 2'd1)
      ##1 (pdm_port.u_wr.g_send[1].send_beat_q == 2'd2)
      ##1 (pdm_port.u_wr.g_send[1].send_beat_q == 2'd3));

  // Pending line counts never wrap
  logic pend_underflow;
  always_comb begin
    pend_underflow = 1'b0;
    for (int chan_index = 0; chan_index < 2; chan_index++) begin
      if (pdm_port.u_wr.port_line_done[chan_index]
          && (pdm_port.u_wr.port_bt_pend_q[pdm_port.u_wr.port_line_done_tag[chan_index*3+:3]] == 0)) begin
        pend_underflow = 1'b1;
      end
    end
  end

  a_pending_no_underflow :
  assert property (@(posedge clk) disable iff (!armed) !pend_underflow);

  // ===========================================================================
  // Line entries
  // ===========================================================================
  // An INCR or WRAP burst enters each of its lines once, so no later line of
  // a burst is the first line it sent to a channel.
  logic        rd_entered;
  logic [25:0] rd_first_line;
  logic        wr_enter;
  logic        wr_entered;
  logic        wr_entered_burst;
  logic [25:0] wr_first_line;

  assign wr_enter = pdm_port.u_wr.port_asm_go && pdm_port.u_wr.port_asm_line_end
                 && (pdm_port.u_wr.port_asm_send || pdm_port.u_wr.port_asm_error);
  assign wr_entered_burst = pdm_port.u_wr.port_asm_active_q && wr_entered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_entered    <= 1'b0;
      rd_first_line <= '0;
      wr_entered    <= 1'b0;
      wr_first_line <= '0;
    end else begin
      if (pdm_port.u_rd.port_split_load) begin
        rd_entered <= 1'b0;
      end else if (emit && !rd_entered) begin
        rd_entered    <= 1'b1;
        rd_first_line <= pdm_port.u_rd.port_split_addr_q[31:6];
      end
      if (pdm_port.u_wr.port_asm_go) begin
        wr_entered <= wr_entered_burst || wr_enter;
        if (wr_enter && !wr_entered_burst) begin
          wr_first_line <= pdm_port.u_wr.port_asm_addr[31:6];
        end
      end
    end
  end

  a_rd_line_once :
  assert property (@(posedge clk) disable iff (!armed)
      emit && rd_entered && (pdm_port.u_rd.port_split_burst_q != 2'd0)
      |-> pdm_port.u_rd.port_split_addr_q[31:6] != rd_first_line);

  a_wr_line_once :
  assert property (@(posedge clk) disable iff (!armed)
      wr_enter && wr_entered_burst && (pdm_port.u_wr.port_asm_burst != 2'd0)
      |-> pdm_port.u_wr.port_asm_addr[31:6] != wr_first_line);

  // ===========================================================================
  // Port
  // ===========================================================================
  a_decerr_write_held :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.u_wr.wr_decerr_valid && !pdm_port.u_wr.wr_decerr_taken
      |=> pdm_port.u_wr.wr_decerr_valid && $stable(
      pdm_port.u_wr.wr_decerr_addr
  ));

  a_decerr_read_held :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.u_rd.rd_decerr_valid && !pdm_port.u_rd.rd_decerr_taken
      |=> pdm_port.u_rd.rd_decerr_valid && $stable(
      pdm_port.u_rd.rd_decerr_addr
  ));

  // No line of the ECC carve-out reaches a channel
  function automatic logic carved(input logic [1:0] row_bits, input logic [15:0] row);
    case (row_bits)
      2'd0:    return &row[13:11];
      2'd1:    return &row[14:12];
      default: return &row[15:13];
    endcase
  endfunction

  a_carve_rd0 :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.port_rd0_valid && pdm_port.cfg_ecc_on
      |-> !carved(
      pdm_port.cfg_row_bits, pdm_port.port_rd0_row
  ));

  a_carve_rd1 :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.port_rd1_valid && pdm_port.cfg_ecc_on
      |-> !carved(
      pdm_port.cfg_row_bits, pdm_port.port_rd1_row
  ));

  a_carve_wr0 :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.port_wr0_valid && pdm_port.cfg_ecc_on
      |-> !carved(
      pdm_port.cfg_row_bits, pdm_port.port_wr0_row
  ));

  a_carve_wr1 :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.port_wr1_valid && pdm_port.cfg_ecc_on
      |-> !carved(
      pdm_port.cfg_row_bits, pdm_port.port_wr1_row
  ));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!armed) port_idle |-> !s_axi_bvalid && !s_axi_rvalid);

  a_idle_no_shadow :
  assert property (@(posedge clk) disable iff (!armed) port_idle |-> (aw_count == 0));

  // ECC mode change
  a_held_no_request :
  assert property (@(posedge clk) disable iff (!armed)
      !pdm_port.fsw_init_done |-> !s_axi_awready && !pdm_port.s_axi_arready);

  a_held_takes_w :
  assert property (@(posedge clk) disable iff (!armed)
      !pdm_port.u_wr.port_w_full |-> pdm_port.s_axi_wready);

  a_mode_stable_busy :
  assert property (@(posedge clk) disable iff (!armed) !port_idle |-> $stable(pdm_port.cfg_ecc_on));

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_rob_bank_full :
  cover property (@(posedge clk) disable iff (!armed)
      (free[15:0] == 16'h0000) || (free[31:16] == 16'h0000));

  c_rob_full :
  cover property (@(posedge clk) disable iff (!armed) free == '0);

  // ===========================================================================
  // Same-ID read order (twins of the formal harness)
  // ===========================================================================
  // Each ID queues its accepted reads in AR order. An R beat must belong to
  // the oldest open read of its ID and end on its length, and a burst runs
  // on R with no beat of another read between its first beat and RLAST.
  localparam integer IDS = 1 << AXI_ID_WIDTH;

  typedef struct packed {
    logic [11:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } ar_record_t;

  logic       [             7:0] ar_lens     [IDS] [$];
  ar_record_t                    ar_starts   [IDS] [$];
  logic       [             8:0] r_beats     [IDS];
  logic                          ar_take;
  logic                          r_take;
  logic                          r_open;
  logic       [             7:0] r_len;
  logic                          r_busy;
  logic       [AXI_ID_WIDTH-1:0] r_busy_id;
  ar_record_t                    ar_record;
  ar_record_t                    load_record;
  logic       [AXI_ID_WIDTH-1:0] load_id;
  logic                          load_open;
  ar_record_t                    load_oldest;

  assign ar_take = pdm_port.s_axi_arvalid && pdm_port.s_axi_arready;
  assign r_take = pdm_port.s_axi_rvalid && pdm_port.s_axi_rready;
  assign ar_record = '{
          addr: pdm_port.s_axi_araddr[11:0],
          len: pdm_port.s_axi_arlen,
          size: pdm_port.s_axi_arsize,
          burst: pdm_port.s_axi_arburst
      };
  assign load_id = pdm_port.u_rd.port_bt_id_q[pick];
  assign load_record = '{
          addr: pdm_port.u_rd.port_bt_addr_q[pick],
          len: pdm_port.u_rd.port_bt_len_q[pick],
          size: pdm_port.u_rd.port_bt_size_q[pick],
          burst: pdm_port.u_rd.port_bt_burst_q[pick]
      };

  always_comb begin
    r_open = ar_lens[pdm_port.s_axi_rid].size() != 0;
    r_len = r_open ? ar_lens[pdm_port.s_axi_rid][0] : 8'd0;
    load_open = ar_starts[load_id].size() != 0;
    load_oldest = load_open ? ar_starts[load_id][0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        ar_lens[id].delete();
        ar_starts[id].delete();
        r_beats[id] <= '0;
      end
      r_busy    <= 1'b0;
      r_busy_id <= '0;
    end else begin
      if (r_take) begin
        r_beats[pdm_port.s_axi_rid] <= pdm_port.s_axi_rlast ? 9'd0
                                     : r_beats[pdm_port.s_axi_rid] + 9'd1;
        r_busy <= !pdm_port.s_axi_rlast;
        r_busy_id <= pdm_port.s_axi_rid;
      end
      if (r_take && pdm_port.s_axi_rlast && r_open) begin
        void'(ar_lens[pdm_port.s_axi_rid].pop_front());
      end
      if (load && load_open) begin
        void'(ar_starts[load_id].pop_front());
      end
      if (ar_take) begin
        ar_lens[pdm_port.s_axi_arid].push_back(pdm_port.s_axi_arlen);
        ar_starts[pdm_port.s_axi_arid].push_back(ar_record);
      end
    end
  end

  a_r_id_open :
  assert property (@(posedge clk) disable iff (!armed) pdm_port.s_axi_rvalid |-> r_open);

  a_r_last_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.s_axi_rvalid && r_open
      |-> pdm_port.s_axi_rlast == (r_beats[pdm_port.s_axi_rid] == {1'b0, r_len}));

  // A started burst keeps R until its RLAST
  a_r_burst_whole :
  assert property (@(posedge clk) disable iff (!armed)
      pdm_port.s_axi_rvalid && r_busy |-> pdm_port.s_axi_rid == r_busy_id);

  // The R engine starts the oldest unstarted read of the ID, which the
  // address, length, size and burst type tell apart from reads of equal length
  a_r_start_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      load |-> load_open && (load_record == load_oldest));

endmodule

bind pdm_port pdm_port_checker #(
    .AXI_ID_WIDTH(AXI_ID_WIDTH)
) u_pdm_port_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_awvalid (s_axi_awvalid),
    .s_axi_awready (s_axi_awready),
    .s_axi_awid    (s_axi_awid),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_bid     (s_axi_bid),
    .s_axi_rvalid  (s_axi_rvalid),
    .port_rd0_valid(port_rd0_valid),
    .port_rd0_slot (port_rd0_slot),
    .port_rd1_valid(port_rd1_valid),
    .port_rd1_slot (port_rd1_slot),
    .port_wr0_valid(port_wr0_valid),
    .arb_wr0_ready (arb_wr0_ready),
    .port_wr1_valid(port_wr1_valid),
    .arb_wr1_ready (arb_wr1_ready),
    .port_idle     (port_idle)
);
