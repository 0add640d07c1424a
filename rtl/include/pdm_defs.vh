// =============================================================================
// pdm_defs.vh : shared widths, command and field names
// =============================================================================

// -----------------------------------------------------------------------------
// Host side
// -----------------------------------------------------------------------------
localparam integer PDM_NUM_PORTS      = 4;
localparam integer PDM_PORT_W         = 2;
localparam integer PDM_ADDR_W         = 32;
localparam integer PDM_DATA_W         = 128;
localparam integer PDM_STRB_W         = 16;
localparam integer PDM_QOS_W          = 4;
localparam integer PDM_LINE_BYTES     = 64;
localparam integer PDM_LINE_MASK_W    = 64;
localparam integer PDM_BEATS          = 4;
localparam integer PDM_BEAT_W         = 2;
localparam integer PDM_ROB_SLOTS      = 16;
localparam integer PDM_SLOT_W         = 4;

// AXI burst types and responses
localparam [1:0]   PDM_BURST_FIXED    = 2'd0;
localparam [1:0]   PDM_BURST_INCR     = 2'd1;
localparam [1:0]   PDM_BURST_WRAP     = 2'd2;
localparam [1:0]   PDM_RESP_OKAY      = 2'd0;
localparam [1:0]   PDM_RESP_SLVERR    = 2'd2;
localparam [1:0]   PDM_RESP_DECERR    = 2'd3;

// -----------------------------------------------------------------------------
// Address map (byte address bit positions)
// -----------------------------------------------------------------------------
localparam integer PDM_OFFSET_LSB     = 0;
localparam integer PDM_CHAN_BIT       = 6;
localparam integer PDM_COL_LSB        = 7;
localparam integer PDM_BANK_LSB       = 12;
localparam integer PDM_RANK_BIT       = 15;

// -----------------------------------------------------------------------------
// Device geometry
// -----------------------------------------------------------------------------
localparam integer PDM_NUM_CHANNELS   = 2;
localparam integer PDM_NUM_RANKS      = 2;
localparam integer PDM_NUM_BANKS      = 8;
localparam integer PDM_BANK_W         = 3;
localparam integer PDM_ROW_W          = 16;
localparam integer PDM_COL_W          = 5;
localparam integer PDM_RANK_BANKS     = 16;
localparam integer PDM_RANK_BANK_W    = 4;

// Row-bit configuration codes
localparam [1:0]   PDM_ROWS_14        = 2'd0;
localparam [1:0]   PDM_ROWS_15        = 2'd1;
localparam [1:0]   PDM_ROWS_16        = 2'd2;

// -----------------------------------------------------------------------------
// Channel queue
// -----------------------------------------------------------------------------
localparam integer PDM_ENTRIES        = 32;
localparam integer PDM_ENTRY_W        = 5;
localparam integer PDM_CHAN_ENTRIES   = 8;
localparam integer PDM_HOST_ENTRIES   = 24;
localparam integer PDM_CHAN_FIRST     = 24;
localparam integer PDM_MERGE_LINES    = 8;
localparam integer PDM_MERGE_W        = 3;
localparam integer PDM_RD_TRACK_DEPTH = 16;

// Entry kinds
localparam integer PDM_KIND_W         = 3;
localparam [2:0]   PDM_KIND_READ      = 3'd0;
localparam [2:0]   PDM_KIND_WRITE     = 3'd1;
localparam [2:0]   PDM_KIND_RMW       = 3'd2;
localparam [2:0]   PDM_KIND_ECC_FILL  = 3'd3;
localparam [2:0]   PDM_KIND_ECC_WB    = 3'd4;
localparam [2:0]   PDM_KIND_SCRUB     = 3'd5;
localparam [2:0]   PDM_KIND_TRAIN     = 3'd6;

// -----------------------------------------------------------------------------
// PHY command names
// -----------------------------------------------------------------------------
localparam integer PDM_CMD_W          = 4;
localparam [3:0]   PDM_CMD_NOP        = 4'd0;
localparam [3:0]   PDM_CMD_ACT        = 4'd1;
localparam [3:0]   PDM_CMD_RD         = 4'd2;
localparam [3:0]   PDM_CMD_WR         = 4'd3;
localparam [3:0]   PDM_CMD_PRE        = 4'd4;
localparam [3:0]   PDM_CMD_PREA       = 4'd5;
localparam [3:0]   PDM_CMD_REFPB      = 4'd6;
localparam [3:0]   PDM_CMD_REFAB      = 4'd7;
localparam [3:0]   PDM_CMD_MRW        = 4'd8;
localparam [3:0]   PDM_CMD_MRR        = 4'd9;
localparam [3:0]   PDM_CMD_ZQSTART    = 4'd10;
localparam [3:0]   PDM_CMD_ZQLATCH    = 4'd11;
localparam [3:0]   PDM_CMD_CBTENTER   = 4'd12;
localparam [3:0]   PDM_CMD_CBTEXIT    = 4'd13;
localparam [3:0]   PDM_CMD_MPC        = 4'd14;

// MPC operations, carried on the field name of an MPC command
localparam [3:0]   PDM_MPC_RDDQ_CAL   = 4'd0;
localparam [3:0]   PDM_MPC_WR_FIFO    = 4'd1;
localparam [3:0]   PDM_MPC_RD_FIFO    = 4'd2;
localparam [3:0]   PDM_MPC_OSC_START  = 4'd3;
localparam [3:0]   PDM_MPC_OSC_STOP   = 4'd4;

// -----------------------------------------------------------------------------
// Mode-register field names
// -----------------------------------------------------------------------------
localparam integer PDM_MRF_W          = 4;
localparam integer PDM_MRV_W          = 8;
localparam [3:0]   PDM_MRF_LATENCY    = 4'd0;
localparam [3:0]   PDM_MRF_NWR        = 4'd1;
localparam [3:0]   PDM_MRF_ODT_DQ     = 4'd2;
localparam [3:0]   PDM_MRF_ODT_CA     = 4'd3;
localparam [3:0]   PDM_MRF_VREF_DQ    = 4'd4;
localparam [3:0]   PDM_MRF_VREF_CA    = 4'd5;
localparam [3:0]   PDM_MRF_FSP_WR     = 4'd6;
localparam [3:0]   PDM_MRF_FSP_OP     = 4'd7;
localparam [3:0]   PDM_MRF_REF_RATE   = 4'd8;
localparam [3:0]   PDM_MRF_WR_LEV     = 4'd9;
localparam [3:0]   PDM_MRF_RD_PAT_A   = 4'd10;
localparam [3:0]   PDM_MRF_RD_PAT_B   = 4'd11;
localparam [3:0]   PDM_MRF_OSC_LO     = 4'd12;
localparam [3:0]   PDM_MRF_OSC_HI     = 4'd13;

// Refresh-rate values returned by MRR of PDM_MRF_REF_RATE
localparam integer PDM_RATE_W         = 3;
localparam [2:0]   PDM_RATE_4X        = 3'd0;
localparam [2:0]   PDM_RATE_2X        = 3'd1;
localparam [2:0]   PDM_RATE_1X        = 3'd2;
localparam [2:0]   PDM_RATE_HALF      = 3'd3;
localparam [2:0]   PDM_RATE_QUARTER   = 3'd4;
localparam [2:0]   PDM_RATE_DERATE    = 3'd5;
localparam [2:0]   PDM_RATE_HOT       = 3'd6;

// -----------------------------------------------------------------------------
// Set points and CA training
// -----------------------------------------------------------------------------
localparam integer PDM_NUM_SP         = 4;
localparam integer PDM_SP_W           = 2;
localparam integer PDM_CA_W           = 6;
localparam integer PDM_TAP_W          = 6;
localparam integer PDM_VREF_W         = 7;

// -----------------------------------------------------------------------------
// DQ training and drift tracking
// -----------------------------------------------------------------------------
localparam integer PDM_LANES          = 2;
localparam integer PDM_LANE_W         = 1;
localparam integer PDM_RANK_LANES     = 4;
localparam integer PDM_LANE_DELAY_W   = 24;
localparam integer PDM_LANE_VREF_W    = 28;
localparam integer PDM_OSC_W          = 16;
localparam integer PDM_TPC_W          = 8;
localparam integer PDM_TPC_FRAC       = 4;
localparam integer PDM_CORR_W         = 8;
localparam integer PDM_MRR_SRC_W      = 1;
localparam [0:0]   PDM_MRR_SRC_REF    = 1'b0;
localparam [0:0]   PDM_MRR_SRC_DRIFT  = 1'b1;
localparam [15:0]  PDM_FIFO_LFSR_TAPS = 16'hB400;

// -----------------------------------------------------------------------------
// Timing register widths (controller cycles unless noted)
// -----------------------------------------------------------------------------
localparam integer PDM_TIM_W          = 8;
localparam integer PDM_TZQCAL_W       = 16;
localparam integer PDM_TREFI_W        = 16;
localparam integer PDM_INTERVAL_W     = 24;
localparam integer PDM_NS_W           = 16;
localparam integer PDM_INIT_W         = 24;
localparam integer PDM_DEBT_W         = 7;
localparam integer PDM_STARVE_W       = 16;
localparam integer PDM_WM_W           = 6;
localparam integer PDM_AGE_W          = 16;

// -----------------------------------------------------------------------------
// Refresh burst limit of a rank in a window of two tREFI
// -----------------------------------------------------------------------------
localparam integer PDM_BURST_W        = 8;
localparam integer PDM_BURST_STEPS    = 16;
localparam integer PDM_BURST_LIMIT    = 128;
localparam integer PDM_BURST_GAIN     = 7;
localparam integer PDM_BURST_CREDIT   = 16;

// -----------------------------------------------------------------------------
// Inline ECC
// -----------------------------------------------------------------------------
localparam integer PDM_ECC_LINES      = 64;
localparam integer PDM_ECC_LINE_W     = 6;
localparam integer PDM_SECTORS        = 8;
localparam integer PDM_SECTOR_W       = 3;
localparam integer PDM_WORDS          = 8;
localparam integer PDM_WORD_W         = 64;
localparam integer PDM_CHECK_W        = 8;
localparam integer PDM_LINE_CHECK_W   = 64;
localparam integer PDM_ECC_TAG_W      = 22;
localparam integer PDM_LINE_ADDR_W    = 25;
localparam integer PDM_PIN_W          = 6;
localparam integer PDM_ECC_QUEUE      = 4;
localparam [2:0]   PDM_ECC_BANK_FLIP  = 3'b100;
localparam [2:0]   PDM_ECC_ROW_TOP    = 3'b111;
localparam [7:0]   PDM_ECC_POISON     = 8'h03;
