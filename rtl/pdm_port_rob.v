// =============================================================================
// pdm_port_rob.v : read reorder buffer, slot state and R output
// =============================================================================

module pdm_port_rob #(
    parameter integer AXI_ID_WIDTH = 6,
    parameter integer PORT_INDEX   = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    rob_take,
    input  wire [             4:0] rob_take_link,
    input  wire                    rob_take_decerr,
    input  wire                    rob_link_write,
    input  wire [             4:0] rob_link_addr,
    output wire [            31:0] rob_free,
    output wire [            31:0] rob_ready,
    input  wire [             4:0] rob_line,
    input  wire [             1:0] rob_beat,
    output wire                    rob_beat_ready,
    output wire [             4:0] rob_line_next,
    output wire                    rob_credit,
    input  wire                    rob_read,
    input  wire                    rob_consume,
    input  wire [AXI_ID_WIDTH-1:0] rob_read_id,
    input  wire                    rob_read_last,
    input  wire [             1:0] ret_valid,
    input  wire [             3:0] ret_port,
    input  wire [             7:0] ret_slot,
    input  wire [             3:0] ret_beat,
    input  wire [           255:0] ret_data,
    input  wire [             1:0] ret_err,
    output wire [AXI_ID_WIDTH-1:0] s_axi_rid,
    output wire [           127:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,
    output wire                    rob_idle
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;
  localparam integer LINK_W = 1 + PDM_SLOT_W;
  localparam integer ALL_SLOTS = PDM_NUM_CHANNELS * PDM_ROB_SLOTS;
  localparam integer ROB_DEPTH = PDM_ROB_SLOTS * PDM_BEATS;
  localparam integer ROB_ADDR_W = PDM_SLOT_W + PDM_BEAT_W;
  localparam integer OUT_W = AXI_ID_WIDTH + 2 + 1 + PDM_DATA_W;

  localparam [PDM_PORT_W-1:0] OWN_PORT = PORT_INDEX[PDM_PORT_W-1:0];
  localparam [ALL_SLOTS-1:0] SLOT_ONE = {{(ALL_SLOTS - 1) {1'b0}}, 1'b1};

  reg  [          ALL_SLOTS-1:0] port_slot_free_q;
  reg  [          ALL_SLOTS-1:0] port_slot_decerr_q;
  reg  [             LINK_W-1:0] port_slot_link_q   [0:ALL_SLOTS-1];
  reg  [ALL_SLOTS*PDM_BEATS-1:0] port_rob_arrived_q;
  reg  [          ALL_SLOTS-1:0] port_slot_err_q;
  wire [          ALL_SLOTS-1:0] port_slot_filled;
  wire                           rob_line_decerr;

  // ===========================================================================
  // Current line of the R engine
  // ===========================================================================
  wire [           OUT_ADDR_W:0] port_out_count;
  reg                            port_pipe_valid_q;

  // The channel can flag an uncorrectable error on any beat, and every beat
  // of that line must answer SLVERR, so R waits until all four have arrived.
  assign rob_free = port_slot_free_q;
  assign rob_line_decerr = port_slot_decerr_q[rob_line];
  assign rob_beat_ready = rob_line_decerr || port_slot_filled[rob_line];
  assign rob_line_next = port_slot_link_q[rob_line];

  // The output queue has room for every beat read so far
  assign rob_credit = ({1'b0, port_out_count} + {{OUT_ADDR_W{1'b0}}, port_pipe_valid_q})
                    < OUT_DEPTH[OUT_ADDR_W+1:0];

  // ===========================================================================
  // Slot state
  // ===========================================================================
  wire [   ALL_SLOTS-1:0] port_slot_take;
  wire [   ALL_SLOTS-1:0] port_slot_spend;
  wire [   ALL_SLOTS-1:0] port_slot_give;
  reg  [   ALL_SLOTS-1:0] port_slot_spent_q;
  reg  [ALL_SLOTS*PDM_BEATS-1:0] port_rob_fill;
  reg  [   ALL_SLOTS-1:0] port_slot_fill_err;
  wire [ALL_SLOTS*PDM_BEATS-1:0] port_rob_clear;
  wire [PDM_NUM_CHANNELS-1:0] port_ret_own;
  integer fill_chan;
  integer link;
  genvar slot;
  genvar chan;

  assign port_slot_take  = rob_take ? (SLOT_ONE << rob_take_link) : {ALL_SLOTS{1'b0}};
  assign port_slot_spend = rob_consume ? (SLOT_ONE << rob_line) : {ALL_SLOTS{1'b0}};

  // R reads a line only once all its beats are back, so a spent slot is
  // released in the next cycle.
  assign port_slot_give  = port_slot_spent_q;
  assign rob_ready       = port_slot_decerr_q | port_slot_filled;

  generate
    for (slot = 0; slot < ALL_SLOTS; slot = slot + 1) begin : g_clear
      assign port_rob_clear[slot*PDM_BEATS+:PDM_BEATS] = {PDM_BEATS{port_slot_give[slot]}};
      assign port_slot_filled[slot] = &port_rob_arrived_q[slot*PDM_BEATS+:PDM_BEATS];
    end
    for (chan = 0; chan < PDM_NUM_CHANNELS; chan = chan + 1) begin : g_own
      assign port_ret_own[chan] = ret_valid[chan]
                               && (ret_port[chan*PDM_PORT_W+:PDM_PORT_W] == OWN_PORT);
    end
  endgenerate

  always @(*) begin
    port_rob_fill      = {(ALL_SLOTS * PDM_BEATS) {1'b0}};
    port_slot_fill_err = {ALL_SLOTS{1'b0}};
    for (fill_chan = 0; fill_chan < PDM_NUM_CHANNELS; fill_chan = fill_chan + 1) begin
      if (port_ret_own[fill_chan]) begin
        port_rob_fill[{
          fill_chan[0],
          ret_slot[fill_chan*PDM_SLOT_W+:PDM_SLOT_W],
          ret_beat[fill_chan*PDM_BEAT_W+:PDM_BEAT_W]
        }] = 1'b1;
        port_slot_fill_err[{
          fill_chan[0], ret_slot[fill_chan*PDM_SLOT_W+:PDM_SLOT_W]
        }] = ret_err[fill_chan];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_slot_free_q   <= {ALL_SLOTS{1'b1}};
      port_slot_spent_q  <= {ALL_SLOTS{1'b0}};
      port_slot_decerr_q <= {ALL_SLOTS{1'b0}};
      port_rob_arrived_q <= {(ALL_SLOTS * PDM_BEATS) {1'b0}};
      port_slot_err_q    <= {ALL_SLOTS{1'b0}};
      for (link = 0; link < ALL_SLOTS; link = link + 1) begin
        port_slot_link_q[link] <= {LINK_W{1'b0}};
      end
    end else begin
      port_slot_free_q   <= (port_slot_free_q & ~port_slot_take) | port_slot_give;
      port_slot_spent_q  <= (port_slot_spent_q & ~port_slot_give) | port_slot_spend;
      port_rob_arrived_q <= (port_rob_arrived_q & ~port_rob_clear) | port_rob_fill;
      port_slot_err_q    <= (port_slot_err_q & ~port_slot_give) | port_slot_fill_err;
      if (rob_take) begin
        port_slot_decerr_q[rob_take_link] <= rob_take_decerr;
      end

      if (rob_link_write) begin
        port_slot_link_q[rob_link_addr] <= rob_take_link;
      end
    end
  end

  // ===========================================================================
  // Reorder buffer banks
  // ===========================================================================
  reg                                    port_pipe_chan_q;
  reg                                    port_pipe_zero_q;
  reg  [               AXI_ID_WIDTH-1:0] port_pipe_id_q;
  reg  [                            1:0] port_pipe_resp_q;
  reg                                    port_pipe_last_q;
  wire [PDM_DATA_W*PDM_NUM_CHANNELS-1:0] port_rob_rd_data;

  generate
    for (chan = 0; chan < PDM_NUM_CHANNELS; chan = chan + 1) begin : g_rob
      wire rob_rd_en;

      assign rob_rd_en = rob_read && !rob_line_decerr && (rob_line[PDM_SLOT_W] == chan);

      pdm_ram_1r1w #(
          .WIDTH (PDM_DATA_W),
          .DEPTH (ROB_DEPTH),
          .ADDR_W(ROB_ADDR_W)
      ) u_rob_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (port_ret_own[chan]),
          .wr_addr({ret_slot[chan*PDM_SLOT_W+:PDM_SLOT_W], ret_beat[chan*PDM_BEAT_W+:PDM_BEAT_W]}),
          .wr_data(ret_data[chan*PDM_DATA_W+:PDM_DATA_W]),
          .rd_en  (rob_rd_en),
          .rd_addr({rob_line[PDM_SLOT_W-1:0], rob_beat}),
          .rd_data(port_rob_rd_data[chan*PDM_DATA_W+:PDM_DATA_W])
      );
    end
  endgenerate

  // ===========================================================================
  // R output
  // ===========================================================================
  wire [PDM_DATA_W-1:0] port_pipe_data;
  wire [     OUT_W-1:0] port_out_head;
  wire                  port_out_empty;
  wire                  port_out_full;
  wire                  port_out_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_pipe_valid_q <= 1'b0;
      port_pipe_chan_q  <= 1'b0;
      port_pipe_zero_q  <= 1'b0;
      port_pipe_id_q    <= {AXI_ID_WIDTH{1'b0}};
      port_pipe_resp_q  <= PDM_RESP_OKAY;
      port_pipe_last_q  <= 1'b0;
    end else begin
      port_pipe_valid_q <= rob_read;
      if (rob_read) begin
        port_pipe_chan_q <= rob_line[PDM_SLOT_W];
        port_pipe_zero_q <= rob_line_decerr;
        port_pipe_id_q <= rob_read_id;
        port_pipe_last_q <= rob_read_last;
        port_pipe_resp_q <= rob_line_decerr ? PDM_RESP_DECERR
                          : port_slot_err_q[rob_line] ? PDM_RESP_SLVERR : PDM_RESP_OKAY;
      end
    end
  end

  assign port_pipe_data = port_pipe_zero_q ? {PDM_DATA_W{1'b0}}
                        : port_rob_rd_data[port_pipe_chan_q*PDM_DATA_W+:PDM_DATA_W];
  assign port_out_pop = !port_out_empty && s_axi_rready;

  pdm_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (port_pipe_valid_q),
      .push_data({port_pipe_id_q, port_pipe_resp_q, port_pipe_last_q, port_pipe_data}),
      .pop      (port_out_pop),
      .pop_data (port_out_head),
      .empty    (port_out_empty),
      .full     (port_out_full),
      .count    (port_out_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire port_unused_full = port_out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_axi_rvalid = !port_out_empty;
  assign s_axi_rdata = port_out_head[PDM_DATA_W-1:0];
  assign s_axi_rlast = port_out_head[PDM_DATA_W];
  assign s_axi_rresp = port_out_head[PDM_DATA_W+1+:2];
  assign s_axi_rid = port_out_head[OUT_W-1-:AXI_ID_WIDTH];
  assign rob_idle = !port_pipe_valid_q && port_out_empty;

endmodule
