# =============================================================================
# spec.py : LPDDR4X device figures and set-point register values
# =============================================================================

from fractions import Fraction
from math import ceil, floor

# -----------------------------------------------------------------------------
# Device figures of an 8 Gb x16 channel
# -----------------------------------------------------------------------------
# Timing entries are (ns, nCK): the minimum is the larger of the two.
DEVICE = {
    "tRCD":      ("18",    0),
    "tRPpb":     ("18",    0),
    "tRPab":     ("21",    0),
    "tRAS":      ("42",    0),
    "tRRD":      ("10",    4),
    "tFAW":      ("40",    0),
    "tRTP":      ("7.5",   8),
    "tWR":       ("18",    6),
    "tWTR":      ("10",    8),
    "tCCD":      ("0",    16),
    "tRTRS":     ("0",    18),
    "tRFCab":    ("280",   0),
    "tRFCpb":    ("140",   0),
    "tPBR2PBR":  ("90",    0),
    "tMRW":      ("10",   10),
    "tMRD":      ("14",   10),
    "tMRR":      ("0",     8),
    "tZQCAL":    ("1000",  0),
    "tZQLAT":    ("30",    8),
    "tFC":       ("250",   0),
    "tREFI":     ("3904",  0),
    "tREFIpb":   ("488",   0),
    "tINIT1":    ("200000",  0),
    "tINIT3":    ("2000000", 0),
    "tINIT5":    ("2000",    0),
    "tPW_RESET": ("100",     0),
    "derate_ns":      "1.875",
    "postpone_trefi": 8,
    "burst_nck":      16,
}

DEVICE["tRC"] = (str(Fraction(DEVICE["tRAS"][0]) + Fraction(DEVICE["tRPpb"][0])), 0)

# Read latency, write latency (set A) and nWR by upper clock limit in MHz,
# DBI off. The row index is the MR2 RL and WL code and the MR1 nWR code.
LATENCY_TABLE = [
    (266,   6,  4,  6),
    (533,  10,  6, 10),
    (800,  14,  8, 16),
    (1066, 20, 10, 20),
    (1333, 24, 12, 24),
    (1600, 28, 14, 30),
    (1866, 32, 16, 34),
    (2133, 36, 18, 40),
]

# Power-up waits are cut by this factor so that initialization fits a short
# simulation. The order of the steps is still checked in full.
INIT_SCALE = Fraction(1, 100)

# Test choices for the polling intervals, in ns
MR4_INTERVAL_NS = 8000
ZQ_INTERVAL_NS  = 40000

# Rate of the project encoding to the per-bank interval multiplier
RATE_FACTOR = {
    0: Fraction(4),
    1: Fraction(2),
    2: Fraction(1),
    3: Fraction(1, 2),
    4: Fraction(1, 4),
    5: Fraction(1, 4),
    6: Fraction(1, 4),
    7: Fraction(1, 4),
}
RATE_DERATED = (5, 6, 7)

# Cycles from an MR4 response on phyN_mrr_valid to ref_derate following it,
# and from a command's accept to the PHY command port
DERATE_FOLLOW_CYCLES = 3
COMMAND_PATH_CYCLES  = 1

# JEDEC MR4 refresh-rate code after reset (1x tREFI)
MR4_DEFAULT_CODE = 3


def decode_ref_rate(code):
    code &= 7
    return 0 if code == 0 else code - 1


def device_ns(name, period_ns):
    ns, nck = DEVICE[name]
    return max(Fraction(ns), nck * Fraction(str(period_ns)) / 4)


# -----------------------------------------------------------------------------
# Set points of the test configuration
# -----------------------------------------------------------------------------
def _set_point(index, rate, period):
    clock_mhz = rate // 2
    code = next(i for i, row in enumerate(LATENCY_TABLE) if clock_mhz <= row[0])
    _, rl_nck, wl_nck, nwr_nck = LATENCY_TABLE[code]

    # Read data leaves the DQ pins one cycle after the device latency because
    # the PHY captures it on the next controller edge.
    rl_cycles = ceil(Fraction(rl_nck, 4)) + 1
    wl_cycles = max(2, ceil(Fraction(wl_nck, 4)))
    return {
        "sp":         index,
        "rate":       rate,
        "period_ns":  period,
        "code":       code,
        "RL_nck":     rl_nck,
        "WL_nck":     wl_nck,
        "nWR_nck":    nwr_nck,
        "RL":         rl_cycles,
        "WL":         wl_cycles,
        "rd_latency": rl_cycles + 1,
    }


SET_POINTS = [
    _set_point(0, 3200, 2.5),
    _set_point(1, 1600, 5.0),
    _set_point(2,  800, 10.0),
    _set_point(3,  400, 20.0),
]

# TREFI.ALL_BANK of each set point. Forced per-bank refresh leaves the head of
# the scheduler room at the quarter rate only at SP0 (the per-bank condition
# of the scheduler description), so the slower set points refresh by REFAB.
ALL_BANK_SP = [0, 1, 1, 1]


# -----------------------------------------------------------------------------
# Device minimums of every spacing rule
# -----------------------------------------------------------------------------
# Bus rules count PHY interface cycles: a burst holds the DQ bus for four
# cycles from its latency, and a change of direction leaves one idle cycle.
def device_minimums(period_ns, wl, rl, wl_nck=0):
    period = Fraction(str(period_ns))
    nck = period / 4
    t = {name: device_ns(name, period_ns) for name in (
        "tRCD", "tRPpb", "tRPab", "tRAS", "tRC", "tRRD", "tFAW", "tCCD",
        "tRTRS", "tRFCpb", "tRFCab", "tPBR2PBR", "tMRW", "tMRD", "tMRR",
        "tZQLAT", "tZQCAL")}
    burst = DEVICE["burst_nck"] * nck

    # RD to PRE is BL/2 + max(8 nCK, tRTP) - 8 nCK for BL32
    t["tRTP"] = burst - 8 * nck + device_ns("tRTP", period_ns)
    # Write recovery and write-to-read run from the end of the PHY's last
    # beat, and never less than the device's WL + BL/2 + 1 nCK.
    data_end = max((wl + 4) * period, (wl_nck + 17) * nck)
    t["tWRPRE"] = data_end + device_ns("tWR", period_ns)
    t["tWTR"] = data_end + device_ns("tWTR", period_ns)
    t["tRTW"] = max(1, rl + 4 + 1 - wl) * period
    t["tWTRR"] = max(1, wl + 4 + 1 - rl) * period
    return t


def _cycles(ns, period):
    return int(ceil(Fraction(ns) / Fraction(str(period))))


def timing_registers(sp: int, margin_cycles: int = 0) -> dict:
    point = SET_POINTS[sp]
    period = point["period_ns"]
    minimum = device_minimums(period, point["WL"], point["RL"], point["WL_nck"])
    fields = {name: _cycles(ns, period) + margin_cycles
              for name, ns in minimum.items()}

    derate = _cycles(Fraction(DEVICE["derate_ns"]), period)
    refi = Fraction(DEVICE["tREFIpb"][0]) / Fraction(str(period))
    fields.update({
        "WL":           point["WL"],
        "DERATE":       derate,
        "TZQCAL":       fields.pop("tZQCAL"),
        "TREFI":        int(floor(refi)),
        "ALL_BANK":     ALL_BANK_SP[sp],
        "MR4_INTERVAL": int(MR4_INTERVAL_NS // Fraction(str(period))),
        "ZQ_INTERVAL":  int(ZQ_INTERVAL_NS // Fraction(str(period))),
        "PERIOD":       int(Fraction(str(period)) * 256),
        "TFC":          int(Fraction(DEVICE["tFC"][0]) * 256),
    })
    return fields


# -----------------------------------------------------------------------------
# Frequency switch figures
# -----------------------------------------------------------------------------
# From the Porphyry-DMC Interface Specification, section "Frequency switch".
# RECOVERY_SP is the slowest set point of the test configuration.
RECOVERY_SP          = 3
FSW_TICK_NS          = 256
FSW_TIMEOUT_RESET    = 255
BLACKOUT_EDGES_LIMIT = 64


def tfc_ns(sp=None):
    """tFC of a set point as programmed, in ns."""
    if sp is None:
        return Fraction(DEVICE["tFC"][0])
    return Fraction(timing_registers(sp)["TFC"], 256)


def period_ps(sp):
    return int(Fraction(str(SET_POINTS[sp]["period_ns"])) * 1000)


# -----------------------------------------------------------------------------
# Mode-register field values per set point and rank
# -----------------------------------------------------------------------------
# Every set point differs from the others in each rank, and the ranks differ
# from each other, so a slot loaded with the wrong set or rank is visible.
# No value equals a device reset default.
_ODT_DQ  = [(6, 5), (4, 3), (2, 1), (1, 2)]
_ODT_CA  = [(4, 3), (2, 6), (6, 5), (3, 1)]
_VREF_DQ = [(0x12, 0x13), (0x18, 0x19), (0x1E, 0x1F), (0x58, 0x59)]
_VREF_CA = [(0x0C, 0x0D), (0x10, 0x11), (0x14, 0x15), (0x5A, 0x5B)]

MR_FIELDS = ("LATENCY", "NWR", "ODT_DQ", "ODT_CA", "VREF_DQ", "VREF_CA")


def mr_values(sp: int) -> dict:
    code = SET_POINTS[sp]["code"]
    latency = code | (code << 3)
    return {
        "LATENCY": [latency, latency],
        "NWR":     [code, code],
        "ODT_DQ":  list(_ODT_DQ[sp]),
        "ODT_CA":  list(_ODT_CA[sp]),
        "VREF_DQ": list(_VREF_DQ[sp]),
        "VREF_CA": list(_VREF_CA[sp]),
    }


def set_point_values(sp: int, margin_cycles: int = 0) -> dict:
    values = timing_registers(sp, margin_cycles)
    values.update(mr_values(sp))
    return values


# -----------------------------------------------------------------------------
# Register packing
# -----------------------------------------------------------------------------
SP_BASE   = 0x100
SP_STRIDE = 0x040

_WORDS = [
    (0x00, [("tRCD", 0, 8), ("tRPpb", 8, 8), ("tRPab", 16, 8), ("tRAS", 24, 8)]),
    (0x04, [("tRC", 0, 8), ("tRRD", 8, 8), ("tFAW", 16, 8), ("tRTP", 24, 8)]),
    (0x08, [("tWRPRE", 0, 8), ("tCCD", 8, 8), ("tRTRS", 16, 8), ("tRTW", 24, 8)]),
    (0x0C, [("tWTR", 0, 8), ("tWTRR", 8, 8), ("tMRW", 16, 8), ("tMRD", 24, 8)]),
    (0x10, [("tRFCpb", 0, 8), ("tRFCab", 8, 8), ("tPBR2PBR", 16, 8),
            ("tMRR", 24, 8)]),
    (0x14, [("tZQLAT", 0, 8), ("WL", 8, 8), ("DERATE", 16, 8)]),
    (0x18, [("TZQCAL", 0, 16)]),
    (0x1C, [("TREFI", 0, 16), ("ALL_BANK", 16, 1)]),
    (0x20, [("MR4_INTERVAL", 0, 24)]),
    (0x24, [("ZQ_INTERVAL", 0, 24)]),
    (0x28, [("PERIOD", 0, 16)]),
    (0x2C, [("TFC", 0, 16)]),
]

_MR_WORD = [("LATENCY", 0, 8), ("NWR", 8, 8), ("ODT_DQ", 16, 4),
            ("ODT_CA", 20, 4), ("VREF_DQ", 24, 7)]


def _put(word, name, value, lsb, width):
    if not 0 <= value < (1 << width):
        raise ValueError(f"{name} = {value} does not fit {width} bits")
    return word | (value << lsb)


def register_writes(sp_values) -> list:
    if isinstance(sp_values, dict):
        items = sorted(sp_values.items())
    else:
        items = list(enumerate(sp_values))

    writes = []
    for sp, values in items:
        base = SP_BASE + SP_STRIDE * sp
        for offset, fields in _WORDS:
            word = 0
            for name, lsb, width in fields:
                word = _put(word, name, values[name], lsb, width)
            writes.append((base + offset, word))

        for rank, offset in ((0, 0x30), (1, 0x34)):
            word = 0
            for name, lsb, width in _MR_WORD:
                word = _put(word, name, values[name][rank], lsb, width)
            writes.append((base + offset, word))

        word = _put(0, "VREF_CA", values["VREF_CA"][0], 0, 7)
        word = _put(word, "VREF_CA", values["VREF_CA"][1], 8, 7)
        writes.append((base + 0x38, word))
    return writes


# -----------------------------------------------------------------------------
# Initialization waits of the test configuration
# -----------------------------------------------------------------------------
def init_waits_ns(scale=INIT_SCALE):
    return {
        "reset": Fraction(DEVICE["tINIT1"][0]) * scale,
        "cke":   Fraction(DEVICE["tINIT3"][0]) * scale,
        "cmd":   Fraction(DEVICE["tINIT5"][0]) * scale,
        "pulse": Fraction(DEVICE["tPW_RESET"][0]),
    }


def init_cycles(sp: int, scale=INIT_SCALE) -> dict:
    period = SET_POINTS[sp]["period_ns"]
    waits = init_waits_ns(scale)
    return {
        "INIT_RESET": _cycles(waits["reset"], period),
        "INIT_CKE":   _cycles(waits["cke"], period),
        "INIT_CMD":   _cycles(waits["cmd"], period),
    }
