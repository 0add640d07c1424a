// =============================================================================
// pdm_regs.vh : register offsets and field positions
// =============================================================================

localparam integer PDM_APB_ADDR_W      = 12;

// -----------------------------------------------------------------------------
// Global registers
// -----------------------------------------------------------------------------
localparam [11:0]  PDM_REG_ID          = 12'h000;
localparam [11:0]  PDM_REG_CTRL        = 12'h004;
localparam [11:0]  PDM_REG_STATUS      = 12'h008;
localparam [11:0]  PDM_REG_IRQ_STATUS  = 12'h010;
localparam [11:0]  PDM_REG_IRQ_ENABLE  = 12'h014;
localparam [11:0]  PDM_REG_DECERR_ADDR = 12'h018;
localparam [11:0]  PDM_REG_DECERR_INFO = 12'h01C;
localparam [11:0]  PDM_REG_SCHED_WM    = 12'h020;
localparam [11:0]  PDM_REG_SCHED_STARVE = 12'h024;
localparam [11:0]  PDM_REG_SCHED_QOS   = 12'h028;
localparam [11:0]  PDM_REG_ARB_AGE     = 12'h02C;
localparam [11:0]  PDM_REG_PORT_QOS    = 12'h030;
localparam [11:0]  PDM_REG_REF_CFG     = 12'h034;
localparam [11:0]  PDM_REG_INIT_RESET  = 12'h038;
localparam [11:0]  PDM_REG_INIT_CKE    = 12'h03C;
localparam [11:0]  PDM_REG_INIT_CMD    = 12'h040;
localparam [11:0]  PDM_REG_MR4_STATUS  = 12'h044;
localparam [11:0]  PDM_REG_ECC_CTRL    = 12'h048;
localparam [11:0]  PDM_REG_ECC_CE_LIMIT = 12'h04C;
localparam [11:0]  PDM_REG_ECC_COUNT0  = 12'h050;
localparam [11:0]  PDM_REG_ECC_COUNT1  = 12'h054;
localparam [11:0]  PDM_REG_ECC_CE_ADDR0 = 12'h058;
localparam [11:0]  PDM_REG_ECC_CE_INFO0 = 12'h05C;
localparam [11:0]  PDM_REG_ECC_UE_ADDR0 = 12'h060;
localparam [11:0]  PDM_REG_ECC_UE_INFO0 = 12'h064;
localparam [11:0]  PDM_REG_ECC_CE_ADDR1 = 12'h068;
localparam [11:0]  PDM_REG_ECC_CE_INFO1 = 12'h06C;
localparam [11:0]  PDM_REG_ECC_UE_ADDR1 = 12'h070;
localparam [11:0]  PDM_REG_ECC_UE_INFO1 = 12'h074;
localparam [11:0]  PDM_REG_ECC_POISON  = 12'h078;
localparam [11:0]  PDM_REG_FSW_CTRL    = 12'h080;
localparam [11:0]  PDM_REG_FSW_STATUS  = 12'h084;
localparam [11:0]  PDM_REG_FSW_TIMEOUT0 = 12'h088;
localparam [11:0]  PDM_REG_FSW_TIMEOUT1 = 12'h08C;
localparam [11:0]  PDM_REG_CAT_CTRL    = 12'h090;
localparam [11:0]  PDM_REG_CAT_CFG0    = 12'h094;
localparam [11:0]  PDM_REG_CAT_CFG1    = 12'h098;
localparam [11:0]  PDM_REG_CAT_STATUS  = 12'h09C;
localparam [11:0]  PDM_REG_SCRUB_CTRL  = 12'h0A0;
localparam [11:0]  PDM_REG_SCRUB_INTERVAL = 12'h0A4;
localparam [11:0]  PDM_REG_SCRUB_START = 12'h0A8;
localparam [11:0]  PDM_REG_SCRUB_END   = 12'h0AC;
localparam [11:0]  PDM_REG_SCRUB_POS0  = 12'h0B0;
localparam [11:0]  PDM_REG_SCRUB_POS1  = 12'h0B4;
localparam [11:0]  PDM_REG_SCRUB_PASSES = 12'h0B8;
localparam [11:0]  PDM_REG_SCRUB_COUNT0 = 12'h0BC;
localparam [11:0]  PDM_REG_SCRUB_COUNT1 = 12'h0C0;
localparam [11:0]  PDM_REG_ECC_FIRST_ADDR0 = 12'h0C4;
localparam [11:0]  PDM_REG_ECC_FIRST_INFO0 = 12'h0C8;
localparam [11:0]  PDM_REG_ECC_FIRST_ADDR1 = 12'h0CC;
localparam [11:0]  PDM_REG_ECC_FIRST_INFO1 = 12'h0D0;
localparam [11:0]  PDM_REG_CAT_FAIL_LOG = 12'h0D4;
localparam [11:0]  PDM_REG_FSW_ABORT_LOG = 12'h0D8;
localparam [11:0]  PDM_REG_FSW_FATAL_LOG = 12'h0DC;
localparam [11:0]  PDM_REG_REF_DEBT    = 12'h0E0;
localparam [11:0]  PDM_REG_REF_DEBT_MAX = 12'h0E4;
localparam [11:0]  PDM_REG_REF_ALARM   = 12'h0E8;

// Reset values and writable bits of the read-write global registers
localparam [31:0]  PDM_REG_CTRL_RESET  = 32'h0000_0706;
localparam [31:0]  PDM_REG_CTRL_RW     = 32'h0000_07DE;
localparam [31:0]  PDM_REG_IRQ_ENABLE_RESET = 32'h0000_0000;
localparam [31:0]  PDM_REG_IRQ_ENABLE_RW = 32'h0000_FFFF;
localparam [31:0]  PDM_REG_SCHED_WM_RESET = 32'h0000_0410;
localparam [31:0]  PDM_REG_SCHED_WM_RW = 32'h0000_3F3F;
localparam [31:0]  PDM_REG_SCHED_STARVE_RESET = 32'h0000_0400;
localparam [31:0]  PDM_REG_SCHED_STARVE_RW = 32'h0000_FFFF;
localparam [31:0]  PDM_REG_SCHED_QOS_RESET = 32'h0000_000C;
localparam [31:0]  PDM_REG_SCHED_QOS_RW = 32'h0000_000F;
localparam [31:0]  PDM_REG_ARB_AGE_RESET = 32'h0000_0040;
localparam [31:0]  PDM_REG_ARB_AGE_RW  = 32'h0000_FFFF;
localparam [31:0]  PDM_REG_PORT_QOS_RESET = 32'h0000_0000;
localparam [31:0]  PDM_REG_PORT_QOS_RW = 32'h0000_FFFF;
localparam [31:0]  PDM_REG_REF_CFG_RESET = 32'h0000_3038;
localparam [31:0]  PDM_REG_REF_CFG_RW  = 32'h0000_7F7F;
localparam [31:0]  PDM_REG_INIT_RESET_RESET = 32'h0000_2710;
localparam [31:0]  PDM_REG_INIT_RESET_RW = 32'h00FF_FFFF;
localparam [31:0]  PDM_REG_INIT_CKE_RESET = 32'h0000_2710;
localparam [31:0]  PDM_REG_INIT_CKE_RW = 32'h00FF_FFFF;
localparam [31:0]  PDM_REG_INIT_CMD_RESET = 32'h0000_0064;
localparam [31:0]  PDM_REG_INIT_CMD_RW = 32'h00FF_FFFF;
localparam [31:0]  PDM_REG_ECC_CTRL_RESET = 32'h0000_0000;
localparam [31:0]  PDM_REG_ECC_CTRL_RW = 32'h0000_0001;
localparam [31:0]  PDM_REG_ECC_CE_LIMIT_RESET = 32'h0000_0000;
localparam [31:0]  PDM_REG_ECC_CE_LIMIT_RW = 32'h0000_FFFF;
localparam [31:0]  PDM_REG_FSW_CTRL_RESET = 32'h0000_CF00;
localparam [31:0]  PDM_REG_FSW_CTRL_RW = 32'h0000_CF30;
localparam [31:0]  PDM_REG_FSW_TIMEOUT0_RESET = 32'hFFFF_FFFF;
localparam [31:0]  PDM_REG_FSW_TIMEOUT0_RW = 32'hFFFF_FFFF;
localparam [31:0]  PDM_REG_FSW_TIMEOUT1_RESET = 32'h00FF_FFFF;
localparam [31:0]  PDM_REG_FSW_TIMEOUT1_RW = 32'h00FF_FFFF;
localparam [31:0]  PDM_REG_CAT_CTRL_RESET = 32'h0000_0000;
localparam [31:0]  PDM_REG_CAT_CTRL_RW = 32'h0000_0F30;
localparam [31:0]  PDM_REG_CAT_CFG0_RESET = 32'h0444_7C00;
localparam [31:0]  PDM_REG_CAT_CFG0_RW = 32'h3FFF_7F7F;
localparam [31:0]  PDM_REG_CAT_CFG1_RESET = 32'h1004_0810;
localparam [31:0]  PDM_REG_CAT_CFG1_RW = 32'h7F0F_FFFF;
localparam [31:0]  PDM_REG_SCRUB_CTRL_RESET = 32'h0000_0000;
localparam [31:0]  PDM_REG_SCRUB_CTRL_RW = 32'h0000_0001;
localparam [31:0]  PDM_REG_SCRUB_INTERVAL_RESET = 32'h0000_0400;
localparam [31:0]  PDM_REG_SCRUB_INTERVAL_RW = 32'h00FF_FFFF;
localparam [31:0]  PDM_REG_SCRUB_START_RESET = 32'h0000_0000;
localparam [31:0]  PDM_REG_SCRUB_START_RW = 32'h01FF_FFFF;
localparam [31:0]  PDM_REG_SCRUB_END_RESET = 32'h01FF_FFFF;
localparam [31:0]  PDM_REG_SCRUB_END_RW = 32'h01FF_FFFF;
localparam [31:0]  PDM_REG_REF_ALARM_RESET = 32'h0000_0034;
localparam [31:0]  PDM_REG_REF_ALARM_RW = 32'h0000_007F;

// Bits of FSW_STATUS that the register shows
localparam [31:0]  PDM_REG_FSW_STATUS_RO = 32'hD773_731F;

localparam [31:0]  PDM_ID_VALUE        = 32'h5044_4D43;

// CTRL fields
localparam integer PDM_CTRL_INIT_START = 0;
localparam integer PDM_CTRL_TWO_RANKS  = 1;
localparam integer PDM_CTRL_ROW_BITS   = 2;
localparam integer PDM_CTRL_BANK_XOR   = 4;
localparam integer PDM_CTRL_BOOT_SP    = 6;
localparam integer PDM_CTRL_REF_EN     = 8;
localparam integer PDM_CTRL_MR4_EN     = 9;
localparam integer PDM_CTRL_ZQ_EN      = 10;

// STATUS fields
localparam integer PDM_STATUS_INIT_DONE = 0;
localparam integer PDM_STATUS_INIT_BUSY = 1;
localparam integer PDM_STATUS_CUR_SP   = 2;
localparam integer PDM_STATUS_CH0_IDLE = 4;
localparam integer PDM_STATUS_CH1_IDLE = 5;
localparam integer PDM_STATUS_ECC_ON   = 6;
localparam integer PDM_STATUS_ECC_BUSY = 7;
localparam integer PDM_STATUS_FSW_BUSY = 8;
localparam integer PDM_STATUS_SCRUB_ON = 9;
localparam integer PDM_STATUS_DQT_BUSY = 10;
localparam integer PDM_STATUS_INIT_FAIL = 11;

// Interrupt bits
localparam integer PDM_IRQ_W           = 16;
localparam integer PDM_IRQ_INIT_DONE   = 0;
localparam integer PDM_IRQ_DECERR      = 1;
localparam integer PDM_IRQ_MR4         = 2;
localparam integer PDM_IRQ_ECC_CE      = 3;
localparam integer PDM_IRQ_ECC_UE      = 4;
localparam integer PDM_IRQ_FSW_DONE    = 5;
localparam integer PDM_IRQ_FSW_ABORT   = 6;
localparam integer PDM_IRQ_FSW_FATAL   = 7;
localparam integer PDM_IRQ_FSW_REFUSED = 8;
localparam integer PDM_IRQ_CAT_DONE    = 9;
localparam integer PDM_IRQ_CAT_FAIL    = 10;
localparam integer PDM_IRQ_ECC_LIMIT   = 11;
localparam integer PDM_IRQ_REF_NEAR    = 12;
localparam integer PDM_IRQ_INIT_REFUSED = 13;
localparam integer PDM_IRQ_DRIFT       = 14;
localparam integer PDM_IRQ_DQT_FAIL    = 15;

// DECERR_INFO fields
localparam integer PDM_DECERR_PORT     = 0;
localparam integer PDM_DECERR_WRITE    = 4;
localparam integer PDM_DECERR_COUNT    = 16;

// SCHED_WM fields
localparam integer PDM_WM_HIGH         = 0;
localparam integer PDM_WM_LOW          = 8;

// REF_CFG fields
localparam integer PDM_REF_POSTPONE    = 0;
localparam integer PDM_REF_URGENT      = 8;

// ECC_CTRL fields
localparam integer PDM_ECC_CTRL_EN     = 0;

// ECC_CE_LIMIT and ECC_POISON fields
localparam integer PDM_ECC_LIMIT       = 0;
localparam integer PDM_ECC_POISON_CH0  = 0;
localparam integer PDM_ECC_POISON_CH1  = 16;

// ECC_COUNTn fields
localparam integer PDM_ECC_COUNT_W     = 16;
localparam integer PDM_ECC_COUNT_CE    = 0;
localparam integer PDM_ECC_COUNT_UE    = 16;

// ECC_CE_ADDRn and ECC_UE_ADDRn fields
localparam integer PDM_ECC_ADDR_W      = 25;
localparam integer PDM_ECC_ADDR_COL    = 0;
localparam integer PDM_ECC_ADDR_ROW    = 5;
localparam integer PDM_ECC_ADDR_BANK   = 21;
localparam integer PDM_ECC_ADDR_RANK   = 24;

// ECC_CE_INFOn, ECC_UE_INFOn and ECC_FIRST_INFOn fields
localparam integer PDM_ECC_SYND_W      = 8;
localparam integer PDM_ECC_WORD_W      = 3;
localparam integer PDM_ECC_INFO_SYND   = 0;
localparam integer PDM_ECC_INFO_WORD   = 8;
localparam integer PDM_ECC_INFO_RMW    = 12;
localparam integer PDM_ECC_INFO_SCRUB  = 13;
localparam integer PDM_ECC_INFO_UE     = 14;
localparam integer PDM_ECC_INFO_VALID  = 15;

// FSW_CTRL fields
localparam integer PDM_FSW_CTRL_REQ    = 0;
localparam integer PDM_FSW_CTRL_TARGET = 4;
localparam integer PDM_FSW_CTRL_USABLE = 8;
localparam integer PDM_FSW_CTRL_RECOVERY = 14;
localparam [31:0]  PDM_FSW_CTRL_RESET  = 32'h0000_CF00;

// FSW_STATUS fields
localparam integer PDM_FSW_ST_BUSY     = 0;
localparam integer PDM_FSW_ST_DONE     = 1;
localparam integer PDM_FSW_ST_ABORTED  = 2;
localparam integer PDM_FSW_ST_FATAL    = 3;
localparam integer PDM_FSW_ST_REFUSED  = 4;
localparam integer PDM_FSW_ST_TARGET   = 8;
localparam integer PDM_FSW_ST_STEP     = 12;
localparam integer PDM_FSW_ST_CAUSE    = 16;
localparam integer PDM_FSW_ST_SLOT0_SP = 20;
localparam integer PDM_FSW_ST_SLOT0_VALID = 22;
localparam integer PDM_FSW_ST_SLOT1_SP = 24;
localparam integer PDM_FSW_ST_SLOT1_VALID = 26;
localparam integer PDM_FSW_ST_OP_SLOT  = 28;
localparam integer PDM_FSW_ST_FATAL_STEP = 30;

// Abort steps, causes and fatal steps of FSW_STATUS
localparam integer PDM_FSW_STEP_W      = 3;
localparam [2:0]   PDM_FSW_STEP_NONE   = 3'd0;
localparam [2:0]   PDM_FSW_STEP_MRW    = 3'd1;
localparam [2:0]   PDM_FSW_STEP_PAYDOWN = 3'd2;
localparam [2:0]   PDM_FSW_STEP_REF_WAIT = 3'd3;
localparam [2:0]   PDM_FSW_STEP_DRAIN  = 3'd4;
localparam [2:0]   PDM_FSW_STEP_ACK    = 3'd5;
localparam [2:0]   PDM_FSW_STEP_READY  = 3'd6;
localparam [2:0]   PDM_FSW_STEP_DQT    = 3'd7;
localparam [1:0]   PDM_FSW_CAUSE_NONE  = 2'd0;
localparam [1:0]   PDM_FSW_CAUSE_TIMEOUT = 2'd1;
localparam [1:0]   PDM_FSW_CAUSE_WRONG_TAG = 2'd2;
localparam [1:0]   PDM_FSW_CAUSE_DQT_FAIL = 2'd3;
localparam [1:0]   PDM_FSW_FATAL_NONE  = 2'd0;
localparam [1:0]   PDM_FSW_FATAL_ACK   = 2'd1;
localparam [1:0]   PDM_FSW_FATAL_READY = 2'd2;
localparam [1:0]   PDM_FSW_FATAL_WITHDRAW = 2'd3;

// FSW_TIMEOUT0 and FSW_TIMEOUT1 fields, 256 ns ticks
localparam integer PDM_FSW_TO_W        = 8;
localparam integer PDM_FSW_TO_MRW      = 0;
localparam integer PDM_FSW_TO_PAYDOWN  = 8;
localparam integer PDM_FSW_TO_REF_WAIT = 16;
localparam integer PDM_FSW_TO_DRAIN    = 24;
localparam integer PDM_FSW_TO_ACK      = 0;
localparam integer PDM_FSW_TO_READY    = 8;
localparam integer PDM_FSW_TO_WITHDRAW = 16;

// CAT_CTRL fields
localparam integer PDM_CAT_CTRL_START  = 0;
localparam integer PDM_CAT_CTRL_TARGET = 4;
localparam integer PDM_CAT_CTRL_NEEDS  = 8;

// CAT_CFG0 fields
localparam integer PDM_CAT_VREF_MIN    = 0;
localparam integer PDM_CAT_VREF_MAX    = 8;
localparam integer PDM_CAT_VREF_STEP   = 16;
localparam integer PDM_CAT_TAP_STEP    = 20;
localparam integer PDM_CAT_MIN_WIDTH   = 24;
localparam [31:0]  PDM_CAT_CFG0_RESET  = 32'h0444_7C00;

// CAT_CFG1 fields
localparam integer PDM_CAT_VREF_SETTLE = 0;
localparam integer PDM_CAT_DELAY_SETTLE = 8;
localparam integer PDM_CAT_PATTERNS    = 16;
localparam integer PDM_CAT_MARGIN      = 24;
localparam [31:0]  PDM_CAT_CFG1_RESET  = 32'h1004_0810;

// CAT_STATUS fields
localparam integer PDM_CAT_ST_BUSY     = 0;
localparam integer PDM_CAT_ST_TARGET   = 1;
localparam integer PDM_CAT_ST_RANK     = 3;
localparam integer PDM_CAT_ST_SESSIONS = 4;
localparam integer PDM_CAT_STATUS_W    = 8;

// Scrubber fields
localparam integer PDM_SCRUB_CTRL_EN   = 0;
localparam integer PDM_SCRUB_INTERVAL_W = 24;
localparam integer PDM_SCRUB_PASSES_CH0 = 0;
localparam integer PDM_SCRUB_PASSES_CH1 = 16;
localparam integer PDM_SCRUB_COUNT_FIXED = 0;
localparam integer PDM_SCRUB_COUNT_UNCORR = 16;

// CAT_FAIL_LOG fields
localparam integer PDM_CAT_FAIL_SP     = 0;
localparam integer PDM_CAT_FAIL_CHAN   = 2;
localparam integer PDM_CAT_FAIL_RANK   = 4;
localparam integer PDM_CAT_FAIL_RETRY  = 5;
localparam integer PDM_CAT_FAIL_COUNT  = 16;

// FSW_ABORT_LOG and FSW_FATAL_LOG fields
localparam integer PDM_FSW_ABORT_STEP  = 0;
localparam integer PDM_FSW_ABORT_TARGET = 4;
localparam integer PDM_FSW_ABORT_CAUSE = 8;
localparam integer PDM_FSW_ABORT_COUNT = 16;
localparam integer PDM_FSW_FATAL_STEP  = 0;
localparam integer PDM_FSW_FATAL_SP    = 4;
localparam integer PDM_FSW_FATAL_ABORT_STEP = 8;
localparam integer PDM_FSW_FATAL_VALID = 16;

// REF_DEBT, REF_DEBT_MAX and REF_ALARM fields, channel c rank r at 16 * c + 8 * r
localparam integer PDM_REF_DEBT_W      = 8;
localparam integer PDM_REF_ALARM_LEVEL = 0;

// -----------------------------------------------------------------------------
// Set-point blocks: base + index * stride
// -----------------------------------------------------------------------------
localparam [11:0]  PDM_REG_SP_BASE     = 12'h100;
localparam [11:0]  PDM_REG_SP_STRIDE   = 12'h040;

localparam [5:0]   PDM_SP_TIM0         = 6'h00;
localparam [5:0]   PDM_SP_TIM1         = 6'h04;
localparam [5:0]   PDM_SP_TIM2         = 6'h08;
localparam [5:0]   PDM_SP_TIM3         = 6'h0C;
localparam [5:0]   PDM_SP_TIM4         = 6'h10;
localparam [5:0]   PDM_SP_TIM5         = 6'h14;
localparam [5:0]   PDM_SP_TZQCAL       = 6'h18;
localparam [5:0]   PDM_SP_TREFI        = 6'h1C;
localparam [5:0]   PDM_SP_MR4_INTERVAL = 6'h20;
localparam [5:0]   PDM_SP_ZQ_INTERVAL  = 6'h24;
localparam [5:0]   PDM_SP_PERIOD       = 6'h28;
localparam [5:0]   PDM_SP_TFC          = 6'h2C;
localparam [5:0]   PDM_SP_MR_RANK0     = 6'h30;
localparam [5:0]   PDM_SP_MR_RANK1     = 6'h34;
localparam [5:0]   PDM_SP_VREF_CA      = 6'h38;
localparam [5:0]   PDM_SP_CA_DELAY     = 6'h3C;

// Byte lanes of TIM0 to TIM5, low byte first
//   TIM0 : tRCD     tRPpb    tRPab     tRAS
//   TIM1 : tRC      tRRD     tFAW      tRTP
//   TIM2 : tWRPRE   tCCD     tRTRS     tRTW
//   TIM3 : tWTR     tWTRR    tMRW      tMRD
//   TIM4 : tRFCpb   tRFCab   tPBR2PBR  tMRR
//   TIM5 : tZQLAT   WL       DERATE    reserved

// MR_RANKn fields
localparam integer PDM_MR_LATENCY      = 0;
localparam integer PDM_MR_NWR          = 8;
localparam integer PDM_MR_ODT_DQ       = 16;
localparam integer PDM_MR_ODT_CA       = 20;
localparam integer PDM_MR_VREF_DQ      = 24;

// VREF_CA fields
localparam integer PDM_VREFCA_RANK0    = 0;
localparam integer PDM_VREFCA_RANK1    = 8;

// CA_DELAY fields, channel c rank r at 16 * c + 8 * r
localparam integer PDM_CA_DELAY_CH1    = 16;
localparam integer PDM_CA_DELAY_RANK1  = 8;

// TREFI refresh mode
localparam integer PDM_TREFI_ALL_BANK  = 16;

// -----------------------------------------------------------------------------
// Training results: base + index * stride, index 2c + r for channel c rank r
// -----------------------------------------------------------------------------
localparam [11:0]  PDM_REG_CAT_BASE    = 12'h200;
localparam [11:0]  PDM_REG_CAT_STRIDE  = 12'h010;

localparam [3:0]   PDM_CAT_VREF        = 4'h0;
localparam [3:0]   PDM_CAT_WIDTH       = 4'h4;
localparam [3:0]   PDM_CAT_FLAGS       = 4'h8;

// CAT_FLAGS fields
localparam integer PDM_CAT_TRAINED     = 0;
localparam integer PDM_CAT_FAILED      = 4;

// -----------------------------------------------------------------------------
// DQ training and drift tracking
// -----------------------------------------------------------------------------
localparam [11:0]  PDM_REG_DQT_CTRL    = 12'h240;
localparam [11:0]  PDM_REG_DQT_CFG0    = 12'h244;
localparam [11:0]  PDM_REG_DQT_CFG1    = 12'h248;
localparam [11:0]  PDM_REG_DQT_CFG2    = 12'h24C;
localparam [11:0]  PDM_REG_DQT_CFG3    = 12'h250;
localparam [11:0]  PDM_REG_DQT_STATUS  = 12'h254;
localparam [11:0]  PDM_REG_DQT_FAIL_LOG = 12'h258;
localparam [11:0]  PDM_REG_DRIFT_STATUS0 = 12'h2A0;
localparam [11:0]  PDM_REG_DRIFT_STATUS1 = 12'h2A4;
localparam [11:0]  PDM_REG_DRIFT_STATUS2 = 12'h2A8;
localparam [11:0]  PDM_REG_DRIFT_STATUS3 = 12'h2AC;

localparam [31:0]  PDM_REG_DQT_CTRL_RESET = 32'h0000_0000;
localparam [31:0]  PDM_REG_DQT_CTRL_RW = 32'h0000_0006;
localparam [31:0]  PDM_REG_DQT_CFG0_RESET = 32'h1010_0442;
localparam [31:0]  PDM_REG_DQT_CFG0_RW = 32'hFFFF_FFFF;
localparam [31:0]  PDM_REG_DQT_CFG1_RESET = 32'h0C44_7F00;
localparam [31:0]  PDM_REG_DQT_CFG1_RW = 32'h3FFF_7F7F;
localparam [31:0]  PDM_REG_DQT_CFG2_RESET = 32'h0014_7F00;
localparam [31:0]  PDM_REG_DQT_CFG2_RW = 32'h00FF_7F7F;
localparam [31:0]  PDM_REG_DQT_CFG3_RESET = 32'h0000_005A;
localparam [31:0]  PDM_REG_DQT_CFG3_RW = 32'h0000_FFFF;
localparam [31:0]  PDM_REG_DQT_STATUS_RESET = 32'h0000_0000;
localparam [31:0]  PDM_REG_DQT_STATUS_RW = 32'h0000_00FF;

// DQT_CTRL fields
localparam integer PDM_DQT_CTRL_RETRAIN = 0;
localparam integer PDM_DQT_CTRL_DQT_EN = 1;
localparam integer PDM_DQT_CTRL_DRIFT_EN = 2;

// DQT_CFG0 to DQT_CFG3 fields
localparam integer PDM_DQT_LEV_SAMPLES = 0;
localparam integer PDM_DQT_LEV_RUN     = 4;
localparam integer PDM_DQT_LEV_SETTLE  = 8;
localparam integer PDM_DQT_DELAY_SETTLE = 16;
localparam integer PDM_DQT_VREF_SETTLE = 24;
localparam integer PDM_DQT_RD_VREF_MIN = 0;
localparam integer PDM_DQT_RD_VREF_MAX = 8;
localparam integer PDM_DQT_RD_VREF_STEP = 16;
localparam integer PDM_DQT_TAP_STEP    = 20;
localparam integer PDM_DQT_MIN_WIDTH   = 24;
localparam integer PDM_DQT_WR_VREF_MIN = 0;
localparam integer PDM_DQT_WR_VREF_MAX = 8;
localparam integer PDM_DQT_WR_VREF_STEP = 16;
localparam integer PDM_DQT_PATTERNS    = 20;
localparam integer PDM_DQT_RD_PAT_A    = 0;
localparam integer PDM_DQT_RD_PAT_B    = 8;

// DQT_STATUS fields, one bit per set point above each base
localparam integer PDM_DQT_ST_VALID    = 0;
localparam integer PDM_DQT_ST_STALE    = 4;

// DQT_FAIL_LOG fields and steps
localparam integer PDM_DQT_FAIL_VALID  = 0;
localparam integer PDM_DQT_FAIL_SP     = 1;
localparam integer PDM_DQT_FAIL_CHAN   = 3;
localparam integer PDM_DQT_FAIL_RANK   = 4;
localparam integer PDM_DQT_FAIL_STEP   = 5;
localparam integer PDM_DQT_FAIL_LANE   = 7;
localparam integer PDM_DQT_FAIL_RETRY  = 8;
localparam integer PDM_DQT_STEP_LEVEL  = 1;
localparam integer PDM_DQT_STEP_READ   = 2;
localparam integer PDM_DQT_STEP_WRITE  = 3;

// DRIFT_STATUSn fields, n = 2c + r
localparam integer PDM_DRIFT_COUNT     = 0;
localparam integer PDM_DRIFT_CORR      = 16;

// Drift blocks: base + set point * stride
localparam [11:0]  PDM_REG_DRIFT_BASE  = 12'h260;
localparam [11:0]  PDM_REG_DRIFT_STRIDE = 12'h010;

localparam [3:0]   PDM_DRIFT_INTERVAL  = 4'h0;
localparam [3:0]   PDM_DRIFT_RUN       = 4'h4;
localparam [3:0]   PDM_DRIFT_LIMIT     = 4'h8;

localparam [31:0]  PDM_DRIFT_INTERVAL_RESET = 32'h0000_8000;
localparam [31:0]  PDM_DRIFT_INTERVAL_RW = 32'h00FF_FFFF;
localparam [31:0]  PDM_DRIFT_RUN_RESET = 32'h00FF_0100;
localparam [31:0]  PDM_DRIFT_RUN_RW    = 32'h00FF_FFFF;
localparam [31:0]  PDM_DRIFT_LIMIT_RESET = 32'h0000_0008;
localparam [31:0]  PDM_DRIFT_LIMIT_RW  = 32'h0000_007F;

// DRIFT_RUN fields
localparam integer PDM_DRIFT_RUN_CYCLES = 0;
localparam integer PDM_DRIFT_TPC       = 16;

// DQ result blocks: base + (4 * set point + 2c + r) * stride
localparam [11:0]  PDM_REG_DQ_BASE     = 12'h400;
localparam [11:0]  PDM_REG_DQ_STRIDE   = 12'h010;

localparam [3:0]   PDM_DQ_WL           = 4'h0;
localparam [3:0]   PDM_DQ_WR           = 4'h4;
localparam [3:0]   PDM_DQ_RD           = 4'h8;
localparam [3:0]   PDM_DQ_VREF         = 4'hC;

localparam [31:0]  PDM_DQ_WL_RESET     = 32'h0000_0000;
localparam [31:0]  PDM_DQ_WL_RW        = 32'h0000_3F3F;
localparam [31:0]  PDM_DQ_WR_RESET     = 32'h0000_0000;
localparam [31:0]  PDM_DQ_WR_RW        = 32'h0000_3F3F;
localparam [31:0]  PDM_DQ_RD_RESET     = 32'h0000_0000;
localparam [31:0]  PDM_DQ_RD_RW        = 32'h7F7F_3F3F;
localparam [31:0]  PDM_DQ_VREF_RESET   = 32'h0000_0000;
localparam [31:0]  PDM_DQ_VREF_RW      = 32'hFFFF_007F;

// DQ_WL, DQ_WR, DQ_RD and DQ_VREF fields
localparam integer PDM_DQ_LANE1        = 8;
localparam integer PDM_DQ_RD_VREF0     = 16;
localparam integer PDM_DQ_RD_VREF1     = 24;
localparam integer PDM_DQ_VREF_DQ      = 0;
localparam integer PDM_DQ_BASELINE     = 16;
