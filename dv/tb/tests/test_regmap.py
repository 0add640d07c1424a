# =============================================================================
# test_regmap.py : register map driven from the software header
# =============================================================================

import random
import re
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Timer

from pdm_tb import env as tb
from pdm_tb import refmodel
from pdm_tb.env import TopEnv
from pdm_tb.lpddr4x import FIELD_NAMES

HEADER = Path(__file__).resolve().parents[3] / "sw" / "pdm_regs.h"

KINDS = ("RW", "RO", "W1C", "W1S", "WC")
SUFFIXES = ("RESET",) + KINDS
WORDS = range(0x000, 0x1000, 4)

SP_BLOCKS = 4
CAT_BLOCKS = 4
DRIFT_BLOCKS = 4
DQ_BLOCKS = 16

# Fixed words of the DQ training registers above the global block
DQ_WORDS = range(0x240, 0x2B0, 4)


# -----------------------------------------------------------------------------
# Header parser
# -----------------------------------------------------------------------------
class HeaderError(AssertionError):
    pass


NUMBER = re.compile(r"^(0[xX][0-9A-Fa-f]+|[0-9]+)[uU]?[lL]{0,2}$")
DEFINE = re.compile(r"^#\s*define\s+([A-Za-z_][A-Za-z0-9_]*)(\(([^)]*)\))?(\s+(.*))?$")
GUARD = re.compile(r"^#\s*(ifndef|ifdef|endif|if|else|pragma)\b.*$")
TOKEN = re.compile(r"\s*(0[xX][0-9A-Fa-f]+[uU]?[lL]{0,2}|[0-9]+[uU]?[lL]{0,2}"
                   r"|[A-Za-z_][A-Za-z0-9_]*|<<|>>|[-+*|&~^()])")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text,
                  flags=re.S)
    return [line.split("//")[0].rstrip() for line in text.splitlines()]


def evaluate(expression, values):
    """Integer value of a constant expression over earlier object macros."""
    position = 0
    pieces = []
    while position < len(expression):
        match = TOKEN.match(expression, position)
        if not match:
            return None
        token = match.group(1)
        position = match.end()
        if NUMBER.match(token):
            pieces.append(str(int(re.sub(r"[uUlL]+$", "", token), 0)))
        elif token[0].isalpha() or token[0] == "_":
            if token not in values:
                return None
            pieces.append(str(values[token]))
        else:
            pieces.append(token)
    try:
        return int(eval(" ".join(pieces), {"__builtins__": {}}, {})) & 0xFFFF_FFFF
    except (SyntaxError, TypeError, ValueError, ZeroDivisionError):
        return None


def parse_header(path=HEADER):
    """Object macros of the header as name to value. Every line must be a
    comment, a guard, a function macro or a constant definition."""
    if not Path(path).is_file():
        raise HeaderError(f"{path} is missing")
    values = {}
    bad = []
    for number, line in enumerate(strip_comments(Path(path).read_text()), 1):
        line = line.strip()
        if not line or GUARD.match(line):
            continue
        match = DEFINE.match(line)
        if not match:
            bad.append(f"line {number}: {line!r}")
            continue
        name, function, body = match.group(1), match.group(2), match.group(5)
        if function is not None:
            continue
        if body is None:
            continue
        value = evaluate(body.strip(), values)
        if value is None:
            bad.append(f"line {number}: {line!r}")
            continue
        values[name] = value
    if bad:
        raise HeaderError(f"{path}: cannot parse " + "; ".join(bad[:6]))
    return values


# -----------------------------------------------------------------------------
# Register map from the header
# -----------------------------------------------------------------------------
class Register:
    def __init__(self, name, offset, reset, masks):
        self.name = name
        self.offset = offset
        self.reset = reset
        self.masks = masks

    rw = property(lambda self: self.masks["RW"])
    ro = property(lambda self: self.masks["RO"])
    w1c = property(lambda self: self.masks["W1C"])
    w1s = property(lambda self: self.masks["W1S"])
    wc = property(lambda self: self.masks["WC"])

    @property
    def defined(self):
        return self.rw | self.ro | self.w1c | self.w1s | self.wc

    def __repr__(self):
        return f"{self.name}@{self.offset:#05x}"


def _masks(values, base, problems):
    missing = [s for s in SUFFIXES if f"{base}_{s}" not in values]
    if missing:
        problems.append(f"{base} has no " + ", ".join(f"_{s}" for s in missing))
        return None
    return {kind: values[f"{base}_{kind}"] for kind in KINDS}


def block_registers(values, family, limit, problems):
    """Names of one block family that carry a _RESET and fit the stride."""
    found = {}
    for name, offset in values.items():
        if not name.startswith(family) or name.endswith(SUFFIXES):
            continue
        if name.endswith(("_BASE", "_STRIDE")) or f"{name}_RESET" not in values:
            continue
        if offset >= limit or offset % 4:
            problems.append(f"{name} = {offset:#x} is not a word of its block")
            continue
        masks = _masks(values, name, problems)
        if masks is not None:
            found[name[len(family):]] = (offset, values[f"{name}_RESET"], masks)
    return found


def register_map(values=None):
    """Every mapped word as offset to Register, from the header."""
    values = parse_header() if values is None else values
    problems = []
    registers = {}

    def place(register):
        other = registers.get(register.offset)
        if other is not None:
            problems.append(f"{register.name} and {other.name} share "
                            f"{register.offset:#05x}")
        registers[register.offset] = register

    # Global registers
    for name, offset in values.items():
        match = re.match(r"^PDM_REG_([A-Z0-9_]+)$", name)
        if not match or name.endswith(("_BASE", "_STRIDE")):
            continue
        owner = re.sub(r"_(RESET|RW|RO|W1C|W1S|WC)$", "", name)
        if owner != name and f"{name}_RESET" not in values and (
                f"{owner}_RESET" in values or owner == "PDM_REG"):
            continue
        masks = _masks(values, name, problems)
        if masks is None:
            continue
        if offset % 4 or (offset >= 0x100 and offset not in DQ_WORDS):
            problems.append(f"{name} = {offset:#x} is not a global word")
            continue
        place(Register(match.group(1), offset, values[f"{name}_RESET"], masks))

    # Set-point and training result blocks
    blocks = [("PDM_SP", "PDM_SP_", SP_BLOCKS, 0x100, 0x40),
              ("PDM_CAT_RES", "PDM_CAT_", CAT_BLOCKS, 0x200, 0x10),
              ("PDM_DRIFT", "PDM_DRIFT_", DRIFT_BLOCKS, 0x260, 0x10),
              ("PDM_DQ_RES", "PDM_DQ_", DQ_BLOCKS, 0x400, 0x10)]
    for prefix, family, count, want_base, want_stride in blocks:
        base = values.get(f"{prefix}_BASE")
        stride = values.get(f"{prefix}_STRIDE")
        if (base, stride) != (want_base, want_stride):
            problems.append(f"{prefix}_BASE {base} and {prefix}_STRIDE {stride}, "
                            f"expected {want_base:#x} and {want_stride:#x}")
            continue
        found = block_registers(values, family, stride, problems)
        if not found:
            problems.append(f"no register of the {prefix} block has masks")
        for index in range(count):
            for short, (offset, reset, masks) in found.items():
                place(Register(f"{short}{index}", base + stride * index + offset,
                               reset, masks))

    # Masks of one register must not overlap, and RESET lies within them
    for register in registers.values():
        seen = 0
        for kind in KINDS:
            mask = register.masks[kind]
            if mask & seen:
                problems.append(f"{register.name}: _{kind} {mask:#x} overlaps "
                                "another mask")
            seen |= mask
        if register.reset & ~seen & 0xFFFF_FFFF:
            problems.append(f"{register.name}: _RESET {register.reset:#x} has "
                            f"bits outside every mask {seen:#x}")
        if register.reset & register.w1s:
            problems.append(f"{register.name}: _RESET sets W1S bits")
    if problems:
        raise HeaderError("register header: " + "; ".join(problems[:10]))
    return registers


def by_name(registers):
    return {register.name: register for register in registers.values()}


def unmapped_words(registers):
    return [word for word in WORDS if word not in registers]


# -----------------------------------------------------------------------------
# Figures of the interface description and its additions
# -----------------------------------------------------------------------------
def bits(*spans):
    value = 0
    for span in spans:
        low, high = (span, span) if isinstance(span, int) else span
        value |= ((1 << (high - low + 1)) - 1) << low
    return value


ALL = 0xFFFF_FFFF
LINE = bits((0, 24))
ECC_INFO = bits((0, 7), (8, 10), 12, 13)

# Name, offset, reset, RW, RO, W1C, W1S, WC. None where the text leaves a
# mask open.
SPEC_GLOBAL = [
    ("ID",              0x000, 0x5044_4D43, 0,             ALL,   0,          0, 0),
    ("CTRL",            0x004, 0x0000_0706, 0x7DE,         0,     0,          1, 0),
    ("STATUS",          0x008, 0x0000_0030, 0,             bits((0, 11)), 0,  0, 0),
    ("IRQ_STATUS",      0x010, 0,           0,             0,     bits((0, 15)), 0, 0),
    ("IRQ_ENABLE",      0x014, 0,           bits((0, 15)), 0,     0,          0, 0),
    ("DECERR_ADDR",     0x018, 0,           0,             None,  0,          0, 0),
    ("DECERR_INFO",     0x01C, 0,           0,             bits((0, 1), 4, (16, 31)), 0, 0, 0),
    ("SCHED_WM",        0x020, 0x0000_0410, 0x3F3F,        0,     0,          0, 0),
    ("SCHED_STARVE",    0x024, 0x0000_0400, 0xFFFF,        0,     0,          0, 0),
    ("SCHED_QOS",       0x028, 0x0000_000C, 0xF,           0,     0,          0, 0),
    ("ARB_AGE",         0x02C, 0x0000_0040, 0xFFFF,        0,     0,          0, 0),
    ("PORT_QOS",        0x030, 0,           0xFFFF,        0,     0,          0, 0),
    ("REF_CFG",         0x034, 0x0000_3038, 0x7F7F,        0,     0,          0, 0),
    ("INIT_RESET",      0x038, 0x0000_2710, 0xFF_FFFF,     0,     0,          0, 0),
    ("INIT_CKE",        0x03C, 0x0000_2710, 0xFF_FFFF,     0,     0,          0, 0),
    ("INIT_CMD",        0x040, 0x0000_0064, 0xFF_FFFF,     0,     0,          0, 0),
    ("MR4_STATUS",      0x044, 0x0000_2222, 0,             0x7777, 0,         0, 0),
    ("ECC_CTRL",        0x048, 0,           1,             0,     0,          0, 0),
    ("ECC_CE_LIMIT",    0x04C, 0,           0xFFFF,        0,     0,          0, 0),
    ("ECC_COUNT0",      0x050, 0,           0,             0,     0,          0, ALL),
    ("ECC_COUNT1",      0x054, 0,           0,             0,     0,          0, ALL),
    ("ECC_CE_ADDR0",    0x058, 0,           0,             LINE,  0,          0, 0),
    ("ECC_CE_INFO0",    0x05C, 0,           0,             ECC_INFO, 0,       0, 0),
    ("ECC_UE_ADDR0",    0x060, 0,           0,             LINE,  0,          0, 0),
    ("ECC_UE_INFO0",    0x064, 0,           0,             ECC_INFO, 0,       0, 0),
    ("ECC_CE_ADDR1",    0x068, 0,           0,             LINE,  0,          0, 0),
    ("ECC_CE_INFO1",    0x06C, 0,           0,             ECC_INFO, 0,       0, 0),
    ("ECC_UE_ADDR1",    0x070, 0,           0,             LINE,  0,          0, 0),
    ("ECC_UE_INFO1",    0x074, 0,           0,             ECC_INFO, 0,       0, 0),
    ("ECC_POISON",      0x078, 0,           0,             ALL,   0,          0, 0),
    ("FSW_CTRL",        0x080, 0x0000_CF00, 0xCF30,        0,     0,          1, 0),
    ("FSW_STATUS",      0x084, 0,           0,             bits((0, 4), (8, 9), (12, 14), (16, 17),
                                                                (20, 22), (24, 26), 28, (30, 31)),
     0, 0, 0),
    ("FSW_TIMEOUT0",    0x088, ALL,         ALL,           0,     0,          0, 0),
    ("FSW_TIMEOUT1",    0x08C, 0x00FF_FFFF, 0xFF_FFFF,     0,     0,          0, 0),
    ("CAT_CTRL",        0x090, 0,           0xF30,         0,     0,          1, 0),
    ("CAT_CFG0",        0x094, 0x0444_7C00, 0x3FFF_7F7F,   0,     0,          0, 0),
    ("CAT_CFG1",        0x098, 0x1004_0810, 0x7F0F_FFFF,   0,     0,          0, 0),
    ("CAT_STATUS",      0x09C, 0,           0,             0xFF,  0,          0, 0),
    ("SCRUB_CTRL",      0x0A0, 0,           1,             0,     0,          0, 0),
    ("SCRUB_INTERVAL",  0x0A4, 0x0000_0400, 0xFF_FFFF,     0,     0,          0, 0),
    ("SCRUB_START",     0x0A8, 0,           LINE,          0,     0,          0, 0),
    ("SCRUB_END",       0x0AC, 0x01FF_FFFF, LINE,          0,     0,          0, 0),
    ("SCRUB_POS0",      0x0B0, 0,           0,             LINE,  0,          0, 0),
    ("SCRUB_POS1",      0x0B4, 0,           0,             LINE,  0,          0, 0),
    ("SCRUB_PASSES",    0x0B8, 0,           0,             ALL,   0,          0, 0),
    ("SCRUB_COUNT0",    0x0BC, 0,           0,             0,     0,          0, ALL),
    ("SCRUB_COUNT1",    0x0C0, 0,           0,             0,     0,          0, ALL),
    ("ECC_FIRST_ADDR0", 0x0C4, 0,           0,             LINE,  0,          0, 0),
    ("ECC_FIRST_INFO0", 0x0C8, 0,           0,             ECC_INFO | bits(14, 15), 0, 0, 0),
    ("ECC_FIRST_ADDR1", 0x0CC, 0,           0,             LINE,  0,          0, 0),
    ("ECC_FIRST_INFO1", 0x0D0, 0,           0,             ECC_INFO | bits(14, 15), 0, 0, 0),
    ("CAT_FAIL_LOG",    0x0D4, 0,           0,             bits((0, 5), (16, 31)), 0, 0, 0),
    ("FSW_ABORT_LOG",   0x0D8, 0,           0,             bits((0, 2), (4, 5), (8, 9), (16, 31)),
     0, 0, 0),
    ("FSW_FATAL_LOG",   0x0DC, 0,           0,             bits((0, 1), (4, 5), (8, 10), 16), 0, 0, 0),
    ("REF_DEBT",        0x0E0, 0,           0,             ALL,   0,          0, 0),
    ("REF_DEBT_MAX",    0x0E4, 0,           0,             0,     0,          0, ALL),
    ("REF_ALARM",       0x0E8, 0x0000_0034, 0x7F,          0,     0,          0, 0),
    ("DQT_CTRL",        0x240, 0,           0x6,           0,     0,          1, 0),
    ("DQT_CFG0",        0x244, 0x1010_0442, ALL,           0,     0,          0, 0),
    ("DQT_CFG1",        0x248, 0x0C44_7F00, 0x3FFF_7F7F,   0,     0,          0, 0),
    ("DQT_CFG2",        0x24C, 0x0014_7F00, 0x00FF_7F7F,   0,     0,          0, 0),
    ("DQT_CFG3",        0x250, 0x0000_005A, 0xFFFF,        0,     0,          0, 0),
    ("DQT_STATUS",      0x254, 0,           0xFF,          0,     0,          0, 0),
    ("DQT_FAIL_LOG",    0x258, 0,           0,             bits((0, 8)), 0,   0, 0),
    ("DRIFT_STATUS0",   0x2A0, 0,           0,             bits((0, 23)), 0,  0, 0),
    ("DRIFT_STATUS1",   0x2A4, 0,           0,             bits((0, 23)), 0,  0, 0),
    ("DRIFT_STATUS2",   0x2A8, 0,           0,             bits((0, 23)), 0,  0, 0),
    ("DRIFT_STATUS3",   0x2AC, 0,           0,             bits((0, 23)), 0,  0, 0),
]

# Set-point block: offset, RW mask. Every timing field resets to its largest
# value, MR_RANKn, VREF_CA, CA_DELAY and TREFI.ALL_BANK to zero.
SPEC_SET_POINT = [
    (0x00, ALL), (0x04, ALL), (0x08, ALL), (0x0C, ALL), (0x10, ALL),
    (0x14, 0xFF_FFFF), (0x18, 0xFFFF), (0x1C, 0x1_FFFF), (0x20, 0xFF_FFFF),
    (0x24, 0xFF_FFFF), (0x28, 0xFFFF), (0x2C, 0xFFFF), (0x30, 0x7FFF_FFFF),
    (0x34, 0x7FFF_FFFF), (0x38, 0x7F7F), (0x3C, 0x3F3F_3F3F),
]
SP_ZERO_RESET = (0x30, 0x34, 0x38, 0x3C)
SP_ZERO_BITS = {0x1C: 1 << 16}

SPEC_TRAINING = [(0x0, 0x7F7F_7F7F), (0x4, 0x3F3F_3F3F), (0x8, 0xFF)]

# Drift block of a set point: offset, reset, RW mask; DQ result block of
# 4sp + 2c + r: offset, RW mask, every field resetting to zero
SPEC_DRIFT = [(0x0, 0x8000, 0xFF_FFFF), (0x4, 0xFF_0100, 0xFF_FFFF), (0x8, 0x8, 0x7F)]
SPEC_DQ = [(0x0, 0x3F3F), (0x4, 0x3F3F), (0x8, 0x7F7F_3F3F), (0xC, 0xFFFF_007F)]


def spec_map():
    """offset to (name, reset, masks) as the interface description gives it."""
    table = {}
    for name, offset, reset, *masks in SPEC_GLOBAL:
        table[offset] = (name, reset, dict(zip(KINDS, masks)))
    for index in range(SP_BLOCKS):
        for offset, mask in SPEC_SET_POINT:
            reset = 0 if offset in SP_ZERO_RESET else mask & ~SP_ZERO_BITS.get(offset, 0)
            table[0x100 + 0x40 * index + offset] = (
                f"SP{index}+{offset:#04x}", reset,
                {"RW": mask, "RO": 0, "W1C": 0, "W1S": 0, "WC": 0})
    for index in range(CAT_BLOCKS):
        for offset, mask in SPEC_TRAINING:
            table[0x200 + 0x10 * index + offset] = (
                f"CAT{index}+{offset:#03x}", 0,
                {"RW": mask, "RO": 0, "W1C": 0, "W1S": 0, "WC": 0})
    for index in range(DRIFT_BLOCKS):
        for offset, reset, mask in SPEC_DRIFT:
            table[0x260 + 0x10 * index + offset] = (
                f"DRIFT{index}+{offset:#03x}", reset,
                {"RW": mask, "RO": 0, "W1C": 0, "W1S": 0, "WC": 0})
    for index in range(DQ_BLOCKS):
        for offset, mask in SPEC_DQ:
            table[0x400 + 0x10 * index + offset] = (
                f"DQ{index}+{offset:#03x}", 0,
                {"RW": mask, "RO": 0, "W1C": 0, "W1S": 0, "WC": 0})
    return table


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def lanes(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


class Problems(list):
    def check(self, condition, text):
        if not condition:
            self.append(text)
        return condition

    def finish(self, what):
        assert not self, f"{what}: {len(self)} problems: " + "; ".join(self[:12])


async def regmap_env(dut, phy=False, watchdog=400_000):
    registers = register_map()
    env = TopEnv(dut, phy=phy)
    await env.start(watchdog=watchdog)
    return env, registers


async def clear_irq(env):
    await env.write_reg(tb.REG_IRQ_STATUS, ALL)


# -----------------------------------------------------------------------------
# Header against the interface description
# -----------------------------------------------------------------------------
@cocotb.test()
async def regmap_header_matches_spec(dut):
    registers = register_map()
    problems = Problems()
    table = spec_map()
    for offset, (name, reset, masks) in sorted(table.items()):
        register = registers.get(offset)
        if not problems.check(register is not None,
                              f"{name} at {offset:#05x} missing from the header"):
            continue
        problems.check(register.reset == reset,
                       f"{register.name}: _RESET {register.reset:#x}, "
                       f"specified {reset:#x}")
        for kind, mask in masks.items():
            if mask is None:
                continue
            problems.check(register.masks[kind] == mask,
                           f"{register.name}: _{kind} {register.masks[kind]:#x}, "
                           f"specified {mask:#x}")
    for offset, register in sorted(registers.items()):
        problems.check(offset in table, f"{register.name} at {offset:#05x} is "
                       "not in the specified map")
    for offset in (0x00C, 0x07C, 0x0EC, 0x0F0, 0x0F4, 0x0F8, 0x0FC):
        problems.check(offset not in registers, f"{offset:#05x} must stay unmapped")
    values = parse_header()
    problems.check(values.get("PDM_IRQ_W") == 16,
                   f"PDM_IRQ_W {values.get('PDM_IRQ_W')}, specified 16")
    for name, bit in (("ECC_LIMIT", 11), ("REF_NEAR", 12), ("INIT_REFUSED", 13), ("DRIFT", 14),
                      ("DQT_FAIL", 15)):
        problems.check(values.get(f"PDM_IRQ_{name}") == bit,
                       f"PDM_IRQ_{name} {values.get(f'PDM_IRQ_{name}')}, "
                       f"specified {bit}")
    await Timer(1, unit="ns")
    problems.finish("header against the register tables")


# -----------------------------------------------------------------------------
# Reset values
# -----------------------------------------------------------------------------
@cocotb.test()
async def regmap_reset_values(dut):
    env, registers = await regmap_env(dut, phy=True)
    problems = Problems()
    for offset, register in sorted(registers.items()):
        value = await env.read_reg(offset)
        problems.check(value == register.reset,
                       f"{register.name} ({offset:#05x}) reads {value:#x}, "
                       f"_RESET {register.reset:#x}")
    problems.check(int(dut.irq.value) == 0, "irq high after reset")
    await env.finish(drain=False)
    problems.finish("reset values")


# -----------------------------------------------------------------------------
# Access types
# -----------------------------------------------------------------------------
def expected_after_write(register, before, data, strobe):
    """Read value after a write of data with strobe, for RW and RO bits."""
    write = lanes(strobe)
    value = before & register.ro
    value |= (before & register.rw & ~write) | (data & register.rw & write)
    return value


SIDE_EFFECT_BITS = ("W1S", "W1C", "WC")


def plain(register):
    return not any(register.masks[k] for k in SIDE_EFFECT_BITS)


@cocotb.test()
async def regmap_rw_ro_and_strobes(dut):
    env, registers = await regmap_env(dut)
    rng = random.Random(17)
    problems = Problems()

    # RW bits take ones and zeros, RO bits ignore both
    targets = [r for r in registers.values()
               if r.rw and not (r.w1c or r.wc)]
    for register in targets:
        for data in (ALL & ~register.w1s, 0, rng.getrandbits(32) & ~register.w1s):
            before = await env.read_reg(register.offset)
            await env.write_reg(register.offset, data)
            value = await env.read_reg(register.offset)
            want = expected_after_write(register, before, data, 0xF)
            problems.check(value == want,
                           f"{register.name} write {data:#x} over {before:#x}: "
                           f"reads {value:#x}, expected {want:#x}")

    # One byte lane at a time, then random strobes
    for register in targets:
        strobes = [1, 2, 4, 8] + [rng.randrange(16) for _ in range(2)]
        for strobe in strobes:
            data = rng.getrandbits(32) & ~register.w1s
            before = await env.read_reg(register.offset)
            await env.write_reg(register.offset, data, strobe=strobe)
            value = await env.read_reg(register.offset)
            want = expected_after_write(register, before, data, strobe)
            problems.check(value == want,
                           f"{register.name} strobe {strobe:#x} data {data:#x} "
                           f"over {before:#x}: reads {value:#x}, expected {want:#x}")

    # Registers with no RW bit hold their value against ones and zeros
    for register in registers.values():
        if register.rw or register.w1c or register.wc or register.w1s:
            continue
        before = await env.read_reg(register.offset)
        for data in (ALL, 0):
            await env.write_reg(register.offset, data)
            value = await env.read_reg(register.offset)
            problems.check(value == before,
                           f"{register.name} ({register.offset:#05x}) changed "
                           f"from {before:#x} to {value:#x} by a write of {data:#x}")
    await env.finish(drain=False)
    problems.finish("RW and RO bits")


@cocotb.test()
async def regmap_w1s_w1c_wc(dut):
    env, registers = await regmap_env(dut, phy=True)
    named = by_name(registers)
    problems = Problems()
    irq_status = named["IRQ_STATUS"]
    refused = 1 << parse_header()["PDM_IRQ_FSW_REFUSED"]

    # W1S bits read zero. Before initialization a switch or training start
    # is refused, which leaves FSW_STATUS.REFUSED and IRQ FSW_REFUSED.
    for register in registers.values():
        if not register.w1s or register.name == "CTRL":
            continue
        await clear_irq(env)
        before = await env.read_reg(register.offset)
        data = (before & register.rw) | register.w1s
        await env.write_reg(register.offset, data)
        await ClockCycles(dut.clk, 8)
        value = await env.read_reg(register.offset)
        problems.check(value & register.w1s == 0,
                       f"{register.name}: W1S bits read {value & register.w1s:#x}")
        problems.check(value & register.rw == data & register.rw,
                       f"{register.name}: RW bits {value:#x} after W1S, "
                       f"expected {data & register.rw:#x}")
        status = await env.read_reg(tb.REG_FSW_STATUS)
        raised = await env.read_reg(irq_status.offset)
        problems.check(status == tb.FSW_REFUSED and raised & refused,
                       f"{register.name} W1S before initialization: FSW_STATUS "
                       f"{status:#x}, IRQ_STATUS {raised:#x}, expected a refusal")
        problems.check(int(dut.phy_freq_req.value) == 0,
                       f"{register.name} W1S before initialization reached the PHY")

    # W1C: a zero keeps a raised bit, a one clears it, a one never sets
    await env.write_reg(tb.REG_FSW_CTRL, tb.FSW_CTRL_RESET | tb.FSW_CTRL_REQ)
    await ClockCycles(dut.clk, 8)
    raised = await env.read_reg(irq_status.offset)
    if problems.check(raised == refused, f"IRQ_STATUS {raised:#x} after a "
                      f"refused request, expected {refused:#x}"):
        await env.write_reg(irq_status.offset, 0)
        value = await env.read_reg(irq_status.offset)
        problems.check(value == raised, f"IRQ_STATUS {value:#x} after writing "
                       f"zero, expected {raised:#x}")
        await env.write_reg(irq_status.offset, irq_status.w1c & ~refused)
        value = await env.read_reg(irq_status.offset)
        problems.check(value == raised, f"IRQ_STATUS {value:#x} after writing "
                       f"ones beside the raised bit, expected {raised:#x}")
        lane = parse_header()["PDM_IRQ_FSW_REFUSED"] // 8
        await env.write_reg(irq_status.offset, refused, strobe=0xF & ~(1 << lane))
        value = await env.read_reg(irq_status.offset)
        problems.check(value == raised, f"IRQ_STATUS {value:#x} after a W1C "
                       f"whose strobe leaves out byte 0, expected {raised:#x}")
        await env.write_reg(irq_status.offset, refused)
        value = await env.read_reg(irq_status.offset)
        problems.check(value == 0, f"IRQ_STATUS {value:#x} after W1C")

    # WC registers are zero before any event and stay zero on writes
    for register in registers.values():
        if not register.wc:
            continue
        for data, strobe in ((ALL, 0xF), (0, 0), (rng_word(register), 0x5)):
            await env.write_reg(register.offset, data, strobe=strobe)
            value = await env.read_reg(register.offset)
            problems.check(value == 0, f"{register.name} reads {value:#x} after "
                           f"a write of {data:#x} strobe {strobe:#x}")
    await env.finish(drain=False)
    problems.finish("W1S, W1C and WC bits")


def rng_word(register):
    return random.Random(register.offset).getrandbits(32)


# -----------------------------------------------------------------------------
# Unmapped words
# -----------------------------------------------------------------------------
@cocotb.test()
async def regmap_unmapped_pslverr(dut):
    env, registers = await regmap_env(dut, watchdog=600_000)
    problems = Problems()
    holes = unmapped_words(registers)
    problems.check(len(holes) + len(registers) == len(WORDS), "word count")

    # A raised W1C bit and written RW values make any alias visible
    await env.write_reg(tb.REG_FSW_CTRL, tb.FSW_CTRL_RESET | tb.FSW_CTRL_REQ)
    await ClockCycles(dut.clk, 8)
    for register in registers.values():
        if plain(register) and register.rw:
            await env.write_reg(register.offset,
                                rng_word(register) & register.rw)
    before = {offset: await env.read_reg(offset) for offset in registers}

    for offset in holes:
        value = await env.read_reg(offset, error=True)
        problems.check(value == 0, f"unmapped {offset:#05x} returned {value:#x}")
        await env.write_reg(offset, ALL, error=True)
        await env.write_reg(offset, 0, strobe=0xF, error=True)
    for offset, register in sorted(registers.items()):
        value = await env.read_reg(offset)
        problems.check(value == before[offset],
                       f"{register.name} ({offset:#05x}) changed from "
                       f"{before[offset]:#x} to {value:#x} by unmapped writes")
    env.log.info("%d unmapped words checked", len(holes))
    await env.finish(drain=False)
    problems.finish("unmapped words")


# -----------------------------------------------------------------------------
# Side effects
# -----------------------------------------------------------------------------
async def first_read(env, offset, mask, limit=64):
    """The first read after a write, whether mask was set in it, and the
    cycles from the write until a read shows it."""
    start = env.cycle()
    value = await env.read_reg(offset)
    later = value
    while not later & mask and env.cycle() - start < limit:
        later = await env.read_reg(offset)
    delay = env.cycle() - start if later & mask else f"more than {limit}"
    return value, bool(value & mask), delay


@cocotb.test()
async def regmap_start_side_effects(dut):
    env = TopEnv(dut)
    await env.start(watchdog=4_000_000)
    register_map()
    problems = Problems()
    await env.program()

    # INIT_START starts initialization, with INIT_BUSY in the next read
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    status, busy, delay = await first_read(env, tb.REG_STATUS,
                                           tb.STATUS_INIT_BUSY)
    problems.check(busy, f"STATUS {status:#x} in the first read after "
                   f"INIT_START, INIT_BUSY seen {delay} cycles after the write")
    ctrl = await env.read_reg(tb.REG_CTRL)
    problems.check(ctrl & tb.CTRL_INIT_START == 0, f"CTRL {ctrl:#x} keeps INIT_START")
    start = env.cycle()
    while not (await env.read_reg(tb.REG_STATUS)) & tb.STATUS_INIT_DONE:
        assert env.cycle() - start < 400_000, "INIT_DONE not set"
        await ClockCycles(dut.clk, 64)

    # FSW_CTRL.REQ starts a switch, BUSY in the next read of either register
    await env.request_switch(1)
    fsw, busy, delay = await first_read(env, tb.REG_FSW_STATUS, tb.FSW_BUSY)
    problems.check(busy, f"FSW_STATUS {fsw:#x} in the first read after REQ, "
                   f"BUSY seen {delay} cycles after the write")
    status = await env.read_reg(tb.REG_STATUS)
    problems.check(status & tb.STATUS_FSW_BUSY or not busy,
                   f"STATUS {status:#x} without FSW_BUSY while FSW_STATUS is busy")
    fsw = tb.fsw_status_fields(await env.wait_switch())
    problems.check(fsw["done"] and fsw["last_target"] == 1,
                   f"switch to SP1: FSW_STATUS {fsw}")

    # CAT_CTRL.START starts a training of SP0, BUSY in the next read
    cfg0 = 4 | 124 << 8 | 15 << 16 | 15 << 20 | 4 << 24
    cfg1 = 4 | 2 << 8 | 2 << 16 | 16 << 24
    await env.set_cat_config(cfg0, cfg1)
    await env.start_training(0)
    cat, busy, delay = await first_read(env, tb.REG_CAT_STATUS, tb.CAT_BUSY)
    problems.check(busy, f"CAT_STATUS {cat:#x} in the first read after START, "
                   f"BUSY seen {delay} cycles after the write")
    fsw = await env.read_reg(tb.REG_FSW_STATUS)
    problems.check(fsw & tb.FSW_BUSY, f"FSW_STATUS {fsw:#x} without BUSY "
                   "while training")
    cat = await env.wait_training()
    results = await env.read_training(0)
    problems.check(all(r["trained"] and not r["failed"] for r in results),
                   f"SP0 after training with open eyes: {results}")

    # A written TRAINED flag marks SP2 trained, so a switch that needs
    # training goes without CBT and writes the restored VREF(CA) codes
    commands = []
    for phy in env.phys:
        phy.core.listeners.append(
            lambda channel, time, name, rank, mrf, mrv:
            commands.append((channel, name, rank, mrf, mrv)))
    restored = [{"tap": 0x11 + index, "vref": 0x30 + 5 * index,
                 "width": 0x20, "trained": True, "failed": False}
                for index in range(4)]
    await env.restore_training(2, restored)
    back = await env.read_training(2)
    problems.check([r["trained"] for r in back] == [True] * 4,
                   f"CAT_FLAGS of SP2 after the write: {back}")
    await env.set_needs(1 << 2)
    for channel in range(2):
        for rank in range(2):
            env.expect_trained_vref(2, channel, rank,
                                    restored[2 * channel + rank]["vref"])
    fsw = tb.fsw_status_fields(await env.switch(2, rise=16))
    problems.check(fsw["done"] and not fsw["refused"],
                   f"switch to restored SP2: FSW_STATUS {fsw}")
    cbt = [c for c in commands if c[1] in ("CBTENTER", "CBTEXIT")]
    problems.check(not cbt, f"switch to restored SP2 sent {cbt[:2]}")
    vref = {(c[0], c[2]): c[4] for c in commands
            if c[1] == "MRW" and FIELD_NAMES[c[3]] == "VREF_CA"}
    want = {(channel, rank): restored[2 * channel + rank]["vref"]
            for channel in range(2) for rank in range(2)}
    problems.check(vref == want, f"VREF_CA written for SP2 {vref}, restored {want}")
    taps = [int(getattr(dut, f"phy{c}_ca_delay{r}").value)
            for c in range(2) for r in range(2)]
    problems.check(taps == [r["tap"] for r in restored],
                   f"CA delay outputs {taps} at SP2")
    await env.finish()
    problems.finish("start side effects")


@cocotb.test()
async def regmap_clear_side_effects(dut):
    registers = register_map()
    named = by_name(registers)
    env = TopEnv(dut, seed=5)
    await env.bring_up(watchdog=2_000_000)
    await env.set_ecc(True)
    problems = Problems()
    rng = env.rng

    # One corrected and one uncorrectable word per channel, and one word
    # poisoned by a partial write over the uncorrectable one
    lines = {}
    for channel in range(2):
        good = refmodel.encode(channel, 0, 2, 0x0321, 4)
        bad = refmodel.encode(channel, 1, 5, 0x0123, 7)
        lines[channel] = (good, bad)
        for address in (good, bad):
            await env.ports[0].write(address, [(rng.getrandbits(128), 0xFFFF)
                                               for _ in range(4)])
    await env.quiesce()
    for channel, (good, bad) in lines.items():
        env.inject_data(good, 2, [9])
        env.inject_data(bad, 6, [1, 40])
        await env.ports[1].read(good, 3)
        await env.ports[1].read(bad, 3)
        await env.ports[2].write(bad, [(rng.getrandbits(64), 0x00FF)])
    await env.quiesce()

    async def snapshot(channel):
        return {name: await env.read_reg(named[f"{name}{channel}"].offset)
                for name in ("ECC_COUNT", "ECC_FIRST_ADDR", "ECC_FIRST_INFO")}

    # The read of the corrected word came first on both channels
    await env.check_ecc()
    poison = await env.read_reg(named["ECC_POISON"].offset)
    for channel in range(2):
        got = await snapshot(channel)
        ce_addr = await env.read_reg(tb.REG_ECC_CE_ADDR[channel])
        ce_info = await env.read_reg(tb.REG_ECC_CE_INFO[channel])
        problems.check(got["ECC_COUNT"] != 0, f"ECC_COUNT{channel} zero")
        problems.check((got["ECC_FIRST_ADDR"], got["ECC_FIRST_INFO"])
                       == (ce_addr, ce_info | 1 << 15),
                       f"ECC_FIRST{channel} ({got['ECC_FIRST_ADDR']:#x}, "
                       f"{got['ECC_FIRST_INFO']:#x}), expected the corrected "
                       f"word ({ce_addr:#x}, {ce_info | 1 << 15:#x})")
        half = poison >> (16 * channel) & 0xFFFF
        problems.check(half == 1, f"ECC_POISON {poison:#x}: channel {channel} "
                       f"{half}, one word poisoned")

    # ECC_COUNT0 write clears channel 0 only, with any data and strobes
    other = await snapshot(1)
    await env.write_reg(named["ECC_COUNT0"].offset, 0x1234_5678, strobe=0)
    got = await snapshot(0)
    problems.check(got == {"ECC_COUNT": 0, "ECC_FIRST_ADDR": 0,
                           "ECC_FIRST_INFO": 0},
                   f"channel 0 after the ECC_COUNT0 write: {got}")
    value = await env.read_reg(named["ECC_POISON"].offset)
    problems.check(value == poison & 0xFFFF_0000,
                   f"ECC_POISON {value:#x} after the ECC_COUNT0 write, "
                   f"expected {poison & 0xFFFF_0000:#x}")
    problems.check(await snapshot(1) == other, "channel 1 changed by the "
                   "ECC_COUNT0 write")
    await env.write_reg(named["ECC_COUNT1"].offset, 0)
    got = await snapshot(1)
    problems.check(got == {"ECC_COUNT": 0, "ECC_FIRST_ADDR": 0,
                           "ECC_FIRST_INFO": 0},
                   f"channel 1 after the ECC_COUNT1 write: {got}")
    value = await env.read_reg(named["ECC_POISON"].offset)
    problems.check(value == 0, f"ECC_POISON {value:#x} after both writes")

    # The next error after the clear is logged as first again
    good = lines[0][0]
    await env.ports[0].write(good, [(rng.getrandbits(128), 0xFFFF)
                                    for _ in range(4)])
    await env.quiesce()
    env.inject_data(good, 4, [17])
    await env.ports[3].read(good, 3)
    await env.quiesce()
    got = await snapshot(0)
    ce_addr = await env.read_reg(tb.REG_ECC_CE_ADDR[0])
    ce_info = await env.read_reg(tb.REG_ECC_CE_INFO[0])
    problems.check(got["ECC_COUNT"] == 1 and got["ECC_FIRST_ADDR"] == ce_addr
                   and got["ECC_FIRST_INFO"] == (ce_info | 1 << 15),
                   f"first error after the clear: {got}, CE log "
                   f"({ce_addr:#x}, {ce_info:#x})")

    # REF_DEBT_MAX write restarts the maximum from the current debt
    debt_max = named["REF_DEBT_MAX"].offset
    for port in range(4):
        base = refmodel.encode(port & 1, port >> 1, 0, 0x2000 + port, 0)
        for line in range(64):
            env.ports[port].write_nowait(base + 0x80 * line,
                                         [(line, 0xFFFF)] * 4, awid=port)
    await env.drain(400_000)
    peak = await env.read_reg(debt_max)
    debts = await env.read_reg(named["REF_DEBT"].offset)
    problems.check(peak != 0, "REF_DEBT_MAX zero after the traffic, so the "
                   "clear of a debt maximum cannot be shown")
    for rank in range(4):
        top = peak >> (8 * rank) & 0xFF
        now = signed8(debts >> (8 * rank))
        problems.check(top < 0x80 and top >= max(now, 0),
                       f"REF_DEBT_MAX {peak:#x} rank {rank} {top} below the "
                       f"current debt {now}")
    await env.write_reg(debt_max, ALL, strobe=0x1)
    after = await env.read_reg(debt_max)
    debts = await env.read_reg(named["REF_DEBT"].offset)
    for rank in range(4):
        top = after >> (8 * rank) & 0xFF
        now = signed8(debts >> (8 * rank))
        problems.check(top <= max(now, 0) + 2,
                       f"REF_DEBT_MAX {after:#x} after the write: rank {rank} "
                       f"{top}, current debt {now}")
    await env.finish()
    problems.finish("clear side effects")


def signed8(value):
    value &= 0xFF
    return value - 0x100 if value & 0x80 else value


@cocotb.test()
async def regmap_scrub_count_clear(dut):
    registers = register_map()
    named = by_name(registers)
    env = TopEnv(dut, seed=9)
    await env.bring_up(watchdog=2_000_000)
    await env.set_ecc(True)
    problems = Problems()
    rng = env.rng

    # Three written lines of channel 0, one with a corrected word
    place = (0, 1, 3, 0x0444, 10)
    lines = [refmodel.encode(*place[:4], place[4] + index) for index in range(3)]
    for address in lines:
        await env.ports[0].write(address, [(rng.getrandbits(128), 0xFFFF)
                                           for _ in range(4)])
    await env.quiesce()
    env.inject_data(lines[1], 3, [21])

    # Walk only those lines, one scrub every 16 cycles
    start = place[4] | place[3] << 5 | place[2] << 21 | place[1] << 24
    await env.write_reg(named["SCRUB_START"].offset, start)
    await env.write_reg(named["SCRUB_END"].offset, start + 2)
    await env.write_reg(named["SCRUB_INTERVAL"].offset, 16)
    await env.write_reg(named["SCRUB_CTRL"].offset, 1)
    count = 0
    begin = env.cycle()
    while env.cycle() - begin < 40_000:
        count = await env.read_reg(named["SCRUB_COUNT0"].offset)
        if count:
            break
        await ClockCycles(dut.clk, 256)
    await env.write_reg(named["SCRUB_CTRL"].offset, 0)
    problems.check(count & 0xFFFF == 1 and count >> 16 == 0,
                   f"SCRUB_COUNT0 {count:#x}, one line to correct")

    # Any write clears it, here with no byte strobed
    await ClockCycles(dut.clk, 64)
    await env.write_reg(named["SCRUB_COUNT0"].offset, ALL, strobe=0)
    value = await env.read_reg(named["SCRUB_COUNT0"].offset)
    problems.check(value == 0, f"SCRUB_COUNT0 {value:#x} after a write")
    await env.finish()
    problems.finish("SCRUB_COUNT clear")
