/* =============================================================================
 * pdm_regs.h : register offsets, reset values, access masks and fields
 * ============================================================================= */

#ifndef PDM_REGS_H
#define PDM_REGS_H

#define PDM_APB_ADDR_W              12u

/* -----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------- */
#define PDM_REG_ID                  0x000u
#define PDM_REG_CTRL                0x004u
#define PDM_REG_STATUS              0x008u
#define PDM_REG_IRQ_STATUS          0x010u
#define PDM_REG_IRQ_ENABLE          0x014u
#define PDM_REG_DECERR_ADDR         0x018u
#define PDM_REG_DECERR_INFO         0x01Cu
#define PDM_REG_SCHED_WM            0x020u
#define PDM_REG_SCHED_STARVE        0x024u
#define PDM_REG_SCHED_QOS           0x028u
#define PDM_REG_ARB_AGE             0x02Cu
#define PDM_REG_PORT_QOS            0x030u
#define PDM_REG_REF_CFG             0x034u
#define PDM_REG_INIT_RESET          0x038u
#define PDM_REG_INIT_CKE            0x03Cu
#define PDM_REG_INIT_CMD            0x040u
#define PDM_REG_MR4_STATUS          0x044u
#define PDM_REG_ECC_CTRL            0x048u
#define PDM_REG_ECC_CE_LIMIT        0x04Cu
#define PDM_REG_ECC_COUNT0          0x050u
#define PDM_REG_ECC_COUNT1          0x054u
#define PDM_REG_ECC_CE_ADDR0        0x058u
#define PDM_REG_ECC_CE_INFO0        0x05Cu
#define PDM_REG_ECC_UE_ADDR0        0x060u
#define PDM_REG_ECC_UE_INFO0        0x064u
#define PDM_REG_ECC_CE_ADDR1        0x068u
#define PDM_REG_ECC_CE_INFO1        0x06Cu
#define PDM_REG_ECC_UE_ADDR1        0x070u
#define PDM_REG_ECC_UE_INFO1        0x074u
#define PDM_REG_ECC_POISON          0x078u
#define PDM_REG_FSW_CTRL            0x080u
#define PDM_REG_FSW_STATUS          0x084u
#define PDM_REG_FSW_TIMEOUT0        0x088u
#define PDM_REG_FSW_TIMEOUT1        0x08Cu
#define PDM_REG_CAT_CTRL            0x090u
#define PDM_REG_CAT_CFG0            0x094u
#define PDM_REG_CAT_CFG1            0x098u
#define PDM_REG_CAT_STATUS          0x09Cu
#define PDM_REG_SCRUB_CTRL          0x0A0u
#define PDM_REG_SCRUB_INTERVAL      0x0A4u
#define PDM_REG_SCRUB_START         0x0A8u
#define PDM_REG_SCRUB_END           0x0ACu
#define PDM_REG_SCRUB_POS0          0x0B0u
#define PDM_REG_SCRUB_POS1          0x0B4u
#define PDM_REG_SCRUB_PASSES        0x0B8u
#define PDM_REG_SCRUB_COUNT0        0x0BCu
#define PDM_REG_SCRUB_COUNT1        0x0C0u
#define PDM_REG_ECC_FIRST_ADDR0     0x0C4u
#define PDM_REG_ECC_FIRST_INFO0     0x0C8u
#define PDM_REG_ECC_FIRST_ADDR1     0x0CCu
#define PDM_REG_ECC_FIRST_INFO1     0x0D0u
#define PDM_REG_CAT_FAIL_LOG        0x0D4u
#define PDM_REG_FSW_ABORT_LOG       0x0D8u
#define PDM_REG_FSW_FATAL_LOG       0x0DCu
#define PDM_REG_REF_DEBT            0x0E0u
#define PDM_REG_REF_DEBT_MAX        0x0E4u
#define PDM_REG_REF_ALARM           0x0E8u

/* -----------------------------------------------------------------------------
 * Global reset values and access masks
 * -----------------------------------------------------------------------------
 * RW read-write, RO read-only, W1C write one to clear, W1S write one to start
 * (reads zero), WC any write clears. Bits outside every mask read as zero. */
#define PDM_REG_ID_RESET                0x50444D43u
#define PDM_REG_ID_RW                   0x00000000u
#define PDM_REG_ID_RO                   0xFFFFFFFFu
#define PDM_REG_ID_W1C                  0x00000000u
#define PDM_REG_ID_W1S                  0x00000000u
#define PDM_REG_ID_WC                   0x00000000u

#define PDM_REG_CTRL_RESET              0x00000706u
#define PDM_REG_CTRL_RW                 0x000007DEu
#define PDM_REG_CTRL_RO                 0x00000000u
#define PDM_REG_CTRL_W1C                0x00000000u
#define PDM_REG_CTRL_W1S                0x00000001u
#define PDM_REG_CTRL_WC                 0x00000000u

#define PDM_REG_STATUS_RESET            0x00000030u
#define PDM_REG_STATUS_RW               0x00000000u
#define PDM_REG_STATUS_RO               0x00000FFFu
#define PDM_REG_STATUS_W1C              0x00000000u
#define PDM_REG_STATUS_W1S              0x00000000u
#define PDM_REG_STATUS_WC               0x00000000u

#define PDM_REG_IRQ_STATUS_RESET        0x00000000u
#define PDM_REG_IRQ_STATUS_RW           0x00000000u
#define PDM_REG_IRQ_STATUS_RO           0x00000000u
#define PDM_REG_IRQ_STATUS_W1C          0x0000FFFFu
#define PDM_REG_IRQ_STATUS_W1S          0x00000000u
#define PDM_REG_IRQ_STATUS_WC           0x00000000u

#define PDM_REG_IRQ_ENABLE_RESET        0x00000000u
#define PDM_REG_IRQ_ENABLE_RW           0x0000FFFFu
#define PDM_REG_IRQ_ENABLE_RO           0x00000000u
#define PDM_REG_IRQ_ENABLE_W1C          0x00000000u
#define PDM_REG_IRQ_ENABLE_W1S          0x00000000u
#define PDM_REG_IRQ_ENABLE_WC           0x00000000u

#define PDM_REG_DECERR_ADDR_RESET       0x00000000u
#define PDM_REG_DECERR_ADDR_RW          0x00000000u
#define PDM_REG_DECERR_ADDR_RO          0xFFFFFFC0u
#define PDM_REG_DECERR_ADDR_W1C         0x00000000u
#define PDM_REG_DECERR_ADDR_W1S         0x00000000u
#define PDM_REG_DECERR_ADDR_WC          0x00000000u

#define PDM_REG_DECERR_INFO_RESET       0x00000000u
#define PDM_REG_DECERR_INFO_RW          0x00000000u
#define PDM_REG_DECERR_INFO_RO          0xFFFF0013u
#define PDM_REG_DECERR_INFO_W1C         0x00000000u
#define PDM_REG_DECERR_INFO_W1S         0x00000000u
#define PDM_REG_DECERR_INFO_WC          0x00000000u

#define PDM_REG_SCHED_WM_RESET          0x00000410u
#define PDM_REG_SCHED_WM_RW             0x00003F3Fu
#define PDM_REG_SCHED_WM_RO             0x00000000u
#define PDM_REG_SCHED_WM_W1C            0x00000000u
#define PDM_REG_SCHED_WM_W1S            0x00000000u
#define PDM_REG_SCHED_WM_WC             0x00000000u

#define PDM_REG_SCHED_STARVE_RESET      0x00000400u
#define PDM_REG_SCHED_STARVE_RW         0x0000FFFFu
#define PDM_REG_SCHED_STARVE_RO         0x00000000u
#define PDM_REG_SCHED_STARVE_W1C        0x00000000u
#define PDM_REG_SCHED_STARVE_W1S        0x00000000u
#define PDM_REG_SCHED_STARVE_WC         0x00000000u

#define PDM_REG_SCHED_QOS_RESET         0x0000000Cu
#define PDM_REG_SCHED_QOS_RW            0x0000000Fu
#define PDM_REG_SCHED_QOS_RO            0x00000000u
#define PDM_REG_SCHED_QOS_W1C           0x00000000u
#define PDM_REG_SCHED_QOS_W1S           0x00000000u
#define PDM_REG_SCHED_QOS_WC            0x00000000u

#define PDM_REG_ARB_AGE_RESET           0x00000040u
#define PDM_REG_ARB_AGE_RW              0x0000FFFFu
#define PDM_REG_ARB_AGE_RO              0x00000000u
#define PDM_REG_ARB_AGE_W1C             0x00000000u
#define PDM_REG_ARB_AGE_W1S             0x00000000u
#define PDM_REG_ARB_AGE_WC              0x00000000u

#define PDM_REG_PORT_QOS_RESET          0x00000000u
#define PDM_REG_PORT_QOS_RW             0x0000FFFFu
#define PDM_REG_PORT_QOS_RO             0x00000000u
#define PDM_REG_PORT_QOS_W1C            0x00000000u
#define PDM_REG_PORT_QOS_W1S            0x00000000u
#define PDM_REG_PORT_QOS_WC             0x00000000u

#define PDM_REG_REF_CFG_RESET           0x00003038u
#define PDM_REG_REF_CFG_RW              0x00007F7Fu
#define PDM_REG_REF_CFG_RO              0x00000000u
#define PDM_REG_REF_CFG_W1C             0x00000000u
#define PDM_REG_REF_CFG_W1S             0x00000000u
#define PDM_REG_REF_CFG_WC              0x00000000u

#define PDM_REG_INIT_RESET_RESET        0x00002710u
#define PDM_REG_INIT_RESET_RW           0x00FFFFFFu
#define PDM_REG_INIT_RESET_RO           0x00000000u
#define PDM_REG_INIT_RESET_W1C          0x00000000u
#define PDM_REG_INIT_RESET_W1S          0x00000000u
#define PDM_REG_INIT_RESET_WC           0x00000000u

#define PDM_REG_INIT_CKE_RESET          0x00002710u
#define PDM_REG_INIT_CKE_RW             0x00FFFFFFu
#define PDM_REG_INIT_CKE_RO             0x00000000u
#define PDM_REG_INIT_CKE_W1C            0x00000000u
#define PDM_REG_INIT_CKE_W1S            0x00000000u
#define PDM_REG_INIT_CKE_WC             0x00000000u

#define PDM_REG_INIT_CMD_RESET          0x00000064u
#define PDM_REG_INIT_CMD_RW             0x00FFFFFFu
#define PDM_REG_INIT_CMD_RO             0x00000000u
#define PDM_REG_INIT_CMD_W1C            0x00000000u
#define PDM_REG_INIT_CMD_W1S            0x00000000u
#define PDM_REG_INIT_CMD_WC             0x00000000u

#define PDM_REG_MR4_STATUS_RESET        0x00002222u
#define PDM_REG_MR4_STATUS_RW           0x00000000u
#define PDM_REG_MR4_STATUS_RO           0x00007777u
#define PDM_REG_MR4_STATUS_W1C          0x00000000u
#define PDM_REG_MR4_STATUS_W1S          0x00000000u
#define PDM_REG_MR4_STATUS_WC           0x00000000u

#define PDM_REG_ECC_CTRL_RESET          0x00000000u
#define PDM_REG_ECC_CTRL_RW             0x00000001u
#define PDM_REG_ECC_CTRL_RO             0x00000000u
#define PDM_REG_ECC_CTRL_W1C            0x00000000u
#define PDM_REG_ECC_CTRL_W1S            0x00000000u
#define PDM_REG_ECC_CTRL_WC             0x00000000u

#define PDM_REG_ECC_CE_LIMIT_RESET      0x00000000u
#define PDM_REG_ECC_CE_LIMIT_RW         0x0000FFFFu
#define PDM_REG_ECC_CE_LIMIT_RO         0x00000000u
#define PDM_REG_ECC_CE_LIMIT_W1C        0x00000000u
#define PDM_REG_ECC_CE_LIMIT_W1S        0x00000000u
#define PDM_REG_ECC_CE_LIMIT_WC         0x00000000u

#define PDM_REG_ECC_COUNT0_RESET        0x00000000u
#define PDM_REG_ECC_COUNT0_RW           0x00000000u
#define PDM_REG_ECC_COUNT0_RO           0x00000000u
#define PDM_REG_ECC_COUNT0_W1C          0x00000000u
#define PDM_REG_ECC_COUNT0_W1S          0x00000000u
#define PDM_REG_ECC_COUNT0_WC           0xFFFFFFFFu

#define PDM_REG_ECC_COUNT1_RESET        0x00000000u
#define PDM_REG_ECC_COUNT1_RW           0x00000000u
#define PDM_REG_ECC_COUNT1_RO           0x00000000u
#define PDM_REG_ECC_COUNT1_W1C          0x00000000u
#define PDM_REG_ECC_COUNT1_W1S          0x00000000u
#define PDM_REG_ECC_COUNT1_WC           0xFFFFFFFFu

#define PDM_REG_ECC_CE_ADDR0_RESET      0x00000000u
#define PDM_REG_ECC_CE_ADDR0_RW         0x00000000u
#define PDM_REG_ECC_CE_ADDR0_RO         0x01FFFFFFu
#define PDM_REG_ECC_CE_ADDR0_W1C        0x00000000u
#define PDM_REG_ECC_CE_ADDR0_W1S        0x00000000u
#define PDM_REG_ECC_CE_ADDR0_WC         0x00000000u

#define PDM_REG_ECC_CE_INFO0_RESET      0x00000000u
#define PDM_REG_ECC_CE_INFO0_RW         0x00000000u
#define PDM_REG_ECC_CE_INFO0_RO         0x000037FFu
#define PDM_REG_ECC_CE_INFO0_W1C        0x00000000u
#define PDM_REG_ECC_CE_INFO0_W1S        0x00000000u
#define PDM_REG_ECC_CE_INFO0_WC         0x00000000u

#define PDM_REG_ECC_UE_ADDR0_RESET      0x00000000u
#define PDM_REG_ECC_UE_ADDR0_RW         0x00000000u
#define PDM_REG_ECC_UE_ADDR0_RO         0x01FFFFFFu
#define PDM_REG_ECC_UE_ADDR0_W1C        0x00000000u
#define PDM_REG_ECC_UE_ADDR0_W1S        0x00000000u
#define PDM_REG_ECC_UE_ADDR0_WC         0x00000000u

#define PDM_REG_ECC_UE_INFO0_RESET      0x00000000u
#define PDM_REG_ECC_UE_INFO0_RW         0x00000000u
#define PDM_REG_ECC_UE_INFO0_RO         0x000037FFu
#define PDM_REG_ECC_UE_INFO0_W1C        0x00000000u
#define PDM_REG_ECC_UE_INFO0_W1S        0x00000000u
#define PDM_REG_ECC_UE_INFO0_WC         0x00000000u

#define PDM_REG_ECC_CE_ADDR1_RESET      0x00000000u
#define PDM_REG_ECC_CE_ADDR1_RW         0x00000000u
#define PDM_REG_ECC_CE_ADDR1_RO         0x01FFFFFFu
#define PDM_REG_ECC_CE_ADDR1_W1C        0x00000000u
#define PDM_REG_ECC_CE_ADDR1_W1S        0x00000000u
#define PDM_REG_ECC_CE_ADDR1_WC         0x00000000u

#define PDM_REG_ECC_CE_INFO1_RESET      0x00000000u
#define PDM_REG_ECC_CE_INFO1_RW         0x00000000u
#define PDM_REG_ECC_CE_INFO1_RO         0x000037FFu
#define PDM_REG_ECC_CE_INFO1_W1C        0x00000000u
#define PDM_REG_ECC_CE_INFO1_W1S        0x00000000u
#define PDM_REG_ECC_CE_INFO1_WC         0x00000000u

#define PDM_REG_ECC_UE_ADDR1_RESET      0x00000000u
#define PDM_REG_ECC_UE_ADDR1_RW         0x00000000u
#define PDM_REG_ECC_UE_ADDR1_RO         0x01FFFFFFu
#define PDM_REG_ECC_UE_ADDR1_W1C        0x00000000u
#define PDM_REG_ECC_UE_ADDR1_W1S        0x00000000u
#define PDM_REG_ECC_UE_ADDR1_WC         0x00000000u

#define PDM_REG_ECC_UE_INFO1_RESET      0x00000000u
#define PDM_REG_ECC_UE_INFO1_RW         0x00000000u
#define PDM_REG_ECC_UE_INFO1_RO         0x000037FFu
#define PDM_REG_ECC_UE_INFO1_W1C        0x00000000u
#define PDM_REG_ECC_UE_INFO1_W1S        0x00000000u
#define PDM_REG_ECC_UE_INFO1_WC         0x00000000u

#define PDM_REG_ECC_POISON_RESET        0x00000000u
#define PDM_REG_ECC_POISON_RW           0x00000000u
#define PDM_REG_ECC_POISON_RO           0xFFFFFFFFu
#define PDM_REG_ECC_POISON_W1C          0x00000000u
#define PDM_REG_ECC_POISON_W1S          0x00000000u
#define PDM_REG_ECC_POISON_WC           0x00000000u

#define PDM_REG_FSW_CTRL_RESET          0x0000CF00u
#define PDM_REG_FSW_CTRL_RW             0x0000CF30u
#define PDM_REG_FSW_CTRL_RO             0x00000000u
#define PDM_REG_FSW_CTRL_W1C            0x00000000u
#define PDM_REG_FSW_CTRL_W1S            0x00000001u
#define PDM_REG_FSW_CTRL_WC             0x00000000u

#define PDM_REG_FSW_STATUS_RESET        0x00000000u
#define PDM_REG_FSW_STATUS_RW           0x00000000u
#define PDM_REG_FSW_STATUS_RO           0xD773731Fu
#define PDM_REG_FSW_STATUS_W1C          0x00000000u
#define PDM_REG_FSW_STATUS_W1S          0x00000000u
#define PDM_REG_FSW_STATUS_WC           0x00000000u

#define PDM_REG_FSW_TIMEOUT0_RESET      0xFFFFFFFFu
#define PDM_REG_FSW_TIMEOUT0_RW         0xFFFFFFFFu
#define PDM_REG_FSW_TIMEOUT0_RO         0x00000000u
#define PDM_REG_FSW_TIMEOUT0_W1C        0x00000000u
#define PDM_REG_FSW_TIMEOUT0_W1S        0x00000000u
#define PDM_REG_FSW_TIMEOUT0_WC         0x00000000u

#define PDM_REG_FSW_TIMEOUT1_RESET      0x00FFFFFFu
#define PDM_REG_FSW_TIMEOUT1_RW         0x00FFFFFFu
#define PDM_REG_FSW_TIMEOUT1_RO         0x00000000u
#define PDM_REG_FSW_TIMEOUT1_W1C        0x00000000u
#define PDM_REG_FSW_TIMEOUT1_W1S        0x00000000u
#define PDM_REG_FSW_TIMEOUT1_WC         0x00000000u

#define PDM_REG_CAT_CTRL_RESET          0x00000000u
#define PDM_REG_CAT_CTRL_RW             0x00000F30u
#define PDM_REG_CAT_CTRL_RO             0x00000000u
#define PDM_REG_CAT_CTRL_W1C            0x00000000u
#define PDM_REG_CAT_CTRL_W1S            0x00000001u
#define PDM_REG_CAT_CTRL_WC             0x00000000u

#define PDM_REG_CAT_CFG0_RESET          0x04447C00u
#define PDM_REG_CAT_CFG0_RW             0x3FFF7F7Fu
#define PDM_REG_CAT_CFG0_RO             0x00000000u
#define PDM_REG_CAT_CFG0_W1C            0x00000000u
#define PDM_REG_CAT_CFG0_W1S            0x00000000u
#define PDM_REG_CAT_CFG0_WC             0x00000000u

#define PDM_REG_CAT_CFG1_RESET          0x10040810u
#define PDM_REG_CAT_CFG1_RW             0x7F0FFFFFu
#define PDM_REG_CAT_CFG1_RO             0x00000000u
#define PDM_REG_CAT_CFG1_W1C            0x00000000u
#define PDM_REG_CAT_CFG1_W1S            0x00000000u
#define PDM_REG_CAT_CFG1_WC             0x00000000u

#define PDM_REG_CAT_STATUS_RESET        0x00000000u
#define PDM_REG_CAT_STATUS_RW           0x00000000u
#define PDM_REG_CAT_STATUS_RO           0x000000FFu
#define PDM_REG_CAT_STATUS_W1C          0x00000000u
#define PDM_REG_CAT_STATUS_W1S          0x00000000u
#define PDM_REG_CAT_STATUS_WC           0x00000000u

#define PDM_REG_SCRUB_CTRL_RESET        0x00000000u
#define PDM_REG_SCRUB_CTRL_RW           0x00000001u
#define PDM_REG_SCRUB_CTRL_RO           0x00000000u
#define PDM_REG_SCRUB_CTRL_W1C          0x00000000u
#define PDM_REG_SCRUB_CTRL_W1S          0x00000000u
#define PDM_REG_SCRUB_CTRL_WC           0x00000000u

#define PDM_REG_SCRUB_INTERVAL_RESET    0x00000400u
#define PDM_REG_SCRUB_INTERVAL_RW       0x00FFFFFFu
#define PDM_REG_SCRUB_INTERVAL_RO       0x00000000u
#define PDM_REG_SCRUB_INTERVAL_W1C      0x00000000u
#define PDM_REG_SCRUB_INTERVAL_W1S      0x00000000u
#define PDM_REG_SCRUB_INTERVAL_WC       0x00000000u

#define PDM_REG_SCRUB_START_RESET       0x00000000u
#define PDM_REG_SCRUB_START_RW          0x01FFFFFFu
#define PDM_REG_SCRUB_START_RO          0x00000000u
#define PDM_REG_SCRUB_START_W1C         0x00000000u
#define PDM_REG_SCRUB_START_W1S         0x00000000u
#define PDM_REG_SCRUB_START_WC          0x00000000u

#define PDM_REG_SCRUB_END_RESET         0x01FFFFFFu
#define PDM_REG_SCRUB_END_RW            0x01FFFFFFu
#define PDM_REG_SCRUB_END_RO            0x00000000u
#define PDM_REG_SCRUB_END_W1C           0x00000000u
#define PDM_REG_SCRUB_END_W1S           0x00000000u
#define PDM_REG_SCRUB_END_WC            0x00000000u

#define PDM_REG_SCRUB_POS0_RESET        0x00000000u
#define PDM_REG_SCRUB_POS0_RW           0x00000000u
#define PDM_REG_SCRUB_POS0_RO           0x01FFFFFFu
#define PDM_REG_SCRUB_POS0_W1C          0x00000000u
#define PDM_REG_SCRUB_POS0_W1S          0x00000000u
#define PDM_REG_SCRUB_POS0_WC           0x00000000u

#define PDM_REG_SCRUB_POS1_RESET        0x00000000u
#define PDM_REG_SCRUB_POS1_RW           0x00000000u
#define PDM_REG_SCRUB_POS1_RO           0x01FFFFFFu
#define PDM_REG_SCRUB_POS1_W1C          0x00000000u
#define PDM_REG_SCRUB_POS1_W1S          0x00000000u
#define PDM_REG_SCRUB_POS1_WC           0x00000000u

#define PDM_REG_SCRUB_PASSES_RESET      0x00000000u
#define PDM_REG_SCRUB_PASSES_RW         0x00000000u
#define PDM_REG_SCRUB_PASSES_RO         0xFFFFFFFFu
#define PDM_REG_SCRUB_PASSES_W1C        0x00000000u
#define PDM_REG_SCRUB_PASSES_W1S        0x00000000u
#define PDM_REG_SCRUB_PASSES_WC         0x00000000u

#define PDM_REG_SCRUB_COUNT0_RESET      0x00000000u
#define PDM_REG_SCRUB_COUNT0_RW         0x00000000u
#define PDM_REG_SCRUB_COUNT0_RO         0x00000000u
#define PDM_REG_SCRUB_COUNT0_W1C        0x00000000u
#define PDM_REG_SCRUB_COUNT0_W1S        0x00000000u
#define PDM_REG_SCRUB_COUNT0_WC         0xFFFFFFFFu

#define PDM_REG_SCRUB_COUNT1_RESET      0x00000000u
#define PDM_REG_SCRUB_COUNT1_RW         0x00000000u
#define PDM_REG_SCRUB_COUNT1_RO         0x00000000u
#define PDM_REG_SCRUB_COUNT1_W1C        0x00000000u
#define PDM_REG_SCRUB_COUNT1_W1S        0x00000000u
#define PDM_REG_SCRUB_COUNT1_WC         0xFFFFFFFFu

#define PDM_REG_ECC_FIRST_ADDR0_RESET   0x00000000u
#define PDM_REG_ECC_FIRST_ADDR0_RW      0x00000000u
#define PDM_REG_ECC_FIRST_ADDR0_RO      0x01FFFFFFu
#define PDM_REG_ECC_FIRST_ADDR0_W1C     0x00000000u
#define PDM_REG_ECC_FIRST_ADDR0_W1S     0x00000000u
#define PDM_REG_ECC_FIRST_ADDR0_WC      0x00000000u

#define PDM_REG_ECC_FIRST_INFO0_RESET   0x00000000u
#define PDM_REG_ECC_FIRST_INFO0_RW      0x00000000u
#define PDM_REG_ECC_FIRST_INFO0_RO      0x0000F7FFu
#define PDM_REG_ECC_FIRST_INFO0_W1C     0x00000000u
#define PDM_REG_ECC_FIRST_INFO0_W1S     0x00000000u
#define PDM_REG_ECC_FIRST_INFO0_WC      0x00000000u

#define PDM_REG_ECC_FIRST_ADDR1_RESET   0x00000000u
#define PDM_REG_ECC_FIRST_ADDR1_RW      0x00000000u
#define PDM_REG_ECC_FIRST_ADDR1_RO      0x01FFFFFFu
#define PDM_REG_ECC_FIRST_ADDR1_W1C     0x00000000u
#define PDM_REG_ECC_FIRST_ADDR1_W1S     0x00000000u
#define PDM_REG_ECC_FIRST_ADDR1_WC      0x00000000u

#define PDM_REG_ECC_FIRST_INFO1_RESET   0x00000000u
#define PDM_REG_ECC_FIRST_INFO1_RW      0x00000000u
#define PDM_REG_ECC_FIRST_INFO1_RO      0x0000F7FFu
#define PDM_REG_ECC_FIRST_INFO1_W1C     0x00000000u
#define PDM_REG_ECC_FIRST_INFO1_W1S     0x00000000u
#define PDM_REG_ECC_FIRST_INFO1_WC      0x00000000u

#define PDM_REG_CAT_FAIL_LOG_RESET      0x00000000u
#define PDM_REG_CAT_FAIL_LOG_RW         0x00000000u
#define PDM_REG_CAT_FAIL_LOG_RO         0xFFFF003Fu
#define PDM_REG_CAT_FAIL_LOG_W1C        0x00000000u
#define PDM_REG_CAT_FAIL_LOG_W1S        0x00000000u
#define PDM_REG_CAT_FAIL_LOG_WC         0x00000000u

#define PDM_REG_FSW_ABORT_LOG_RESET     0x00000000u
#define PDM_REG_FSW_ABORT_LOG_RW        0x00000000u
#define PDM_REG_FSW_ABORT_LOG_RO        0xFFFF0337u
#define PDM_REG_FSW_ABORT_LOG_W1C       0x00000000u
#define PDM_REG_FSW_ABORT_LOG_W1S       0x00000000u
#define PDM_REG_FSW_ABORT_LOG_WC        0x00000000u

#define PDM_REG_FSW_FATAL_LOG_RESET     0x00000000u
#define PDM_REG_FSW_FATAL_LOG_RW        0x00000000u
#define PDM_REG_FSW_FATAL_LOG_RO        0x00010733u
#define PDM_REG_FSW_FATAL_LOG_W1C       0x00000000u
#define PDM_REG_FSW_FATAL_LOG_W1S       0x00000000u
#define PDM_REG_FSW_FATAL_LOG_WC        0x00000000u

#define PDM_REG_REF_DEBT_RESET          0x00000000u
#define PDM_REG_REF_DEBT_RW             0x00000000u
#define PDM_REG_REF_DEBT_RO             0xFFFFFFFFu
#define PDM_REG_REF_DEBT_W1C            0x00000000u
#define PDM_REG_REF_DEBT_W1S            0x00000000u
#define PDM_REG_REF_DEBT_WC             0x00000000u

#define PDM_REG_REF_DEBT_MAX_RESET      0x00000000u
#define PDM_REG_REF_DEBT_MAX_RW         0x00000000u
#define PDM_REG_REF_DEBT_MAX_RO         0x00000000u
#define PDM_REG_REF_DEBT_MAX_W1C        0x00000000u
#define PDM_REG_REF_DEBT_MAX_W1S        0x00000000u
#define PDM_REG_REF_DEBT_MAX_WC         0xFFFFFFFFu

#define PDM_REG_REF_ALARM_RESET         0x00000034u
#define PDM_REG_REF_ALARM_RW            0x0000007Fu
#define PDM_REG_REF_ALARM_RO            0x00000000u
#define PDM_REG_REF_ALARM_W1C           0x00000000u
#define PDM_REG_REF_ALARM_W1S           0x00000000u
#define PDM_REG_REF_ALARM_WC            0x00000000u

#define PDM_ID_VALUE                0x50444D43u

/* CTRL */
#define PDM_CTRL_INIT_START         0u
#define PDM_CTRL_INIT_START_MASK    0x00000001u
#define PDM_CTRL_TWO_RANKS          1u
#define PDM_CTRL_TWO_RANKS_MASK     0x00000002u
#define PDM_CTRL_ROW_BITS           2u
#define PDM_CTRL_ROW_BITS_MASK      0x0000000Cu
#define PDM_CTRL_BANK_XOR           4u
#define PDM_CTRL_BANK_XOR_MASK      0x00000010u
#define PDM_CTRL_BOOT_SP            6u
#define PDM_CTRL_BOOT_SP_MASK       0x000000C0u
#define PDM_CTRL_REF_EN             8u
#define PDM_CTRL_REF_EN_MASK        0x00000100u
#define PDM_CTRL_MR4_EN             9u
#define PDM_CTRL_MR4_EN_MASK        0x00000200u
#define PDM_CTRL_ZQ_EN              10u
#define PDM_CTRL_ZQ_EN_MASK         0x00000400u

/* ROW_BITS codes */
#define PDM_ROWS_14                 0u
#define PDM_ROWS_15                 1u
#define PDM_ROWS_16                 2u

/* STATUS */
#define PDM_STATUS_INIT_DONE        0u
#define PDM_STATUS_INIT_DONE_MASK   0x00000001u
#define PDM_STATUS_INIT_BUSY        1u
#define PDM_STATUS_INIT_BUSY_MASK   0x00000002u
#define PDM_STATUS_CUR_SP           2u
#define PDM_STATUS_CUR_SP_MASK      0x0000000Cu
#define PDM_STATUS_CH0_IDLE         4u
#define PDM_STATUS_CH0_IDLE_MASK    0x00000010u
#define PDM_STATUS_CH1_IDLE         5u
#define PDM_STATUS_CH1_IDLE_MASK    0x00000020u
#define PDM_STATUS_ECC_ON           6u
#define PDM_STATUS_ECC_ON_MASK      0x00000040u
#define PDM_STATUS_ECC_BUSY         7u
#define PDM_STATUS_ECC_BUSY_MASK    0x00000080u
#define PDM_STATUS_FSW_BUSY         8u
#define PDM_STATUS_FSW_BUSY_MASK    0x00000100u
#define PDM_STATUS_SCRUB_ON         9u
#define PDM_STATUS_SCRUB_ON_MASK    0x00000200u
#define PDM_STATUS_DQT_BUSY         10u
#define PDM_STATUS_DQT_BUSY_MASK    0x00000400u
#define PDM_STATUS_INIT_FAIL        11u
#define PDM_STATUS_INIT_FAIL_MASK   0x00000800u

/* IRQ_STATUS and IRQ_ENABLE */
#define PDM_IRQ_W                   16u
#define PDM_IRQ_INIT_DONE           0u
#define PDM_IRQ_INIT_DONE_MASK      0x00000001u
#define PDM_IRQ_DECERR              1u
#define PDM_IRQ_DECERR_MASK         0x00000002u
#define PDM_IRQ_MR4                 2u
#define PDM_IRQ_MR4_MASK            0x00000004u
#define PDM_IRQ_ECC_CE              3u
#define PDM_IRQ_ECC_CE_MASK         0x00000008u
#define PDM_IRQ_ECC_UE              4u
#define PDM_IRQ_ECC_UE_MASK         0x00000010u
#define PDM_IRQ_FSW_DONE            5u
#define PDM_IRQ_FSW_DONE_MASK       0x00000020u
#define PDM_IRQ_FSW_ABORT           6u
#define PDM_IRQ_FSW_ABORT_MASK      0x00000040u
#define PDM_IRQ_FSW_FATAL           7u
#define PDM_IRQ_FSW_FATAL_MASK      0x00000080u
#define PDM_IRQ_FSW_REFUSED         8u
#define PDM_IRQ_FSW_REFUSED_MASK    0x00000100u
#define PDM_IRQ_CAT_DONE            9u
#define PDM_IRQ_CAT_DONE_MASK       0x00000200u
#define PDM_IRQ_CAT_FAIL            10u
#define PDM_IRQ_CAT_FAIL_MASK       0x00000400u
#define PDM_IRQ_ECC_LIMIT           11u
#define PDM_IRQ_ECC_LIMIT_MASK      0x00000800u
#define PDM_IRQ_REF_NEAR            12u
#define PDM_IRQ_REF_NEAR_MASK       0x00001000u
#define PDM_IRQ_INIT_REFUSED        13u
#define PDM_IRQ_INIT_REFUSED_MASK   0x00002000u
#define PDM_IRQ_DRIFT               14u
#define PDM_IRQ_DRIFT_MASK          0x00004000u
#define PDM_IRQ_DQT_FAIL            15u
#define PDM_IRQ_DQT_FAIL_MASK       0x00008000u

/* DECERR_INFO */
#define PDM_DECERR_PORT             0u
#define PDM_DECERR_PORT_MASK        0x00000003u
#define PDM_DECERR_WRITE            4u
#define PDM_DECERR_WRITE_MASK       0x00000010u
#define PDM_DECERR_COUNT            16u
#define PDM_DECERR_COUNT_MASK       0xFFFF0000u

/* SCHED_WM */
#define PDM_WM_HIGH                 0u
#define PDM_WM_HIGH_MASK            0x0000003Fu
#define PDM_WM_LOW                  8u
#define PDM_WM_LOW_MASK             0x00003F00u

/* SCHED_STARVE, SCHED_QOS, ARB_AGE */
#define PDM_STARVE_MASK             0x0000FFFFu
#define PDM_HIGH_QOS_MASK           0x0000000Fu
#define PDM_ARB_AGE_MASK            0x0000FFFFu

/* PORT_QOS, port p at shift 4 * p */
#define PDM_PORT_QOS_W              4u
#define PDM_PORT_QOS_MASK           0x0000000Fu
#define PDM_PORT_QOS_SHIFT(p)       (4u * (unsigned)(p))

/* REF_CFG */
#define PDM_REF_POSTPONE            0u
#define PDM_REF_POSTPONE_MASK       0x0000007Fu
#define PDM_REF_URGENT              8u
#define PDM_REF_URGENT_MASK         0x00007F00u

/* INIT_RESET, INIT_CKE, INIT_CMD */
#define PDM_INIT_MASK               0x00FFFFFFu

/* MR4_STATUS, 3-bit rate of channel c rank r at shift 8 * c + 4 * r */
#define PDM_MR4_RATE_MASK           0x00000007u
#define PDM_MR4_RATE_SHIFT(c, r)    (8u * (unsigned)(c) + 4u * (unsigned)(r))

/* ECC_CTRL */
#define PDM_ECC_CTRL_EN             0u
#define PDM_ECC_CTRL_EN_MASK        0x00000001u

/* ECC_CE_LIMIT */
#define PDM_ECC_LIMIT               0u
#define PDM_ECC_LIMIT_MASK          0x0000FFFFu

/* ECC_COUNTn, counts of channel n saturating at 0xFFFF, cleared by any write */
#define PDM_ECC_COUNT_W             16u
#define PDM_ECC_COUNT_CE            0u
#define PDM_ECC_COUNT_CE_MASK       0x0000FFFFu
#define PDM_ECC_COUNT_UE            16u
#define PDM_ECC_COUNT_UE_MASK       0xFFFF0000u

/* ECC_CE_ADDRn, ECC_UE_ADDRn and ECC_FIRST_ADDRn, DRAM line of the logged word,
 * also the line layout of SCRUB_START, SCRUB_END and SCRUB_POSn */
#define PDM_ECC_ADDR_W              25u
#define PDM_ECC_ADDR_COL            0u
#define PDM_ECC_ADDR_COL_MASK       0x0000001Fu
#define PDM_ECC_ADDR_ROW            5u
#define PDM_ECC_ADDR_ROW_MASK       0x001FFFE0u
#define PDM_ECC_ADDR_BANK           21u
#define PDM_ECC_ADDR_BANK_MASK      0x00E00000u
#define PDM_ECC_ADDR_RANK           24u
#define PDM_ECC_ADDR_RANK_MASK      0x01000000u

/* ECC_CE_INFOn, ECC_UE_INFOn and ECC_FIRST_INFOn */
#define PDM_ECC_SYND_W              8u
#define PDM_ECC_WORD_W              3u
#define PDM_ECC_INFO_SYND           0u
#define PDM_ECC_INFO_SYND_MASK      0x000000FFu
#define PDM_ECC_INFO_WORD           8u
#define PDM_ECC_INFO_WORD_MASK      0x00000700u
#define PDM_ECC_INFO_RMW            12u
#define PDM_ECC_INFO_RMW_MASK       0x00001000u
#define PDM_ECC_INFO_SCRUB          13u
#define PDM_ECC_INFO_SCRUB_MASK     0x00002000u
#define PDM_ECC_INFO_UE             14u
#define PDM_ECC_INFO_UE_MASK        0x00004000u
#define PDM_ECC_INFO_VALID          15u
#define PDM_ECC_INFO_VALID_MASK     0x00008000u

/* ECC_POISON, poisoned words of channel c at shift 16 * c, saturating */
#define PDM_ECC_POISON_CH0          0u
#define PDM_ECC_POISON_CH1          16u
#define PDM_ECC_POISON_MASK         0x0000FFFFu
#define PDM_ECC_POISON_SHIFT(c)     (16u * (unsigned)(c))

/* FSW_CTRL, REQ is write one to start and reads zero */
#define PDM_FSW_CTRL_REQ            0u
#define PDM_FSW_CTRL_REQ_MASK       0x00000001u
#define PDM_FSW_CTRL_TARGET         4u
#define PDM_FSW_CTRL_TARGET_MASK    0x00000030u
#define PDM_FSW_CTRL_USABLE         8u
#define PDM_FSW_CTRL_USABLE_MASK    0x00000F00u
#define PDM_FSW_CTRL_RECOVERY       14u
#define PDM_FSW_CTRL_RECOVERY_MASK  0x0000C000u
#define PDM_FSW_CTRL_RESET          0x0000CF00u

/* FSW_STATUS */
#define PDM_FSW_ST_BUSY             0u
#define PDM_FSW_ST_BUSY_MASK        0x00000001u
#define PDM_FSW_ST_DONE             1u
#define PDM_FSW_ST_DONE_MASK        0x00000002u
#define PDM_FSW_ST_ABORTED          2u
#define PDM_FSW_ST_ABORTED_MASK     0x00000004u
#define PDM_FSW_ST_FATAL            3u
#define PDM_FSW_ST_FATAL_MASK       0x00000008u
#define PDM_FSW_ST_REFUSED          4u
#define PDM_FSW_ST_REFUSED_MASK     0x00000010u
#define PDM_FSW_ST_TARGET           8u
#define PDM_FSW_ST_TARGET_MASK      0x00000300u
#define PDM_FSW_ST_STEP             12u
#define PDM_FSW_ST_STEP_MASK        0x00007000u
#define PDM_FSW_ST_CAUSE            16u
#define PDM_FSW_ST_CAUSE_MASK       0x00030000u
#define PDM_FSW_ST_SLOT0_SP         20u
#define PDM_FSW_ST_SLOT0_SP_MASK    0x00300000u
#define PDM_FSW_ST_SLOT0_VALID      22u
#define PDM_FSW_ST_SLOT0_VALID_MASK 0x00400000u
#define PDM_FSW_ST_SLOT1_SP         24u
#define PDM_FSW_ST_SLOT1_SP_MASK    0x03000000u
#define PDM_FSW_ST_SLOT1_VALID      26u
#define PDM_FSW_ST_SLOT1_VALID_MASK 0x04000000u
#define PDM_FSW_ST_OP_SLOT          28u
#define PDM_FSW_ST_OP_SLOT_MASK     0x10000000u
#define PDM_FSW_ST_FATAL_STEP       30u
#define PDM_FSW_ST_FATAL_STEP_MASK  0xC0000000u

/* FSW_STATUS.ABORT_STEP values */
#define PDM_FSW_STEP_W              3u
#define PDM_FSW_STEP_NONE           0u
#define PDM_FSW_STEP_MRW            1u
#define PDM_FSW_STEP_PAYDOWN        2u
#define PDM_FSW_STEP_REF_WAIT       3u
#define PDM_FSW_STEP_DRAIN          4u
#define PDM_FSW_STEP_ACK            5u
#define PDM_FSW_STEP_READY          6u
#define PDM_FSW_STEP_DQT            7u

/* FSW_STATUS.ABORT_CAUSE values */
#define PDM_FSW_CAUSE_NONE          0u
#define PDM_FSW_CAUSE_TIMEOUT       1u
#define PDM_FSW_CAUSE_WRONG_TAG     2u
#define PDM_FSW_CAUSE_DQT_FAIL      3u

/* FSW_STATUS.FATAL_STEP values */
#define PDM_FSW_FATAL_NONE          0u
#define PDM_FSW_FATAL_ACK           1u
#define PDM_FSW_FATAL_READY         2u
#define PDM_FSW_FATAL_WITHDRAW      3u

/* FSW_TIMEOUT0 and FSW_TIMEOUT1, 8-bit fields in 256 ns ticks */
#define PDM_FSW_TO_W                8u
#define PDM_FSW_TO_MASK             0x000000FFu
#define PDM_FSW_TO_MRW              0u
#define PDM_FSW_TO_PAYDOWN          8u
#define PDM_FSW_TO_REF_WAIT         16u
#define PDM_FSW_TO_DRAIN            24u
#define PDM_FSW_TO_ACK              0u
#define PDM_FSW_TO_READY            8u
#define PDM_FSW_TO_WITHDRAW         16u

/* CAT_CTRL, START is write one to start and reads zero */
#define PDM_CAT_CTRL_START          0u
#define PDM_CAT_CTRL_START_MASK     0x00000001u
#define PDM_CAT_CTRL_TARGET         4u
#define PDM_CAT_CTRL_TARGET_MASK    0x00000030u
#define PDM_CAT_CTRL_NEEDS          8u
#define PDM_CAT_CTRL_NEEDS_MASK     0x00000F00u

/* CAT_CFG0 */
#define PDM_CAT_VREF_MIN            0u
#define PDM_CAT_VREF_MIN_MASK       0x0000007Fu
#define PDM_CAT_VREF_MAX            8u
#define PDM_CAT_VREF_MAX_MASK       0x00007F00u
#define PDM_CAT_VREF_STEP           16u
#define PDM_CAT_VREF_STEP_MASK      0x000F0000u
#define PDM_CAT_TAP_STEP            20u
#define PDM_CAT_TAP_STEP_MASK       0x00F00000u
#define PDM_CAT_MIN_WIDTH           24u
#define PDM_CAT_MIN_WIDTH_MASK      0x3F000000u
#define PDM_CAT_CFG0_RESET          0x04447C00u

/* CAT_CFG1 */
#define PDM_CAT_VREF_SETTLE         0u
#define PDM_CAT_VREF_SETTLE_MASK    0x000000FFu
#define PDM_CAT_DELAY_SETTLE        8u
#define PDM_CAT_DELAY_SETTLE_MASK   0x0000FF00u
#define PDM_CAT_PATTERNS            16u
#define PDM_CAT_PATTERNS_MASK       0x000F0000u
#define PDM_CAT_MARGIN              24u
#define PDM_CAT_MARGIN_MASK         0x7F000000u
#define PDM_CAT_CFG1_RESET          0x10040810u

/* CAT_STATUS */
#define PDM_CAT_ST_BUSY             0u
#define PDM_CAT_ST_BUSY_MASK        0x00000001u
#define PDM_CAT_ST_TARGET           1u
#define PDM_CAT_ST_TARGET_MASK      0x00000006u
#define PDM_CAT_ST_RANK             3u
#define PDM_CAT_ST_RANK_MASK        0x00000008u
#define PDM_CAT_ST_SESSIONS         4u
#define PDM_CAT_ST_SESSIONS_MASK    0x000000F0u
#define PDM_CAT_STATUS_W            8u

/* SCRUB_CTRL */
#define PDM_SCRUB_CTRL_EN           0u
#define PDM_SCRUB_CTRL_EN_MASK      0x00000001u

/* SCRUB_INTERVAL, SCRUB_START, SCRUB_END and SCRUB_POSn */
#define PDM_SCRUB_INTERVAL_W        24u
#define PDM_SCRUB_INTERVAL_MASK     0x00FFFFFFu
#define PDM_SCRUB_LINE_MASK         0x01FFFFFFu

/* SCRUB_PASSES, passes of channel c at shift 16 * c, saturating */
#define PDM_SCRUB_PASSES_CH0        0u
#define PDM_SCRUB_PASSES_CH1        16u
#define PDM_SCRUB_PASSES_MASK       0x0000FFFFu
#define PDM_SCRUB_PASSES_SHIFT(c)   (16u * (unsigned)(c))

/* SCRUB_COUNTn, saturating, cleared by any write */
#define PDM_SCRUB_COUNT_FIXED       0u
#define PDM_SCRUB_COUNT_FIXED_MASK  0x0000FFFFu
#define PDM_SCRUB_COUNT_UNCORR      16u
#define PDM_SCRUB_COUNT_UNCORR_MASK 0xFFFF0000u

/* CAT_FAIL_LOG */
#define PDM_CAT_FAIL_SP             0u
#define PDM_CAT_FAIL_SP_MASK        0x00000003u
#define PDM_CAT_FAIL_CHAN           2u
#define PDM_CAT_FAIL_CHAN_MASK      0x0000000Cu
#define PDM_CAT_FAIL_RANK           4u
#define PDM_CAT_FAIL_RANK_MASK      0x00000010u
#define PDM_CAT_FAIL_RETRY          5u
#define PDM_CAT_FAIL_RETRY_MASK     0x00000020u
#define PDM_CAT_FAIL_COUNT          16u
#define PDM_CAT_FAIL_COUNT_MASK     0xFFFF0000u

/* FSW_ABORT_LOG */
#define PDM_FSW_ABORT_STEP          0u
#define PDM_FSW_ABORT_STEP_MASK     0x00000007u
#define PDM_FSW_ABORT_TARGET        4u
#define PDM_FSW_ABORT_TARGET_MASK   0x00000030u
#define PDM_FSW_ABORT_CAUSE         8u
#define PDM_FSW_ABORT_CAUSE_MASK    0x00000300u
#define PDM_FSW_ABORT_COUNT         16u
#define PDM_FSW_ABORT_COUNT_MASK    0xFFFF0000u

/* FSW_FATAL_LOG */
#define PDM_FSW_FATAL_STEP          0u
#define PDM_FSW_FATAL_STEP_MASK     0x00000003u
#define PDM_FSW_FATAL_SP            4u
#define PDM_FSW_FATAL_SP_MASK       0x00000030u
#define PDM_FSW_FATAL_ABORT_STEP    8u
#define PDM_FSW_FATAL_ABORT_STEP_MASK 0x00000700u
#define PDM_FSW_FATAL_VALID         16u
#define PDM_FSW_FATAL_VALID_MASK    0x00010000u

/* REF_DEBT and REF_DEBT_MAX, 8-bit debt of channel c rank r at shift
 * 16 * c + 8 * r, two's complement in REF_DEBT */
#define PDM_REF_DEBT_W              8u
#define PDM_REF_DEBT_MASK           0x000000FFu
#define PDM_REF_DEBT_SHIFT(c, r)    (16u * (unsigned)(c) + 8u * (unsigned)(r))

/* REF_ALARM */
#define PDM_REF_ALARM_LEVEL         0u
#define PDM_REF_ALARM_LEVEL_MASK    0x0000007Fu

/* REF_RATE values */
#define PDM_RATE_4X                 0u
#define PDM_RATE_2X                 1u
#define PDM_RATE_1X                 2u
#define PDM_RATE_HALF               3u
#define PDM_RATE_QUARTER            4u
#define PDM_RATE_DERATE             5u
#define PDM_RATE_HOT                6u

/* -----------------------------------------------------------------------------
 * Set-point blocks: base + index * stride
 * ----------------------------------------------------------------------------- */
#define PDM_NUM_SP                  4u
#define PDM_REG_SP_BASE             0x100u
#define PDM_REG_SP_STRIDE           0x040u
#define PDM_SP_BASE                 0x100u
#define PDM_SP_STRIDE               0x040u
#define PDM_REG_SP(s, off)          (PDM_REG_SP_BASE + PDM_REG_SP_STRIDE * (unsigned)(s) + (off))

#define PDM_SP_TIM0                 0x00u
#define PDM_SP_TIM1                 0x04u
#define PDM_SP_TIM2                 0x08u
#define PDM_SP_TIM3                 0x0Cu
#define PDM_SP_TIM4                 0x10u
#define PDM_SP_TIM5                 0x14u
#define PDM_SP_TZQCAL               0x18u
#define PDM_SP_TREFI                0x1Cu
#define PDM_SP_MR4_INTERVAL         0x20u
#define PDM_SP_ZQ_INTERVAL          0x24u
#define PDM_SP_PERIOD               0x28u
#define PDM_SP_TFC                  0x2Cu
#define PDM_SP_MR_RANK0             0x30u
#define PDM_SP_MR_RANK1             0x34u
#define PDM_SP_VREF_CA              0x38u
#define PDM_SP_CA_DELAY             0x3Cu

/* Set-point reset values and access masks, every field RW */
#define PDM_SP_TIM0_RESET               0xFFFFFFFFu
#define PDM_SP_TIM0_RW                  0xFFFFFFFFu
#define PDM_SP_TIM0_RO                  0x00000000u
#define PDM_SP_TIM0_W1C                 0x00000000u
#define PDM_SP_TIM0_W1S                 0x00000000u
#define PDM_SP_TIM0_WC                  0x00000000u

#define PDM_SP_TIM1_RESET               0xFFFFFFFFu
#define PDM_SP_TIM1_RW                  0xFFFFFFFFu
#define PDM_SP_TIM1_RO                  0x00000000u
#define PDM_SP_TIM1_W1C                 0x00000000u
#define PDM_SP_TIM1_W1S                 0x00000000u
#define PDM_SP_TIM1_WC                  0x00000000u

#define PDM_SP_TIM2_RESET               0xFFFFFFFFu
#define PDM_SP_TIM2_RW                  0xFFFFFFFFu
#define PDM_SP_TIM2_RO                  0x00000000u
#define PDM_SP_TIM2_W1C                 0x00000000u
#define PDM_SP_TIM2_W1S                 0x00000000u
#define PDM_SP_TIM2_WC                  0x00000000u

#define PDM_SP_TIM3_RESET               0xFFFFFFFFu
#define PDM_SP_TIM3_RW                  0xFFFFFFFFu
#define PDM_SP_TIM3_RO                  0x00000000u
#define PDM_SP_TIM3_W1C                 0x00000000u
#define PDM_SP_TIM3_W1S                 0x00000000u
#define PDM_SP_TIM3_WC                  0x00000000u

#define PDM_SP_TIM4_RESET               0xFFFFFFFFu
#define PDM_SP_TIM4_RW                  0xFFFFFFFFu
#define PDM_SP_TIM4_RO                  0x00000000u
#define PDM_SP_TIM4_W1C                 0x00000000u
#define PDM_SP_TIM4_W1S                 0x00000000u
#define PDM_SP_TIM4_WC                  0x00000000u

#define PDM_SP_TIM5_RESET               0x00FFFFFFu
#define PDM_SP_TIM5_RW                  0x00FFFFFFu
#define PDM_SP_TIM5_RO                  0x00000000u
#define PDM_SP_TIM5_W1C                 0x00000000u
#define PDM_SP_TIM5_W1S                 0x00000000u
#define PDM_SP_TIM5_WC                  0x00000000u

#define PDM_SP_TZQCAL_RESET             0x0000FFFFu
#define PDM_SP_TZQCAL_RW                0x0000FFFFu
#define PDM_SP_TZQCAL_RO                0x00000000u
#define PDM_SP_TZQCAL_W1C               0x00000000u
#define PDM_SP_TZQCAL_W1S               0x00000000u
#define PDM_SP_TZQCAL_WC                0x00000000u

#define PDM_SP_TREFI_RESET              0x0000FFFFu
#define PDM_SP_TREFI_RW                 0x0001FFFFu
#define PDM_SP_TREFI_RO                 0x00000000u
#define PDM_SP_TREFI_W1C                0x00000000u
#define PDM_SP_TREFI_W1S                0x00000000u
#define PDM_SP_TREFI_WC                 0x00000000u

#define PDM_SP_MR4_INTERVAL_RESET       0x00FFFFFFu
#define PDM_SP_MR4_INTERVAL_RW          0x00FFFFFFu
#define PDM_SP_MR4_INTERVAL_RO          0x00000000u
#define PDM_SP_MR4_INTERVAL_W1C         0x00000000u
#define PDM_SP_MR4_INTERVAL_W1S         0x00000000u
#define PDM_SP_MR4_INTERVAL_WC          0x00000000u

#define PDM_SP_ZQ_INTERVAL_RESET        0x00FFFFFFu
#define PDM_SP_ZQ_INTERVAL_RW           0x00FFFFFFu
#define PDM_SP_ZQ_INTERVAL_RO           0x00000000u
#define PDM_SP_ZQ_INTERVAL_W1C          0x00000000u
#define PDM_SP_ZQ_INTERVAL_W1S          0x00000000u
#define PDM_SP_ZQ_INTERVAL_WC           0x00000000u

#define PDM_SP_PERIOD_RESET             0x0000FFFFu
#define PDM_SP_PERIOD_RW                0x0000FFFFu
#define PDM_SP_PERIOD_RO                0x00000000u
#define PDM_SP_PERIOD_W1C               0x00000000u
#define PDM_SP_PERIOD_W1S               0x00000000u
#define PDM_SP_PERIOD_WC                0x00000000u

#define PDM_SP_TFC_RESET                0x0000FFFFu
#define PDM_SP_TFC_RW                   0x0000FFFFu
#define PDM_SP_TFC_RO                   0x00000000u
#define PDM_SP_TFC_W1C                  0x00000000u
#define PDM_SP_TFC_W1S                  0x00000000u
#define PDM_SP_TFC_WC                   0x00000000u

#define PDM_SP_MR_RANK0_RESET           0x00000000u
#define PDM_SP_MR_RANK0_RW              0x7FFFFFFFu
#define PDM_SP_MR_RANK0_RO              0x00000000u
#define PDM_SP_MR_RANK0_W1C             0x00000000u
#define PDM_SP_MR_RANK0_W1S             0x00000000u
#define PDM_SP_MR_RANK0_WC              0x00000000u

#define PDM_SP_MR_RANK1_RESET           0x00000000u
#define PDM_SP_MR_RANK1_RW              0x7FFFFFFFu
#define PDM_SP_MR_RANK1_RO              0x00000000u
#define PDM_SP_MR_RANK1_W1C             0x00000000u
#define PDM_SP_MR_RANK1_W1S             0x00000000u
#define PDM_SP_MR_RANK1_WC              0x00000000u

#define PDM_SP_VREF_CA_RESET            0x00000000u
#define PDM_SP_VREF_CA_RW               0x00007F7Fu
#define PDM_SP_VREF_CA_RO               0x00000000u
#define PDM_SP_VREF_CA_W1C              0x00000000u
#define PDM_SP_VREF_CA_W1S              0x00000000u
#define PDM_SP_VREF_CA_WC               0x00000000u

#define PDM_SP_CA_DELAY_RESET           0x00000000u
#define PDM_SP_CA_DELAY_RW              0x3F3F3F3Fu
#define PDM_SP_CA_DELAY_RO              0x00000000u
#define PDM_SP_CA_DELAY_W1C             0x00000000u
#define PDM_SP_CA_DELAY_W1S             0x00000000u
#define PDM_SP_CA_DELAY_WC              0x00000000u

/* Byte lanes of TIM0 to TIM5, 8 bits each */
#define PDM_TIM_MASK                0x000000FFu
#define PDM_TIM0_TRCD               0u
#define PDM_TIM0_TRPPB              8u
#define PDM_TIM0_TRPAB              16u
#define PDM_TIM0_TRAS               24u
#define PDM_TIM1_TRC                0u
#define PDM_TIM1_TRRD               8u
#define PDM_TIM1_TFAW               16u
#define PDM_TIM1_TRTP               24u
#define PDM_TIM2_TWRPRE             0u
#define PDM_TIM2_TCCD               8u
#define PDM_TIM2_TRTRS              16u
#define PDM_TIM2_TRTW               24u
#define PDM_TIM3_TWTR               0u
#define PDM_TIM3_TWTRR              8u
#define PDM_TIM3_TMRW               16u
#define PDM_TIM3_TMRD               24u
#define PDM_TIM4_TRFCPB             0u
#define PDM_TIM4_TRFCAB             8u
#define PDM_TIM4_TPBR2PBR           16u
#define PDM_TIM4_TMRR               24u
#define PDM_TIM5_TZQLAT             0u
#define PDM_TIM5_WL                 8u
#define PDM_TIM5_DERATE             16u

/* TZQCAL, TREFI, MR4_INTERVAL, ZQ_INTERVAL, PERIOD, TFC */
#define PDM_TZQCAL_MASK             0x0000FFFFu
#define PDM_TREFI_MASK              0x0000FFFFu
#define PDM_TREFI_ALL_BANK          16u
#define PDM_TREFI_ALL_BANK_MASK     0x00010000u
#define PDM_INTERVAL_MASK           0x00FFFFFFu
#define PDM_NS_MASK                 0x0000FFFFu

/* MR_RANK0 and MR_RANK1 */
#define PDM_MR_LATENCY              0u
#define PDM_MR_LATENCY_MASK         0x000000FFu
#define PDM_MR_NWR                  8u
#define PDM_MR_NWR_MASK             0x0000FF00u
#define PDM_MR_ODT_DQ               16u
#define PDM_MR_ODT_DQ_MASK          0x000F0000u
#define PDM_MR_ODT_CA               20u
#define PDM_MR_ODT_CA_MASK          0x00F00000u
#define PDM_MR_VREF_DQ              24u
#define PDM_MR_VREF_DQ_MASK         0x7F000000u

/* VREF_CA */
#define PDM_VREFCA_RANK0            0u
#define PDM_VREFCA_RANK0_MASK       0x0000007Fu
#define PDM_VREFCA_RANK1            8u
#define PDM_VREFCA_RANK1_MASK       0x00007F00u

/* CA_DELAY, 6-bit tap of channel c rank r at shift 16 * c + 8 * r */
#define PDM_CA_DELAY_CH1            16u
#define PDM_CA_DELAY_RANK1          8u
#define PDM_CA_DELAY_MASK           0x0000003Fu
#define PDM_CA_DELAY_SHIFT(c, r)    (16u * (unsigned)(c) + 8u * (unsigned)(r))

/* -----------------------------------------------------------------------------
 * Training results: base + index * stride, index 2c + r for channel c rank r
 * ----------------------------------------------------------------------------- */
#define PDM_REG_CAT_BASE            0x200u
#define PDM_REG_CAT_STRIDE          0x010u
#define PDM_CAT_RES_BASE            0x200u
#define PDM_CAT_RES_STRIDE          0x010u
#define PDM_REG_CAT(s, off)         (PDM_REG_CAT_BASE + PDM_REG_CAT_STRIDE * (unsigned)(s) + (off))

#define PDM_CAT_VREF                0x0u
#define PDM_CAT_WIDTH               0x4u
#define PDM_CAT_FLAGS               0x8u

/* Training result reset values and access masks, every field RW */
#define PDM_CAT_VREF_RESET              0x00000000u
#define PDM_CAT_VREF_RW                 0x7F7F7F7Fu
#define PDM_CAT_VREF_RO                 0x00000000u
#define PDM_CAT_VREF_W1C                0x00000000u
#define PDM_CAT_VREF_W1S                0x00000000u
#define PDM_CAT_VREF_WC                 0x00000000u

#define PDM_CAT_WIDTH_RESET             0x00000000u
#define PDM_CAT_WIDTH_RW                0x3F3F3F3Fu
#define PDM_CAT_WIDTH_RO                0x00000000u
#define PDM_CAT_WIDTH_W1C               0x00000000u
#define PDM_CAT_WIDTH_W1S               0x00000000u
#define PDM_CAT_WIDTH_WC                0x00000000u

#define PDM_CAT_FLAGS_RESET             0x00000000u
#define PDM_CAT_FLAGS_RW                0x000000FFu
#define PDM_CAT_FLAGS_RO                0x00000000u
#define PDM_CAT_FLAGS_W1C               0x00000000u
#define PDM_CAT_FLAGS_W1S               0x00000000u
#define PDM_CAT_FLAGS_WC                0x00000000u

/* CAT_VREF and CAT_WIDTH, field of index i at shift 8 * i */
#define PDM_CAT_VREF_MASK           0x0000007Fu
#define PDM_CAT_WIDTH_MASK          0x0000003Fu
#define PDM_CAT_SHIFT(c, r)         (8u * (2u * (unsigned)(c) + (unsigned)(r)))

/* CAT_FLAGS, bit of index i above each base */
#define PDM_CAT_TRAINED             0u
#define PDM_CAT_FAILED              4u

/* -----------------------------------------------------------------------------
 * DQ training and drift tracking
 * ----------------------------------------------------------------------------- */
#define PDM_REG_DQT_CTRL            0x240u
#define PDM_REG_DQT_CFG0            0x244u
#define PDM_REG_DQT_CFG1            0x248u
#define PDM_REG_DQT_CFG2            0x24Cu
#define PDM_REG_DQT_CFG3            0x250u
#define PDM_REG_DQT_STATUS          0x254u
#define PDM_REG_DQT_FAIL_LOG        0x258u
#define PDM_REG_DRIFT_STATUS0       0x2A0u
#define PDM_REG_DRIFT_STATUS1       0x2A4u
#define PDM_REG_DRIFT_STATUS2       0x2A8u
#define PDM_REG_DRIFT_STATUS3       0x2ACu
#define PDM_REG_DRIFT_STATUS(c, r)  (PDM_REG_DRIFT_STATUS0 + 4u * (2u * (unsigned)(c) + (unsigned)(r)))

#define PDM_REG_DQT_CTRL_RESET          0x00000000u
#define PDM_REG_DQT_CTRL_RW             0x00000006u
#define PDM_REG_DQT_CTRL_RO             0x00000000u
#define PDM_REG_DQT_CTRL_W1C            0x00000000u
#define PDM_REG_DQT_CTRL_W1S            0x00000001u
#define PDM_REG_DQT_CTRL_WC             0x00000000u

#define PDM_REG_DQT_CFG0_RESET          0x10100442u
#define PDM_REG_DQT_CFG0_RW             0xFFFFFFFFu
#define PDM_REG_DQT_CFG0_RO             0x00000000u
#define PDM_REG_DQT_CFG0_W1C            0x00000000u
#define PDM_REG_DQT_CFG0_W1S            0x00000000u
#define PDM_REG_DQT_CFG0_WC             0x00000000u

#define PDM_REG_DQT_CFG1_RESET          0x0C447F00u
#define PDM_REG_DQT_CFG1_RW             0x3FFF7F7Fu
#define PDM_REG_DQT_CFG1_RO             0x00000000u
#define PDM_REG_DQT_CFG1_W1C            0x00000000u
#define PDM_REG_DQT_CFG1_W1S            0x00000000u
#define PDM_REG_DQT_CFG1_WC             0x00000000u

#define PDM_REG_DQT_CFG2_RESET          0x00147F00u
#define PDM_REG_DQT_CFG2_RW             0x00FF7F7Fu
#define PDM_REG_DQT_CFG2_RO             0x00000000u
#define PDM_REG_DQT_CFG2_W1C            0x00000000u
#define PDM_REG_DQT_CFG2_W1S            0x00000000u
#define PDM_REG_DQT_CFG2_WC             0x00000000u

#define PDM_REG_DQT_CFG3_RESET          0x0000005Au
#define PDM_REG_DQT_CFG3_RW             0x0000FFFFu
#define PDM_REG_DQT_CFG3_RO             0x00000000u
#define PDM_REG_DQT_CFG3_W1C            0x00000000u
#define PDM_REG_DQT_CFG3_W1S            0x00000000u
#define PDM_REG_DQT_CFG3_WC             0x00000000u

#define PDM_REG_DQT_STATUS_RESET        0x00000000u
#define PDM_REG_DQT_STATUS_RW           0x000000FFu
#define PDM_REG_DQT_STATUS_RO           0x00000000u
#define PDM_REG_DQT_STATUS_W1C          0x00000000u
#define PDM_REG_DQT_STATUS_W1S          0x00000000u
#define PDM_REG_DQT_STATUS_WC           0x00000000u

#define PDM_REG_DQT_FAIL_LOG_RESET      0x00000000u
#define PDM_REG_DQT_FAIL_LOG_RW         0x00000000u
#define PDM_REG_DQT_FAIL_LOG_RO         0x000001FFu
#define PDM_REG_DQT_FAIL_LOG_W1C        0x00000000u
#define PDM_REG_DQT_FAIL_LOG_W1S        0x00000000u
#define PDM_REG_DQT_FAIL_LOG_WC         0x00000000u

#define PDM_REG_DRIFT_STATUS0_RESET     0x00000000u
#define PDM_REG_DRIFT_STATUS0_RW        0x00000000u
#define PDM_REG_DRIFT_STATUS0_RO        0x00FFFFFFu
#define PDM_REG_DRIFT_STATUS0_W1C       0x00000000u
#define PDM_REG_DRIFT_STATUS0_W1S       0x00000000u
#define PDM_REG_DRIFT_STATUS0_WC        0x00000000u

#define PDM_REG_DRIFT_STATUS1_RESET     0x00000000u
#define PDM_REG_DRIFT_STATUS1_RW        0x00000000u
#define PDM_REG_DRIFT_STATUS1_RO        0x00FFFFFFu
#define PDM_REG_DRIFT_STATUS1_W1C       0x00000000u
#define PDM_REG_DRIFT_STATUS1_W1S       0x00000000u
#define PDM_REG_DRIFT_STATUS1_WC        0x00000000u

#define PDM_REG_DRIFT_STATUS2_RESET     0x00000000u
#define PDM_REG_DRIFT_STATUS2_RW        0x00000000u
#define PDM_REG_DRIFT_STATUS2_RO        0x00FFFFFFu
#define PDM_REG_DRIFT_STATUS2_W1C       0x00000000u
#define PDM_REG_DRIFT_STATUS2_W1S       0x00000000u
#define PDM_REG_DRIFT_STATUS2_WC        0x00000000u

#define PDM_REG_DRIFT_STATUS3_RESET     0x00000000u
#define PDM_REG_DRIFT_STATUS3_RW        0x00000000u
#define PDM_REG_DRIFT_STATUS3_RO        0x00FFFFFFu
#define PDM_REG_DRIFT_STATUS3_W1C       0x00000000u
#define PDM_REG_DRIFT_STATUS3_W1S       0x00000000u
#define PDM_REG_DRIFT_STATUS3_WC        0x00000000u

/* DQT_CTRL */
#define PDM_DQT_CTRL_RETRAIN        0u
#define PDM_DQT_CTRL_RETRAIN_MASK   0x00000001u
#define PDM_DQT_CTRL_DQT_EN         1u
#define PDM_DQT_CTRL_DQT_EN_MASK    0x00000002u
#define PDM_DQT_CTRL_DRIFT_EN       2u
#define PDM_DQT_CTRL_DRIFT_EN_MASK  0x00000004u

/* DQT_CFG0 */
#define PDM_DQT_LEV_SAMPLES         0u
#define PDM_DQT_LEV_SAMPLES_MASK    0x0000000Fu
#define PDM_DQT_LEV_RUN             4u
#define PDM_DQT_LEV_RUN_MASK        0x000000F0u
#define PDM_DQT_LEV_SETTLE          8u
#define PDM_DQT_LEV_SETTLE_MASK     0x0000FF00u
#define PDM_DQT_DELAY_SETTLE        16u
#define PDM_DQT_DELAY_SETTLE_MASK   0x00FF0000u
#define PDM_DQT_VREF_SETTLE         24u
#define PDM_DQT_VREF_SETTLE_MASK    0xFF000000u

/* DQT_CFG1 */
#define PDM_DQT_RD_VREF_MIN         0u
#define PDM_DQT_RD_VREF_MIN_MASK    0x0000007Fu
#define PDM_DQT_RD_VREF_MAX         8u
#define PDM_DQT_RD_VREF_MAX_MASK    0x00007F00u
#define PDM_DQT_RD_VREF_STEP        16u
#define PDM_DQT_RD_VREF_STEP_MASK   0x000F0000u
#define PDM_DQT_TAP_STEP            20u
#define PDM_DQT_TAP_STEP_MASK       0x00F00000u
#define PDM_DQT_MIN_WIDTH           24u
#define PDM_DQT_MIN_WIDTH_MASK      0x3F000000u

/* DQT_CFG2 */
#define PDM_DQT_WR_VREF_MIN         0u
#define PDM_DQT_WR_VREF_MIN_MASK    0x0000007Fu
#define PDM_DQT_WR_VREF_MAX         8u
#define PDM_DQT_WR_VREF_MAX_MASK    0x00007F00u
#define PDM_DQT_WR_VREF_STEP        16u
#define PDM_DQT_WR_VREF_STEP_MASK   0x000F0000u
#define PDM_DQT_PATTERNS            20u
#define PDM_DQT_PATTERNS_MASK       0x00F00000u

/* DQT_CFG3 */
#define PDM_DQT_RD_PAT_A            0u
#define PDM_DQT_RD_PAT_A_MASK       0x000000FFu
#define PDM_DQT_RD_PAT_B            8u
#define PDM_DQT_RD_PAT_B_MASK       0x0000FF00u

/* DQT_STATUS, bit of set point s above each base */
#define PDM_DQT_ST_VALID            0u
#define PDM_DQT_ST_VALID_MASK       0x0000000Fu
#define PDM_DQT_ST_STALE            4u
#define PDM_DQT_ST_STALE_MASK       0x000000F0u

/* DQT_FAIL_LOG and its steps */
#define PDM_DQT_FAIL_VALID          0u
#define PDM_DQT_FAIL_VALID_MASK     0x00000001u
#define PDM_DQT_FAIL_SP             1u
#define PDM_DQT_FAIL_SP_MASK        0x00000006u
#define PDM_DQT_FAIL_CHAN           3u
#define PDM_DQT_FAIL_CHAN_MASK      0x00000008u
#define PDM_DQT_FAIL_RANK           4u
#define PDM_DQT_FAIL_RANK_MASK      0x00000010u
#define PDM_DQT_FAIL_STEP           5u
#define PDM_DQT_FAIL_STEP_MASK      0x00000060u
#define PDM_DQT_FAIL_LANE           7u
#define PDM_DQT_FAIL_LANE_MASK      0x00000080u
#define PDM_DQT_FAIL_RETRY          8u
#define PDM_DQT_FAIL_RETRY_MASK     0x00000100u
#define PDM_DQT_STEP_LEVEL          1u
#define PDM_DQT_STEP_READ           2u
#define PDM_DQT_STEP_WRITE          3u

/* DRIFT_STATUSn, n = 2c + r */
#define PDM_DRIFT_COUNT             0u
#define PDM_DRIFT_COUNT_MASK        0x0000FFFFu
#define PDM_DRIFT_CORR              16u
#define PDM_DRIFT_CORR_MASK         0x00FF0000u

/* Drift blocks: base + set point * stride */
#define PDM_REG_DRIFT_BASE          0x260u
#define PDM_REG_DRIFT_STRIDE        0x010u
#define PDM_DRIFT_BASE              0x260u
#define PDM_DRIFT_STRIDE            0x010u
#define PDM_REG_DRIFT(s, off)       (PDM_REG_DRIFT_BASE + PDM_REG_DRIFT_STRIDE * (unsigned)(s) + (off))

#define PDM_DRIFT_INTERVAL          0x0u
#define PDM_DRIFT_RUN               0x4u
#define PDM_DRIFT_LIMIT             0x8u

#define PDM_DRIFT_INTERVAL_RESET        0x00008000u
#define PDM_DRIFT_INTERVAL_RW           0x00FFFFFFu
#define PDM_DRIFT_INTERVAL_RO           0x00000000u
#define PDM_DRIFT_INTERVAL_W1C          0x00000000u
#define PDM_DRIFT_INTERVAL_W1S          0x00000000u
#define PDM_DRIFT_INTERVAL_WC           0x00000000u

#define PDM_DRIFT_RUN_RESET             0x00FF0100u
#define PDM_DRIFT_RUN_RW                0x00FFFFFFu
#define PDM_DRIFT_RUN_RO                0x00000000u
#define PDM_DRIFT_RUN_W1C               0x00000000u
#define PDM_DRIFT_RUN_W1S               0x00000000u
#define PDM_DRIFT_RUN_WC                0x00000000u

#define PDM_DRIFT_LIMIT_RESET           0x00000008u
#define PDM_DRIFT_LIMIT_RW              0x0000007Fu
#define PDM_DRIFT_LIMIT_RO              0x00000000u
#define PDM_DRIFT_LIMIT_W1C             0x00000000u
#define PDM_DRIFT_LIMIT_W1S             0x00000000u
#define PDM_DRIFT_LIMIT_WC              0x00000000u

/* DRIFT_RUN */
#define PDM_DRIFT_RUN_CYCLES        0u
#define PDM_DRIFT_RUN_CYCLES_MASK   0x0000FFFFu
#define PDM_DRIFT_TPC               16u
#define PDM_DRIFT_TPC_MASK          0x00FF0000u

/* DQ result blocks: base + (4 * set point + 2c + r) * stride */
#define PDM_REG_DQ_BASE             0x400u
#define PDM_REG_DQ_STRIDE           0x010u
#define PDM_DQ_RES_BASE             0x400u
#define PDM_DQ_RES_STRIDE           0x010u
#define PDM_REG_DQ(s, c, r, off)    (PDM_REG_DQ_BASE + PDM_REG_DQ_STRIDE * (4u * (unsigned)(s) + 2u * (unsigned)(c) + (unsigned)(r)) + (off))

#define PDM_DQ_WL                   0x0u
#define PDM_DQ_WR                   0x4u
#define PDM_DQ_RD                   0x8u
#define PDM_DQ_VREF                 0xCu

#define PDM_DQ_WL_RESET                 0x00000000u
#define PDM_DQ_WL_RW                    0x00003F3Fu
#define PDM_DQ_WL_RO                    0x00000000u
#define PDM_DQ_WL_W1C                   0x00000000u
#define PDM_DQ_WL_W1S                   0x00000000u
#define PDM_DQ_WL_WC                    0x00000000u

#define PDM_DQ_WR_RESET                 0x00000000u
#define PDM_DQ_WR_RW                    0x00003F3Fu
#define PDM_DQ_WR_RO                    0x00000000u
#define PDM_DQ_WR_W1C                   0x00000000u
#define PDM_DQ_WR_W1S                   0x00000000u
#define PDM_DQ_WR_WC                    0x00000000u

#define PDM_DQ_RD_RESET                 0x00000000u
#define PDM_DQ_RD_RW                    0x7F7F3F3Fu
#define PDM_DQ_RD_RO                    0x00000000u
#define PDM_DQ_RD_W1C                   0x00000000u
#define PDM_DQ_RD_W1S                   0x00000000u
#define PDM_DQ_RD_WC                    0x00000000u

#define PDM_DQ_VREF_RESET               0x00000000u
#define PDM_DQ_VREF_RW                  0xFFFF007Fu
#define PDM_DQ_VREF_RO                  0x00000000u
#define PDM_DQ_VREF_W1C                 0x00000000u
#define PDM_DQ_VREF_W1S                 0x00000000u
#define PDM_DQ_VREF_WC                  0x00000000u

/* DQ_WL, DQ_WR, DQ_RD and DQ_VREF */
#define PDM_DQ_LANE1                8u
#define PDM_DQ_DELAY_MASK           0x0000003Fu
#define PDM_DQ_RD_VREF0             16u
#define PDM_DQ_RD_VREF0_MASK        0x007F0000u
#define PDM_DQ_RD_VREF1             24u
#define PDM_DQ_RD_VREF1_MASK        0x7F000000u
#define PDM_DQ_VREF_DQ              0u
#define PDM_DQ_VREF_DQ_MASK         0x0000007Fu
#define PDM_DQ_BASELINE             16u
#define PDM_DQ_BASELINE_MASK        0xFFFF0000u

#endif /* PDM_REGS_H */
