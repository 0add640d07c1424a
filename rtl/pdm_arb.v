// =============================================================================
// pdm_arb.v : QoS line arbiter of one channel
// =============================================================================

module pdm_arb (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 15:0] cfg_port_qos,
    input  wire [ 15:0] cfg_arb_age,
    input  wire [  3:0] port_rd_valid,
    input  wire [  3:0] port_rd_rank,
    input  wire [ 11:0] port_rd_bank,
    input  wire [ 63:0] port_rd_row,
    input  wire [ 19:0] port_rd_col,
    input  wire [ 15:0] port_rd_qos,
    input  wire [ 15:0] port_rd_slot,
    output wire [  3:0] arb_rd_ready,
    input  wire [  3:0] port_wr_valid,
    input  wire [  3:0] port_wr_partial,
    input  wire [  3:0] port_wr_rank,
    input  wire [ 11:0] port_wr_bank,
    input  wire [ 63:0] port_wr_row,
    input  wire [ 19:0] port_wr_col,
    input  wire [ 15:0] port_wr_qos,
    input  wire [511:0] port_wr_data,
    input  wire [ 63:0] port_wr_strb,
    output wire [  3:0] arb_wr_ready,
    input  wire         sched_ready_rd,
    input  wire         sched_ready_wr,
    input  wire         sched_ready_rmw,
    input  wire         scrub_req_valid,
    input  wire         scrub_req_rank,
    input  wire [  2:0] scrub_req_bank,
    input  wire [ 15:0] scrub_req_row,
    input  wire [  4:0] scrub_req_col,
    input  wire         sched_ready_scrub,
    output wire         arb_scrub_ready,
    output reg          arb_scrub_aged,
    output reg          arb_req_valid,
    output reg  [  2:0] arb_req_kind,
    output reg  [  1:0] arb_req_port,
    output reg  [  3:0] arb_req_slot,
    output reg  [  3:0] arb_req_qos,
    output reg          arb_req_rank,
    output reg  [  2:0] arb_req_bank,
    output reg  [ 15:0] arb_req_row,
    output reg  [  4:0] arb_req_col,
    output reg          arb_beat_valid,
    output reg  [  1:0] arb_beat_index,
    output reg  [127:0] arb_beat_data,
    output reg  [ 15:0] arb_beat_strb
);

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  // Source s < 4 is the read request of port s, source 4 + p the write of p.
  localparam integer NUM_SRC = 2 * PDM_NUM_PORTS;
  localparam integer LEVEL_W = PDM_QOS_W;
  localparam integer NUM_LEVELS = 1 << LEVEL_W;
  localparam [LEVEL_W-1:0] LEVEL_MAX = {LEVEL_W{1'b1}};

  wire [NUM_SRC-1:0] arb_src_valid;
  reg [NUM_SRC-1:0] arb_src_elig;
  reg [LEVEL_W*NUM_SRC-1:0] arb_src_qos;
  reg [LEVEL_W*NUM_SRC-1:0] arb_src_level;

  reg [PDM_AGE_W*NUM_SRC-1:0] arb_age_count_q;
  reg [LEVEL_W*NUM_SRC-1:0] arb_age_boost_q;

  reg arb_wr_busy_q;
  reg [PDM_BEAT_W-1:0] arb_wr_beat_q;
  reg [PDM_PORT_W-1:0] arb_wr_port_q;

  assign arb_src_valid = {port_wr_valid, port_rd_valid};

  // ---------------------------------------------------------------------------
  // Scrub source
  // ---------------------------------------------------------------------------
  // The scrub sits below every host line. Once it has waited ARB_AGE cycles it
  // holds the host lines off in the next cycle where it can be granted. The
  // aged flag also goes to the scheduler, which then holds the host credits
  // low until the scrub credit shows.
  reg [PDM_AGE_W-1:0] arb_scrub_wait_q;
  reg [PDM_AGE_W-1:0] arb_scrub_wait_d;

  wire arb_scrub_elig = scrub_req_valid && sched_ready_scrub && !arb_wr_busy_q;
  wire arb_scrub_first = arb_scrub_elig && arb_scrub_aged;

  // ---------------------------------------------------------------------------
  // Eligibility and level
  // ---------------------------------------------------------------------------
  integer src;
  reg [LEVEL_W-1:0] arb_line_qos;
  reg [LEVEL_W-1:0] arb_min_qos;
  reg [LEVEL_W:0] arb_level_sum;

  always @(*) begin
    arb_src_elig  = {NUM_SRC{1'b0}};
    arb_src_qos   = {(LEVEL_W * NUM_SRC) {1'b0}};
    arb_src_level = {(LEVEL_W * NUM_SRC) {1'b0}};
    for (src = 0; src < NUM_SRC; src = src + 1) begin
      if (src < PDM_NUM_PORTS) begin
        arb_line_qos = port_rd_qos[src*PDM_QOS_W+:PDM_QOS_W];
        arb_min_qos = cfg_port_qos[src*PDM_QOS_W+:PDM_QOS_W];
        arb_src_elig[src] = port_rd_valid[src] && sched_ready_rd && !arb_scrub_first;
      end else begin
        arb_line_qos = port_wr_qos[(src-PDM_NUM_PORTS)*PDM_QOS_W+:PDM_QOS_W];
        arb_min_qos = cfg_port_qos[(src-PDM_NUM_PORTS)*PDM_QOS_W+:PDM_QOS_W];
        arb_src_elig[src] = port_wr_valid[src-PDM_NUM_PORTS] && !arb_wr_busy_q &&
            !arb_scrub_first &&
            (port_wr_partial[src-PDM_NUM_PORTS] ? sched_ready_rmw : sched_ready_wr);
      end
      if (arb_min_qos > arb_line_qos) begin
        arb_line_qos = arb_min_qos;
      end
      arb_src_qos[src*LEVEL_W+:LEVEL_W] = arb_line_qos;
      arb_level_sum = {1'b0, arb_line_qos} + {1'b0, arb_age_boost_q[src*LEVEL_W+:LEVEL_W]};
      arb_src_level[src*LEVEL_W+:LEVEL_W] = arb_level_sum[LEVEL_W] ? LEVEL_MAX :
          arb_level_sum[LEVEL_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Top level
  // ---------------------------------------------------------------------------
  // A source is a candidate when no eligible source sits at a higher level.
  integer level;
  integer cand_src;
  reg [NUM_LEVELS-1:0] arb_level_any;
  reg [NUM_LEVELS-1:0] arb_level_higher;
  reg [NUM_SRC-1:0] arb_src_cand;

  always @(*) begin
    arb_level_any = {NUM_LEVELS{1'b0}};
    for (cand_src = 0; cand_src < NUM_SRC; cand_src = cand_src + 1) begin
      for (level = 0; level < NUM_LEVELS; level = level + 1) begin
        if (arb_src_elig[cand_src] && (arb_src_level[cand_src*LEVEL_W+:LEVEL_W] == level[LEVEL_W-1:0])) begin
          arb_level_any[level] = 1'b1;
        end
      end
    end

    arb_level_higher[NUM_LEVELS-1] = 1'b0;
    for (level = NUM_LEVELS - 2; level >= 0; level = level - 1) begin
      arb_level_higher[level] = arb_level_higher[level+1] || arb_level_any[level+1];
    end

    for (cand_src = 0; cand_src < NUM_SRC; cand_src = cand_src + 1) begin
      arb_src_cand[cand_src] = arb_src_elig[cand_src] &&
          !arb_level_higher[arb_src_level[cand_src*LEVEL_W+:LEVEL_W]];
    end
  end

  // ---------------------------------------------------------------------------
  // Round-robin inside the level
  // ---------------------------------------------------------------------------
  // Reads and writes keep their own pointers, because reads granted during a
  // write's beat window would otherwise pull a shared pointer back to the
  // lowest write source every time and starve the others. A tie between the
  // classes goes to the class not granted last.
  reg  [PDM_NUM_PORTS-1:0] arb_rd_mask_q;
  reg  [PDM_NUM_PORTS-1:0] arb_wr_mask_q;
  reg                      arb_last_write_q;

  wire [PDM_NUM_PORTS-1:0] arb_rd_cand = arb_src_cand[PDM_NUM_PORTS-1:0];
  wire [PDM_NUM_PORTS-1:0] arb_wr_cand = arb_src_cand[NUM_SRC-1:PDM_NUM_PORTS];
  wire [PDM_NUM_PORTS-1:0] arb_rd_upper = arb_rd_cand & arb_rd_mask_q;
  wire [PDM_NUM_PORTS-1:0] arb_wr_upper = arb_wr_cand & arb_wr_mask_q;
  wire [PDM_NUM_PORTS-1:0] arb_rd_pool = (|arb_rd_upper) ? arb_rd_upper : arb_rd_cand;
  wire [PDM_NUM_PORTS-1:0] arb_wr_pool = (|arb_wr_upper) ? arb_wr_upper : arb_wr_cand;
  wire [PDM_NUM_PORTS-1:0] arb_rd_pick = arb_rd_pool & ~(arb_rd_pool - 1'b1);
  wire [PDM_NUM_PORTS-1:0] arb_wr_pick = arb_wr_pool & ~(arb_wr_pool - 1'b1);

  wire                     arb_rd_any = |arb_rd_cand;
  wire                     arb_wr_any = |arb_wr_cand;
  wire                     arb_take_wr = arb_wr_any && (!arb_rd_any || !arb_last_write_q);
  wire                     arb_take_rd = arb_rd_any && !arb_take_wr;

  wire [PDM_NUM_PORTS-1:0] arb_rd_grant = arb_take_rd ? arb_rd_pick : {PDM_NUM_PORTS{1'b0}};
  wire [PDM_NUM_PORTS-1:0] arb_wr_grant = arb_take_wr ? arb_wr_pick : {PDM_NUM_PORTS{1'b0}};
  wire [      NUM_SRC-1:0] arb_src_grant = {arb_wr_grant, arb_rd_grant};

  wire                     arb_take_scrub = arb_scrub_elig && !arb_take_rd && !arb_take_wr;

  assign arb_rd_ready    = arb_rd_grant;
  assign arb_wr_ready    = arb_wr_grant;
  assign arb_scrub_ready = arb_take_scrub;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_rd_mask_q    <= {PDM_NUM_PORTS{1'b0}};
      arb_wr_mask_q    <= {PDM_NUM_PORTS{1'b0}};
      arb_last_write_q <= 1'b0;
    end else begin
      if (arb_take_rd) begin
        arb_rd_mask_q    <= ~(arb_rd_pick | (arb_rd_pick - 1'b1));
        arb_last_write_q <= 1'b0;
      end
      if (arb_take_wr) begin
        arb_wr_mask_q    <= ~(arb_wr_pick | (arb_wr_pick - 1'b1));
        arb_last_write_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Aging
  // ---------------------------------------------------------------------------
  // A period of zero ages like a period of one.
  genvar age_src;
  generate
    for (age_src = 0; age_src < NUM_SRC; age_src = age_src + 1) begin : g_age
      wire [PDM_AGE_W-1:0] age_count = arb_age_count_q[age_src*PDM_AGE_W+:PDM_AGE_W];
      wire [LEVEL_W-1:0] age_boost = arb_age_boost_q[age_src*LEVEL_W+:LEVEL_W];
      wire [PDM_AGE_W-1:0] age_count_inc = age_count + 1'b1;
      wire age_period_hit = (age_count_inc >= cfg_arb_age);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arb_age_count_q[age_src*PDM_AGE_W+:PDM_AGE_W] <= {PDM_AGE_W{1'b0}};
          arb_age_boost_q[age_src*LEVEL_W+:LEVEL_W]     <= {LEVEL_W{1'b0}};
        end else if (!arb_src_valid[age_src] || arb_src_grant[age_src]) begin
          arb_age_count_q[age_src*PDM_AGE_W+:PDM_AGE_W] <= {PDM_AGE_W{1'b0}};
          arb_age_boost_q[age_src*LEVEL_W+:LEVEL_W]     <= {LEVEL_W{1'b0}};
        end else if (age_period_hit) begin
          arb_age_count_q[age_src*PDM_AGE_W+:PDM_AGE_W] <= {PDM_AGE_W{1'b0}};
          if (age_boost != LEVEL_MAX) begin
            arb_age_boost_q[age_src*LEVEL_W+:LEVEL_W] <= age_boost + 1'b1;
          end
        end else begin
          arb_age_count_q[age_src*PDM_AGE_W+:PDM_AGE_W] <= age_count_inc;
        end
      end
    end
  endgenerate

  always @(*) begin
    arb_scrub_wait_d = arb_scrub_wait_q;
    if (!scrub_req_valid || arb_take_scrub) begin
      arb_scrub_wait_d = {PDM_AGE_W{1'b0}};
    end else if (arb_scrub_wait_q != {PDM_AGE_W{1'b1}}) begin
      arb_scrub_wait_d = arb_scrub_wait_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_scrub_wait_q <= {PDM_AGE_W{1'b0}};
      arb_scrub_aged   <= 1'b0;
    end else begin
      arb_scrub_wait_q <= arb_scrub_wait_d;
      arb_scrub_aged   <= (arb_scrub_wait_d >= cfg_arb_age) &&
          (arb_scrub_wait_d != {PDM_AGE_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Granted line
  // ---------------------------------------------------------------------------
  integer                  port;
  reg                      arb_line_rank;
  reg     [PDM_BANK_W-1:0] arb_line_bank;
  reg     [ PDM_ROW_W-1:0] arb_line_row;
  reg     [ PDM_COL_W-1:0] arb_line_col;
  reg     [PDM_SLOT_W-1:0] arb_line_slot;
  reg     [ PDM_QOS_W-1:0] arb_line_eff_qos;
  reg     [PDM_PORT_W-1:0] arb_line_port;
  reg                      arb_line_partial;

  always @(*) begin
    arb_line_rank    = 1'b0;
    arb_line_bank    = {PDM_BANK_W{1'b0}};
    arb_line_row     = {PDM_ROW_W{1'b0}};
    arb_line_col     = {PDM_COL_W{1'b0}};
    arb_line_slot    = {PDM_SLOT_W{1'b0}};
    arb_line_eff_qos = {PDM_QOS_W{1'b0}};
    arb_line_port    = {PDM_PORT_W{1'b0}};
    arb_line_partial = 1'b0;
    for (port = 0; port < PDM_NUM_PORTS; port = port + 1) begin
      if (arb_rd_grant[port]) begin
        arb_line_rank    = arb_line_rank | port_rd_rank[port];
        arb_line_bank    = arb_line_bank | port_rd_bank[port*PDM_BANK_W+:PDM_BANK_W];
        arb_line_row     = arb_line_row | port_rd_row[port*PDM_ROW_W+:PDM_ROW_W];
        arb_line_col     = arb_line_col | port_rd_col[port*PDM_COL_W+:PDM_COL_W];
        arb_line_slot    = arb_line_slot | port_rd_slot[port*PDM_SLOT_W+:PDM_SLOT_W];
        arb_line_eff_qos = arb_line_eff_qos | arb_src_qos[port*LEVEL_W+:LEVEL_W];
        arb_line_port    = arb_line_port | port[PDM_PORT_W-1:0];
      end
      if (arb_wr_grant[port]) begin
        arb_line_rank = arb_line_rank | port_wr_rank[port];
        arb_line_bank = arb_line_bank | port_wr_bank[port*PDM_BANK_W+:PDM_BANK_W];
        arb_line_row = arb_line_row | port_wr_row[port*PDM_ROW_W+:PDM_ROW_W];
        arb_line_col = arb_line_col | port_wr_col[port*PDM_COL_W+:PDM_COL_W];
        arb_line_eff_qos = arb_line_eff_qos | arb_src_qos[(PDM_NUM_PORTS+port)*LEVEL_W+:LEVEL_W];
        arb_line_port = arb_line_port | port[PDM_PORT_W-1:0];
        arb_line_partial = arb_line_partial | port_wr_partial[port];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_req_valid <= 1'b0;
      arb_req_kind  <= PDM_KIND_READ;
      arb_req_port  <= {PDM_PORT_W{1'b0}};
      arb_req_slot  <= {PDM_SLOT_W{1'b0}};
      arb_req_qos   <= {PDM_QOS_W{1'b0}};
      arb_req_rank  <= 1'b0;
      arb_req_bank  <= {PDM_BANK_W{1'b0}};
      arb_req_row   <= {PDM_ROW_W{1'b0}};
      arb_req_col   <= {PDM_COL_W{1'b0}};
    end else begin
      arb_req_valid <= arb_take_rd || arb_take_wr || arb_take_scrub;
      if (arb_take_scrub) begin
        arb_req_kind <= PDM_KIND_SCRUB;
        arb_req_port <= {PDM_PORT_W{1'b0}};
        arb_req_slot <= {PDM_SLOT_W{1'b0}};
        arb_req_qos  <= {PDM_QOS_W{1'b0}};
        arb_req_rank <= scrub_req_rank;
        arb_req_bank <= scrub_req_bank;
        arb_req_row  <= scrub_req_row;
        arb_req_col  <= scrub_req_col;
      end else if (arb_take_rd || arb_take_wr) begin
        arb_req_kind <= arb_take_rd ? PDM_KIND_READ :
            (arb_line_partial ? PDM_KIND_RMW : PDM_KIND_WRITE);
        arb_req_port <= arb_line_port;
        arb_req_slot <= arb_line_slot;
        arb_req_qos <= arb_line_eff_qos;
        arb_req_rank <= arb_line_rank;
        arb_req_bank <= arb_line_bank;
        arb_req_row <= arb_line_row;
        arb_req_col <= arb_line_col;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write beats
  // ---------------------------------------------------------------------------
  // Beat 0 comes with the grant, beats 1 to 3 from the same beat_port in the three
  // cycles after it, so the source beat_port is held for the window.
  integer beat_port;
  reg [PDM_NUM_PORTS-1:0] arb_beat_sel;
  reg [PDM_DATA_W-1:0] arb_beat_data_mux;
  reg [PDM_STRB_W-1:0] arb_beat_strb_mux;

  always @(*) begin
    arb_beat_sel = arb_wr_grant;
    if (arb_wr_busy_q) begin
      arb_beat_sel = {PDM_NUM_PORTS{1'b0}};
      arb_beat_sel[arb_wr_port_q] = 1'b1;
    end
    arb_beat_data_mux = {PDM_DATA_W{1'b0}};
    arb_beat_strb_mux = {PDM_STRB_W{1'b0}};
    for (beat_port = 0; beat_port < PDM_NUM_PORTS; beat_port = beat_port + 1) begin
      if (arb_beat_sel[beat_port]) begin
        arb_beat_data_mux = arb_beat_data_mux | port_wr_data[beat_port*PDM_DATA_W+:PDM_DATA_W];
        arb_beat_strb_mux = arb_beat_strb_mux | port_wr_strb[beat_port*PDM_STRB_W+:PDM_STRB_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_wr_busy_q <= 1'b0;
      arb_wr_beat_q <= {PDM_BEAT_W{1'b0}};
      arb_wr_port_q <= {PDM_PORT_W{1'b0}};
    end else if (arb_take_wr) begin
      arb_wr_busy_q <= 1'b1;
      arb_wr_beat_q <= 2'd1;
      arb_wr_port_q <= arb_line_port;
    end else if (arb_wr_busy_q) begin
      arb_wr_busy_q <= (arb_wr_beat_q != 2'd3);
      arb_wr_beat_q <= arb_wr_beat_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_beat_valid <= 1'b0;
      arb_beat_index <= {PDM_BEAT_W{1'b0}};
      arb_beat_strb  <= {PDM_STRB_W{1'b0}};
    end else begin
      arb_beat_valid <= arb_take_wr || arb_wr_busy_q;
      arb_beat_index <= arb_wr_busy_q ? arb_wr_beat_q : {PDM_BEAT_W{1'b0}};
      arb_beat_strb  <= arb_beat_strb_mux;
    end
  end

  // Write data is a datapath register, qualified by arb_beat_valid.
  always @(posedge clk) begin
    if (arb_take_wr || arb_wr_busy_q) begin
      arb_beat_data <= arb_beat_data_mux;
    end
  end

endmodule
