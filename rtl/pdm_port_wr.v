// =============================================================================
// pdm_port_wr.v : host write path, line assembly and B order
// =============================================================================

module pdm_port_wr #(
    parameter integer AXI_ID_WIDTH = 6
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [AXI_ID_WIDTH-1:0] s_axi_awid,
    input  wire [            31:0] s_axi_awaddr,
    input  wire [             7:0] s_axi_awlen,
    input  wire [             2:0] s_axi_awsize,
    input  wire [             1:0] s_axi_awburst,
    input  wire [             3:0] s_axi_awqos,
    input  wire                    s_axi_awvalid,
    output wire                    s_axi_awready,
    input  wire [           127:0] s_axi_wdata,
    input  wire [            15:0] s_axi_wstrb,
    input  wire                    s_axi_wvalid,
    output wire                    s_axi_wready,
    output wire [AXI_ID_WIDTH-1:0] s_axi_bid,
    output wire [             1:0] s_axi_bresp,
    output wire                    s_axi_bvalid,
    input  wire                    s_axi_bready,
    input  wire                    cfg_two_ranks,
    input  wire [             1:0] cfg_row_bits,
    input  wire                    cfg_bank_xor,
    input  wire                    cfg_ecc_on,
    input  wire                    fsw_init_done,
    output wire [             1:0] wr_valid,
    input  wire [             1:0] wr_ready,
    output wire [             1:0] wr_partial,
    output wire [             1:0] wr_rank,
    output wire [             5:0] wr_bank,
    output wire [            31:0] wr_row,
    output wire [             9:0] wr_col,
    output wire [             7:0] wr_qos,
    output wire [           255:0] wr_data,
    output wire [            31:0] wr_strb,
    output wire                    wr_decerr_valid,
    output wire [            31:0] wr_decerr_addr,
    input  wire                    wr_decerr_taken,
    output wire                    wr_idle
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer AW_DEPTH = 4;
  localparam integer AW_ADDR_W = 2;
  localparam integer W_DEPTH = 4;
  localparam integer W_ADDR_W = 2;
  localparam integer LINE_DEPTH = 2;
  localparam integer LINE_ADDR_W = 1;
  localparam integer BURSTS = 8;
  localparam integer TAG_W = 3;
  localparam integer PEND_W = 4;

  localparam integer AW_W = 1 + TAG_W + PDM_QOS_W + 2 + 3 + 8 + PDM_ADDR_W;
  localparam integer W_W = PDM_DATA_W + PDM_STRB_W;
  localparam integer LINE_DATA_W = PDM_LINE_BYTES * 8;
  localparam integer LINE_W      = TAG_W + PDM_QOS_W + 1 + PDM_BANK_W + PDM_ROW_W + PDM_COL_W
                                 + PDM_LINE_MASK_W + LINE_DATA_W;

  localparam [1:0] BEAT_REQ = 2'd0;
  localparam [1:0] BEAT_LAST = 2'd3;

  // ===========================================================================
  // AW and W buffers
  // ===========================================================================
  wire               port_aw_push;
  wire               port_aw_pop;
  wire [   AW_W-1:0] port_aw_head;
  wire               port_aw_empty;
  wire               port_aw_full;
  wire [AW_ADDR_W:0] port_aw_count;
  wire               port_w_push;
  wire               port_w_pop;
  wire [    W_W-1:0] port_w_head;
  wire               port_w_empty;
  wire               port_w_full;
  wire [ W_ADDR_W:0] port_w_count;

  reg  [ BURSTS-1:0] port_bt_valid_q;
  reg  [  TAG_W-1:0] port_bt_head_q;
  reg  [  TAG_W-1:0] port_bt_tail_q;

  assign s_axi_awready = fsw_init_done && !port_aw_full && !port_bt_valid_q[port_bt_tail_q];
  assign port_aw_push  = s_axi_awvalid && s_axi_awready;
  assign s_axi_wready  = !port_w_full;
  assign port_w_push   = s_axi_wvalid && s_axi_wready;

  // A wrap over several lines that starts inside a line ends in that line
  wire        port_aw_reenter;
  // The window size is used only by the read path
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] port_aw_region;
  wire        port_aw_multi;
  /* verilator lint_on UNUSEDSIGNAL */

  pdm_port_wrap u_aw_wrap (
      .wrap_burst  (s_axi_awburst),
      .wrap_len    (s_axi_awlen),
      .wrap_size   (s_axi_awsize),
      .wrap_addr   (s_axi_awaddr[5:0]),
      .wrap_region (port_aw_region),
      .wrap_multi  (port_aw_multi),
      .wrap_reenter(port_aw_reenter)
  );

  pdm_fifo #(
      .WIDTH (AW_W),
      .DEPTH (AW_DEPTH),
      .ADDR_W(AW_ADDR_W)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(port_aw_push),
      .push_data({
        port_aw_reenter,
        port_bt_tail_q,
        s_axi_awqos,
        s_axi_awburst,
        s_axi_awsize,
        s_axi_awlen,
        s_axi_awaddr
      }),
      .pop(port_aw_pop),
      .pop_data(port_aw_head),
      .empty(port_aw_empty),
      .full(port_aw_full),
      .count(port_aw_count)
  );

  pdm_fifo #(
      .WIDTH (W_W),
      .DEPTH (W_DEPTH),
      .ADDR_W(W_ADDR_W)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (port_w_push),
      .push_data({s_axi_wstrb, s_axi_wdata}),
      .pop      (port_w_pop),
      .pop_data (port_w_head),
      .empty    (port_w_empty),
      .full     (port_w_full),
      .count    (port_w_count)
  );

  // Occupancy is not needed beyond the flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW_ADDR_W+W_ADDR_W+1:0] port_unused_count = {port_aw_count, port_w_count};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Line assembly
  // ===========================================================================
  reg                           port_asm_active_q;
  reg  [        PDM_ADDR_W-1:0] port_asm_addr_q;
  reg  [                   7:0] port_asm_left_q;
  reg  [                   7:0] port_asm_len_q;
  reg  [                   2:0] port_asm_size_q;
  reg  [                   1:0] port_asm_burst_q;
  reg  [         PDM_QOS_W-1:0] port_asm_qos_q;
  reg  [             TAG_W-1:0] port_asm_tag_q;
  reg  [       LINE_DATA_W-1:0] port_asm_data_q;
  reg  [   PDM_LINE_MASK_W-1:0] port_asm_mask_q;
  reg                           port_asm_reenter_q;
  reg                           port_asm_first_q;
  reg  [                   5:0] port_asm_start_q;
  reg  [       LINE_DATA_W-1:0] port_asm_stash_data_q;
  reg  [   PDM_LINE_MASK_W-1:0] port_asm_stash_mask_q;

  // Burst context: the open burst, or the AW at the head of the buffer
  wire [        PDM_ADDR_W-1:0] port_asm_addr;
  wire [                   7:0] port_asm_left;
  wire [                   7:0] port_asm_len;
  wire [                   2:0] port_asm_size;
  wire [                   1:0] port_asm_burst;
  wire [         PDM_QOS_W-1:0] port_asm_qos;
  wire [             TAG_W-1:0] port_asm_tag;
  wire                          port_asm_reenter;
  wire                          port_asm_first;
  wire                          port_asm_ctx;

  assign port_asm_ctx     = port_asm_active_q || !port_aw_empty;
  assign port_asm_addr    = port_asm_active_q ? port_asm_addr_q : port_aw_head[31:0];
  assign port_asm_len     = port_asm_active_q ? port_asm_len_q : port_aw_head[39:32];
  assign port_asm_left    = port_asm_active_q ? port_asm_left_q : port_aw_head[39:32];
  assign port_asm_size    = port_asm_active_q ? port_asm_size_q : port_aw_head[42:40];
  assign port_asm_burst   = port_asm_active_q ? port_asm_burst_q : port_aw_head[44:43];
  assign port_asm_qos     = port_asm_active_q ? port_asm_qos_q : port_aw_head[48:45];
  assign port_asm_tag     = port_asm_active_q ? port_asm_tag_q : port_aw_head[51:49];
  assign port_asm_reenter = port_asm_active_q ? port_asm_reenter_q : port_aw_head[52];
  assign port_asm_first   = !port_asm_active_q || port_asm_first_q;

  // Next beat and line end
  wire [11:0] port_asm_next_low;
  wire        port_asm_last;
  wire        port_asm_line_end;

  pdm_port_beat u_asm_beat (
      .beat_addr (port_asm_addr[11:0]),
      .beat_size (port_asm_size),
      .beat_burst(port_asm_burst),
      .beat_len  (port_asm_len),
      .beat_next (port_asm_next_low)
  );

  assign port_asm_last = (port_asm_left == 8'd0);
  assign port_asm_line_end = port_asm_last || (port_asm_burst == PDM_BURST_FIXED)
                           || (port_asm_next_low[11:6] != port_asm_addr[11:6]);

  // The first line of a burst that wraps back into it is parked at its line
  // end and resumed before the last beats, so the line is sent once with
  // the bytes of both parts. A resume is taken only after the first beat,
  // because the start line register still holds the previous burst's start
  // line during that beat.
  wire port_asm_park;
  wire port_asm_resume;

  assign port_asm_park = port_asm_line_end && port_asm_reenter && port_asm_first;
  assign port_asm_resume = port_asm_line_end && port_asm_reenter && !port_asm_first
                        && !port_asm_last && (port_asm_next_low[11:6] == port_asm_start_q);

  // Merge the beat into its 16-byte slot of the line
  wire [PDM_LINE_MASK_W-1:0] port_asm_beat_mask;
  wire [PDM_LINE_MASK_W-1:0] port_asm_mask;
  wire [PDM_LINE_MASK_W-1:0] port_asm_mask_next;
  reg  [    LINE_DATA_W-1:0] port_asm_data;
  wire [     PDM_DATA_W-1:0] port_w_data;
  wire [     PDM_STRB_W-1:0] port_w_strb;

  assign port_w_data        = port_w_head[PDM_DATA_W-1:0];
  assign port_w_strb        = port_w_head[W_W-1:PDM_DATA_W];
  assign port_asm_beat_mask = {48'd0, port_w_strb} << {port_asm_addr[5:4], 4'd0};
  assign port_asm_mask      = port_asm_mask_q | port_asm_beat_mask;

  integer byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < PDM_LINE_BYTES; byte_index = byte_index + 1) begin
      port_asm_data[byte_index*8+:8] = port_asm_beat_mask[byte_index]
                                     ? port_w_data[(byte_index%PDM_STRB_W)*8+:8]
                                     : port_asm_data_q[byte_index*8+:8];
    end
  end

  // Mask after the beat
  assign port_asm_mask_next = port_asm_resume ? port_asm_stash_mask_q
                            : port_asm_line_end ? {PDM_LINE_MASK_W{1'b0}} : port_asm_mask;

  // Line coordinates
  wire                  port_asm_chan;
  wire                  port_asm_rank;
  wire [PDM_BANK_W-1:0] port_asm_bank;
  wire [ PDM_ROW_W-1:0] port_asm_row;
  wire [ PDM_COL_W-1:0] port_asm_col;
  wire                  port_asm_decerr;

  pdm_port_decode u_asm_decode (
      .line_addr    (port_asm_addr[31:6]),
      .cfg_two_ranks(cfg_two_ranks),
      .cfg_row_bits (cfg_row_bits),
      .cfg_bank_xor (cfg_bank_xor),
      .cfg_ecc_on   (cfg_ecc_on),
      .line_chan    (port_asm_chan),
      .line_rank    (port_asm_rank),
      .line_bank    (port_asm_bank),
      .line_row     (port_asm_row),
      .line_col     (port_asm_col),
      .line_decerr  (port_asm_decerr)
  );

  // Beat acceptance
  wire [           1:0] port_line_full;
  wire                  port_asm_send;
  wire                  port_asm_error;
  wire                  port_asm_room;
  wire                  port_asm_go;
  reg                   port_wdec_valid_q;
  reg  [PDM_ADDR_W-1:0] port_wdec_addr_q;

  assign port_asm_error = port_asm_line_end && !port_asm_park && port_asm_decerr;
  assign port_asm_send  = port_asm_line_end && !port_asm_park && !port_asm_decerr
                       && (|port_asm_mask);
  assign port_asm_room  = port_asm_error ? (!port_wdec_valid_q || wr_decerr_taken)
                        : port_asm_send ? !port_line_full[port_asm_chan] : 1'b1;
  assign port_asm_go = port_asm_ctx && !port_w_empty && port_asm_room;
  assign port_w_pop = port_asm_go;
  assign port_aw_pop = port_asm_go && !port_asm_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_asm_active_q <= 1'b0;
      port_asm_addr_q   <= {PDM_ADDR_W{1'b0}};
      port_asm_left_q   <= 8'd0;
      port_asm_len_q    <= 8'd0;
      port_asm_size_q   <= 3'd0;
      port_asm_burst_q  <= 2'd0;
      port_asm_qos_q    <= {PDM_QOS_W{1'b0}};
      port_asm_tag_q    <= {TAG_W{1'b0}};
      port_asm_mask_q   <= {PDM_LINE_MASK_W{1'b0}};
    end else if (port_asm_go) begin
      port_asm_active_q <= !port_asm_last;
      port_asm_addr_q   <= {port_asm_addr[31:12], port_asm_next_low};
      port_asm_left_q   <= port_asm_left - 8'd1;
      port_asm_len_q    <= port_asm_len;
      port_asm_size_q   <= port_asm_size;
      port_asm_burst_q  <= port_asm_burst;
      port_asm_qos_q    <= port_asm_qos;
      port_asm_tag_q    <= port_asm_tag;
      port_asm_mask_q   <= port_asm_mask_next;
    end
  end

  // Parked first line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_asm_reenter_q    <= 1'b0;
      port_asm_first_q      <= 1'b0;
      port_asm_start_q      <= 6'd0;
      port_asm_stash_mask_q <= {PDM_LINE_MASK_W{1'b0}};
    end else if (port_asm_go) begin
      port_asm_reenter_q <= port_asm_reenter;
      port_asm_first_q   <= port_asm_first && !port_asm_line_end;
      if (!port_asm_active_q) begin
        port_asm_start_q <= port_asm_addr[11:6];
      end
      if (port_asm_park) begin
        port_asm_stash_mask_q <= port_asm_mask;
      end
    end
  end

  always @(posedge clk) begin
    if (port_asm_go) begin
      port_asm_data_q <= port_asm_resume ? port_asm_stash_data_q : port_asm_data;
    end
    if (port_asm_go && port_asm_park) begin
      port_asm_stash_data_q <= port_asm_data;
    end
  end

  // DECERR line report, held until the top takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_wdec_valid_q <= 1'b0;
      port_wdec_addr_q  <= {PDM_ADDR_W{1'b0}};
    end else if (port_asm_go && port_asm_error) begin
      port_wdec_valid_q <= 1'b1;
      port_wdec_addr_q  <= {port_asm_addr[31:6], 6'd0};
    end else if (wr_decerr_taken) begin
      port_wdec_valid_q <= 1'b0;
    end
  end

  assign wr_decerr_valid = port_wdec_valid_q;
  assign wr_decerr_addr  = port_wdec_addr_q;

  // ===========================================================================
  // Line send, one engine per channel
  // ===========================================================================
  wire [ LINE_W-1:0] port_line_push_data;
  wire [        1:0] port_line_done;
  wire [2*TAG_W-1:0] port_line_done_tag;

  assign port_line_push_data = {
    port_asm_tag,
    port_asm_qos,
    port_asm_rank,
    port_asm_bank,
    port_asm_row,
    port_asm_col,
    port_asm_mask,
    port_asm_data
  };

  genvar chan;
  generate
    for (chan = 0; chan < PDM_NUM_CHANNELS; chan = chan + 1) begin : g_send
      wire                       send_push;
      wire                       send_pop;
      wire [         LINE_W-1:0] send_head;
      wire                       send_empty;
      wire [      LINE_ADDR_W:0] send_count;
      wire [    LINE_DATA_W-1:0] send_head_data;
      wire [PDM_LINE_MASK_W-1:0] send_head_mask;
      wire                       send_grant;
      wire                       send_load;
      reg                        send_req_q;
      reg  [     PDM_BEAT_W-1:0] send_beat_q;
      reg  [          TAG_W-1:0] send_tag_q;
      reg                        send_partial_q;
      reg                        send_rank_q;
      reg  [     PDM_BANK_W-1:0] send_bank_q;
      reg  [      PDM_ROW_W-1:0] send_row_q;
      reg  [      PDM_COL_W-1:0] send_col_q;
      reg  [      PDM_QOS_W-1:0] send_qos_q;
      reg  [     PDM_DATA_W-1:0] send_data_q;
      reg  [     PDM_STRB_W-1:0] send_strb_q;
      reg  [     PDM_BEAT_W-1:0] send_next_beat;

      assign send_push = port_asm_go && port_asm_send && (port_asm_chan == chan);

      pdm_fifo #(
          .WIDTH (LINE_W),
          .DEPTH (LINE_DEPTH),
          .ADDR_W(LINE_ADDR_W)
      ) u_line_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (send_push),
          .push_data(port_line_push_data),
          .pop      (send_pop),
          .pop_data (send_head),
          .empty    (send_empty),
          .full     (port_line_full[chan]),
          .count    (send_count)
      );

      /* verilator lint_off UNUSEDSIGNAL */
      wire [LINE_ADDR_W:0] send_unused_count = send_count;
      /* verilator lint_on UNUSEDSIGNAL */

      assign send_head_data = send_head[LINE_DATA_W-1:0];
      assign send_head_mask = send_head[LINE_DATA_W+:PDM_LINE_MASK_W];

      // The line leaves the buffer as beat 3 is loaded, so the next request
      // is ready in the cycle after beat 3.
      assign send_grant = send_req_q && wr_ready[chan];
      assign send_load  = !send_empty && ((!send_req_q && (send_beat_q == BEAT_REQ))
                                        || (send_beat_q == BEAT_LAST));
      assign send_pop = (send_beat_q == 2'd2);

      always @(*) begin
        if (send_grant) begin
          send_next_beat = 2'd1;
        end else if (send_load) begin
          send_next_beat = BEAT_REQ;
        end else begin
          send_next_beat = send_beat_q + 2'd1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          send_req_q     <= 1'b0;
          send_beat_q    <= BEAT_REQ;
          send_tag_q     <= {TAG_W{1'b0}};
          send_partial_q <= 1'b0;
          send_rank_q    <= 1'b0;
          send_bank_q    <= {PDM_BANK_W{1'b0}};
          send_row_q     <= {PDM_ROW_W{1'b0}};
          send_col_q     <= {PDM_COL_W{1'b0}};
          send_qos_q     <= {PDM_QOS_W{1'b0}};
          send_strb_q    <= {PDM_STRB_W{1'b0}};
        end else if (send_grant) begin
          send_req_q  <= 1'b0;
          send_beat_q <= 2'd1;
          send_strb_q <= send_head_mask[PDM_STRB_W+:PDM_STRB_W];
        end else if (send_load) begin
          send_req_q     <= 1'b1;
          send_beat_q    <= BEAT_REQ;
          send_tag_q     <= send_head[LINE_W-1-:TAG_W];
          send_qos_q     <= send_head[LINE_W-1-TAG_W-:PDM_QOS_W];
          send_rank_q    <= send_head[LINE_W-1-TAG_W-PDM_QOS_W];
          send_bank_q    <= send_head[LINE_W-2-TAG_W-PDM_QOS_W-:PDM_BANK_W];
          send_row_q     <= send_head[LINE_DATA_W+PDM_LINE_MASK_W+PDM_COL_W+:PDM_ROW_W];
          send_col_q     <= send_head[LINE_DATA_W+PDM_LINE_MASK_W+:PDM_COL_W];
          send_partial_q <= !(&send_head_mask);
          send_strb_q    <= send_head_mask[PDM_STRB_W-1:0];
        end else if (send_beat_q != BEAT_REQ) begin
          send_beat_q <= send_beat_q + 2'd1;
          send_strb_q <= send_head_mask[send_next_beat*PDM_STRB_W+:PDM_STRB_W];
        end
      end

      // Beat data follows the same steps without reset
      always @(posedge clk) begin
        if (send_grant || send_load || (send_beat_q != BEAT_REQ)) begin
          send_data_q <= send_head_data[send_next_beat*PDM_DATA_W+:PDM_DATA_W];
        end
      end

      assign port_line_done[chan]                  = (send_beat_q == BEAT_LAST);
      assign port_line_done_tag[chan*TAG_W+:TAG_W] = send_tag_q;

      assign wr_valid[chan]                        = send_req_q;
      assign wr_partial[chan]                      = send_partial_q;
      assign wr_rank[chan]                         = send_rank_q;
      assign wr_bank[chan*PDM_BANK_W+:PDM_BANK_W]  = send_bank_q;
      assign wr_row[chan*PDM_ROW_W+:PDM_ROW_W]     = send_row_q;
      assign wr_col[chan*PDM_COL_W+:PDM_COL_W]     = send_col_q;
      assign wr_qos[chan*PDM_QOS_W+:PDM_QOS_W]     = send_qos_q;
      assign wr_data[chan*PDM_DATA_W+:PDM_DATA_W]  = send_data_q;
      assign wr_strb[chan*PDM_STRB_W+:PDM_STRB_W]  = send_strb_q;
    end
  endgenerate

  // ===========================================================================
  // Burst table and B order
  // ===========================================================================
  reg  [AXI_ID_WIDTH-1:0] port_bt_id_q     [0:BURSTS-1];
  reg  [      PEND_W-1:0] port_bt_pend_q   [0:BURSTS-1];
  reg  [      BURSTS-1:0] port_bt_split_q;
  reg  [      BURSTS-1:0] port_bt_decerr_q;
  reg                     port_b_valid_q;
  reg  [AXI_ID_WIDTH-1:0] port_b_id_q;
  reg  [             1:0] port_b_resp_q;
  wire                    port_b_load;

  assign port_b_load = port_bt_valid_q[port_bt_head_q] && port_bt_split_q[port_bt_head_q]
                    && (port_bt_pend_q[port_bt_head_q] == {PEND_W{1'b0}})
                    && (!port_b_valid_q || s_axi_bready);

  integer burst;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_bt_valid_q  <= {BURSTS{1'b0}};
      port_bt_split_q  <= {BURSTS{1'b0}};
      port_bt_decerr_q <= {BURSTS{1'b0}};
      port_bt_head_q   <= {TAG_W{1'b0}};
      port_bt_tail_q   <= {TAG_W{1'b0}};
      for (burst = 0; burst < BURSTS; burst = burst + 1) begin
        port_bt_id_q[burst]   <= {AXI_ID_WIDTH{1'b0}};
        port_bt_pend_q[burst] <= {PEND_W{1'b0}};
      end
    end else begin
      for (burst = 0; burst < BURSTS; burst = burst + 1) begin
        port_bt_pend_q[burst] <= port_bt_pend_q[burst]
            + {{(PEND_W - 1) {1'b0}}, (port_asm_go && port_asm_send && (port_asm_tag == burst[TAG_W-1:0]))}
            - {{(PEND_W - 1) {1'b0}}, (port_line_done[0] && (port_line_done_tag[0+:TAG_W] == burst[TAG_W-1:0]))}
            - {{(PEND_W - 1) {1'b0}}, (port_line_done[1] && (port_line_done_tag[TAG_W+:TAG_W] == burst[TAG_W-1:0]))};
      end

      if (port_asm_go && port_asm_last) begin
        port_bt_split_q[port_asm_tag] <= 1'b1;
      end

      if (port_asm_go && port_asm_error) begin
        port_bt_decerr_q[port_asm_tag] <= 1'b1;
      end

      if (port_aw_push) begin
        port_bt_valid_q[port_bt_tail_q]  <= 1'b1;
        port_bt_split_q[port_bt_tail_q]  <= 1'b0;
        port_bt_decerr_q[port_bt_tail_q] <= 1'b0;
        port_bt_id_q[port_bt_tail_q]     <= s_axi_awid;
        port_bt_tail_q                   <= port_bt_tail_q + 1'b1;
      end

      if (port_b_load) begin
        port_bt_valid_q[port_bt_head_q] <= 1'b0;
        port_bt_head_q                  <= port_bt_head_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_b_valid_q <= 1'b0;
      port_b_id_q    <= {AXI_ID_WIDTH{1'b0}};
      port_b_resp_q  <= PDM_RESP_OKAY;
    end else if (port_b_load) begin
      port_b_valid_q <= 1'b1;
      port_b_id_q    <= port_bt_id_q[port_bt_head_q];
      port_b_resp_q  <= port_bt_decerr_q[port_bt_head_q] ? PDM_RESP_DECERR : PDM_RESP_OKAY;
    end else if (s_axi_bready) begin
      port_b_valid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid = port_b_valid_q;
  assign s_axi_bid    = port_b_id_q;
  assign s_axi_bresp  = port_b_resp_q;
  assign wr_idle      = !(|port_bt_valid_q) && !port_b_valid_q;

endmodule
