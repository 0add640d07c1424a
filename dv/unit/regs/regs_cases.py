# =============================================================================
# regs_cases.py : cocotb cases of the register block
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

# -----------------------------------------------------------------------------
# Register map, typed in from the specification's register tables
# -----------------------------------------------------------------------------
IRQ_FIELDS = [(bit, bit) for bit in range(16)]

# Global registers: offset, name, type, reset, fields as (msb, lsb). Bit 0 of
# CTRL, FSW_CTRL and CAT_CTRL is a W1S strobe that reads zero, so it is not a
# stored field. The reset of a read-only register that shows an input is the
# value with the inputs at their levels after reset (STATUS with both
# channels idle, MR4_STATUS with every rank at RATE_1X).
GLOBAL = [
    (0x000, "ID",           "RO",  0x5044_4D43, []),
    (0x004, "CTRL",         "RW",  0x0000_0706, [(1, 1), (3, 2), (4, 4), (7, 6),
                                                  (8, 8), (9, 9), (10, 10)]),
    (0x008, "STATUS",       "RO",  0x0000_0030, []),
    (0x010, "IRQ_STATUS",   "W1C", 0x0000_0000, IRQ_FIELDS),
    (0x014, "IRQ_ENABLE",   "RW",  0x0000_0000, IRQ_FIELDS),
    (0x018, "DECERR_ADDR",  "RO",  0x0000_0000, []),
    (0x01C, "DECERR_INFO",  "RO",  0x0000_0000, []),
    (0x020, "SCHED_WM",     "RW",  0x0000_0410, [(5, 0), (13, 8)]),
    (0x024, "SCHED_STARVE", "RW",  0x0000_0400, [(15, 0)]),
    (0x028, "SCHED_QOS",    "RW",  0x0000_000C, [(3, 0)]),
    (0x02C, "ARB_AGE",      "RW",  0x0000_0040, [(15, 0)]),
    (0x030, "PORT_QOS",     "RW",  0x0000_0000, [(15, 0)]),
    (0x034, "REF_CFG",      "RW",  0x0000_3038, [(6, 0), (14, 8)]),
    (0x038, "INIT_RESET",   "RW",  0x0000_2710, [(23, 0)]),
    (0x03C, "INIT_CKE",     "RW",  0x0000_2710, [(23, 0)]),
    (0x040, "INIT_CMD",     "RW",  0x0000_0064, [(23, 0)]),
    (0x044, "MR4_STATUS",   "RO",  0x0000_2222, []),
    (0x048, "ECC_CTRL",     "RW",  0x0000_0000, [(0, 0)]),
    (0x04C, "ECC_CE_LIMIT", "RW",  0x0000_0000, [(15, 0)]),
    (0x050, "ECC_COUNT0",   "WC",  0x0000_0000, []),
    (0x054, "ECC_COUNT1",   "WC",  0x0000_0000, []),
    (0x058, "ECC_CE_ADDR0", "RO",  0x0000_0000, []),
    (0x05C, "ECC_CE_INFO0", "RO",  0x0000_0000, []),
    (0x060, "ECC_UE_ADDR0", "RO",  0x0000_0000, []),
    (0x064, "ECC_UE_INFO0", "RO",  0x0000_0000, []),
    (0x068, "ECC_CE_ADDR1", "RO",  0x0000_0000, []),
    (0x06C, "ECC_CE_INFO1", "RO",  0x0000_0000, []),
    (0x070, "ECC_UE_ADDR1", "RO",  0x0000_0000, []),
    (0x074, "ECC_UE_INFO1", "RO",  0x0000_0000, []),
    (0x078, "ECC_POISON",   "RO",  0x0000_0000, []),
    (0x080, "FSW_CTRL",     "RW",  0x0000_CF00, [(5, 4), (11, 8), (15, 14)]),
    (0x084, "FSW_STATUS",   "RO",  0x0000_0000, []),
    (0x088, "FSW_TIMEOUT0", "RW",  0xFFFF_FFFF, [(31, 0)]),
    (0x08C, "FSW_TIMEOUT1", "RW",  0x00FF_FFFF, [(23, 0)]),
    (0x090, "CAT_CTRL",     "RW",  0x0000_0000, [(5, 4), (11, 8)]),
    (0x094, "CAT_CFG0",     "RW",  0x0444_7C00, [(6, 0), (14, 8), (19, 16), (23, 20),
                                                  (29, 24)]),
    (0x098, "CAT_CFG1",     "RW",  0x1004_0810, [(7, 0), (15, 8), (19, 16), (30, 24)]),
    (0x09C, "CAT_STATUS",   "RO",  0x0000_0000, []),
    (0x0A0, "SCRUB_CTRL",   "RW",  0x0000_0000, [(0, 0)]),
    (0x0A4, "SCRUB_INTERVAL", "RW", 0x0000_0400, [(23, 0)]),
    (0x0A8, "SCRUB_START",  "RW",  0x0000_0000, [(24, 0)]),
    (0x0AC, "SCRUB_END",    "RW",  0x01FF_FFFF, [(24, 0)]),
    (0x0B0, "SCRUB_POS0",   "RO",  0x0000_0000, []),
    (0x0B4, "SCRUB_POS1",   "RO",  0x0000_0000, []),
    (0x0B8, "SCRUB_PASSES", "RO",  0x0000_0000, []),
    (0x0BC, "SCRUB_COUNT0", "WC",  0x0000_0000, []),
    (0x0C0, "SCRUB_COUNT1", "WC",  0x0000_0000, []),
    (0x0C4, "ECC_FIRST_ADDR0", "RO", 0x0000_0000, []),
    (0x0C8, "ECC_FIRST_INFO0", "RO", 0x0000_0000, []),
    (0x0CC, "ECC_FIRST_ADDR1", "RO", 0x0000_0000, []),
    (0x0D0, "ECC_FIRST_INFO1", "RO", 0x0000_0000, []),
    (0x0D4, "CAT_FAIL_LOG", "RO",  0x0000_0000, []),
    (0x0D8, "FSW_ABORT_LOG", "RO", 0x0000_0000, []),
    (0x0DC, "FSW_FATAL_LOG", "RO", 0x0000_0000, []),
    (0x0E0, "REF_DEBT",     "RO",  0x0000_0000, []),
    (0x0E4, "REF_DEBT_MAX", "WC",  0x0000_0000, []),
    (0x0E8, "REF_ALARM",    "RW",  0x0000_0034, [(6, 0)]),
    (0x240, "DQT_CTRL",     "RW",  0x0000_0000, [(1, 1), (2, 2)]),
    (0x244, "DQT_CFG0",     "RW",  0x1010_0442, [(3, 0), (7, 4), (15, 8), (23, 16),
                                                  (31, 24)]),
    (0x248, "DQT_CFG1",     "RW",  0x0C44_7F00, [(6, 0), (14, 8), (19, 16), (23, 20),
                                                  (29, 24)]),
    (0x24C, "DQT_CFG2",     "RW",  0x0014_7F00, [(6, 0), (14, 8), (19, 16), (23, 20)]),
    (0x250, "DQT_CFG3",     "RW",  0x0000_005A, [(7, 0), (15, 8)]),
    (0x254, "DQT_STATUS",   "RW",  0x0000_0000, [(3, 0), (7, 4)]),
    (0x258, "DQT_FAIL_LOG", "RO",  0x0000_0000, []),
    (0x2A0, "DRIFT_STATUS0", "RO", 0x0000_0000, []),
    (0x2A4, "DRIFT_STATUS1", "RO", 0x0000_0000, []),
    (0x2A8, "DRIFT_STATUS2", "RO", 0x0000_0000, []),
    (0x2AC, "DRIFT_STATUS3", "RO", 0x0000_0000, []),
]

# Drift block of set point s at DRIFT_BASE + DRIFT_STRIDE * s, and DQ result
# block of set point s, channel c, rank r at DQ_BASE + DQ_STRIDE * (4s + 2c + r)
DRIFT_BLOCK = [
    (0x0, "DRIFT_INTERVAL", 0x0000_8000, [(23, 0)]),
    (0x4, "DRIFT_RUN",      0x00FF_0100, [(15, 0), (23, 16)]),
    (0x8, "DRIFT_LIMIT",    0x0000_0008, [(6, 0)]),
]
DRIFT_BASE = 0x260
DRIFT_STRIDE = 0x10
DQ_BLOCK = [
    (0x0, "DQ_WL",   [(5, 0), (13, 8)]),
    (0x4, "DQ_WR",   [(5, 0), (13, 8)]),
    (0x8, "DQ_RD",   [(5, 0), (13, 8), (22, 16), (30, 24)]),
    (0xC, "DQ_VREF", [(6, 0), (31, 16)]),
]
DQ_BASE = 0x400
DQ_STRIDE = 0x10
DQ_ENTRIES = 16

# Bits of FSW_STATUS that the register shows
FSW_STATUS_FIELDS = [(4, 0), (9, 8), (14, 12), (17, 16), (21, 20), (22, 22), (25, 24),
                     (26, 26), (28, 28), (31, 30)]

# Training result block of set point s at CAT_BASE + CAT_STRIDE * s, index
# 2c + r for channel c rank r
CAT_BLOCK = [
    (0x0, "CAT_VREF",  [(6, 0), (14, 8), (22, 16), (30, 24)]),
    (0x4, "CAT_WIDTH", [(5, 0), (13, 8), (21, 16), (29, 24)]),
    (0x8, "CAT_FLAGS", [(7, 0)]),
]
CAT_BASE = 0x200
CAT_STRIDE = 0x10

# ECC log registers of channel c: count word, then address and info of the
# corrected and the uncorrectable report
ECC_COUNT = [0x050, 0x054]
ECC_LOG = {("ce", 0): (0x058, 0x05C), ("ue", 0): (0x060, 0x064),
           ("ce", 1): (0x068, 0x06C), ("ue", 1): (0x070, 0x074)}
ECC_INPUTS = [f"ecc_{kind}_{name}" for kind in ("ce", "ue")
              for name in ("valid", "count", "addr", "synd", "word", "rmw", "scrub")]
ECC_FIRST = [(0x0C4, 0x0C8), (0x0CC, 0x0D0)]
ECC_POISON = 0x078
LOG_INPUTS = ["ecc_poison_valid", "ecc_poison_count", "scrub_done_valid", "scrub_done_fixed",
              "scrub_done_uncorr", "scrub_pass_done", "scrub_pos", "scrub_on", "ref_debt",
              "port_idle", "fsw_cat_fail_valid", "fsw_cat_fail_sp", "fsw_cat_fail_chan",
              "fsw_cat_fail_rank", "fsw_cat_fail_retry"]

# Set-point block: offset, name, fields as (msb, lsb, is a timing field).
# Timing fields reset to all ones, the mode-register fields and CA delays to
# zero.
BYTES4 = [(7, 0, True), (15, 8, True), (23, 16, True), (31, 24, True)]
MR_FIELDS = [(7, 0, False), (15, 8, False), (19, 16, False), (23, 20, False),
             (30, 24, False)]
SET_POINT = [
    (0x00, "TIM0",         BYTES4),
    (0x04, "TIM1",         BYTES4),
    (0x08, "TIM2",         BYTES4),
    (0x0C, "TIM3",         BYTES4),
    (0x10, "TIM4",         BYTES4),
    (0x14, "TIM5",         [(7, 0, True), (15, 8, True), (23, 16, True)]),
    (0x18, "TZQCAL",       [(15, 0, True)]),
    (0x1C, "TREFI",        [(15, 0, True), (16, 16, False)]),
    (0x20, "MR4_INTERVAL", [(23, 0, True)]),
    (0x24, "ZQ_INTERVAL",  [(23, 0, True)]),
    (0x28, "PERIOD",       [(15, 0, True)]),
    (0x2C, "TFC",          [(15, 0, True)]),
    (0x30, "MR_RANK0",     MR_FIELDS),
    (0x34, "MR_RANK1",     MR_FIELDS),
    (0x38, "VREF_CA",      [(6, 0, False), (14, 8, False)]),
    (0x3C, "CA_DELAY",     [(5, 0, False), (13, 8, False), (21, 16, False),
                            (29, 24, False)]),
]

SP_BASE = 0x100
SP_STRIDE = 0x40
NUM_SP = 4

# Outputs of the running view: set-point offset, msb, lsb
RUN_VIEW = {
    "cfg_trcd": (0x00, 7, 0), "cfg_trppb": (0x00, 15, 8),
    "cfg_trpab": (0x00, 23, 16), "cfg_tras": (0x00, 31, 24),
    "cfg_trc": (0x04, 7, 0), "cfg_trrd": (0x04, 15, 8),
    "cfg_tfaw": (0x04, 23, 16), "cfg_trtp": (0x04, 31, 24),
    "cfg_twrpre": (0x08, 7, 0), "cfg_tccd": (0x08, 15, 8),
    "cfg_trtrs": (0x08, 23, 16), "cfg_trtw": (0x08, 31, 24),
    "cfg_twtr": (0x0C, 7, 0), "cfg_twtrr": (0x0C, 15, 8),
    "cfg_tmrw": (0x0C, 23, 16), "cfg_tmrd": (0x0C, 31, 24),
    "cfg_trfcpb": (0x10, 7, 0), "cfg_trfcab": (0x10, 15, 8),
    "cfg_tpbr2pbr": (0x10, 23, 16), "cfg_tmrr": (0x10, 31, 24),
    "cfg_tzqlat": (0x14, 7, 0), "cfg_wl": (0x14, 15, 8),
    "cfg_derate": (0x14, 23, 16),
    "cfg_tzqcal": (0x18, 15, 0), "cfg_trefi": (0x1C, 15, 0),
    "cfg_ref_all_bank": (0x1C, 16, 16),
    "cfg_mr4_interval": (0x20, 23, 0), "cfg_zq_interval": (0x24, 23, 0),
    "cfg_period": (0x28, 15, 0), "cfg_tfc": (0x2C, 15, 0),
}

# Outputs of the target view
TGT_VIEW = {
    "cfg_tgt_mr_rank0": (0x30, 31, 0), "cfg_tgt_mr_rank1": (0x34, 31, 0),
    "cfg_tgt_vref_default": (0x38, 15, 0), "cfg_tgt_period": (0x28, 15, 0),
    "cfg_tgt_tfc": (0x2C, 15, 0), "cfg_tgt_trefi": (0x1C, 15, 0),
}

# cfg_ca_delay packs the four CA_DELAY taps of the running set point:
# (msb, lsb) of the output for each (msb, lsb) field of the register
CA_DELAY_PACK = [((5, 0), (5, 0)), ((11, 6), (13, 8)), ((17, 12), (21, 16)),
                 ((23, 18), (29, 24))]

# Global configuration outputs: register offset, msb, lsb
GLOBAL_VIEW = {
    "cfg_two_ranks": (0x004, 1, 1), "cfg_row_bits": (0x004, 3, 2),
    "cfg_bank_xor": (0x004, 4, 4), "cfg_boot_sp": (0x004, 7, 6),
    "cfg_ref_en": (0x004, 8, 8), "cfg_mr4_en": (0x004, 9, 9),
    "cfg_zq_en": (0x004, 10, 10), "cfg_wr_high": (0x020, 5, 0),
    "cfg_wr_low": (0x020, 13, 8), "cfg_starve": (0x024, 15, 0),
    "cfg_high_qos": (0x028, 3, 0), "cfg_arb_age": (0x02C, 15, 0),
    "cfg_port_qos": (0x030, 15, 0), "cfg_postpone": (0x034, 6, 0),
    "cfg_urgent": (0x034, 14, 8), "cfg_init_reset": (0x038, 23, 0),
    "cfg_init_cke": (0x03C, 23, 0), "cfg_init_cmd": (0x040, 23, 0),
    "cfg_ecc_en": (0x048, 0, 0), "cfg_fsw_target": (0x080, 5, 4),
    "cfg_fsw_usable": (0x080, 11, 8), "cfg_fsw_recovery": (0x080, 15, 14),
    "cfg_fsw_timeout0": (0x088, 31, 0), "cfg_fsw_timeout1": (0x08C, 23, 0),
    "cfg_cat_target": (0x090, 5, 4), "cfg_cat_needs": (0x090, 11, 8),
    "cfg_cat_vref_min": (0x094, 6, 0), "cfg_cat_vref_max": (0x094, 14, 8),
    "cfg_cat_vref_step": (0x094, 19, 16), "cfg_cat_tap_step": (0x094, 23, 20),
    "cfg_cat_min_width": (0x094, 29, 24), "cfg_cat_vref_settle": (0x098, 7, 0),
    "cfg_cat_delay_settle": (0x098, 15, 8), "cfg_cat_patterns": (0x098, 19, 16),
    "cfg_cat_margin": (0x098, 30, 24), "cfg_scrub_en": (0x0A0, 0, 0),
    "cfg_scrub_interval": (0x0A4, 23, 0), "cfg_scrub_start": (0x0A8, 24, 0),
    "cfg_scrub_end": (0x0AC, 24, 0),
}

# Outputs of the DQ training registers
GLOBAL_VIEW.update({
    "cfg_dqt_en": (0x240, 1, 1), "cfg_drift_en": (0x240, 2, 2),
    "cfg_lev_samples": (0x244, 3, 0), "cfg_lev_run": (0x244, 7, 4),
    "cfg_lev_settle": (0x244, 15, 8), "cfg_delay_settle": (0x244, 23, 16),
    "cfg_vref_settle": (0x244, 31, 24), "cfg_rd_vref_min": (0x248, 6, 0),
    "cfg_rd_vref_max": (0x248, 14, 8), "cfg_rd_vref_step": (0x248, 19, 16),
    "cfg_tap_step": (0x248, 23, 20), "cfg_min_width": (0x248, 29, 24),
    "cfg_wr_vref_min": (0x24C, 6, 0), "cfg_wr_vref_max": (0x24C, 14, 8),
    "cfg_wr_vref_step": (0x24C, 19, 16), "cfg_patterns": (0x24C, 23, 20),
    "cfg_rd_pat_a": (0x250, 7, 0), "cfg_rd_pat_b": (0x250, 15, 8),
    "cfg_dqt_valid": (0x254, 3, 0), "cfg_dqt_stale": (0x254, 7, 4),
})

FSW_IRQ_INPUTS = {"fsw_irq_done": 5, "fsw_irq_abort": 6, "fsw_irq_fatal": 7,
                  "fsw_irq_refused": 8}

RATE_1X = 2

IRQ_INIT_DONE = 1 << 0
IRQ_DECERR = 1 << 1
IRQ_MR4 = 1 << 2
IRQ_ECC_CE = 1 << 3
IRQ_ECC_UE = 1 << 4
IRQ_FSW_DONE = 1 << 5
IRQ_FSW_ABORT = 1 << 6
IRQ_FSW_FATAL = 1 << 7
IRQ_FSW_REFUSED = 1 << 8
IRQ_CAT_DONE = 1 << 9
IRQ_CAT_FAIL = 1 << 10
IRQ_ECC_LIMIT = 1 << 11
IRQ_REF_NEAR = 1 << 12
IRQ_INIT_REFUSED = 1 << 13
IRQ_DRIFT = 1 << 14
IRQ_DQT_FAIL = 1 << 15
IRQ_ALL = 0xFFFF

CAT_IRQ_INPUTS = {"fsw_irq_cat_done": 9, "fsw_irq_cat_fail": 10}
DQ_INPUTS = ["fsw_dqt_busy", "fsw_dq_retraining", "fsw_init_fail", "fsw_irq_dqt_fail", "fsw_dqt_unusable",
             "fsw_dqt_hold", "fsw_dqt_commit", "fsw_dqt_stale", "fsw_dqt_sp", "chan_dqt_res_wl",
             "chan_dqt_res_wr", "chan_dqt_res_rd", "chan_dqt_res_rd_vref", "chan_dqt_res_vref_dq",
             "chan_dqt_res_base", "fsw_dqt_fail_valid", "fsw_dqt_fail_sp", "fsw_dqt_fail_chan",
             "fsw_dqt_fail_rank", "fsw_dqt_fail_step", "fsw_dqt_fail_lane", "fsw_dqt_fail_retry",
             "chan_drift_count_valid", "chan_drift_count_rank", "chan_drift_count",
             "chan_drift_corr", "chan_drift_limit"]
CAT_INPUTS = ["fsw_cat_status", "fsw_cat_commit", "fsw_cat_sp", "fsw_cat_rank",
              "chan_cat_rank_fail", "chan_cat_res_tap", "chan_cat_res_vref", "chan_cat_res_width",
              *CAT_IRQ_INPUTS]


def field_mask(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def field(value, msb, lsb):
    return (value >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


GLOBAL_MASK = {off: sum(field_mask(m, l) for m, l in f) for off, _, _, _, f in GLOBAL}
GLOBAL_TYPE = {off: kind for off, _, kind, _, _ in GLOBAL}
GLOBAL_RESET = {off: reset for off, _, _, reset, _ in GLOBAL}
FSW_STATUS_MASK = sum(field_mask(m, l) for m, l in FSW_STATUS_FIELDS)
SP_MASK = {off: sum(field_mask(m, l) for m, l, _ in f) for off, _, f in SET_POINT}
SP_RESET = {off: sum(field_mask(m, l) for m, l, t in f if t) for off, _, f in SET_POINT}
CAT_MASK = {off: sum(field_mask(m, l) for m, l in f) for off, _, f in CAT_BLOCK}


def cat_addr(sp, offset):
    return CAT_BASE + CAT_STRIDE * sp + offset


def tgt_vref_view(model, sp):
    """cfg_tgt_vref_ca: CAT_VREF for each trained index, else VREF_CA of the
    rank, channel c in the half at 16 * c."""
    flags = model.value[cat_addr(sp, 0x8)]
    trained = model.value[cat_addr(sp, 0x0)]
    default = model.sp_value(sp, 0x38)
    word = 0
    for chan in (0, 1):
        for rank in (0, 1):
            index = 2 * chan + rank
            code = field(trained, 8 * index + 6, 8 * index) if flags >> index & 1 else \
                field(default, 8 * rank + 6, 8 * rank)
            word |= code << (16 * chan + 8 * rank)
    return word


def trained_view(model, two_ranks):
    bits = 0
    for sp in range(NUM_SP):
        flags = model.value[cat_addr(sp, 0x8)]
        need = 0xF if two_ranks else 0x5
        bits |= int(flags & need == need) << sp
    return bits


def sp_addr(sp, offset):
    return SP_BASE + SP_STRIDE * sp + offset


def ca_delay_view(word):
    return sum(field(word, reg_msb, reg_lsb) << out_lsb
               for (_, out_lsb), (reg_msb, reg_lsb) in CA_DELAY_PACK)


def drift_addr(sp, offset):
    return DRIFT_BASE + DRIFT_STRIDE * sp + offset


def dq_addr(sp, chan, rank, offset):
    return DQ_BASE + DQ_STRIDE * (4 * sp + 2 * chan + rank) + offset


DRIFT_MASK = {off: sum(field_mask(m, l) for m, l in f) for off, _, _, f in DRIFT_BLOCK}
DQ_MASK = {off: sum(field_mask(m, l) for m, l in f) for off, _, f in DQ_BLOCK}


def mapped_addresses():
    found = {off for off, _, _, _, _ in GLOBAL}
    for sp in range(NUM_SP):
        found |= {sp_addr(sp, off) for off, _, _ in SET_POINT}
        found |= {cat_addr(sp, off) for off, _, _ in CAT_BLOCK}
        found |= {drift_addr(sp, off) for off, _, _, _ in DRIFT_BLOCK}
    for entry in range(DQ_ENTRIES):
        found |= {DQ_BASE + DQ_STRIDE * entry + off for off, _, _ in DQ_BLOCK}
    return found


# -----------------------------------------------------------------------------
# Expected register contents
# -----------------------------------------------------------------------------
class RegModel:
    def __init__(self):
        self.value = {}
        for off, _, kind, reset, _ in GLOBAL:
            if kind == "RW":
                self.value[off] = reset
        for sp in range(NUM_SP):
            for off, _, _ in SET_POINT:
                self.value[sp_addr(sp, off)] = SP_RESET[off]
            for off, _, _ in CAT_BLOCK:
                self.value[cat_addr(sp, off)] = 0
            for off, _, reset, _ in DRIFT_BLOCK:
                self.value[drift_addr(sp, off)] = reset
        for entry in range(DQ_ENTRIES):
            for off, _, _ in DQ_BLOCK:
                self.value[DQ_BASE + DQ_STRIDE * entry + off] = 0

    def mask(self, addr):
        if addr in GLOBAL_MASK:
            return GLOBAL_MASK[addr]
        if addr >= DQ_BASE:
            return DQ_MASK[(addr - DQ_BASE) % DQ_STRIDE]
        if addr >= DRIFT_BASE:
            return DRIFT_MASK[(addr - DRIFT_BASE) % DRIFT_STRIDE]
        if addr >= CAT_BASE:
            return CAT_MASK[(addr - CAT_BASE) % CAT_STRIDE]
        if addr >= SP_BASE:
            return SP_MASK[(addr - SP_BASE) % SP_STRIDE]
        return GLOBAL_MASK[addr]

    def write(self, addr, data, strb=0xF):
        if addr not in self.value:
            return
        enable = self.mask(addr) & strobe_mask(strb)
        self.value[addr] = (self.value[addr] & ~enable) | (data & enable)

    def sp_value(self, sp, offset):
        return self.value[sp_addr(sp, offset)]


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Pulses(list):
    """Fields seen at each rising edge of a strobe, and whether it ever stayed
    high into a second cycle."""

    def __init__(self):
        super().__init__()
        self.long = False


class RegsEnv:
    def __init__(self, dut):
        self.dut = dut
        self.model = RegModel()
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        self.init_pulses = Pulses()
        self.fsw_pulses = Pulses()
        self.cat_pulses = Pulses()

    async def start(self, watchdog=200_000):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("fsw_run_sp", "fsw_tgt_sp", "fsw_init_done", "fsw_init_busy",
                     "chan_idle", "ch0_rank_rate", "ch1_rank_rate", "rate_change",
                     "port_decerr_valid", "port_decerr_addr", "port_decerr_write",
                     "ecc_on", "ecc_busy", *ECC_INPUTS, "fsw_status", "fsw_busy",
                     *FSW_IRQ_INPUTS, *CAT_INPUTS, *LOG_INPUTS, *DQ_INPUTS):
            getattr(dut, name).value = 0
        # Levels of a controller after reset: both channels and every port
        # idle, every rank at RATE_1X
        dut.chan_idle.value = 0b11
        dut.port_idle.value = 0xF
        dut.ch0_rank_rate.value = RATE_1X | (RATE_1X << 3)
        dut.ch1_rank_rate.value = RATE_1X | (RATE_1X << 3)
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        cocotb.start_soon(self._watch_pulse(dut.regs_init_start, (), self.init_pulses))
        cocotb.start_soon(self._watch_pulse(
            dut.regs_fsw_req, (dut.cfg_fsw_target, dut.cfg_fsw_usable, dut.cfg_fsw_recovery),
            self.fsw_pulses))
        cocotb.start_soon(self._watch_pulse(
            dut.regs_cat_start, (dut.cfg_cat_target, dut.cfg_cat_needs), self.cat_pulses))
        cocotb.start_soon(self._watchdog(watchdog))

    async def _watchdog(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        raise AssertionError(f"cycle watchdog: test still running after {cycles} cycles")

    async def _watch_pulse(self, strobe, fields, pulses):
        # Each pulse records the fields seen with it
        previous = 0
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            now = int(strobe.value)
            if now and not previous:
                pulses.append(tuple(int(field.value) for field in fields))
            if now and previous:
                pulses.long = True
            previous = now

    async def write(self, addr, data, strb=0xF, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)
        if not error:
            self.model.write(addr, data, strb)

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def expect(self, addr, value, what=""):
        got = await self.read(addr)
        assert got == value, f"{what} {addr:#05x} reads {got:#010x}, expected {value:#010x}"

    async def check_all_stored(self, what):
        for addr, value in sorted(self.model.value.items()):
            await self.expect(addr, value, what)


# -----------------------------------------------------------------------------
# Steps shared by the cases
# -----------------------------------------------------------------------------
async def started_env(dut, watchdog=200_000):
    env = RegsEnv(dut)
    await env.start(watchdog)
    return env


async def settle(dut):
    await RisingEdge(dut.clk)
    await ReadOnly()


async def write_in_cycle_of(env, addr, data, drive, release):
    """Start a write and call drive in the falling edge before its access
    cycle ends, so that the inputs and the write meet in one cycle."""
    dut = env.dut
    env.apb.write_nowait(addr, data)
    while True:
        await settle(dut)
        if int(dut.apb_psel.value) and int(dut.apb_penable.value):
            break
    await FallingEdge(dut.clk)
    drive()
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    release()
    await env.apb.wait()


async def expect_irq_line(env, want, what):
    await settle(env.dut)
    got = int(env.dut.irq.value)
    assert got == want, f"{what}: irq {got}, expected {want}"


async def check_irq_enable(env, bit, name, mask=True):
    """irq low with the enable of bit clear, high with it set and low again
    after the W1C of bit."""
    if mask:
        await env.write(0x014, IRQ_ALL & ~bit)
    await expect_irq_line(env, 0, f"{name} masked")
    await env.write(0x014, bit)
    await expect_irq_line(env, 1, f"{name} enabled")
    await env.write(0x010, bit)
    await expect_irq_line(env, 0, f"{name} cleared")


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def regs_reset_values(dut):
    env = await started_env(dut)

    for off, name, kind, reset, _ in GLOBAL:
        await env.expect(off, reset, f"reset {name}")

    for sp in range(NUM_SP):
        for off, name, _ in SET_POINT:
            await env.expect(sp_addr(sp, off), SP_RESET[off], f"reset SP{sp} {name}")
        for off, name, _ in CAT_BLOCK:
            await env.expect(cat_addr(sp, off), 0, f"reset SP{sp} {name}")
        for off, name, reset, _ in DRIFT_BLOCK:
            await env.expect(drift_addr(sp, off), reset, f"reset SP{sp} {name}")
    for entry in range(DQ_ENTRIES):
        for off, name, _ in DQ_BLOCK:
            await env.expect(DQ_BASE + DQ_STRIDE * entry + off, 0, f"reset {name} {entry}")
    assert int(dut.cfg_tgt_vref_ca.value) == 0, "cfg_tgt_vref_ca after reset"
    assert int(dut.cfg_cat_trained.value) == 0, "cfg_cat_trained after reset"

    # Views and global outputs after reset, with both set points at zero
    for name, (off, msb, lsb) in {**RUN_VIEW, **TGT_VIEW}.items():
        got = int(getattr(dut, name).value)
        assert got == field(SP_RESET[off], msb, lsb), f"{name} is {got:#x} after reset"
    assert int(dut.cfg_ca_delay.value) == 0, "cfg_ca_delay after reset"
    for name, (off, msb, lsb) in GLOBAL_VIEW.items():
        reset = next(r for o, _, _, r, _ in GLOBAL if o == off)
        got = int(getattr(dut, name).value)
        assert got == field(reset, msb, lsb), f"{name} is {got:#x} after reset"
    assert int(dut.irq.value) == 0
    assert int(dut.apb_pready.value) == 1
    assert len(env.init_pulses) == 0
    assert env.fsw_pulses == []
    assert env.cat_pulses == []


@cocotb.test()
async def regs_read_write_masks(dut):
    env = await started_env(dut)
    rng = random.Random(11)

    addresses = sorted(env.model.value)
    for pattern in (0xFFFF_FFFF, 0x0000_0000, 0xA5A5_5A5A, 0x5A5A_A5A5):
        for addr in addresses:
            await env.write(addr, pattern)
        await env.check_all_stored(f"pattern {pattern:#x}")

    # Distinct random words everywhere, so aliasing between blocks shows up
    for addr in addresses:
        await env.write(addr, rng.getrandbits(32))
    await env.check_all_stored("random words")

    # Read-only registers ignore writes without an error, and a write of a WC
    # register clears it, here from its reset value
    for off, name, kind, reset, _ in GLOBAL:
        if kind in ("RO", "WC"):
            await env.write(off, 0xFFFF_FFFF)
            await env.expect(off, reset, f"{name} after write")
    await env.check_all_stored("after read-only writes")


@cocotb.test()
async def regs_strobes(dut):
    env = await started_env(dut)
    rng = random.Random(12)

    addresses = sorted(env.model.value)
    for strb in range(16):
        for addr in addresses:
            await env.write(addr, rng.getrandbits(32), strb=strb)
        await env.check_all_stored(f"strobe {strb:#x}")


@cocotb.test()
async def regs_unmapped_pslverr(dut):
    env = await started_env(dut)

    mapped = mapped_addresses()
    holes = [a for a in range(0x000, 0x1000, 4) if a not in mapped]
    for required in [0x00C, 0x07C, 0x0EC, 0x0F0, 0x0F4, 0x0F8, 0x0FC, 0x20C, 0x21C, 0x22C,
                     0x23C, 0x25C, 0x26C, 0x29C, 0x2B0, 0x2FC, 0x3FC, 0x500, 0xFFC]:
        assert required in holes
    for required in [0x04C, 0x078, 0x090, 0x09C, 0x0A0, 0x0E8, 0x200, 0x238, 0x240, 0x258,
                     0x260, 0x298, 0x2A0, 0x2AC, 0x400, 0x4FC]:
        assert required not in holes
    assert len(holes) == 1024 - 57 - 4 * 16 - 4 * 3 - 11 - 4 * 3 - 16 * 4
    for sp in range(NUM_SP):
        assert sp_addr(sp, 0x3C) not in holes

    for addr in holes:
        got = await env.read(addr, error=True)
        assert got == 0, f"unmapped {addr:#05x} reads {got:#x}"
        await env.write(addr, 0xFFFF_FFFF, error=True)

    # Byte offsets inside an unmapped word are unmapped too
    for addr in (0x00D, 0x07E, 0x0EE, 0x0FF, 0x20D):
        await env.read(addr, error=True)

    # Mapped accesses answer without an error, and nothing changed
    await env.check_all_stored("after unmapped writes")
    for off, _, kind, reset, _ in GLOBAL:
        if kind in ("RO", "WC"):
            await env.expect(off, reset, "read-only after unmapped writes")
    assert int(dut.irq.value) == 0
    assert len(env.init_pulses) == 0
    assert env.fsw_pulses == []
    assert env.cat_pulses == []


@cocotb.test()
async def regs_init_start(dut):
    env = await started_env(dut)

    await env.write(0x004, 0x0000_0707)
    await ClockCycles(dut.clk, 3)
    assert len(env.init_pulses) == 1, f"{len(env.init_pulses)} start pulses, expected 1"
    assert not env.init_pulses.long, "start pulse longer than one cycle"
    await env.expect(0x004, 0x0000_0706, "CTRL after start")

    # No pulse without the byte-0 strobe or without bit 0
    await env.write(0x004, 0x0000_0001, strb=0xE)
    await env.write(0x004, 0x0000_0706)
    await ClockCycles(dut.clk, 3)
    assert len(env.init_pulses) == 1, "start pulse without strobe or bit 0"

    # A start together with new fields shows the new fields on the outputs.
    # Its BOOT_SP names the set point being clocked, as a later start needs.
    await FallingEdge(dut.clk)
    dut.fsw_run_sp.value = 3
    await env.write(0x004, 0x0000_00C3)
    await ClockCycles(dut.clk, 3)
    assert len(env.init_pulses) == 2
    assert int(dut.cfg_boot_sp.value) == 3 and int(dut.cfg_two_ranks.value) == 1
    assert int(dut.cfg_ref_en.value) == 0
    await env.check_all_stored("after start writes")


@cocotb.test()
async def regs_irq_w1c(dut):
    env = await started_env(dut)
    clk = dut.clk

    async def pulse(signal, value, cycles=1):
        await FallingEdge(clk)
        signal.value = value
        await ClockCycles(clk, cycles, rising=False)
        signal.value = 0

    await pulse(dut.port_decerr_valid, 0x4)
    await env.expect(0x010, IRQ_DECERR, "DECERR event")
    assert int(dut.irq.value) == 0, "irq with every enable clear"

    await pulse(dut.rate_change, 0x2)
    await env.expect(0x010, IRQ_DECERR | IRQ_MR4, "MR4 event")

    # INIT_DONE on the rising edge only
    await FallingEdge(clk)
    dut.fsw_init_done.value = 1
    await ClockCycles(clk, 4)
    await env.expect(0x010, IRQ_DECERR | IRQ_MR4 | IRQ_INIT_DONE, "INIT_DONE edge")
    await env.write(0x010, IRQ_INIT_DONE)
    await ClockCycles(clk, 4)
    await env.expect(0x010, IRQ_DECERR | IRQ_MR4, "INIT_DONE held high after clear")

    # Enables and the level output
    for enable in range(8):
        await env.write(0x014, enable)
        await settle(dut)
        want = 1 if (enable & (IRQ_DECERR | IRQ_MR4)) else 0
        assert int(dut.irq.value) == want, f"irq {int(dut.irq.value)} with enable {enable:#x}"

    # W1C clears only the bits written one, under the strobe
    await env.write(0x014, 0x7)
    await env.write(0x010, IRQ_MR4, strb=0xE)
    await env.expect(0x010, IRQ_DECERR | IRQ_MR4, "clear without strobe")
    await env.write(0x010, IRQ_MR4 | 0xFFFF_FFF8)
    await env.expect(0x010, IRQ_DECERR, "clear of MR4")
    assert int(dut.irq.value) == 1
    await env.write(0x010, 0x7)
    await env.expect(0x010, 0, "clear of all")
    await settle(dut)
    assert int(dut.irq.value) == 0

    # An event in the cycle of its clear stays raised
    await pulse(dut.port_decerr_valid, 0x1)

    def drive():
        dut.port_decerr_valid.value = 0x1

    def release():
        dut.port_decerr_valid.value = 0

    await write_in_cycle_of(env, 0x010, IRQ_DECERR, drive, release)
    await env.expect(0x010, IRQ_DECERR, "event during its clear")
    assert int(dut.irq.value) == 1


@cocotb.test()
async def regs_decerr_log(dut):
    env = await started_env(dut)
    clk = dut.clk

    async def events(valid, addrs, write, cycles=1):
        await FallingEdge(clk)
        dut.port_decerr_valid.value = valid
        dut.port_decerr_addr.value = sum(a << (32 * p) for p, a in enumerate(addrs))
        dut.port_decerr_write.value = write
        await ClockCycles(clk, cycles, rising=False)
        dut.port_decerr_valid.value = 0

    addrs = [0x1000_0040, 0x2000_0080, 0x3000_00C0, 0x4000_0100]
    await events(0x8, addrs, 0x8)
    await env.expect(0x018, addrs[3], "DECERR_ADDR port 3")
    await env.expect(0x01C, (1 << 16) | (1 << 4) | 3, "DECERR_INFO port 3")

    # Simultaneous events: every one counted, the lowest port logged
    await events(0xA, addrs, 0x8)
    await env.expect(0x018, addrs[1], "DECERR_ADDR ports 1 and 3")
    await env.expect(0x01C, (3 << 16) | 1, "DECERR_INFO ports 1 and 3")

    await events(0xF, addrs, 0x1)
    await env.expect(0x018, addrs[0], "DECERR_ADDR all ports")
    await env.expect(0x01C, (7 << 16) | (1 << 4) | 0, "DECERR_INFO all ports")

    # Saturation of the count
    await events(0xF, addrs, 0x0, cycles=16_400)
    await env.expect(0x01C, (0xFFFF << 16) | 0, "DECERR_INFO saturated")
    await events(0x4, addrs, 0x4)
    await env.expect(0x01C, (0xFFFF << 16) | (1 << 4) | 2, "DECERR_INFO after saturation")
    await env.expect(0x010, IRQ_DECERR, "IRQ_STATUS after DECERR lines")


@cocotb.test()
async def regs_status_and_mr4(dut):
    env = await started_env(dut)
    rng = random.Random(13)

    for _ in range(40):
        done, busy = rng.getrandbits(1), rng.getrandbits(1)
        ecc_on, ecc_busy = rng.getrandbits(1), rng.getrandbits(1)
        run_sp, idle = rng.getrandbits(2), rng.getrandbits(2)
        rate0, rate1 = rng.getrandbits(6), rng.getrandbits(6)
        fsw_busy, scrub_on = rng.getrandbits(1), rng.getrandbits(2)
        dqt_busy, init_fail = rng.getrandbits(1), rng.getrandbits(1)
        await FallingEdge(dut.clk)
        dut.fsw_dqt_busy.value = dqt_busy
        dut.fsw_init_fail.value = init_fail
        dut.scrub_on.value = scrub_on
        dut.fsw_busy.value = fsw_busy
        dut.fsw_init_done.value = done
        dut.fsw_init_busy.value = busy
        dut.fsw_run_sp.value = run_sp
        dut.chan_idle.value = idle
        dut.ch0_rank_rate.value = rate0
        dut.ch1_rank_rate.value = rate1
        dut.ecc_on.value = ecc_on
        dut.ecc_busy.value = ecc_busy
        status = (done | (busy << 1) | (run_sp << 2) | ((idle & 1) << 4) | ((idle >> 1) << 5)
                  | (ecc_on << 6) | (ecc_busy << 7) | (fsw_busy << 8) | (int(scrub_on != 0) << 9)
                  | (dqt_busy << 10) | (init_fail << 11))
        await env.expect(0x008, status, "STATUS")
        mr4 = ((rate0 & 7) | ((rate0 >> 3) << 4) | ((rate1 & 7) << 8) |
               ((rate1 >> 3) << 12))
        await env.expect(0x044, mr4, "MR4_STATUS")


@cocotb.test()
async def regs_set_point_views(dut):
    env = await started_env(dut)
    rng = random.Random(14)
    clk = dut.clk

    for sp in range(NUM_SP):
        for off, _, _ in SET_POINT:
            await env.write(sp_addr(sp, off), rng.getrandbits(32))
        for off, _, _ in CAT_BLOCK:
            await env.write(cat_addr(sp, off), rng.getrandbits(32))
    # Bit 0 of CTRL, FSW_CTRL and CAT_CTRL is left clear so that no strobe is
    # raised
    for off, _, kind, _, _ in GLOBAL:
        if kind == "RW":
            await env.write(off, rng.getrandbits(32) & ~1)

    def check_views(run_sp, tgt_sp, what):
        for name, (off, msb, lsb) in RUN_VIEW.items():
            want = field(env.model.sp_value(run_sp, off), msb, lsb)
            got = int(getattr(dut, name).value)
            assert got == want, f"{what}: {name} {got:#x}, expected {want:#x} (run SP{run_sp})"
        for name, (off, msb, lsb) in TGT_VIEW.items():
            want = field(env.model.sp_value(tgt_sp, off), msb, lsb)
            got = int(getattr(dut, name).value)
            assert got == want, f"{what}: {name} {got:#x}, expected {want:#x} (target SP{tgt_sp})"
        want = ca_delay_view(env.model.sp_value(run_sp, 0x3C))
        got = int(dut.cfg_ca_delay.value)
        assert got == want, f"{what}: cfg_ca_delay {got:#x}, expected {want:#x} (run SP{run_sp})"
        want = tgt_vref_view(env.model, tgt_sp)
        got = int(dut.cfg_tgt_vref_ca.value)
        assert got == want, f"{what}: cfg_tgt_vref_ca {got:#x}, expected {want:#x}"
        want = trained_view(env.model, field(env.model.value[0x004], 1, 1))
        got = int(dut.cfg_cat_trained.value)
        assert got == want, f"{what}: cfg_cat_trained {got:#x}, expected {want:#x}"

    await ClockCycles(clk, 2)
    for name, (off, msb, lsb) in GLOBAL_VIEW.items():
        want = field(env.model.value[off], msb, lsb)
        assert int(getattr(dut, name).value) == want, f"{name} after random writes"

    run_sp, tgt_sp = 0, 0
    check_views(run_sp, tgt_sp, "initial")
    for new_run in range(NUM_SP):
        for new_tgt in range(NUM_SP):
            if (new_run, new_tgt) == (run_sp, tgt_sp):
                continue
            await RisingEdge(clk)
            dut.fsw_run_sp.value = new_run
            dut.fsw_tgt_sp.value = new_tgt
            await Timer(1, unit="ns")
            check_views(run_sp, tgt_sp, "same cycle as the select change")
            await RisingEdge(clk)
            await ReadOnly()
            check_views(new_run, new_tgt, "one cycle after the select change")
            run_sp, tgt_sp = new_run, new_tgt

    # A write to the running block reaches the outputs
    await RisingEdge(clk)
    await env.write(sp_addr(run_sp, 0x00), 0x1122_3344)
    await env.write(sp_addr(tgt_sp, 0x30), 0x7654_3210)
    await env.write(sp_addr(run_sp, 0x3C), 0x2A15_3F01)
    await env.write(sp_addr(tgt_sp, 0x1C), 0x0000_BEEF)
    await ClockCycles(clk, 2)
    await ReadOnly()
    check_views(run_sp, tgt_sp, "after a write to the selected blocks")


# -----------------------------------------------------------------------------
# Frequency switch registers
# -----------------------------------------------------------------------------
def fsw_fields(value):
    return (field(value, 5, 4), field(value, 11, 8), field(value, 15, 14))


def check_fsw_outputs(env, what):
    dut = env.dut
    for name in ("cfg_fsw_target", "cfg_fsw_usable", "cfg_fsw_recovery",
                 "cfg_fsw_timeout0", "cfg_fsw_timeout1"):
        off, msb, lsb = GLOBAL_VIEW[name]
        want = field(env.model.value[off], msb, lsb)
        got = int(getattr(dut, name).value)
        assert got == want, f"{what}: {name} {got:#x}, expected {want:#x}"


@cocotb.test()
async def regs_fsw_req(dut):
    env = await started_env(dut)
    clk = dut.clk
    check_fsw_outputs(env, "after reset")

    # REQ gives one pulse and reads zero
    await env.write(0x080, 0x0000_CF01)
    await ClockCycles(clk, 3)
    assert env.fsw_pulses == [(0, 0xF, 3)], f"pulses {env.fsw_pulses}"
    assert not env.fsw_pulses.long, "REQ pulse longer than one cycle"
    await env.expect(0x080, 0x0000_CF00, "FSW_CTRL after REQ")

    # The fields written with REQ already drive the outputs in its pulse
    await env.write(0x080, 0x0000_4521)
    await ClockCycles(clk, 3)
    assert env.fsw_pulses[1:] == [(2, 5, 1)], f"pulses {env.fsw_pulses}"
    await env.expect(0x080, 0x0000_4520, "FSW_CTRL after TARGET 2 with REQ")
    check_fsw_outputs(env, "after TARGET 2 with REQ")

    # No pulse without bit 0 or without the byte-0 strobe
    await env.write(0x080, 0x0000_FFFF, strb=0xE)
    await env.write(0x080, 0x0000_0030)
    await env.write(0x080, 0xFFFF_FFFE)
    await ClockCycles(clk, 3)
    assert len(env.fsw_pulses) == 2, f"pulses {env.fsw_pulses}"
    await env.expect(0x080, 0x0000_CF30, "FSW_CTRL after all ones but REQ")
    check_fsw_outputs(env, "after writes without REQ")

    # Back-to-back requests give one pulse each
    env.apb.write_nowait(0x080, 0x0000_0011)
    env.apb.write_nowait(0x080, 0x0000_0001)
    env.apb.write_nowait(0x080, 0x0000_0021)
    await env.apb.wait()
    for data in (0x0000_0011, 0x0000_0001, 0x0000_0021):
        env.model.write(0x080, data)
    await ClockCycles(clk, 3)
    assert env.fsw_pulses[2:] == [(1, 0, 0), (0, 0, 0), (2, 0, 0)], f"pulses {env.fsw_pulses}"
    assert not env.fsw_pulses.long, "back-to-back REQ pulses merged"

    # Neither strobe is raised by the other's register or by a neighbour
    assert len(env.init_pulses) == 0, "FSW_CTRL raised INIT_START"
    await env.write(0x004, 0x0000_0707)
    await env.write(0x084, 0xFFFF_FFFF)
    await env.write(0x088, 0xFFFF_FFFF)
    await env.write(0x07C, 0xFFFF_FFFF, error=True)
    await env.write(0x0EC, 0xFFFF_FFFF, error=True)
    await ClockCycles(clk, 3)
    assert len(env.init_pulses) == 1
    assert env.cat_pulses == [], "a neighbour raised CAT_CTRL.START"
    assert len(env.fsw_pulses) == 5, f"pulses {env.fsw_pulses}"
    await env.check_all_stored("after the strobe writes")
    check_fsw_outputs(env, "after the strobe writes")


@cocotb.test()
async def regs_fsw_status(dut):
    env = await started_env(dut)
    rng = random.Random(16)

    await env.expect(0x084, 0, "FSW_STATUS after reset")
    for _ in range(40):
        word, busy = rng.getrandbits(32), rng.getrandbits(1)
        await FallingEdge(dut.clk)
        dut.fsw_status.value = word
        dut.fsw_busy.value = busy
        await env.expect(0x084, word & FSW_STATUS_MASK, "FSW_STATUS")
        await env.expect(0x008, 0x30 | (busy << 8), "STATUS with only FSW_BUSY driven")

        # Read-only, so a write neither errs nor changes the word
        await env.write(0x084, ~word & 0xFFFF_FFFF)
        await env.expect(0x084, word & FSW_STATUS_MASK, "FSW_STATUS after a write")
    await env.check_all_stored("after FSW_STATUS writes")


@cocotb.test()
async def regs_fsw_irq(dut):
    env = await started_env(dut)
    clk = dut.clk

    async def pulse(names, cycles=1):
        await FallingEdge(clk)
        for name in names:
            getattr(dut, name).value = 1
        await ClockCycles(clk, cycles, rising=False)
        for name in names:
            getattr(dut, name).value = 0

    # Each outcome raises its own bit, under its own enable
    for name, bit in FSW_IRQ_INPUTS.items():
        mask = 1 << bit
        await pulse([name])
        await env.expect(0x010, mask, f"IRQ_STATUS after {name}")
        assert int(dut.irq.value) == 0, f"irq after {name} with every enable clear"
        await env.write(0x014, IRQ_ALL & ~mask)
        await settle(dut)
        assert int(dut.irq.value) == 0, f"irq after {name} with only the other enables"
        await env.write(0x014, mask)
        await settle(dut)
        assert int(dut.irq.value) == 1, f"irq after {name} with its enable"
        await env.write(0x010, IRQ_ALL & ~mask)
        await env.expect(0x010, mask, f"IRQ_STATUS after clearing the other bits of {name}")
        await env.write(0x010, mask)
        await env.expect(0x010, 0, f"IRQ_STATUS after clearing {name}")
        await settle(dut)
        assert int(dut.irq.value) == 0, f"irq after clearing {name}"
        await env.write(0x014, 0)

    # All four in one cycle, cleared by byte: FSW_REFUSED sits in byte 1
    await pulse(list(FSW_IRQ_INPUTS))
    fsw_bits = IRQ_FSW_DONE | IRQ_FSW_ABORT | IRQ_FSW_FATAL | IRQ_FSW_REFUSED
    await env.expect(0x010, fsw_bits, "IRQ_STATUS after every outcome")
    await env.write(0x010, IRQ_ALL, strb=0x1)
    await env.expect(0x010, IRQ_FSW_REFUSED, "IRQ_STATUS after clearing byte 0")
    await env.write(0x010, IRQ_ALL, strb=0xD)
    await env.expect(0x010, IRQ_FSW_REFUSED, "IRQ_STATUS after a clear without byte 1")
    await env.write(0x010, IRQ_ALL, strb=0x2)
    await env.expect(0x010, 0, "IRQ_STATUS after clearing byte 1")

    # An outcome in the cycle of its clear stays raised
    await env.write(0x014, IRQ_FSW_REFUSED)
    await pulse(["fsw_irq_refused"])

    def drive():
        dut.fsw_irq_refused.value = 1

    def release():
        dut.fsw_irq_refused.value = 0

    await write_in_cycle_of(env, 0x010, IRQ_FSW_REFUSED, drive, release)
    await env.expect(0x010, IRQ_FSW_REFUSED, "FSW_REFUSED during its clear")
    await settle(dut)
    assert int(dut.irq.value) == 1


@cocotb.test()
async def regs_ca_delay_trefi_views(dut):
    env = await started_env(dut)
    clk = dut.clk
    run_sp, tgt_sp = 1, 2

    async def settle():
        await ClockCycles(clk, 2)
        await ReadOnly()

    def check(what):
        want_ca = ca_delay_view(env.model.sp_value(run_sp, 0x3C))
        want_trefi = field(env.model.sp_value(tgt_sp, 0x1C), 15, 0)
        want_run_trefi = field(env.model.sp_value(run_sp, 0x1C), 15, 0)
        want_all_bank = field(env.model.sp_value(run_sp, 0x1C), 16, 16)
        got_ca = int(dut.cfg_ca_delay.value)
        got_trefi = int(dut.cfg_tgt_trefi.value)
        got_run_trefi = int(dut.cfg_trefi.value)
        got_all_bank = int(dut.cfg_ref_all_bank.value)
        assert got_all_bank == want_all_bank, \
            f"{what}: cfg_ref_all_bank {got_all_bank}, expected {want_all_bank}"
        assert got_ca == want_ca, f"{what}: cfg_ca_delay {got_ca:#x}, expected {want_ca:#x}"
        assert got_trefi == want_trefi, \
            f"{what}: cfg_tgt_trefi {got_trefi:#x}, expected {want_trefi:#x}"
        assert got_run_trefi == want_run_trefi, \
            f"{what}: cfg_trefi {got_run_trefi:#x}, expected {want_run_trefi:#x}"

    await FallingEdge(clk)
    dut.fsw_run_sp.value = run_sp
    dut.fsw_tgt_sp.value = tgt_sp
    await settle()
    check("after selecting run SP1 and target SP2")

    # The other blocks do not reach the views
    await RisingEdge(clk)
    for sp in range(NUM_SP):
        if sp != run_sp:
            await env.write(sp_addr(sp, 0x3C), 0xFFFF_FFFF)
        if sp != tgt_sp:
            await env.write(sp_addr(sp, 0x1C), 0x0000_1234 + sp)
    await settle()
    check("after writes to the other blocks")

    # Walking one through every bit of CA_DELAY and TREFI
    for bit in range(32):
        await RisingEdge(clk)
        await env.write(sp_addr(run_sp, 0x3C), 1 << bit)
        await settle()
        check(f"CA_DELAY bit {bit}")
    for bit in range(16):
        await RisingEdge(clk)
        await env.write(sp_addr(tgt_sp, 0x1C), 1 << bit)
        await settle()
        check(f"TREFI bit {bit}")

    # Swapping the selects swaps the views
    await RisingEdge(clk)
    await env.write(sp_addr(run_sp, 0x3C), 0x2A15_3F01)
    await FallingEdge(clk)
    run_sp, tgt_sp = tgt_sp, run_sp
    dut.fsw_run_sp.value = run_sp
    dut.fsw_tgt_sp.value = tgt_sp
    await settle()
    check("after swapping the selects")


# -----------------------------------------------------------------------------
# ECC logs
# -----------------------------------------------------------------------------
class EccModel:
    """Expected ECC counters, last-report, first-report and poison logs of
    both channels."""

    def __init__(self):
        self.count = {(kind, chan): 0 for kind in ("ce", "ue") for chan in range(2)}
        self.addr = {key: 0 for key in self.count}
        self.info = {key: 0 for key in self.count}
        self.first_addr = [0, 0]
        self.first_info = [0, 0]
        self.poison = [0, 0]

    @staticmethod
    def info_word(synd, word, rmw, scrub):
        return synd | (word << 8) | (rmw << 12) | (scrub << 13)

    def report(self, kind, chan, count, addr, synd, word, rmw, scrub=0, times=1):
        key = (kind, chan)
        self.count[key] = min(0xFFFF, self.count[key] + count * times)
        self.addr[key] = addr
        self.info[key] = self.info_word(synd, word, rmw, scrub)

    def first(self, chan, ce, ue):
        """First report since reset or the last clear. An uncorrectable
        report wins over a corrected one in the same cycle."""
        if self.first_info[chan] & (1 << 15):
            return
        fields, is_ue = (ue, 1) if ue is not None else (ce, 0)
        if fields is None:
            return
        self.first_addr[chan] = fields["addr"]
        self.first_info[chan] = (self.info_word(fields["synd"], fields["word"], fields["rmw"],
                                                fields.get("scrub", 0))
                                 | (is_ue << 14) | (1 << 15))

    def add_poison(self, chan, count, times=1):
        self.poison[chan] = min(0xFFFF, self.poison[chan] + count * times)

    def clear(self, chan):
        """Any write of ECC_COUNTn"""
        self.count[("ce", chan)] = 0
        self.count[("ue", chan)] = 0
        self.first_addr[chan] = 0
        self.first_info[chan] = 0
        self.poison[chan] = 0

    def words(self):
        out = {}
        for chan in range(2):
            out[ECC_COUNT[chan]] = self.count[("ce", chan)] | (self.count[("ue", chan)] << 16)
            out[ECC_FIRST[chan][0]] = self.first_addr[chan]
            out[ECC_FIRST[chan][1]] = self.first_info[chan]
        for key, (addr_off, info_off) in ECC_LOG.items():
            out[addr_off] = self.addr[key]
            out[info_off] = self.info[key]
        out[ECC_POISON] = self.poison[0] | (self.poison[1] << 16)
        return out


class EccDriver:
    def __init__(self, env):
        self.env = env
        self.model = EccModel()
        self.rng = random.Random(15)

    def random_report(self):
        rng = self.rng
        return dict(count=rng.choice([1, 2]), addr=rng.getrandbits(25), synd=rng.getrandbits(8),
                    word=rng.getrandbits(3), rmw=rng.getrandbits(1), scrub=rng.getrandbits(1))

    async def drive(self, reports, cycles=1, poison=None):
        """Hold the reports, a dict of (kind, chan) to fields, and the poison
        counts, a dict of chan to words, for some cycles."""
        dut = self.env.dut
        await FallingEdge(dut.clk)
        for chan in range(2):
            self.model.first(chan, reports.get(("ce", chan)), reports.get(("ue", chan)))
        for kind in ("ce", "ue"):
            valid = count = addr = synd = word = rmw = scrub = 0
            for chan in range(2):
                fields = reports.get((kind, chan))
                if fields is None:
                    # Idle fields carry noise that must not be logged
                    noise = self.random_report()
                    count |= noise["count"] << (2 * chan)
                    addr |= noise["addr"] << (25 * chan)
                    scrub |= noise["scrub"] << chan
                    continue
                valid |= 1 << chan
                count |= fields["count"] << (2 * chan)
                addr |= fields["addr"] << (25 * chan)
                synd |= fields["synd"] << (8 * chan)
                word |= fields["word"] << (3 * chan)
                rmw |= fields["rmw"] << chan
                scrub |= fields.get("scrub", 0) << chan
                self.model.report(kind, chan, times=cycles, **fields)
            getattr(dut, f"ecc_{kind}_valid").value = valid
            getattr(dut, f"ecc_{kind}_count").value = count
            getattr(dut, f"ecc_{kind}_addr").value = addr
            getattr(dut, f"ecc_{kind}_synd").value = synd
            getattr(dut, f"ecc_{kind}_word").value = word
            getattr(dut, f"ecc_{kind}_rmw").value = rmw
            getattr(dut, f"ecc_{kind}_scrub").value = scrub
        poison_valid = poison_count = 0
        for chan in range(2):
            words = (poison or {}).get(chan)
            if words is None:
                poison_count |= self.rng.getrandbits(2) << (2 * chan)
                continue
            poison_valid |= 1 << chan
            poison_count |= words << (2 * chan)
            self.model.add_poison(chan, words, times=cycles)
        dut.ecc_poison_valid.value = poison_valid
        dut.ecc_poison_count.value = poison_count
        await ClockCycles(dut.clk, cycles, rising=False)
        dut.ecc_ce_valid.value = 0
        dut.ecc_ue_valid.value = 0
        dut.ecc_poison_valid.value = 0

    async def check(self, what):
        for addr, value in sorted(self.model.words().items()):
            await self.env.expect(addr, value, what)


@cocotb.test()
async def regs_ecc_reports(dut):
    env = await started_env(dut)
    ecc = EccDriver(env)
    rng = ecc.rng
    keys = [(kind, chan) for kind in ("ce", "ue") for chan in range(2)]

    await ecc.check("ECC logs after reset")

    # One report at a time changes only its own channel and kind
    for key in keys:
        await ecc.drive({key: ecc.random_report()})
        await ecc.check(f"after one {key[0]} report of channel {key[1]}")

    # Every combination of reports in one cycle, including both kinds together
    for combo in range(1, 16):
        chosen = {key: ecc.random_report() for bit, key in enumerate(keys) if combo >> bit & 1}
        await ecc.drive(chosen)
        await ecc.check(f"after reports {sorted(chosen)}")

    # Back-to-back random reports over many cycles
    for _ in range(60):
        chosen = {key: ecc.random_report() for key in keys if rng.random() < 0.4}
        await ecc.drive(chosen, cycles=rng.randrange(1, 4))
    await ecc.check("after random reports")

    # Saturation: the corrected count of channel 0 climbs to 0xFFFD, then a
    # report of two reaches 0xFFFF and more reports leave it there, while the
    # other counters keep counting
    fields = dict(addr=0x1AB_CDEF, synd=0x5A, word=6, rmw=1)
    left = 0xFFFD - ecc.model.count[("ce", 0)]
    await ecc.drive({("ce", 0): dict(count=2, **fields)}, cycles=left // 2)
    if left % 2:
        await ecc.drive({("ce", 0): dict(count=1, **fields)})
    await ecc.check("channel 0 corrected count at 0xFFFD")
    await ecc.drive({("ce", 0): dict(count=2, **fields)})
    await ecc.check("channel 0 corrected count reaching 0xFFFF")
    await ecc.drive({("ce", 0): dict(count=1, **fields), ("ue", 1): dict(count=1, **fields)},
                    cycles=5)
    await ecc.check("channel 0 corrected count held at 0xFFFF")
    assert ecc.model.count[("ce", 0)] == 0xFFFF
    await ecc.drive({key: dict(count=2, **fields) for key in keys}, cycles=33_000)
    await ecc.check("every counter saturated")
    assert all(value == 0xFFFF for value in ecc.model.count.values())

    # Read-only: writes change nothing, except that a write of a count word
    # clears that channel's counts, poison count and first-error log
    for addr in ecc.model.words():
        if addr not in ECC_COUNT:
            await env.write(addr, 0xFFFF_FFFF)
    await ecc.check("after writes to the read-only ECC logs")


@cocotb.test()
async def regs_ecc_irq(dut):
    env = await started_env(dut)
    ecc = EccDriver(env)
    clk = dut.clk

    await env.expect(0x010, 0, "IRQ_STATUS after reset")

    # Each kind raises its own bit on either channel
    for chan in range(2):
        await ecc.drive({("ce", chan): ecc.random_report()})
        await env.expect(0x010, IRQ_ECC_CE, f"corrected report of channel {chan}")
        assert int(dut.irq.value) == 0, "irq with every enable clear"
        await env.write(0x010, IRQ_ECC_CE)
        await env.expect(0x010, 0, "ECC_CE cleared")
        await ecc.drive({("ue", chan): ecc.random_report()})
        await env.expect(0x010, IRQ_ECC_UE, f"uncorrectable report of channel {chan}")
        await env.write(0x010, IRQ_ECC_UE)
        await env.expect(0x010, 0, "ECC_UE cleared")

    await ecc.drive({("ce", 1): ecc.random_report(), ("ue", 0): ecc.random_report()})
    await env.expect(0x010, IRQ_ECC_CE | IRQ_ECC_UE, "both kinds in one cycle")

    # Enables and the level output
    for enable in (IRQ_ECC_CE, IRQ_ECC_UE, IRQ_DECERR | IRQ_MR4 | IRQ_INIT_DONE, 0):
        await env.write(0x014, enable)
        await RisingEdge(clk)
        await ReadOnly()
        want = int(bool(enable & (IRQ_ECC_CE | IRQ_ECC_UE)))
        assert int(dut.irq.value) == want, f"irq {int(dut.irq.value)} with enable {enable:#x}"

    # W1C of one bit leaves the other
    await env.write(0x014, IRQ_ECC_UE)
    await env.write(0x010, IRQ_ECC_CE)
    await env.expect(0x010, IRQ_ECC_UE, "after clear of ECC_CE")
    await RisingEdge(clk)
    await ReadOnly()
    assert int(dut.irq.value) == 1
    await env.write(0x010, IRQ_ECC_UE)
    await env.expect(0x010, 0, "after clear of ECC_UE")
    await RisingEdge(clk)
    await ReadOnly()
    assert int(dut.irq.value) == 0


@cocotb.test()
async def regs_ecc_ctrl(dut):
    env = await started_env(dut)

    assert int(dut.cfg_ecc_en.value) == 0, "cfg_ecc_en after reset"
    await env.write(0x048, 0xFFFF_FFFF)
    await env.expect(0x048, 0x1, "ECC_CTRL after all ones")
    assert int(dut.cfg_ecc_en.value) == 1
    await env.write(0x048, 0x0000_0001, strb=0xE)
    await env.write(0x048, 0x0000_0000, strb=0xE)
    await env.expect(0x048, 0x1, "ECC_CTRL without byte-0 strobe")
    await env.write(0x048, 0x0000_0000)
    await env.expect(0x048, 0x0, "ECC_CTRL cleared")
    assert int(dut.cfg_ecc_en.value) == 0

    # EN is a request only, STATUS shows what is in force
    await env.write(0x048, 0x1)
    await env.expect(0x008, 0x30, "STATUS with EN set and the ECC unit idle")
    for on, busy in ((0, 1), (1, 0), (1, 1)):
        await FallingEdge(dut.clk)
        dut.ecc_on.value = on
        dut.ecc_busy.value = busy
        await env.expect(0x008, 0x30 | (on << 6) | (busy << 7),
                         f"STATUS with on {on} busy {busy}")

    # ECC_CE_LIMIT beside it is a separate register
    await env.write(0x04C, 0xFFFF_FFFF)
    await env.expect(0x048, 0x1, "ECC_CTRL after a write to ECC_CE_LIMIT")
    await env.expect(0x04C, 0xFFFF, "ECC_CE_LIMIT after all ones")


# -----------------------------------------------------------------------------
# CA training registers
# -----------------------------------------------------------------------------
@cocotb.test()
async def regs_cat_start(dut):
    env = await started_env(dut)
    clk = dut.clk

    # START gives one pulse, reads zero, and the fields written with it
    # already drive the outputs in its pulse
    await env.write(0x090, 0x0000_0A21)
    await ClockCycles(clk, 3)
    assert env.cat_pulses == [(2, 0xA)], f"pulses {env.cat_pulses}"
    assert not env.cat_pulses.long, "START pulse longer than one cycle"
    await env.expect(0x090, 0x0000_0A20, "CAT_CTRL after START")

    # No pulse without bit 0 or without the byte-0 strobe
    await env.write(0x090, 0x0000_0F31, strb=0xE)
    await env.write(0x090, 0xFFFF_FFFE)
    await ClockCycles(clk, 3)
    assert len(env.cat_pulses) == 1, f"pulses {env.cat_pulses}"
    await env.expect(0x090, 0x0000_0F30, "CAT_CTRL after all ones but START")

    # Back-to-back starts give one pulse each, and no other strobe
    env.apb.write_nowait(0x090, 0x0000_0111)
    env.apb.write_nowait(0x090, 0x0000_0201)
    await env.apb.wait()
    for data in (0x0000_0111, 0x0000_0201):
        env.model.write(0x090, data)
    await ClockCycles(clk, 3)
    assert env.cat_pulses[1:] == [(1, 1), (0, 2)], f"pulses {env.cat_pulses}"
    assert len(env.init_pulses) == 0 and env.fsw_pulses == [], "CAT_CTRL raised another strobe"

    # The configuration words drive their fields
    for word0, word1 in ((0x3FFF_7F7F, 0x7F0F_FFFF), (0x1234_5678, 0x5A0C_3C96), (0, 0)):
        await env.write(0x094, word0)
        await env.write(0x098, word1)
        await ClockCycles(clk, 2)
        for name, (off, msb, lsb) in GLOBAL_VIEW.items():
            if name.startswith("cfg_cat_"):
                want = field(env.model.value[off], msb, lsb)
                got = int(getattr(dut, name).value)
                assert got == want, f"{name} {got:#x}, expected {want:#x}"
    await env.check_all_stored("after the CAT_CTRL writes")


@cocotb.test()
async def regs_cat_status(dut):
    env = await started_env(dut)
    rng = random.Random(21)

    await env.expect(0x09C, 0, "CAT_STATUS after reset")
    for _ in range(30):
        word = rng.getrandbits(8)
        await FallingEdge(dut.clk)
        dut.fsw_cat_status.value = word
        await env.expect(0x09C, word, "CAT_STATUS")
        await env.write(0x09C, 0xFFFF_FFFF)
        await env.expect(0x09C, word, "CAT_STATUS after a write")
    await env.check_all_stored("after CAT_STATUS writes")


class CommitModel:
    """Expected effect of fsw_cat_commit, from the specification."""

    def __init__(self, env):
        self.env = env

    def apply(self, sp, rank, fail, tap, vref, width):
        model = self.env.model.value
        for chan in (0, 1):
            index = 2 * chan + rank
            flags = model[cat_addr(sp, 0x8)] & ~((1 << index) | (1 << (4 + index)))
            if fail[chan]:
                model[cat_addr(sp, 0x8)] = flags | (1 << (4 + index))
                model[0x080] &= ~(1 << (8 + sp))
                continue
            model[cat_addr(sp, 0x8)] = flags | (1 << index)
            shift = 8 * index
            model[cat_addr(sp, 0x0)] = (model[cat_addr(sp, 0x0)] & ~(0x7F << shift)) | \
                (vref[chan] << shift)
            model[cat_addr(sp, 0x4)] = (model[cat_addr(sp, 0x4)] & ~(0x3F << shift)) | \
                (width[chan] << shift)
            shift = 16 * chan + 8 * rank
            model[sp_addr(sp, 0x3C)] = (model[sp_addr(sp, 0x3C)] & ~(0x3F << shift)) | \
                (tap[chan] << shift)


async def drive_commit(dut, sp, rank, fail, tap, vref, width):
    await FallingEdge(dut.clk)
    dut.fsw_cat_commit.value = 1
    dut.fsw_cat_sp.value = sp
    dut.fsw_cat_rank.value = rank
    dut.chan_cat_rank_fail.value = fail[0] | (fail[1] << 1)
    dut.chan_cat_res_tap.value = tap[0] | (tap[1] << 6)
    dut.chan_cat_res_vref.value = vref[0] | (vref[1] << 7)
    dut.chan_cat_res_width.value = width[0] | (width[1] << 6)
    await FallingEdge(dut.clk)
    dut.fsw_cat_commit.value = 0
    # The result inputs change freely outside the commit pulse
    dut.chan_cat_res_tap.value = 0xFFF
    dut.chan_cat_res_vref.value = 0x3FFF
    dut.chan_cat_res_width.value = 0xFFF
    dut.chan_cat_rank_fail.value = 3


@cocotb.test()
async def regs_cat_commit(dut):
    env = await started_env(dut)
    rng = random.Random(22)
    commit = CommitModel(env)

    # Known contents everywhere first, so untouched fields show up
    for addr in sorted(env.model.value):
        if addr >= SP_BASE:
            await env.write(addr, rng.getrandbits(32))
    for sp in range(NUM_SP):
        await env.write(cat_addr(sp, 0x8), 0)
    await env.write(0x004, 0x0000_0706)

    for step in range(48):
        sp, rank = rng.randrange(NUM_SP), rng.randrange(2)
        fail = [int(rng.random() < 0.25), int(rng.random() < 0.25)]
        tap = [rng.getrandbits(6), rng.getrandbits(6)]
        vref = [rng.getrandbits(7), rng.getrandbits(7)]
        width = [rng.getrandbits(6), rng.getrandbits(6)]
        await drive_commit(dut, sp, rank, fail, tap, vref, width)
        commit.apply(sp, rank, fail, tap, vref, width)
        await ClockCycles(dut.clk, 2)
        for off in (0x0, 0x4, 0x8):
            await env.expect(cat_addr(sp, off), env.model.value[cat_addr(sp, off)],
                             f"commit {step} SP{sp} rank {rank} fail {fail}")
        await env.expect(sp_addr(sp, 0x3C), env.model.value[sp_addr(sp, 0x3C)],
                         f"commit {step} CA_DELAY")
        await env.expect(0x080, env.model.value[0x080], f"commit {step} FSW_CTRL")
        if step % 8 == 7:
            # Software restores USABLE between commits
            await env.write(0x080, 0x0000_CF00)
    await env.check_all_stored("after the commits")

    # cfg_cat_trained with one and with two ranks
    for two_ranks in (0, 1):
        await env.write(0x004, 0x0000_0704 | (two_ranks << 1))
        for sp in range(NUM_SP):
            await env.write(cat_addr(sp, 0x8), rng.choice((0x0F, 0x05, 0x07, 0x0D, 0x50, 0x3F)))
        await ClockCycles(dut.clk, 2)
        want = trained_view(env.model, two_ranks)
        got = int(dut.cfg_cat_trained.value)
        assert got == want, f"cfg_cat_trained {got:#x}, expected {want:#x} (two ranks {two_ranks})"


@cocotb.test()
async def regs_cat_commit_wins(dut):
    """A commit and a software write of the same register in the same cycle:
    the fields the commit writes take its values."""
    env = await started_env(dut)
    commit = CommitModel(env)

    cases = ((cat_addr(2, 0x0), [0, 0]), (cat_addr(2, 0x8), [0, 1]),
             (sp_addr(2, 0x3C), [0, 0]), (0x080, [1, 0]), (cat_addr(2, 0x4), [0, 0]))
    for addr, fail in cases:
        data = 0xFFFF_FFFF if addr != 0x080 else 0x0000_CF00

        def drive():
            dut.fsw_cat_commit.value = 1
            dut.fsw_cat_sp.value = 2
            dut.fsw_cat_rank.value = 1
            dut.chan_cat_rank_fail.value = fail[0] | (fail[1] << 1)
            dut.chan_cat_res_tap.value = 0x05 | (0x0A << 6)
            dut.chan_cat_res_vref.value = 0x11 | (0x22 << 7)
            dut.chan_cat_res_width.value = 0x03 | (0x04 << 6)

        def release():
            dut.fsw_cat_commit.value = 0

        await write_in_cycle_of(env, addr, data, drive, release)
        env.model.write(addr, data)
        commit.apply(2, 1, fail, [0x05, 0x0A], [0x11, 0x22], [0x03, 0x04])
        await env.check_all_stored(f"commit with a software write of {addr:#05x}")


@cocotb.test()
async def regs_cat_irq(dut):
    env = await started_env(dut)
    clk = dut.clk

    for name, bit in CAT_IRQ_INPUTS.items():
        mask = 1 << bit
        await FallingEdge(clk)
        getattr(dut, name).value = 1
        await FallingEdge(clk)
        getattr(dut, name).value = 0
        await env.expect(0x010, mask, f"IRQ_STATUS after {name}")
        assert int(dut.irq.value) == 0, f"irq after {name} with every enable clear"
        await env.write(0x014, IRQ_ALL & ~mask)
        await RisingEdge(clk)
        await ReadOnly()
        assert int(dut.irq.value) == 0, f"irq after {name} with only the other enables"
        await env.write(0x014, mask)
        await RisingEdge(clk)
        await ReadOnly()
        assert int(dut.irq.value) == 1, f"irq after {name} with its enable"
        await env.write(0x010, IRQ_ALL & ~mask)
        await env.expect(0x010, mask, f"IRQ_STATUS after clearing the other bits of {name}")
        await env.write(0x010, mask, strb=0x1)
        await env.expect(0x010, mask, f"IRQ_STATUS after a byte-0 clear of {name}")
        await env.write(0x010, mask, strb=0x2)
        await env.expect(0x010, 0, f"IRQ_STATUS after clearing {name}")
        await env.write(0x014, 0)
    await env.expect(0x014, 0, "IRQ_ENABLE")
    await env.write(0x014, 0xFFFF_FFFF)
    await env.expect(0x014, IRQ_ALL, "IRQ_ENABLE holds fourteen bits")


# -----------------------------------------------------------------------------
# ECC first-error log, poison count, clears and the corrected-count limit
# -----------------------------------------------------------------------------
@cocotb.test()
async def regs_ecc_first_and_clear(dut):
    env = await started_env(dut, watchdog=300_000)
    ecc = EccDriver(env)
    rng = ecc.rng

    await ecc.check("after reset")

    # The first report of a channel is kept, later ones are not
    first = ecc.random_report()
    await ecc.drive({("ce", 0): first})
    await ecc.check("first corrected report of channel 0")
    assert ecc.model.first_info[0] == (0x8000 | EccModel.info_word(
        first["synd"], first["word"], first["rmw"], first["scrub"]))
    await ecc.drive({("ue", 0): ecc.random_report(), ("ce", 0): ecc.random_report()})
    await ecc.drive({("ue", 0): ecc.random_report()}, cycles=3)
    await ecc.check("later reports of channel 0")

    # Both kinds in one cycle: the uncorrectable word is the first
    await ecc.drive({("ce", 1): ecc.random_report(), ("ue", 1): ecc.random_report()})
    await ecc.check("both kinds first on channel 1")
    assert ecc.model.first_info[1] & 0xC000 == 0xC000

    # Poisoned words of either channel
    await ecc.drive({}, poison={0: 2, 1: 1})
    await ecc.drive({}, poison={1: 2}, cycles=5)
    await ecc.check("after poisoned words")

    # Any write of ECC_COUNT0, even without strobes, clears channel 0 only
    for data, strb in ((0, 0), (0xFFFF_FFFF, 0xF), (rng.getrandbits(32), 0x5)):
        await ecc.drive({("ce", 0): ecc.random_report(), ("ue", 1): ecc.random_report()},
                        poison={0: 1, 1: 1})
        await env.write(0x050, data, strb=strb)
        ecc.model.clear(0)
        await ecc.check(f"after a write of ECC_COUNT0 {data:#x} strobes {strb:#x}")
    await ecc.drive({("ue", 0): ecc.random_report()})
    await ecc.check("first report after the clear")
    await env.write(0x054, rng.getrandbits(32), strb=rng.getrandbits(4))
    ecc.model.clear(1)
    await ecc.check("after a write of ECC_COUNT1")

    # A report in the cycle of the clear is counted after it
    report = dict(count=2, addr=0x0AB_CDEF, synd=0x11, word=3, rmw=0, scrub=1)

    def drive():
        dut.ecc_ce_valid.value = 0b01
        dut.ecc_ce_count.value = 2
        dut.ecc_ce_addr.value = report["addr"]
        dut.ecc_ce_synd.value = report["synd"]
        dut.ecc_ce_word.value = report["word"]
        dut.ecc_ce_rmw.value = 0
        dut.ecc_ce_scrub.value = 1

    def release():
        dut.ecc_ce_valid.value = 0

    await ecc.drive({("ce", 0): ecc.random_report()}, poison={0: 2})
    await write_in_cycle_of(env, 0x050, 0, drive, release)
    ecc.model.clear(0)
    ecc.model.first(0, report, None)
    ecc.model.report("ce", 0, **report)
    await ecc.check("report in the cycle of the clear")

    # Poison counts saturate at 0xFFFF
    await ecc.drive({}, poison={0: 2, 1: 2}, cycles=32_770)
    await ecc.check("poison counts saturated")
    assert ecc.model.poison == [0xFFFF, 0xFFFF]


@cocotb.test()
async def regs_ecc_limit(dut):
    env = await started_env(dut)
    ecc = EccDriver(env)

    def ce(count):
        return dict(count=count, addr=0x155_5555, synd=0x33, word=1, rmw=0, scrub=0)

    # LIMIT 0 never raises ECC_LIMIT
    await ecc.drive({("ce", 0): ce(2), ("ce", 1): ce(2)}, cycles=20)
    await env.expect(0x010, IRQ_ECC_CE, "LIMIT 0")
    await env.write(0x010, IRQ_ALL)

    # From below LIMIT to above it raises, once
    await env.write(0x050, 0)
    await env.write(0x04C, 5)
    await ecc.drive({("ce", 0): ce(2)}, cycles=2)
    await env.expect(0x010, IRQ_ECC_CE, "count 4 below LIMIT 5")
    await ecc.drive({("ce", 0): ce(2)})
    await env.expect(0x010, IRQ_ECC_CE | IRQ_ECC_LIMIT, "count 6 over LIMIT 5")
    await env.write(0x010, IRQ_ECC_LIMIT)
    await ecc.drive({("ce", 0): ce(1)}, cycles=3)
    await env.expect(0x010, IRQ_ECC_CE, "count staying above LIMIT")

    # Uncorrectable words do not count, and reaching LIMIT exactly raises
    await env.write(0x010, IRQ_ALL)
    await env.write(0x054, 0)
    await env.write(0x04C, 3)
    await ecc.drive({("ue", 1): ce(2)}, cycles=4)
    await env.expect(0x010, IRQ_ECC_UE, "uncorrectable words against LIMIT")
    await ecc.drive({("ce", 1): ce(2)})
    await ecc.drive({("ce", 1): ce(1)})
    await env.expect(0x010, IRQ_ECC_UE | IRQ_ECC_CE | IRQ_ECC_LIMIT,
                     "channel 1 reaching LIMIT exactly")

    # Lowering LIMIT under the count does not raise, and the enable masks it
    await env.write(0x010, IRQ_ALL)
    await env.write(0x04C, 1)
    await ClockCycles(dut.clk, 3)
    await env.expect(0x010, 0, "LIMIT written under the count")
    await env.write(0x050, 0)
    await env.write(0x014, IRQ_ALL & ~IRQ_ECC_LIMIT & ~IRQ_ECC_CE)
    await ecc.drive({("ce", 0): ce(1)})
    await env.expect(0x010, IRQ_ECC_CE | IRQ_ECC_LIMIT, "channel 0 reaching LIMIT 1")
    await check_irq_enable(env, IRQ_ECC_LIMIT, "ECC_LIMIT", mask=False)
    await env.expect(0x04C, 1, "ECC_CE_LIMIT")


# -----------------------------------------------------------------------------
# Scrub registers
# -----------------------------------------------------------------------------
async def hold_inputs(dut, values, cycles=1):
    """Drive the named inputs for some cycles, then set them back to zero."""
    await FallingEdge(dut.clk)
    for name, value in values.items():
        getattr(dut, name).value = value
    await ClockCycles(dut.clk, cycles, rising=False)
    for name in values:
        getattr(dut, name).value = 0


@cocotb.test()
async def regs_scrub_logs(dut):
    env = await started_env(dut, watchdog=300_000)
    rng = random.Random(31)
    fixed, uncorr, passes = [0, 0], [0, 0], [0, 0]

    async def check(what):
        for chan in range(2):
            await env.expect(0x0BC + 4 * chan, fixed[chan] | (uncorr[chan] << 16),
                             f"{what}: SCRUB_COUNT{chan}")
        await env.expect(0x0B8, passes[0] | (passes[1] << 16), f"{what}: SCRUB_PASSES")

    # Positions are the scrubbers' own, and writes do not reach them
    for _ in range(10):
        pos = [rng.getrandbits(25), rng.getrandbits(25)]
        await FallingEdge(dut.clk)
        dut.scrub_pos.value = pos[0] | (pos[1] << 25)
        await env.write(0x0B0, 0xFFFF_FFFF)
        await env.expect(0x0B0, pos[0], "SCRUB_POS0")
        await env.expect(0x0B4, pos[1], "SCRUB_POS1")

    # Completed scrubs by outcome, and flags without valid count nothing
    await check("after reset")
    for _ in range(40):
        valid, fix, unc, done = (rng.getrandbits(2) for _ in range(4))
        await hold_inputs(dut, dict(scrub_done_valid=valid, scrub_done_fixed=fix,
                                    scrub_done_uncorr=unc, scrub_pass_done=done))
        for chan in range(2):
            if valid >> chan & 1:
                fixed[chan] += fix >> chan & 1
                uncorr[chan] += unc >> chan & 1
            passes[chan] += done >> chan & 1
    await check("after random completions")

    # Any write of SCRUB_COUNTn clears that channel's counts, not the passes
    await env.write(0x0BC, 0, strb=0)
    fixed[0] = uncorr[0] = 0
    await check("after a write of SCRUB_COUNT0")
    await hold_inputs(dut, dict(scrub_done_valid=3, scrub_done_fixed=3, scrub_done_uncorr=2))
    fixed = [1, fixed[1] + 1]
    uncorr = [0, uncorr[1] + 1]
    await env.write(0x0C0, 0x1234_5678)
    fixed[1] = uncorr[1] = 0
    await check("after a write of SCRUB_COUNT1")
    await env.write(0x0B8, 0xFFFF_FFFF)
    await check("after a write of SCRUB_PASSES")

    # Every count saturates at 0xFFFF
    await hold_inputs(dut, dict(scrub_done_valid=3, scrub_done_fixed=3, scrub_done_uncorr=3,
                                scrub_pass_done=3), cycles=65_540)
    fixed, uncorr, passes = [0xFFFF] * 2, [0xFFFF] * 2, [0xFFFF] * 2
    await check("saturated")
    await env.expect(0x010, 0, "IRQ_STATUS after scrub reports")


# -----------------------------------------------------------------------------
# Training failure, switch abort and fatal logs
# -----------------------------------------------------------------------------
@cocotb.test()
async def regs_training_fail_log(dut):
    env = await started_env(dut, watchdog=300_000)
    rng = random.Random(32)
    count = 0

    await env.expect(0x0D4, 0, "CAT_FAIL_LOG after reset")
    for _ in range(20):
        sp, chan, rank, retry = rng.getrandbits(2), rng.choice((1, 2, 3)), rng.getrandbits(1), \
            rng.getrandbits(1)
        await hold_inputs(dut, dict(fsw_cat_fail_valid=1, fsw_cat_fail_sp=sp,
                                    fsw_cat_fail_chan=chan, fsw_cat_fail_rank=rank,
                                    fsw_cat_fail_retry=retry))
        count += 1
        want = sp | (chan << 2) | (rank << 4) | (retry << 5) | (count << 16)
        await env.expect(0x0D4, want, "CAT_FAIL_LOG")

        # Fields without the valid pulse are not logged
        await hold_inputs(dut, dict(fsw_cat_fail_sp=rng.getrandbits(2), fsw_cat_fail_chan=3,
                                    fsw_cat_fail_rank=1, fsw_cat_fail_retry=1), cycles=3)
        await env.write(0x0D4, 0)
        await env.expect(0x0D4, want, "CAT_FAIL_LOG after fields without valid and a write")

    await hold_inputs(dut, dict(fsw_cat_fail_valid=1, fsw_cat_fail_sp=2, fsw_cat_fail_chan=1),
                      cycles=65_540)
    await env.expect(0x0D4, 2 | (1 << 2) | (0xFFFF << 16), "CAT_FAIL_LOG saturated")


@cocotb.test()
async def regs_fsw_logs(dut):
    env = await started_env(dut, watchdog=300_000)
    rng = random.Random(33)
    aborts = 0

    def status_word(step, target, cause, fatal_step):
        noise = rng.getrandbits(32) & ~(0x7 << 12 | 0x3 << 8 | 0x3 << 16 | 0x3 << 30)
        return noise | (step << 12) | (target << 8) | (cause << 16) | (fatal_step << 30)

    await env.expect(0x0D8, 0, "FSW_ABORT_LOG after reset")
    await env.expect(0x0DC, 0, "FSW_FATAL_LOG after reset")

    # Each abort takes ABORT_STEP, LAST_TARGET and ABORT_CAUSE from FSW_STATUS
    for _ in range(16):
        step, target, cause = rng.randrange(1, 7), rng.getrandbits(2), rng.choice((1, 2))
        await FallingEdge(dut.clk)
        dut.fsw_status.value = status_word(step, target, cause, rng.getrandbits(2))
        await hold_inputs(dut, dict(fsw_irq_abort=1))
        aborts += 1
        want = step | (target << 4) | (cause << 8) | (aborts << 16)
        dut.fsw_status.value = rng.getrandbits(32)
        await ClockCycles(dut.clk, 2)
        await env.expect(0x0D8, want, "FSW_ABORT_LOG")
        await env.write(0x0D8, 0xFFFF_FFFF)
        await env.expect(0x0D8, want, "FSW_ABORT_LOG after a write")
    await env.expect(0x0DC, 0, "FSW_FATAL_LOG after aborts only")

    # The fatal log takes FATAL_STEP, CUR_SP and the abort step that led to it
    step, fatal_step, run_sp = 5, 2, 3
    await FallingEdge(dut.clk)
    dut.fsw_status.value = status_word(step, 1, 1, fatal_step)
    dut.fsw_run_sp.value = run_sp
    await hold_inputs(dut, dict(fsw_irq_fatal=1))
    dut.fsw_status.value = 0
    dut.fsw_run_sp.value = 0
    await env.expect(0x0DC, fatal_step | (run_sp << 4) | (step << 8) | (1 << 16),
                     "FSW_FATAL_LOG")
    await env.expect(0x0D8, want, "FSW_ABORT_LOG after the fatal failure")

    # The abort count saturates
    await FallingEdge(dut.clk)
    dut.fsw_status.value = status_word(4, 2, 2, 0)
    await hold_inputs(dut, dict(fsw_irq_abort=1), cycles=65_540)
    await env.expect(0x0D8, 4 | (2 << 4) | (2 << 8) | (0xFFFF << 16), "FSW_ABORT_LOG saturated")


# -----------------------------------------------------------------------------
# Refresh debt, high-water mark and alarm
# -----------------------------------------------------------------------------
def debt_word(debts):
    return sum((d & 0xFF) << (8 * i) for i, d in enumerate(debts))


@cocotb.test()
async def regs_ref_debt(dut):
    env = await started_env(dut)
    rng = random.Random(34)
    highest = [0, 0, 0, 0]

    async def set_debts(debts, cycles=1):
        await FallingEdge(dut.clk)
        dut.ref_debt.value = debt_word(debts)
        await ClockCycles(dut.clk, cycles, rising=False)
        for rank, debt in enumerate(debts):
            highest[rank] = max(highest[rank], debt)

    # REF_DEBT shows the debt, REF_DEBT_MAX the highest since reset, never
    # below zero, and REF_ALARM above every debt used here raises nothing
    await env.write(0x0E8, 0x7F)
    for _ in range(30):
        debts = [rng.randrange(-128, 127) for _ in range(4)]
        await set_debts(debts)
        await env.expect(0x0E0, debt_word(debts), "REF_DEBT")
        await env.expect(0x0E4, debt_word(highest), "REF_DEBT_MAX")
    await env.write(0x0E0, 0xFFFF_FFFF)
    await env.expect(0x0E0, debt_word(debts), "REF_DEBT after a write")

    # A write of REF_DEBT_MAX restarts the mark from the debt now
    await set_debts([-3, 5, 0, 17])
    await env.write(0x0E4, 0, strb=0)
    highest = [0, 5, 0, 17]
    await env.expect(0x0E4, debt_word(highest), "REF_DEBT_MAX after a write")
    await set_debts([-1, 2, 9, -100])
    await env.expect(0x0E4, debt_word(highest), "REF_DEBT_MAX after smaller debts")

    # REF_NEAR on the crossing of LEVEL from below, the reset LEVEL first
    await env.write(0x0E8, 0x34)
    await set_debts([0, 0, 0, 0])
    await env.write(0x010, IRQ_ALL)
    await set_debts([0, 0, 0x33, 0])
    await env.expect(0x010, 0, "debt one under LEVEL")
    await set_debts([0, 0, 0x34, 0])
    await env.expect(0x010, IRQ_REF_NEAR, "debt reaching LEVEL")
    await env.write(0x010, IRQ_REF_NEAR)
    await set_debts([0, 0, 0x40, 0])
    await set_debts([0, 0, 0x34, 0])
    await env.expect(0x010, 0, "debt staying at or above LEVEL")
    await set_debts([0, 0, 0x10, 0])
    await set_debts([0, 0, 0x7F, 0])
    await env.expect(0x010, IRQ_REF_NEAR, "second crossing")

    # Every rank, from a negative debt, under its enable
    await env.write(0x0E8, 1)
    for rank in range(4):
        await env.write(0x010, IRQ_ALL)
        debts = [0, 0, 0, 0]
        debts[rank] = -5
        await set_debts(debts)
        await env.expect(0x010, 0, f"rank {rank} negative")
        debts[rank] = 1
        await set_debts(debts)
        await env.expect(0x010, IRQ_REF_NEAR, f"rank {rank} crossing LEVEL 1")
    await check_irq_enable(env, IRQ_REF_NEAR, "REF_NEAR")

    # LEVEL 0 never raises, and lowering LEVEL under the debt does not raise
    await env.write(0x0E8, 0)
    await set_debts([-128, -128, -128, -128])
    await set_debts([127, 127, 127, 127])
    await env.write(0x0E8, 0x10)
    await ClockCycles(dut.clk, 3)
    await env.expect(0x010, 0, "LEVEL 0 and LEVEL lowered under the debt")
    await env.expect(0x0E8, 0x10, "REF_ALARM")


# -----------------------------------------------------------------------------
# Refused initialization
# -----------------------------------------------------------------------------
@cocotb.test()
async def regs_init_refused(dut):
    env = await started_env(dut)

    async def start_init(what, accepted):
        pulses = len(env.init_pulses)
        await env.write(0x010, IRQ_INIT_REFUSED)
        await env.write(0x004, 0x0000_0707)
        await ClockCycles(dut.clk, 3)
        want = pulses + int(accepted)
        assert len(env.init_pulses) == want, (
            f"{what}: {len(env.init_pulses) - pulses} start pulses")
        await env.expect(0x010, 0 if accepted else IRQ_INIT_REFUSED, what)
        await env.expect(0x004, 0x0000_0706, f"{what}: CTRL")

    async def set_inputs(**values):
        await FallingEdge(dut.clk)
        for name, value in values.items():
            getattr(dut, name).value = value

    # Before the first initialization waiting requests do not matter
    await set_inputs(port_idle=0, chan_idle=0)
    await start_init("first start with busy ports and channels", True)
    await set_inputs(fsw_init_busy=1)
    await start_init("start during INIT_BUSY", False)
    await set_inputs(fsw_init_busy=0, fsw_busy=1)
    await start_init("start during FSW_BUSY", False)

    # A second initialization needs every port and both channels idle
    await set_inputs(fsw_busy=0, fsw_init_done=1, port_idle=0xF, chan_idle=3)
    await env.write(0x010, IRQ_ALL)
    await start_init("second start with everything idle", True)
    for port in range(4):
        await set_inputs(port_idle=0xF & ~(1 << port))
        await start_init(f"second start with port {port} busy", False)
    await set_inputs(port_idle=0xF)
    for chan in range(2):
        await set_inputs(chan_idle=3 & ~(1 << chan))
        await start_init(f"second start with channel {chan} busy", False)
    await set_inputs(chan_idle=3, fsw_init_busy=1)
    await start_init("second start during INIT_BUSY", False)

    # A write without INIT_START is no request
    await set_inputs(fsw_init_busy=0, port_idle=0)
    await env.write(0x010, IRQ_ALL)
    await env.write(0x004, 0x0000_0706)
    await ClockCycles(dut.clk, 3)
    await env.expect(0x010, 0, "CTRL write without INIT_START")

    # The interrupt under its enable
    await env.write(0x004, 0x0000_0707)
    await check_irq_enable(env, IRQ_INIT_REFUSED, "INIT_REFUSED")


def ctrl_word(boot_sp, start=False):
    """CTRL with two ranks, ROW_BITS 1, REF_EN, MR4_EN, ZQ_EN and BOOT_SP."""
    return 0x0000_0706 | (boot_sp << 6) | int(start)


@cocotb.test()
async def regs_init_clocked_sp(dut):
    env = await started_env(dut)

    async def set_inputs(**values):
        await FallingEdge(dut.clk)
        for name, value in values.items():
            getattr(dut, name).value = value

    async def start_init(boot_sp, accepted, what):
        pulses = len(env.init_pulses)
        await env.write(0x010, IRQ_INIT_REFUSED)
        await env.write(0x004, ctrl_word(boot_sp, start=True))
        await ClockCycles(dut.clk, 3)
        assert len(env.init_pulses) == pulses + int(accepted), (
            f"{what}: {len(env.init_pulses) - pulses} start pulses")
        refused = await env.read(0x010) & IRQ_INIT_REFUSED
        assert refused == (0 if accepted else IRQ_INIT_REFUSED), (
            f"{what}: INIT_REFUSED {int(bool(refused))}")
        await env.expect(0x004, ctrl_word(boot_sp), f"{what}: CTRL")
        assert int(dut.cfg_boot_sp.value) == boot_sp, f"{what}: BOOT_SP output"

    # The PHY clocks the boot set point from reset, so the first start takes
    # any BOOT_SP whatever CUR_SP shows
    await set_inputs(fsw_run_sp=0)
    await start_init(2, True, "first start at BOOT_SP 2")

    # Initialized at SP2, then every later start needs BOOT_SP = CUR_SP
    await set_inputs(fsw_run_sp=2, fsw_init_done=1)
    await start_init(2, True, "second start at the clocked set point")
    await set_inputs(fsw_run_sp=1)
    for boot_sp in (0, 2, 3):
        await start_init(boot_sp, False, f"start at BOOT_SP {boot_sp} with SP1 clocked")
    await start_init(1, True, "start whose own write sets BOOT_SP to the clocked SP1")

    # A BOOT_SP write without INIT_START is stored and starts nothing, and the
    # next start with the clock unchanged is refused
    pulses = len(env.init_pulses)
    await env.write(0x010, IRQ_ALL)
    await env.write(0x004, ctrl_word(3))
    await ClockCycles(dut.clk, 3)
    assert len(env.init_pulses) == pulses, "BOOT_SP write without INIT_START started"
    assert not await env.read(0x010) & IRQ_INIT_REFUSED, (
        "BOOT_SP write without INIT_START refused")
    await env.expect(0x004, ctrl_word(3), "CTRL after the BOOT_SP write")
    await start_init(3, False, "start after a BOOT_SP write away from the clocked SP1")

    # After a failed initialization INIT_DONE is low, and the clock is still
    # the one that sequence was started at
    await set_inputs(fsw_init_done=0)
    await start_init(0, False, "start at BOOT_SP 0 after a failed initialization at SP1")
    await start_init(1, True, "start at BOOT_SP 1 after a failed initialization at SP1")

    # A reset makes the next start a first one again
    await set_inputs(rst_n=0)
    await ClockCycles(dut.clk, 2)
    await set_inputs(rst_n=1)
    env.model = RegModel()
    await ClockCycles(dut.clk, 2)
    await start_init(3, True, "first start after reset at BOOT_SP 3 with SP1 clocked")


# -----------------------------------------------------------------------------
# DQ training and drift registers
# -----------------------------------------------------------------------------
DQT_CTRL = 0x240
DQT_STATUS = 0x254
DQT_FAIL_LOG = 0x258
DRIFT_STATUS = 0x2A0
FSW_CTRL = 0x080


def lanes(word, width, count=2):
    return [(word >> (width * lane)) & ((1 << width) - 1) for lane in range(count)]


def dq_words(wl, wr, rd, rd_vref, vref_dq, base):
    """DQ_WL, DQ_WR, DQ_RD and DQ_VREF of one rank from the trainer's fields:
    per lane, lane 0 low, 6-bit delays and 7-bit read VREF codes."""
    wl0, wl1 = lanes(wl, 6)
    wr0, wr1 = lanes(wr, 6)
    rd0, rd1 = lanes(rd, 6)
    rv0, rv1 = lanes(rd_vref, 7)
    return (wl0 | (wl1 << 8), wr0 | (wr1 << 8), rd0 | (rd1 << 8) | (rv0 << 16) | (rv1 << 24),
            vref_dq | (base << 16))


def random_results(rng):
    """Trainer results of both channels, channel c in its own slice."""
    per_chan = [dict(wl=rng.getrandbits(12), wr=rng.getrandbits(12), rd=rng.getrandbits(12),
                     rd_vref=rng.getrandbits(14), vref_dq=rng.getrandbits(7),
                     base=rng.getrandbits(16)) for _ in range(2)]
    packed = dict(
        chan_dqt_res_wl=per_chan[0]["wl"] | (per_chan[1]["wl"] << 12),
        chan_dqt_res_wr=per_chan[0]["wr"] | (per_chan[1]["wr"] << 12),
        chan_dqt_res_rd=per_chan[0]["rd"] | (per_chan[1]["rd"] << 12),
        chan_dqt_res_rd_vref=per_chan[0]["rd_vref"] | (per_chan[1]["rd_vref"] << 14),
        chan_dqt_res_vref_dq=per_chan[0]["vref_dq"] | (per_chan[1]["vref_dq"] << 7),
        chan_dqt_res_base=per_chan[0]["base"] | (per_chan[1]["base"] << 16))
    return per_chan, packed


def drive_now(dut, values):
    for name, value in values.items():
        getattr(dut, name).value = value


@cocotb.test()
async def regs_dq_views(dut):
    env = await started_env(dut)
    rng = random.Random(21)

    for sp in range(NUM_SP):
        for off, _, _, _ in DRIFT_BLOCK:
            await env.write(drift_addr(sp, off), rng.getrandbits(32))
    for entry in range(DQ_ENTRIES):
        for off, _, _ in DQ_BLOCK:
            await env.write(DQ_BASE + DQ_STRIDE * entry + off, rng.getrandbits(32))
    await env.write(DQT_STATUS, 0x5A)
    await env.check_all_stored("DQ blocks")
    for name, (off, msb, lsb) in GLOBAL_VIEW.items():
        got = int(getattr(dut, name).value)
        assert got == field(env.model.value[off], msb, lsb), f"{name} is {got:#x}"

    for run_sp in range(NUM_SP):
        for tgt_sp in range(NUM_SP):
            await FallingEdge(dut.clk)
            dut.fsw_run_sp.value = run_sp
            dut.fsw_tgt_sp.value = tgt_sp
            await ClockCycles(dut.clk, 3)
            await ReadOnly()
            value = env.model.value
            want = dict(
                cfg_drift_interval=field(value[drift_addr(run_sp, 0x0)], 23, 0),
                cfg_drift_run=field(value[drift_addr(run_sp, 0x4)], 15, 0),
                cfg_drift_tpc=field(value[drift_addr(run_sp, 0x4)], 23, 16),
                cfg_drift_limit=field(value[drift_addr(run_sp, 0x8)], 6, 0),
                cfg_tgt_dq_valid=(0x5A >> tgt_sp) & 1,
                cfg_run_wl=0, cfg_run_wr=0, cfg_run_rd=0, cfg_run_rd_vref=0, cfg_run_base=0,
                cfg_tgt_vref_dq=0)
            for index in range(4):
                chan, rank = index // 2, index % 2
                wl = value[dq_addr(run_sp, chan, rank, 0x0)]
                wr = value[dq_addr(run_sp, chan, rank, 0x4)]
                rd = value[dq_addr(run_sp, chan, rank, 0x8)]
                vref = value[dq_addr(run_sp, chan, rank, 0xC)]
                tgt = value[dq_addr(tgt_sp, chan, rank, 0xC)]
                want["cfg_run_wl"] |= (field(wl, 5, 0) | (field(wl, 13, 8) << 6)) << (12 * index)
                want["cfg_run_wr"] |= (field(wr, 5, 0) | (field(wr, 13, 8) << 6)) << (12 * index)
                want["cfg_run_rd"] |= (field(rd, 5, 0) | (field(rd, 13, 8) << 6)) << (12 * index)
                want["cfg_run_rd_vref"] |= ((field(rd, 22, 16) | (field(rd, 30, 24) << 7))
                                            << (14 * index))
                want["cfg_run_base"] |= field(vref, 31, 16) << (16 * index)
                want["cfg_tgt_vref_dq"] |= field(tgt, 6, 0) << (7 * index)
            for name, expected in want.items():
                got = int(getattr(dut, name).value)
                assert got == expected, (f"{name} {got:#x} with run {run_sp} target {tgt_sp}, "
                                         f"expected {expected:#x}")


@cocotb.test()
async def regs_dq_commit(dut):
    env = await started_env(dut)
    rng = random.Random(22)

    for two_ranks in (1, 0):
        await env.write(0x004, 0x0706 & ~0x2 | (two_ranks << 1))
        for sp in (2, 0, 3, 1):
            await env.write(DQT_STATUS, 0xF0)
            before = dict(env.model.value)

            # Rank 0 is copied when it passes, and rank 1 comes with the commit
            rank0, packed0 = random_results(rng)
            await hold_inputs(dut, dict(packed0, fsw_dqt_hold=1))
            rank1, packed1 = random_results(rng)
            if not two_ranks:
                rank0 = rank1
            await FallingEdge(dut.clk)
            drive_now(dut, dict(packed1, fsw_dqt_commit=1, fsw_dqt_sp=sp))
            await FallingEdge(dut.clk)
            drive_now(dut, dict(fsw_dqt_commit=0))
            await ClockCycles(dut.clk, 2)
            drive_now(dut, {name: 0 for name in packed1})

            for chan in range(2):
                for rank, results in ((0, rank0), (1, rank1)):
                    if rank and not two_ranks:
                        continue
                    for (off, _, _), word in zip(DQ_BLOCK, dq_words(**results[chan])):
                        env.model.value[dq_addr(sp, chan, rank, off)] = word
            env.model.value[DQT_STATUS] = (0xF0 & ~(0x10 << sp)) | (1 << sp)
            await env.check_all_stored(f"commit to SP{sp} with {1 + two_ranks} ranks")
            changed = {a for a in env.model.value if env.model.value[a] != before[a]}
            assert all(a in (DQT_STATUS,) or a >= DQ_BASE for a in changed)
            env.model.value[DQT_STATUS] = before[DQT_STATUS]
            await env.write(DQT_STATUS, 0)


@cocotb.test()
async def regs_dq_events(dut):
    env = await started_env(dut)
    rng = random.Random(23)

    # Stale set by a failed retraining and by the tracker at LIMIT
    await env.write(DQT_STATUS, 0x0F)
    await hold_inputs(dut, dict(fsw_dqt_stale=1, fsw_dqt_sp=2))
    await env.expect(DQT_STATUS, 0x4F, "STALE of SP2")
    await FallingEdge(dut.clk)
    dut.fsw_run_sp.value = 1
    await hold_inputs(dut, dict(chan_drift_limit=0x2))
    await env.expect(DQT_STATUS, 0x6F, "STALE of the running SP1")
    await env.expect(0x010, IRQ_DRIFT, "DRIFT interrupt")
    await hold_inputs(dut, dict(fsw_irq_dqt_fail=1))
    await env.expect(0x010, IRQ_DRIFT | IRQ_DQT_FAIL, "DQT_FAIL interrupt")
    await env.write(0x014, IRQ_DQT_FAIL)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1
    await env.write(0x010, IRQ_ALL)
    await env.expect(0x010, 0, "both cleared")
    env.model.value[DQT_STATUS] = 0x6F

    # Failure log of each field
    for _ in range(12):
        sp, chan, rank = rng.getrandbits(2), rng.getrandbits(1), rng.getrandbits(1)
        step, lane, retry = rng.randint(1, 3), rng.getrandbits(1), rng.getrandbits(1)
        await hold_inputs(dut, dict(fsw_dqt_fail_valid=1, fsw_dqt_fail_sp=sp,
                                    fsw_dqt_fail_chan=chan, fsw_dqt_fail_rank=rank,
                                    fsw_dqt_fail_step=step, fsw_dqt_fail_lane=lane,
                                    fsw_dqt_fail_retry=retry))
        want = 1 | (sp << 1) | (chan << 3) | (rank << 4) | (step << 5) | (lane << 7) | (retry << 8)
        await env.expect(DQT_FAIL_LOG, want, "DQT_FAIL_LOG")
    await hold_inputs(dut, dict(fsw_dqt_fail_sp=3, fsw_dqt_fail_chan=1), cycles=3)
    await env.expect(DQT_FAIL_LOG, want, "DQT_FAIL_LOG without valid")

    # Drift status: the count of the measured rank and the live correction
    counts = [0] * 4
    for _ in range(16):
        chan, rank, count = rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(16)
        corr = rng.getrandbits(32)
        counts[2 * chan + rank] = count
        await FallingEdge(dut.clk)
        dut.chan_drift_corr.value = corr
        await hold_inputs(dut, {"chan_drift_count_valid": 1 << chan,
                                "chan_drift_count_rank": rank << chan,
                                "chan_drift_count": count << (16 * chan)})
        dut.chan_drift_corr.value = corr
        for index in range(4):
            want = counts[index] | (((corr >> (8 * index)) & 0xFF) << 16)
            await env.expect(DRIFT_STATUS + 4 * index, want, f"DRIFT_STATUS{index}")
    dut.chan_drift_corr.value = 0

    # A failed switch target loses its USABLE bit
    await hold_inputs(dut, dict(fsw_dqt_unusable=0x4))
    env.model.value[FSW_CTRL] &= ~(0x4 << 8)
    await env.check_all_stored("USABLE of SP2 cleared")


@cocotb.test()
async def regs_dq_retrain(dut):
    env = await started_env(dut)
    pulses = Pulses()
    cocotb.start_soon(env._watch_pulse(dut.regs_dqt_retrain, (dut.cfg_dqt_en,), pulses))

    await env.write(DQT_CTRL, 0x7)
    await env.expect(DQT_CTRL, 0x6, "RETRAIN reads zero")
    await env.write(DQT_CTRL, 0x1, strb=0x2)
    await env.write(DQT_CTRL, 0x0)
    await ClockCycles(dut.clk, 3)
    assert pulses == [(1,)], f"RETRAIN pulses {pulses}"
    assert not pulses.long

    # A second initialization waits for the end of DQ training
    await FallingEdge(dut.clk)
    dut.fsw_init_done.value = 1
    dut.fsw_dqt_busy.value = 1
    await env.write(0x004, 0x0707)
    await ClockCycles(dut.clk, 3)
    assert len(env.init_pulses) == 0, "INIT_START accepted during DQ training"
    await env.expect(0x010, IRQ_INIT_DONE | IRQ_INIT_REFUSED, "INIT_START refused")
    await env.expect(0x008, 0x0431, "STATUS with DQT_BUSY")
    dut.fsw_dqt_busy.value = 0

    # A retraining stopping traffic ahead of its training counts as DQ training
    await FallingEdge(dut.clk)
    dut.fsw_dq_retraining.value = 1
    await env.write(0x010, IRQ_INIT_REFUSED)
    await env.write(0x004, 0x0707)
    await ClockCycles(dut.clk, 3)
    assert len(env.init_pulses) == 0, "INIT_START accepted while a retraining stops traffic"
    await env.expect(0x010, IRQ_INIT_DONE | IRQ_INIT_REFUSED, "INIT_START refused")
    await env.expect(0x008, 0x0431, "STATUS with DQT_BUSY during a retraining")
    await FallingEdge(dut.clk)
    dut.fsw_dq_retraining.value = 0
    dut.fsw_init_fail.value = 1
    await env.expect(0x008, 0x0831, "STATUS with INIT_FAIL")
    await env.write(0x004, 0x0707)
    await ClockCycles(dut.clk, 3)
    assert len(env.init_pulses) == 1, "INIT_START refused after DQ training"



# -----------------------------------------------------------------------------
# STALE of a drift limit
# -----------------------------------------------------------------------------
# Sequencer activity around a limit, as inputs of the register block
SEQUENCER_KINDS = ("idle", "switch", "training switch", "retraining", "CA training",
                   "initialization")


def sequencer_state(kind, run_sp, other):
    return {
        "idle": {},
        "switch": dict(fsw_busy=1, fsw_tgt_sp=other),
        "training switch": dict(fsw_busy=1, fsw_tgt_sp=other, fsw_dqt_busy=1, fsw_dqt_sp=other),
        "retraining": dict(fsw_dqt_busy=1, fsw_dq_retraining=1, fsw_dqt_sp=run_sp,
                           fsw_tgt_sp=run_sp),
        "CA training": dict(fsw_busy=1, fsw_tgt_sp=other, fsw_cat_sp=other),
        "initialization": dict(fsw_init_busy=1, fsw_tgt_sp=other, fsw_dqt_sp=other),
    }[kind]


@cocotb.test()
async def regs_dq_limit_stale(dut):
    # A limit of either channel, or of both, sets the STALE bit of the set
    # point that STATUS.CUR_SP names, whatever the sequencer is doing, and
    # raises IRQ_STATUS.DRIFT. The other bits of DQT_STATUS keep their values.
    # STALE is cleared again by a software write or by a passing retraining
    # of that set point, which also sets its VALID bit.
    env = await started_env(dut, watchdog=400_000)
    rng = random.Random(24)
    clears = {"write": 0, "retraining": 0}
    for run_sp in range(NUM_SP):
        for kind in SEQUENCER_KINDS:
            for limit in (0x1, 0x2, 0x3):
                status = rng.getrandbits(8) & ~(0x10 << run_sp)
                await env.write(DQT_STATUS, status)
                other = (run_sp + rng.randrange(1, NUM_SP)) % NUM_SP
                state = sequencer_state(kind, run_sp, other)
                await FallingEdge(dut.clk)
                drive_now(dut, dict(state, fsw_run_sp=run_sp))
                current = field(await env.read(0x008), 3, 2)
                assert current == run_sp, f"STATUS.CUR_SP {current} with SP{run_sp} running"
                what = f"limit {limit:#x} with SP{current} running during {kind}"

                await hold_inputs(dut, dict(chan_drift_limit=limit))
                status |= 0x10 << current
                await env.expect(DQT_STATUS, status, what)
                await env.expect(0x010, IRQ_DRIFT, f"DRIFT interrupt of the {what}")
                await env.write(0x010, IRQ_ALL)

                # Cleared by software or by a passing retraining
                if rng.getrandbits(1):
                    status &= ~(0x10 << current)
                    await env.write(DQT_STATUS, status)
                    clears["write"] += 1
                    how = "software write"
                else:
                    await FallingEdge(dut.clk)
                    drive_now(dut, {name: 0 for name in state})
                    drive_now(dut, sequencer_state("retraining", current, other))
                    await hold_inputs(dut, dict(fsw_dqt_commit=1))
                    status = (status & ~(0x10 << current)) | (1 << current)
                    clears["retraining"] += 1
                    how = "passing retraining"
                await env.expect(DQT_STATUS, status, f"STALE after the {how} of the {what}")
                await FallingEdge(dut.clk)
                drive_now(dut, {name: 0 for name in (*state, "fsw_dqt_busy",
                                                     "fsw_dq_retraining", "fsw_dqt_sp",
                                                     "fsw_tgt_sp")})
    assert clears["write"] > 10 and clears["retraining"] > 10, dict(clears)
    await env.write(DQT_STATUS, 0)
