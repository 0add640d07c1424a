// =============================================================================
// pdm_fifo.v : first-word fall-through flop FIFO
// =============================================================================

module pdm_fifo #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] pop_data,
    output wire             empty,
    output wire             full,
    output wire [ ADDR_W:0] count
);

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_INDEX = LAST_ENTRY[ADDR_W-1:0];
  localparam [ADDR_W:0] FULL_COUNT = DEPTH[ADDR_W:0];

  reg  [ADDR_W-1:0] fifo_wr_ptr_q;
  reg  [ADDR_W-1:0] fifo_rd_ptr_q;
  reg  [  ADDR_W:0] fifo_count_q;
  wire              fifo_push;
  wire              fifo_pop;

  // Guard both strobes so an illegal push or pop leaves the state consistent
  // for the checker to report it.
  assign fifo_push = push && (fifo_count_q != FULL_COUNT);
  assign fifo_pop  = pop && (fifo_count_q != {(ADDR_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= {ADDR_W{1'b0}};
    end else if (fifo_push) begin
      fifo_wr_ptr_q <= (fifo_wr_ptr_q == LAST_INDEX) ? {ADDR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_ptr_q <= {ADDR_W{1'b0}};
    end else if (fifo_pop) begin
      fifo_rd_ptr_q <= (fifo_rd_ptr_q == LAST_INDEX) ? {ADDR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= {(ADDR_W + 1) {1'b0}};
    end else if (fifo_push && !fifo_pop) begin
      fifo_count_q <= fifo_count_q + 1'b1;
    end else if (fifo_pop && !fifo_push) begin
      fifo_count_q <= fifo_count_q - 1'b1;
    end
  end

  assign empty = (fifo_count_q == {(ADDR_W + 1) {1'b0}});
  assign full  = (fifo_count_q == FULL_COUNT);
  assign count = fifo_count_q;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Entries are separate registers rather than an array, so synthesis never
  // infers a memory for a FIFO.
  wire [WIDTH*DEPTH-1:0] fifo_store;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [ADDR_W-1:0] ENTRY_INDEX = entry;
      reg [WIDTH-1:0] fifo_entry_q;

      always @(posedge clk) begin
        if (fifo_push && (fifo_wr_ptr_q == ENTRY_INDEX)) begin
          fifo_entry_q <= push_data;
        end
      end

      assign fifo_store[entry*WIDTH+:WIDTH] = fifo_entry_q;
    end
  endgenerate

  assign pop_data = fifo_store[fifo_rd_ptr_q*WIDTH+:WIDTH];

endmodule
