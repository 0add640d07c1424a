# =============================================================================
# test_lpddr4x.py : checks of the LPDDR4X and PHY models
# =============================================================================

import os
import random
import sys
from collections import Counter, deque
from fractions import Fraction
from math import ceil

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from pdm_tb import spec                                          # noqa: E402
from pdm_tb.lpddr4x import (FIELD_MAP, FIELD_NAMES, Lpddr4xChannel,  # noqa: E402
                            Lpddr4xError, decode_frames)
from pdm_tb.phy import (COMMAND_CODES, ModeShadow, PhyCore,      # noqa: E402
                        decode_field, pack_command)

FIELD = {name: code for code, name in enumerate(
    ("LATENCY", "NWR", "ODT_DQ", "ODT_CA", "VREF_DQ", "VREF_CA", "FSP_WR",
     "FSP_OP", "REF_RATE"))}

# JEDEC MR4 refresh-rate codes used below
MR4_LOW_TEMP = 0
MR4_DERATE   = 6


# -----------------------------------------------------------------------------
# Bench: PHY core and device driven by cycle number
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, sp=0, ranks=2, **device_options):
        self.sp = sp
        self.device = Lpddr4xChannel("ch0", ranks=ranks, **device_options)
        self.phy = PhyCore(0, self.device, sp)
        self.period = spec.SET_POINTS[sp]["period_ns"]
        self.reg = spec.timing_registers(sp)
        self.ranks = ranks

    def time(self, cycle):
        return cycle * self.period

    def pins(self, cycle, reset_n, cke):
        self.phy.pins(reset_n, cke, self.time(cycle))

    def cmd(self, cycle, name, rank=0, bank=0, row=0, col=0, mrf=0, mrv=0):
        self.phy.command(cycle, self.time(cycle), COMMAND_CODES[name], rank,
                         bank, row, col, mrf, mrv)

    def mrw(self, cycle, field, value, rank=0):
        self.cmd(cycle, "MRW", rank, mrf=FIELD[field], mrv=value)

    def rules(self):
        return {rule for _, rule, _ in self.device.violations}

    def wait(self, name):
        return ceil(spec.init_waits_ns()[name] / self.period)

    def write_slot(self, cycle, sp, rank, skip=(), override=None):
        values = spec.mr_values(sp)
        for field in spec.MR_FIELDS:
            if field in skip:
                continue
            value = values[field][rank]
            if override and field in override:
                value = override[field]
            self.mrw(cycle, field, value, rank)
            cycle += self.reg["tMRW"]
        return cycle

    # Power-up, mode registers of the boot set point and ZQ calibration
    def boot(self, skip=()):
        cycle = 0
        self.pins(cycle, 0, 0)
        cycle += self.wait("reset")
        self.pins(cycle, 1, 0)
        cycle += self.wait("cke")
        self.pins(cycle, 1, (1 << self.ranks) - 1)
        cycle += max(1, self.wait("cmd"))
        for rank in range(self.ranks):
            self.mrw(cycle, "FSP_WR", 0, rank)
            cycle += self.reg["tMRW"]
            self.mrw(cycle, "FSP_OP", 0, rank)
            cycle += self.reg["tMRW"]
            cycle = self.write_slot(cycle, self.sp, rank, skip)
        cycle += self.reg["tMRD"]
        for rank in range(self.ranks):
            self.cmd(cycle, "ZQSTART", rank)
            cycle += 1
        cycle += self.reg["TZQCAL"]
        self.latch = []
        for rank in range(self.ranks):
            self.cmd(cycle, "ZQLATCH", rank)
            self.latch.append(self.time(cycle))
            cycle += 1
        return cycle + self.reg["tZQLAT"] + 1


def booted(sp=0, **options):
    bench = Bench(sp, **options)
    start = bench.boot()
    assert bench.device.errors == [], bench.device.errors
    return bench, start


# -----------------------------------------------------------------------------
# Timing rule scenarios: issue a pair spaced by gap cycles
# -----------------------------------------------------------------------------
def _trcd(bench, s, gap, second):
    bench.cmd(s, "ACT", bank=0, row=7)
    bench.cmd(s + gap, second, bank=0, col=3)


def _trppb(bench, s, gap, second):
    bench.cmd(s, "ACT", bank=0)
    bench.cmd(s + 50, "PRE", bank=0)
    bench.cmd(s + 50 + gap, second, bank=0)


def _trpab(bench, s, gap, second):
    bench.cmd(s, "ACT", bank=0)
    bench.cmd(s + 50, "PREA")
    bench.cmd(s + 50 + gap, second, bank=1)


def _tras(bench, s, gap, second):
    bench.cmd(s, "ACT", bank=2)
    bench.cmd(s + gap, second, bank=2)


def _trrd(bench, s, gap, first, second):
    bench.cmd(s, first, bank=0)
    bench.cmd(s + gap, second, bank=1)


def _tfaw(bench, s, gap):
    step = bench.reg["tRRD"]
    for bank in range(4):
        bench.cmd(s + bank * step, "ACT", bank=bank)
    bench.cmd(s + gap, "ACT", bank=4)


def _trtp(bench, s, gap, close):
    bench.cmd(s, "ACT", bank=3)
    bench.cmd(s + 30, "RD", bank=3)
    bench.cmd(s + 30 + gap, close, bank=3)


def _twrpre(bench, s, gap, close):
    bench.cmd(s, "ACT", bank=3)
    bench.cmd(s + 30, "WR", bank=3)
    bench.cmd(s + 30 + gap, close, bank=3)


def _open_two(bench, s, other_rank):
    bench.cmd(s, "ACT", rank=0, bank=0)
    bench.cmd(s + 10, "ACT", rank=1 if other_rank else 0,
              bank=0 if other_rank else 1)
    return (1, 0) if other_rank else (0, 1)


def _bus_pair(bench, s, gap, first, second, other_rank):
    rank, bank = _open_two(bench, s, other_rank)
    bench.cmd(s + 40, first, rank=0, bank=0, mrf=FIELD["REF_RATE"])
    bench.cmd(s + 40 + gap, second, rank=rank, bank=bank,
              mrf=FIELD["REF_RATE"])


def _trfcpb(bench, s, gap, second):
    bench.cmd(s, "REFPB", bank=0)
    bench.cmd(s + gap, second, bank=0)


def _tpbr2pbr(bench, s, gap):
    bench.cmd(s, "REFPB", bank=0)
    bench.cmd(s + gap, "REFPB", bank=1)


def _trfcab(bench, s, gap, second):
    bench.cmd(s, "REFAB")
    bench.cmd(s + gap, second, bank=0, mrf=FIELD["REF_RATE"])


def _same_vref(bench, cycle):
    bench.mrw(cycle, "VREF_CA", spec.mr_values(bench.sp)["VREF_CA"][0])


def _tmrw(bench, s, gap):
    _same_vref(bench, s)
    _same_vref(bench, s + gap)


def _tmrd(bench, s, gap, second):
    _same_vref(bench, s)
    bench.cmd(s + gap, second, bank=0, mrf=FIELD["REF_RATE"])


def _tmrr(bench, s, gap, second):
    bench.cmd(s, "MRR", mrf=FIELD["REF_RATE"])
    bench.cmd(s + gap, second, bank=0)


def _tzqlat(bench, s, gap, second):
    bench.cmd(s, "ZQSTART")
    latch = s + bench.reg["TZQCAL"]
    bench.cmd(latch, "ZQLATCH")
    bench.cmd(latch + gap, second, bank=0)


def _tzqcal(bench, s, gap):
    bench.cmd(s, "ZQSTART")
    bench.cmd(s + gap, "ZQLATCH")


SCENARIOS = [
    ("tRCD",     "ACT-RD",       lambda b, s, g: _trcd(b, s, g, "RD")),
    ("tRCD",     "ACT-WR",       lambda b, s, g: _trcd(b, s, g, "WR")),
    ("tRPpb",    "PRE-ACT",      lambda b, s, g: _trppb(b, s, g, "ACT")),
    ("tRPpb",    "PRE-REFPB",    lambda b, s, g: _trppb(b, s, g, "REFPB")),
    ("tRPab",    "PREA-ACT",     lambda b, s, g: _trpab(b, s, g, "ACT")),
    ("tRPab",    "PREA-REFPB",   lambda b, s, g: _trpab(b, s, g, "REFPB")),
    ("tRPab",    "PREA-REFAB",   lambda b, s, g: _trpab(b, s, g, "REFAB")),
    ("tRAS",     "ACT-PRE",      lambda b, s, g: _tras(b, s, g, "PRE")),
    ("tRAS",     "ACT-PREA",     lambda b, s, g: _tras(b, s, g, "PREA")),
    ("tRRD",     "ACT-ACT",      lambda b, s, g: _trrd(b, s, g, "ACT", "ACT")),
    ("tRRD",     "ACT-REFPB",    lambda b, s, g: _trrd(b, s, g, "ACT", "REFPB")),
    ("tRRD",     "REFPB-ACT",    lambda b, s, g: _trrd(b, s, g, "REFPB", "ACT")),
    ("tFAW",     "fifth ACT",    _tfaw),
    ("tRTP",     "RD-PRE",       lambda b, s, g: _trtp(b, s, g, "PRE")),
    ("tRTP",     "RD-PREA",      lambda b, s, g: _trtp(b, s, g, "PREA")),
    ("tWRPRE",   "WR-PRE",       lambda b, s, g: _twrpre(b, s, g, "PRE")),
    ("tWRPRE",   "WR-PREA",      lambda b, s, g: _twrpre(b, s, g, "PREA")),
    ("tCCD",     "RD-RD",        lambda b, s, g: _bus_pair(b, s, g, "RD", "RD", False)),
    ("tCCD",     "WR-WR",        lambda b, s, g: _bus_pair(b, s, g, "WR", "WR", False)),
    ("tCCD",     "RD-MRR",       lambda b, s, g: _bus_pair(b, s, g, "RD", "MRR", False)),
    ("tCCD",     "MRR-RD",       lambda b, s, g: _bus_pair(b, s, g, "MRR", "RD", False)),
    ("tRTRS",    "RD-RD",        lambda b, s, g: _bus_pair(b, s, g, "RD", "RD", True)),
    ("tRTRS",    "WR-WR",        lambda b, s, g: _bus_pair(b, s, g, "WR", "WR", True)),
    ("tRTRS",    "RD-MRR",       lambda b, s, g: _bus_pair(b, s, g, "RD", "MRR", True)),
    ("tRTW",     "RD-WR",        lambda b, s, g: _bus_pair(b, s, g, "RD", "WR", False)),
    ("tRTW",     "RD-WR rank",   lambda b, s, g: _bus_pair(b, s, g, "RD", "WR", True)),
    ("tRTW",     "MRR-WR",       lambda b, s, g: _bus_pair(b, s, g, "MRR", "WR", False)),
    ("tWTR",     "WR-RD",        lambda b, s, g: _bus_pair(b, s, g, "WR", "RD", False)),
    ("tWTR",     "WR-MRR",       lambda b, s, g: _bus_pair(b, s, g, "WR", "MRR", False)),
    ("tWTRR",    "WR-RD",        lambda b, s, g: _bus_pair(b, s, g, "WR", "RD", True)),
    ("tWTRR",    "WR-MRR",       lambda b, s, g: _bus_pair(b, s, g, "WR", "MRR", True)),
    ("tRFCpb",   "REFPB-ACT",    lambda b, s, g: _trfcpb(b, s, g, "ACT")),
    ("tRFCpb",   "REFPB-REFAB",  lambda b, s, g: _trfcpb(b, s, g, "REFAB")),
    ("tPBR2PBR", "REFPB-REFPB",  _tpbr2pbr),
    ("tRFCab",   "REFAB-ACT",    lambda b, s, g: _trfcab(b, s, g, "ACT")),
    ("tRFCab",   "REFAB-MRR",    lambda b, s, g: _trfcab(b, s, g, "MRR")),
    ("tMRW",     "MRW-MRW",      _tmrw),
    ("tMRD",     "MRW-ACT",      lambda b, s, g: _tmrd(b, s, g, "ACT")),
    ("tMRD",     "MRW-MRR",      lambda b, s, g: _tmrd(b, s, g, "MRR")),
    ("tMRR",     "MRR-ACT",      lambda b, s, g: _tmrr(b, s, g, "ACT")),
    ("tMRR",     "MRR-MRW",      lambda b, s, g: _tmrr(b, s, g, "MRW")),
    ("tZQLAT",   "ZQLATCH-ACT",  lambda b, s, g: _tzqlat(b, s, g, "ACT")),
    ("tZQCAL",   "ZQSTART-ZQLATCH", _tzqcal),
]

REGISTER = {"tZQCAL": "TZQCAL"}


def _constructible(rule, sp):
    reg = spec.timing_registers(sp)
    value = reg[REGISTER.get(rule, rule)]

    # One command per cycle, so a pair one cycle apart has no shorter form
    if value < 2:
        return False

    # The fifth ACT needs four ACTs spaced by tRRD ahead of it
    if rule == "tFAW":
        step = reg["tRRD"]
        return value - 1 > 3 * step and value - 3 * step >= step
    return True


CASES = [pytest.param(rule, sp, build, id=f"{rule}-{variant}-SP{sp}")
         for rule, variant, build in SCENARIOS
         for sp in range(4) if _constructible(rule, sp)]


@pytest.mark.parametrize("rule, sp, build", CASES)
def test_rule_at_minimum_passes(rule, sp, build):
    bench, start = booted(sp)
    build(bench, start + 10, bench.reg[REGISTER.get(rule, rule)])
    assert bench.device.errors == []


@pytest.mark.parametrize("rule, sp, build", CASES)
def test_rule_one_cycle_short_fails(rule, sp, build):
    bench, start = booted(sp)
    build(bench, start + 10, bench.reg[REGISTER.get(rule, rule)] - 1)
    assert rule in bench.rules(), bench.device.errors


def test_every_spacing_register_has_a_case():
    spacing = set(spec.device_minimums(2.5, 4, 8)) - {"tRC"}
    tested = {rule for rule, _, _ in SCENARIOS}
    assert spacing == tested
    for rule in tested:
        assert any(_constructible(rule, sp) for sp in range(4)), rule


# tRC equals tRAS plus tRPpb in ns, so ACT to ACT at exactly tRC always
# breaks one of them. The rule is shown to fire, and the pair is shown to pass
# at tRAS plus tRPpb.
@pytest.mark.parametrize("sp", range(4))
def test_trc(sp):
    bench, start = booted(sp)
    s = start + 10
    bench.cmd(s, "ACT", bank=5)
    bench.cmd(s + bench.reg["tRAS"], "PRE", bank=5)
    bench.cmd(s + bench.reg["tRC"] - 1, "ACT", bank=5)
    assert "tRC" in bench.rules()

    bench, start = booted(sp)
    s = start + 10
    bench.cmd(s, "ACT", bank=5)
    bench.cmd(s + bench.reg["tRAS"], "PRE", bank=5)
    bench.cmd(s + bench.reg["tRAS"] + bench.reg["tRPpb"], "ACT", bank=5)
    assert bench.device.errors == []


def test_registers_pack_into_words():
    values = {sp: spec.set_point_values(sp) for sp in range(4)}
    writes = dict(spec.register_writes(values))
    assert len(writes) == 4 * 15
    reg = values[0]
    assert writes[0x100] == (reg["tRCD"] | reg["tRPpb"] << 8 | reg["tRPab"] << 16
                             | reg["tRAS"] << 24)
    assert writes[0x114] == reg["tZQLAT"] | reg["WL"] << 8 | reg["DERATE"] << 16
    mr = spec.mr_values(3)
    assert writes[0x1F4] == (mr["LATENCY"][1] | mr["NWR"][1] << 8
                             | mr["ODT_DQ"][1] << 16 | mr["ODT_CA"][1] << 20
                             | mr["VREF_DQ"][1] << 24)
    assert writes[0x1F8] == mr["VREF_CA"][0] | mr["VREF_CA"][1] << 8
    assert 0x13C not in writes


def test_mode_values_tell_set_points_apart():
    seen = set()
    for sp in range(4):
        values = spec.mr_values(sp)
        for rank in range(2):
            key = (rank,) + tuple(values[field][rank] for field in spec.MR_FIELDS)
            assert key not in seen
            seen.add(key)
        for field in ("ODT_DQ", "ODT_CA", "VREF_DQ", "VREF_CA"):
            assert values[field][0] != values[field][1]


# -----------------------------------------------------------------------------
# Bank state
# -----------------------------------------------------------------------------
def test_bank_state():
    bench, start = booted(0)
    s = start + 10
    bench.cmd(s, "RD", bank=1)
    assert "bank state" in bench.rules()

    bench, start = booted(0)
    s = start + 10
    bench.cmd(s, "PRE", bank=1)
    assert "bank state" in bench.rules()

    bench, start = booted(0)
    s = start + 10
    bench.cmd(s, "ACT", bank=1)
    bench.cmd(s + 30, "ACT", bank=1)
    assert "bank state" in bench.rules()

    bench, start = booted(0)
    s = start + 10
    bench.cmd(s, "ACT", bank=1)
    bench.cmd(s + 30, "REFPB", bank=1)
    assert "bank state" in bench.rules()

    bench, start = booted(0)
    s = start + 10
    bench.cmd(s, "ACT", bank=6)
    bench.cmd(s + 30, "REFAB")
    assert "bank state" in bench.rules()


def test_read_returns_written_line():
    bench, start = booted(0)
    s = start + 10
    line = bytes(range(64))
    bench.cmd(s, "ACT", bank=2, row=0x1234)
    bench.cmd(s + 20, "WR", bank=2, col=9)
    cycle = s + 20 + bench.phy.wl
    for beat in range(4):
        data = int.from_bytes(line[16 * beat:16 * beat + 16], "little")
        bench.phy.write_beat(cycle + beat, 1, data)
    assert bench.device.memory[(0, 2, 0x1234, 9)] == line

    bench.cmd(s + 60, "RD", bank=2, col=9)
    bench.cmd(s + 64, "RD", bank=2, col=10)
    beats = []
    for cycle in range(s + 60, s + 90):
        beat = bench.phy.read_beat(cycle) if bench.phy.reads else None
        if beat is not None:
            beats.append((cycle, beat))
    assert [c for c, _ in beats[:4]] == [s + 60 + bench.phy.rd_latency + i
                                         for i in range(4)]
    data = b"".join(beat.to_bytes(16, "little") for _, beat in beats[:4])
    assert data == line
    assert all(beat == 0 for _, beat in beats[4:]) and len(beats) == 8
    assert bench.device.errors == [] and bench.phy.own_errors == []


def test_read_gaps_keep_order_and_latency():
    bench, start = booted(0)
    bench.phy.rd_gap_prob = 0.5
    s = start + 10
    bench.cmd(s, "ACT", bank=0)
    for index in range(4):
        key = (0, 0, 0, index)
        bench.device.memory[key] = bytes([index + 1]) * 64
        bench.cmd(s + 20 + 4 * index, "RD", bank=0, col=index)
    returned = []
    for cycle in range(s + 20, s + 200):
        beat = bench.phy.read_beat(cycle) if bench.phy.reads else None
        if beat is not None:
            returned.append((cycle, beat & 0xFF))
    assert [value for _, value in returned] == [1] * 4 + [2] * 4 + [3] * 4 + [4] * 4
    for index in range(4):
        first = returned[4 * index][0]
        assert first >= s + 20 + 4 * index + bench.device.rl
    assert len({cycle for cycle, _ in returned}) == 16
    assert any(returned[i + 1][0] - returned[i][0] > 1 for i in range(15))


def test_drawn_latency_keeps_order_and_limit():
    bench, start = booted(0)
    bench.phy.set_drawn_latency(10, 30, seed=5)
    bench.phy.rd_gap_prob = 0.5
    s = start + 10
    bench.cmd(s, "ACT", bank=0)
    issued = {}
    returned = []
    for cycle in range(s + 20, s + 20 + 64 * 4 + 100):
        index = (cycle - s - 20) // 4
        if (cycle - s - 20) % 4 == 0 and index < 64:
            key = (0, 0, 0, index % 32)
            bench.device.memory[key] = bytes([index + 1]) * 64
            bench.cmd(cycle, "RD", bank=0, col=index % 32)
            issued[index] = cycle
        beat = bench.phy.read_beat(cycle) if bench.phy.reads else None
        if beat is not None:
            returned.append((cycle, beat & 0xFF))
    expected = [index + 1 for index in range(64) for _ in range(4)]
    assert [value for _, value in returned] == expected
    firsts = [returned[4 * i][0] - issued[i] for i in range(64)]
    lasts = [returned[4 * i + 3][0] - issued[i] for i in range(64)]
    assert min(firsts) >= 10 and max(lasts) <= 63
    assert bench.phy.drawn_seen[0] <= 12 and bench.phy.drawn_seen[1] >= 28
    assert bench.phy.rd_gaps > 0 and bench.phy.rd_late == 0
    assert any(returned[i + 1][0] - returned[i][0] > 1
               for i in range(len(returned) - 1) if i % 4 != 3)
    assert bench.device.errors == [] and bench.phy.own_errors == []


def test_drawn_latency_outside_limit_refused():
    bench, _ = booted(0)
    with pytest.raises(ValueError):
        bench.phy.set_drawn_latency(10, 61)
    with pytest.raises(ValueError):
        bench.phy.set_drawn_latency(bench.device.rl - 1, 30)


def test_minimum_cycles_hold_a_rule():
    for held, gap, broken in ((None, 3, True), (3, 3, False), (3, 2, True)):
        bench, start = booted(0)
        if held is not None:
            bench.device.set_minimum_cycles({"tRTP": held})
        s = start + 10
        bench.cmd(s, "ACT", bank=0)
        bench.cmd(s + 20, "RD", bank=0, col=1)
        bench.cmd(s + 20 + gap, "PRE", bank=0)
        assert ("tRTP" in bench.rules()) == broken, (held, gap, bench.rules())


def test_read_latency_below_device_refused():
    device = Lpddr4xChannel("ch0")
    with pytest.raises(ValueError):
        PhyCore(0, device, 0, rd_latency=spec.SET_POINTS[0]["RL"] - 1)


# -----------------------------------------------------------------------------
# Refresh
# -----------------------------------------------------------------------------
def test_refresh_round_order():
    bench, start = booted(0)
    s = start + 10
    step = bench.reg["tPBR2PBR"]
    for bank in (3, 1, 0, 2, 7, 6, 5, 4):
        bench.cmd(s, "REFPB", bank=bank)
        s += step
    bench.cmd(s, "REFPB", bank=0)
    s += bench.reg["tRFCpb"]
    assert bench.device.errors == []

    bench.cmd(s, "REFPB", bank=0)
    assert bench.rules() == {"refresh round"}


def test_refab_ends_round():
    bench, start = booted(0)
    s = start + 10
    bench.cmd(s, "REFPB", bank=0)
    bench.cmd(s + bench.reg["tRFCpb"], "REFAB")
    bench.cmd(s + bench.reg["tRFCpb"] + bench.reg["tRFCab"], "REFPB", bank=0)
    assert bench.device.errors == []


def _intervals(bench, count, factor=1):
    return int(ceil(count * 488 * factor / bench.period))


def test_refresh_debt_limit():
    bench, start = booted(1)
    edges = [latch + 65 * 488 for latch in bench.latch]
    bench.device.advance(min(edges) - 1)
    assert bench.device.errors == []
    bench.device.advance(max(edges) + 1)
    assert bench.rules() == {"refresh debt"}
    assert len(bench.device.errors) == 2


def test_refresh_keeps_debt_down():
    bench, start = booted(3)
    cycle = start
    banks = list(range(8))
    for index in range(200):
        cycle += bench.reg["TREFI"]
        bench.cmd(cycle, "REFPB", rank=0, bank=banks[index % 8])
        bench.cmd(cycle + 1, "REFPB", rank=1, bank=banks[index % 8])
    bench.device.advance(bench.time(cycle))
    assert bench.device.errors == []


def test_refresh_pull_in_saturates():
    bench, start = booted(0, ranks=1)
    cycle = start
    for _ in range(9):
        bench.cmd(cycle, "REFAB")
        cycle += bench.reg["tRFCab"]
    assert bench.device.errors == []

    # Only 64 of the 72 refreshes are banked, so the debt passes the limit
    # 64 + 64 intervals after the burst, not 72 + 64
    t_end = bench.time(cycle)
    assert -64 <= bench.device.refresh_debt(0, t_end) <= -63
    bench.device.advance(t_end + 127 * 488)
    assert bench.device.errors == []
    bench.device.advance(t_end + 130 * 488)
    assert "refresh debt" in bench.rules()


def test_refresh_burst_limit():
    bench, start = booted(0)
    cycle = start
    for _ in range(17):
        bench.cmd(cycle, "REFAB")
        cycle += bench.reg["tRFCab"]
    assert "refresh burst" in bench.rules()


def test_rate_applies_from_mrr():
    bench, start = booted(0, ranks=1)
    t0 = bench.latch[0]

    # Hot device not yet read: the debt still grows at 1x tREFI
    bench.device.set_temperature(MR4_DERATE)
    bench.device.advance(t0 + 40 * 488)
    assert bench.device.errors == []

    # Read at 40 intervals, then 25 more at the quarter interval pass 64
    t_read = t0 + 40 * 488
    bench.phy.command(0, t_read, COMMAND_CODES["MRR"], 0, mrf=FIELD["REF_RATE"])
    assert bench.phy.mrrs[-1][1] == spec.decode_ref_rate(MR4_DERATE) == 5
    bench.device.advance(t_read + 24 * 122 + 1)
    assert bench.device.errors == []
    bench.device.advance(t_read + 25 * 122 + 1)
    assert "refresh debt" in bench.rules()


def test_cold_rate_relaxes_debt():
    bench, start = booted(0, ranks=1)
    t0 = bench.latch[0]
    bench.device.set_temperature(MR4_LOW_TEMP)
    bench.phy.command(0, t0 + 100, COMMAND_CODES["MRR"], 0, mrf=FIELD["REF_RATE"])
    assert bench.phy.mrrs[-1][1] == 0
    bench.device.advance(t0 + 100 + 200 * 488)
    assert bench.device.errors == []
    bench.device.advance(t0 + 100 + 4 * 488 * 66)
    assert "refresh debt" in bench.rules()


@pytest.mark.parametrize("code, rate", [(0, 0), (1, 0), (2, 1), (3, 2), (4, 3),
                                        (5, 4), (6, 5), (7, 6)])
def test_mr4_decode(code, rate):
    bench, start = booted(0)
    bench.device.set_temperature(code)
    bench.cmd(start + 5, "MRR", mrf=FIELD["REF_RATE"])
    assert bench.phy.mrrs[-1][1] == rate


# -----------------------------------------------------------------------------
# Derating
# -----------------------------------------------------------------------------
def _derating_case(sp, rule):
    point = spec.SET_POINTS[sp]
    reg = spec.timing_registers(sp)
    minimum = spec.device_minimums(point["period_ns"], reg["WL"], point["RL"],
                                   point["WL_nck"])
    derated = minimum[rule] + Fraction(spec.DEVICE["derate_ns"])
    return reg[rule] * Fraction(str(point["period_ns"])) < derated


DERATE_CASES = [
    pytest.param(rule, sp, build, id=f"{rule}-{variant}-SP{sp}")
    for rule, variant, build in SCENARIOS
    if rule in ("tRCD", "tRAS", "tRPpb", "tRPab", "tRRD")
    for sp in range(4)
    if _constructible(rule, sp) and _derating_case(sp, rule)
]


# First cycle in which a command sent is timed at the rate read by an MRR
def _rate_from(bench, mrr_cycle):
    return (mrr_cycle + bench.phy.rd_latency + spec.DERATE_FOLLOW_CYCLES
            + spec.COMMAND_PATH_CYCLES)


def _read_rate(bench, cycle, code, rank=0):
    bench.device.set_temperature(code, rank)
    bench.cmd(cycle, "MRR", rank=rank, mrf=FIELD["REF_RATE"])
    return _rate_from(bench, cycle)


@pytest.mark.parametrize("rule, sp, build", DERATE_CASES)
def test_derating_after_hot_rate(rule, sp, build):
    # Hot but not yet read: the plain minimum still passes
    bench, start = booted(sp)
    bench.device.set_temperature(MR4_DERATE)
    build(bench, start + 10, bench.reg[rule])
    assert bench.device.errors == []

    # Once the response has reached ref_derate the plain minimum fails and
    # DERATE added passes
    bench, start = booted(sp)
    begin = _read_rate(bench, start, MR4_DERATE)
    build(bench, begin, bench.reg[rule])
    assert rule in bench.rules()

    bench, start = booted(sp)
    begin = _read_rate(bench, start, MR4_DERATE)
    build(bench, begin, bench.reg[rule] + bench.reg["DERATE"])
    assert bench.device.errors == []


# The earlier command of the pair decides, in the cycle its rate takes hold
@pytest.mark.parametrize("sp", [sp for sp in range(4)
                                if _derating_case(sp, "tRAS")])
def test_derating_takes_hold_after_the_response(sp):
    plain = spec.timing_registers(sp)["tRAS"]
    outcome = {}
    for offset in (-1, 0):
        bench, start = booted(sp)
        begin = _read_rate(bench, start, MR4_DERATE)
        _tras(bench, begin + offset, plain, "PRE")
        outcome[offset] = bench.rules()
    assert outcome == {-1: set(), 0: {"tRAS"}}


# Both ACTs before the response, the second one after the MRR
def test_trrd_across_the_mrr_is_plain():
    bench, start = booted(0)
    _read_rate(bench, start, MR4_DERATE)
    _trrd(bench, start + 2, bench.reg["tRRD"], "ACT", "ACT")
    assert bench.device.errors == []


# A slower PHY answer moves the point with it
def test_derating_follows_the_phy_latency():
    bench, start = booted(0)
    bench.phy.set_rd_latency(bench.phy.rd_latency + 5)
    begin = _read_rate(bench, start, MR4_DERATE)
    assert begin == start + spec.SET_POINTS[0]["rd_latency"] + 5 + 4
    _tras(bench, begin - 1, bench.reg["tRAS"], "PRE")
    assert bench.device.errors == []
    _tras(bench, begin + 40, bench.reg["tRAS"], "PRE")
    assert bench.rules() == {"tRAS"}


# On cooling, commands sent while derating was in force keep it
@pytest.mark.parametrize("offset, rules", [(-1, {"tRAS"}), (0, set())])
def test_derating_held_until_the_cool_rate_takes_hold(offset, rules):
    bench, start = booted(0)
    hot = _read_rate(bench, start, MR4_DERATE)
    cool = _read_rate(bench, hot + 200, MR4_LOW_TEMP)
    _tras(bench, cool + offset, bench.reg["tRAS"], "PRE")
    assert bench.rules() == rules


# The rank that read the hot rate is derated, the other is not
def test_derating_is_per_rank():
    bench, start = booted(0)
    begin = _read_rate(bench, start, MR4_DERATE, rank=1)
    bench.cmd(begin, "ACT", rank=0, bank=2)
    bench.cmd(begin + bench.reg["tRAS"], "PRE", rank=0, bank=2)
    assert bench.device.errors == []
    bench.cmd(begin + 40, "ACT", rank=1, bank=2)
    bench.cmd(begin + 40 + bench.reg["tRAS"], "PRE", rank=1, bank=2)
    assert bench.rules() == {"tRAS"}


# At the four set points the rounded tRCD and tRPpb already cover the derated
# figure, so those two are checked at ns resolution instead.
def test_derating_cases_exist():
    assert {case.values[0] for case in DERATE_CASES} == {"tRAS", "tRPab", "tRRD"}


def _at_ns(bench, time, name, bank=0):
    bench.phy.command(0, time, COMMAND_CODES[name], 0, bank)


@pytest.mark.parametrize("rule", ["tRCD", "tRPpb"])
def test_derating_at_ns(rule):
    results = {}
    for derated in (False, True):
        for gap in (18.0, 19.875):
            bench, start = booted(0)
            begin = start + 20
            if derated:
                begin = _read_rate(bench, start, MR4_DERATE)
            base = bench.time(begin)
            _at_ns(bench, base, "ACT")
            if rule == "tRCD":
                _at_ns(bench, base + gap, "RD")
            else:
                _at_ns(bench, base + 50, "PRE")
                _at_ns(bench, base + 50 + gap, "ACT")
            results[(derated, gap)] = bench.rules()
    assert results == {(False, 18.0): set(), (False, 19.875): set(),
                       (True, 18.0): {rule}, (True, 19.875): set()}


# -----------------------------------------------------------------------------
# Initialization
# -----------------------------------------------------------------------------
def test_boot_is_clean_at_every_set_point():
    for sp in range(4):
        bench, start = booted(sp)
        for rank in range(2):
            assert bench.device.slot_holds(rank, 0) == sp


def test_reset_too_short():
    bench = Bench(3)
    bench.pins(0, 0, 0)
    bench.pins(bench.wait("reset") - 1, 1, 0)
    assert "tINIT1" in bench.rules()


def test_cke_too_early():
    bench = Bench(3)
    bench.pins(0, 0, 0)
    release = bench.wait("reset")
    bench.pins(release, 1, 0)
    bench.pins(release + bench.wait("cke") - 1, 1, 3)
    assert "tINIT3" in bench.rules()


def test_cke_with_reset_low():
    bench = Bench(3)
    bench.pins(0, 0, 0)
    bench.pins(5, 0, 1)
    assert "init order" in bench.rules()


def test_command_before_tinit5():
    bench = Bench(0)
    bench.pins(0, 0, 0)
    release = bench.wait("reset")
    bench.pins(release, 1, 0)
    cke = release + bench.wait("cke")
    bench.pins(cke, 1, 3)
    bench.mrw(cke + bench.wait("cmd") - 1, "FSP_WR", 0)
    assert "tINIT5" in bench.rules()


def test_command_with_reset_low_or_cke_low():
    bench = Bench(3)
    bench.pins(0, 0, 0)
    bench.cmd(3, "MRW", mrf=FIELD["FSP_WR"], mrv=0)
    assert "reset" in bench.rules()

    bench, start = booted(3)
    bench.pins(start, 1, 2)
    bench.cmd(start + 2, "ACT", rank=0)
    assert "CKE" in bench.rules()


def test_traffic_before_zq():
    bench = Bench(3)
    bench.pins(0, 0, 0)
    release = bench.wait("reset")
    bench.pins(release, 1, 0)
    cycle = release + bench.wait("cke")
    bench.pins(cycle, 1, 3)
    cycle = bench.write_slot(cycle + 5, 3, 0) + 5
    bench.cmd(cycle, "ACT", rank=0)
    assert bench.rules() == {"init order"}


def test_zq_before_mode_registers():
    bench = Bench(3)
    bench.pins(0, 0, 0)
    release = bench.wait("reset")
    bench.pins(release, 1, 0)
    cycle = release + bench.wait("cke")
    bench.pins(cycle, 1, 3)
    cycle = bench.write_slot(cycle + 5, 3, 0, skip=("VREF_DQ",)) + 5
    bench.cmd(cycle, "ZQSTART", rank=0)
    assert bench.rules() == {"init order"}


def test_zqlatch_without_start():
    bench = Bench(3)
    bench.pins(0, 0, 0)
    release = bench.wait("reset")
    bench.pins(release, 1, 0)
    cycle = release + bench.wait("cke")
    bench.pins(cycle, 1, 3)
    bench.cmd(cycle + 5, "ZQLATCH", rank=0)
    assert "init order" in bench.rules()


def test_reset_in_operation_restarts_init():
    bench, start = booted(3)
    bench.cmd(start, "ACT", bank=0)
    bench.pins(start + 10, 0, 0)
    bench.pins(start + 10 + ceil(100 / bench.period), 1, 0)
    assert bench.device.errors == []
    bench.pins(start + 20, 1, 3)
    assert "tINIT3" in bench.rules()
    assert not bench.device.ranks[0].banks[0].open
    assert bench.device.slot_holds(0, 0) is None


def test_strict_raises():
    bench = Bench(3, strict=True)
    bench.pins(0, 0, 0)
    with pytest.raises(Lpddr4xError):
        bench.cmd(1, "ACT")


# -----------------------------------------------------------------------------
# Device model across a clock change
# -----------------------------------------------------------------------------
def test_debt_runs_in_real_time_across_a_change():
    # A quarter-rate rank owes a refresh every 122 ns whatever clock runs
    bench, start = booted(0)
    device = bench.device
    device.set_temperature(6)
    bench.cmd(start + 10, "MRR", mrf=FIELD["REF_RATE"])
    base = bench.time(start + 10)
    owed = device.refresh_debt(0, base)
    bench.phy.set_set_point(3)
    later = base + 20 * 122
    assert device.refresh_debt(0, later) - owed == 20


def test_temperature_change_mid_switch_applies_from_its_read():
    bench, start = booted(0)
    device = bench.device
    time = bench.time(start + 10)
    device.set_clock_stable(False, time)
    device.set_temperature(6)
    device.set_clock_stable(True, time + 300)

    # Still RATE_1X until the read
    assert device.refresh_debt(0, time + 4880) - device.refresh_debt(0, time) \
        == 10
    phy = bench.phy
    read = time + 5000
    phy.command(0, read, COMMAND_CODES["MRR"], 0, mrf=FIELD["REF_RATE"])
    assert device.ranks[0].rate == 5 and device.ranks[0].derated
    assert device.refresh_debt(0, read + 1220) - device.refresh_debt(0, read) \
        == 10
    assert device.errors == []


def test_debt_limit_checked_before_the_refresh_that_pays_it():
    bench, start = booted(3)
    device = bench.device
    interval = 488
    base = device.ranks[0].debt_time
    limit = 8 * spec.DEVICE["postpone_trefi"]
    late = base + (limit + 1) * interval + 10
    bench.phy.command(0, late, COMMAND_CODES["REFPB"], 0, bank=0)
    assert "refresh debt" in {rule for _, rule, _ in device.violations}


def test_debt_at_the_limit_passes():
    bench, start = booted(3)
    device = bench.device
    base = device.ranks[0].debt_time
    limit = 8 * spec.DEVICE["postpone_trefi"]
    bench.phy.command(0, base + limit * 488 + 10, COMMAND_CODES["REFPB"], 0,
                      bank=0)
    assert device.errors == []


# -----------------------------------------------------------------------------
# FSP slots
# -----------------------------------------------------------------------------
def test_clock_change_without_slot():
    bench, start = booted(3)
    bench.phy.set_set_point(0)
    bench.cmd(start + 10, "ACT", rank=0)
    assert bench.rules() == {"FSP"}
    assert "ODT_DQ 0x1 expected 0x6" in bench.device.errors[0]


def _switch(bench, start, target, skip=(), override=None):
    cycle = start
    for rank in range(bench.ranks):
        bench.mrw(cycle, "FSP_WR", 1, rank)
        cycle += bench.reg["tMRW"]
        cycle = bench.write_slot(cycle, target, rank, skip, override)
    cycle += bench.reg["tMRD"]
    for rank in range(bench.ranks):
        bench.mrw(cycle, "FSP_OP", 1, rank)
        cycle += bench.reg["tMRW"]
    tfc = ceil(250 / bench.period)
    cycle += tfc
    bench.phy.set_set_point(target)
    return cycle


def test_switch_to_written_slot():
    bench, start = booted(3)
    cycle = _switch(bench, start, 0)
    assert bench.device.errors == []
    for rank in range(2):
        assert bench.device.slot_holds(rank, 1) == 0
    bench.cmd(cycle, "ACT", rank=1, bank=3)
    bench.cmd(cycle + 10, "RD", rank=1, bank=3)
    assert bench.device.errors == []


def test_switch_with_missing_field():
    bench, start = booted(3)
    cycle = _switch(bench, start, 0, skip=("NWR",))
    bench.cmd(cycle, "ACT", rank=0)
    assert bench.rules() == {"FSP"}
    assert "NWR not written" in bench.device.errors[0]


def test_odt_mismatch():
    bench, start = booted(3)
    wrong = spec.mr_values(0)["ODT_DQ"][1]
    cycle = _switch(bench, start, 0, override={"ODT_DQ": wrong})
    bench.cmd(cycle, "PREA", rank=0)
    assert bench.rules() == {"FSP"}
    assert "ODT_DQ" in bench.device.errors[0]


def test_vref_ca_of_other_rank():
    bench, start = booted(3)
    wrong = spec.mr_values(0)["VREF_CA"][1]
    cycle = _switch(bench, start, 0, override={"VREF_CA": wrong})
    bench.cmd(cycle, "REFPB", rank=0, bank=0)
    assert bench.rules() == {"FSP"}
    assert "VREF_CA" in bench.device.errors[0]


def test_every_command_needs_the_slot_of_the_clock():
    bench, start = booted(3)
    bench.phy.set_set_point(0)
    cycle = start + 10
    for name in ("MRR", "ZQSTART", "PREA", "REFPB", "ACT"):
        bench.cmd(cycle, name, mrf=FIELD["REF_RATE"])
        cycle += 40
    bench.mrw(cycle, "FSP_WR", 1)
    assert bench.rules() == {"FSP"}
    assert bench.device.error_count == 6
    assert all("at SP0 while FSP_OP slot 0" in e for e in bench.device.errors)


def test_slot_never_written():
    bench, start = booted(3)
    cycle = start + 10
    bench.mrw(cycle, "FSP_OP", 1)
    cycle += bench.reg["tMRD"] + ceil(250 / bench.period)
    bench.cmd(cycle, "PREA", rank=0)
    assert bench.rules() == {"FSP"}
    assert "LATENCY not written" in bench.device.errors[0]


def test_mrw_only_at_recovery_clock():
    bench, start = booted(0)
    assert bench.device.recovery_sp == spec.RECOVERY_SP == 3
    bench.phy.set_set_point(3)
    period = spec.SET_POINTS[3]["period_ns"]
    time = bench.time(start) + 100
    reg = spec.timing_registers(3)

    # MRW of any field crosses at the recovery clock
    phy = bench.phy
    for field in ("FSP_OP", "FSP_WR", "VREF_CA"):
        phy.command(0, time, COMMAND_CODES["MRW"], 0, mrf=FIELD[field], mrv=0)
        time += reg["tMRW"] * period
    assert bench.device.errors == []
    assert bench.device.counts["recovery MRW"] == 3

    # Nothing else does, and MRW does not at another clock
    time += 400
    phy.command(0, time, COMMAND_CODES["MRR"], 0, mrf=FIELD["REF_RATE"])
    assert bench.rules() == {"FSP"}
    bench.device.recovery_sp = 2
    time += 400
    phy.command(0, time, COMMAND_CODES["MRW"], 0, mrf=FIELD["FSP_OP"], mrv=0)
    assert bench.device.error_count == 2


def test_recovery_set_point_is_settable():
    bench, start = booted(0)
    bench.device.recovery_sp = 2
    bench.phy.set_set_point(2)
    bench.mrw(start + 10, "FSP_WR", 1)
    assert bench.device.errors == []
    bench.phy.set_set_point(3)
    bench.mrw(start + 200, "FSP_WR", 0)
    assert bench.rules() == {"FSP"}


def test_command_while_the_clock_changes():
    bench, start = booted(3)
    bench.device.set_clock_stable(False, bench.time(start))
    bench.mrw(start + 10, "FSP_WR", 1)
    bench.cmd(start + 20, "PREA")
    assert bench.rules() == {"clock change"}
    assert bench.device.error_count == 2
    bench.device.set_clock_stable(True, bench.time(start + 30))
    bench.cmd(start + 40, "PREA")
    assert bench.device.error_count == 2


def test_partly_written_slot():
    bench, start = booted(3)
    cycle = _switch(bench, start, 0, skip=("VREF_DQ",))
    bench.cmd(cycle, "MRR", rank=1, mrf=FIELD["REF_RATE"])
    assert bench.rules() == {"FSP"}
    assert "VREF_DQ not written" in bench.device.errors[0]


def test_switch_and_abort_write_back():
    bench, start = booted(0)
    tfc = ceil(250 / spec.SET_POINTS[3]["period_ns"]) + 1

    # FSP-OP to a slot holding SP1, then back at the recovery clock
    cycle = start
    for rank in range(2):
        bench.mrw(cycle, "FSP_WR", 1, rank)
        cycle += bench.reg["tMRW"]
        cycle = bench.write_slot(cycle, 1, rank)
    for rank in range(2):
        bench.mrw(cycle, "FSP_OP", 1, rank)
        cycle += bench.reg["tMRW"]
    assert bench.device.errors == []

    # The clock is counted in recovery cycles from here
    time = bench.time(cycle) + 100
    bench.phy.set_set_point(3)
    reg = spec.timing_registers(3)
    for rank in range(2):
        bench.phy.command(0, time, COMMAND_CODES["MRW"], rank,
                          mrf=FIELD["FSP_OP"], mrv=0)
        time += reg["tMRW"] * 20
    assert bench.device.errors == []
    time += tfc * 20
    bench.phy.set_set_point(0)
    bench.phy.command(0, time, COMMAND_CODES["ACT"], 1, bank=2)
    assert bench.device.errors == []


def test_command_inside_tfc():
    bench, start = booted(3)
    cycle = start
    bench.mrw(cycle, "FSP_WR", 1)
    cycle = bench.write_slot(cycle + 3, 3, 0) + bench.reg["tMRD"]
    bench.mrw(cycle, "FSP_OP", 1)
    bench.cmd(cycle + bench.reg["tMRD"], "ACT", rank=0)
    assert bench.rules() == {"tFC"}


def test_mrw_merges_into_shadow():
    bench, start = booted(3)
    values = spec.mr_values(3)
    assert bench.device.ranks[1].slots[0][11] == (values["ODT_DQ"][1]
                                                  | values["ODT_CA"][1] << 4)
    for field in spec.MR_FIELDS:
        bench.cmd(start, "MRR", rank=1, mrf=FIELD[field])
        start += bench.reg["tCCD"]
        assert bench.phy.mrrs[-1][1] == values[field][1]


# -----------------------------------------------------------------------------
# Write data window
# -----------------------------------------------------------------------------
def _write_setup():
    bench, start = booted(0)
    bench.phy.set_wl(5)
    s = start + 10
    bench.cmd(s, "ACT", bank=0)
    bench.cmd(s + 20, "WR", bank=0, col=1)
    return bench, s + 20


def _drive(bench, valid_cycles, first, last):
    for cycle in range(first, last):
        bench.phy.write_beat(cycle, 1 if cycle in valid_cycles else 0,
                             cycle if cycle in valid_cycles else None)


def test_write_window_exact():
    bench, wr = _write_setup()
    _drive(bench, set(range(wr + 5, wr + 9)), wr + 1, wr + 20)
    assert bench.phy.own_errors == [] and bench.device.errors == []
    assert bench.phy.wr_beats == 4
    expected = b"".join(c.to_bytes(16, "little") for c in range(wr + 5, wr + 9))
    assert bench.device.memory[(0, 0, 0, 1)] == expected


def test_write_window_early():
    bench, wr = _write_setup()
    _drive(bench, set(range(wr + 4, wr + 8)), wr + 1, wr + 20)
    text = " ".join(bench.phy.own_errors)
    assert "outside a write window" in text and "missing" in text


def test_write_window_late():
    bench, wr = _write_setup()
    _drive(bench, set(range(wr + 6, wr + 10)), wr + 1, wr + 20)
    text = " ".join(bench.phy.own_errors)
    assert "missing" in text and "outside a write window" in text


def test_write_beat_without_write():
    bench, start = booted(0)
    bench.phy.write_beat(start + 3, 1, 0)
    assert "outside a write window" in bench.phy.own_errors[0]


def test_write_gap_inside_window():
    bench, wr = _write_setup()
    _drive(bench, {wr + 5, wr + 6, wr + 8}, wr + 1, wr + 20)
    assert any("write beat 2 missing" in e for e in bench.phy.own_errors)


def test_back_to_back_writes():
    bench, start = booted(0)
    s = start + 10
    bench.cmd(s, "ACT", bank=0)
    for index in range(3):
        bench.cmd(s + 20 + 4 * index, "WR", bank=0, col=index)
    wl = bench.phy.wl
    _drive(bench, set(range(s + 20 + wl, s + 32 + wl)), s + 1, s + 60)
    assert bench.phy.own_errors == [] and bench.device.errors == []
    assert bench.phy.wr_beats == 12 and len(bench.device.memory) == 3


# -----------------------------------------------------------------------------
# CA packing and decode
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name", ["ACT", "RD", "WR", "PRE", "PREA", "REFPB",
                                  "REFAB", "MRR", "ZQSTART", "ZQLATCH"])
def test_ca_round_trip(name):
    rng = random.Random(name)
    for _ in range(200):
        rank = rng.randrange(2)
        bank = rng.randrange(8)
        row = rng.randrange(1 << 16)
        col = rng.randrange(32)
        mrf = rng.randrange(9)
        frames = pack_command(name, rank, bank, row, col, mrf, 0, ModeShadow())
        for cs, ca in frames:
            assert cs in (0, 1 << rank) and 0 <= ca < 64
        decoded = decode_frames(frames)
        assert decoded.name == name and decoded.rank == rank
        if name in ("ACT", "RD", "WR", "PRE", "REFPB"):
            assert decoded.bank == bank
        if name == "ACT":
            assert decoded.row == row and len(frames) == 4
        if name in ("RD", "WR"):
            assert decoded.col == col and decoded.column == col << 5
            assert decoded.bl == 1 and decoded.ap == 0
        if name == "MRR":
            assert decoded.ma == {0: 2, 1: 1, 2: 11, 3: 11, 4: 14, 5: 12,
                                  6: 13, 7: 13, 8: 4}[mrf]


def test_ca_known_frames():
    # ACT-1/ACT-2 of row 0xA5C3, bank 6, rank 1, bit by bit from the truth table
    frames = pack_command("ACT", 1, 6, 0xA5C3, 0, 0, 0, None)
    row = 0xA5C3
    bits = [(row >> i) & 1 for i in range(16)]
    high1 = 1 | bits[12] << 2 | bits[13] << 3 | bits[14] << 4 | bits[15] << 5
    low1 = 6 | bits[11] << 3 | bits[10] << 4
    high2 = 3 | bits[6] << 2 | bits[7] << 3 | bits[8] << 4 | bits[9] << 5
    low2 = sum(bits[i] << i for i in range(6))
    assert frames == [(2, high1), (0, low1), (2, high2), (0, low2)]
    assert pack_command("ZQSTART", 0, shadow=None) == [(1, 0x20), (0, 0x0F)]
    assert pack_command("ZQLATCH", 0, shadow=None) == [(1, 0x20), (0, 0x11)]
    assert pack_command("REFAB", 0, shadow=None) == [(1, 0x28), (0, 0)]


@pytest.mark.parametrize("mrf", range(8))
def test_mrw_round_trip(mrf):
    rng = random.Random(mrf)
    shadow = ModeShadow()
    for _ in range(100):
        field = rng.randrange(8)
        value = rng.randrange(256)
        pack_command("MRW", 0, mrf=field, mrv=value, shadow=shadow)
        value = rng.randrange(256)
        frames = pack_command("MRW", 0, mrf=mrf, mrv=value, shadow=shadow)
        decoded = decode_frames(frames)
        assert decoded.name == "MRW"
        mask = FIELD_MAP[FIELD_NAMES[mrf]][2]
        assert decode_field(mrf, decoded.op) == value & mask
        assert decoded.op == shadow.read(decoded.ma)


def test_cbt_frames_round_trip():
    shadow = ModeShadow()
    pack_command("MRW", 1, mrf=FIELD["FSP_WR"], mrv=1, shadow=shadow)
    enter = decode_frames(pack_command("CBTENTER", 1, shadow=shadow))
    leave = decode_frames(pack_command("CBTEXIT", 1, shadow=shadow))
    assert (enter.name, enter.rank, enter.ma, enter.op) == ("MRW", 1, 13, 0x41)
    assert (leave.name, leave.rank, leave.ma, leave.op) == ("MRW", 1, 13, 0x40)


def test_mrw_keeps_other_field():
    shadow = ModeShadow()
    pack_command("MRW", 0, mrf=FIELD["ODT_CA"], mrv=5, shadow=shadow)
    frames = pack_command("MRW", 0, mrf=FIELD["ODT_DQ"], mrv=3, shadow=shadow)
    decoded = decode_frames(frames)
    assert decoded.ma == 11 and decoded.op == 0x53


def test_mrw_goes_to_fsp_wr_copy():
    shadow = ModeShadow()
    pack_command("MRW", 0, mrf=FIELD["ODT_CA"], mrv=5, shadow=shadow)
    pack_command("MRW", 0, mrf=FIELD["FSP_WR"], mrv=1, shadow=shadow)
    frames = pack_command("MRW", 0, mrf=FIELD["ODT_DQ"], mrv=3, shadow=shadow)
    assert decode_frames(frames).op == 0x03


def test_cbt_enter_exit():
    bench, start = booted(3)
    bench.pins(start, 1, 3)
    bench.cmd(start, "CBTENTER", rank=0)
    bench.pins(start + 5, 1, 2)
    bench.cmd(start + 10, "CBTEXIT", rank=0)
    assert bench.device.counts["CBTENTER"] == 1
    assert bench.device.counts["CBTEXIT"] == 1
    assert bench.device.errors == []
    bench.cmd(start + 11, "CBTENTER", rank=1)
    bench.cmd(start + 20, "ACT", rank=1)
    assert "CBT" in bench.rules()


def test_bad_ca_is_reported():
    device = Lpddr4xChannel("ch0")
    device.set_pins(0, 0, 0.0)
    device.issue([(1, 0x18), (0, 0)], 10.0)
    device.issue([(1, 0x02), (0, 0)], 20.0)
    assert [rule for _, rule, _ in device.violations] == ["CA decode"] * 2


def test_unknown_command_code():
    bench, start = booted(0)
    bench.phy.command(start, bench.time(start), 15)
    bench.phy.command(start + 1, bench.time(start + 1), 0)
    bench.phy.command(start + 2, bench.time(start + 2), 14, mrf=5)
    assert len(bench.phy.own_errors) == 3


# -----------------------------------------------------------------------------
# Random traffic against an independent cycle-count checker
# -----------------------------------------------------------------------------
# The issuer below keeps its own copy of the command table in register cycles
# and issues only what it finds legal, so the device must stay silent. With one
# register cut by a cycle, the device must name that rule.
READS = ("RD", "MRR")
RULES = [
    ("tRCD",     ("ACT",),          ("RD", "WR"),                     "bank"),
    ("tRPpb",    ("PRE",),          ("ACT", "REFPB", "REFAB"),        "bank"),
    ("tRPab",    ("PREA",),         ("ACT", "REFPB", "REFAB"),        "rank"),
    ("tRAS",     ("ACT",),          ("PRE", "PREA"),                  "bank"),
    ("tRC",      ("ACT",),          ("ACT",),                         "bank"),
    ("tRRD",     ("ACT", "REFPB"),  ("ACT", "REFPB"),                 "other bank"),
    ("tRTP",     ("RD",),           ("PRE", "PREA"),                  "bank"),
    ("tWRPRE",   ("WR",),           ("PRE", "PREA"),                  "bank"),
    ("tCCD",     READS,             READS,                            "rank"),
    ("tCCD",     ("WR",),           ("WR",),                          "rank"),
    ("tRTRS",    READS,             READS,                            "other rank"),
    ("tRTRS",    ("WR",),           ("WR",),                          "other rank"),
    ("tRTW",     READS,             ("WR",),                          "any"),
    ("tWTR",     ("WR",),           READS,                            "rank"),
    ("tWTRR",    ("WR",),           READS,                            "other rank"),
    ("tRFCpb",   ("REFPB",),        ("ACT", "REFPB", "REFAB"),        "bank"),
    ("tPBR2PBR", ("REFPB",),        ("REFPB",),                       "other bank"),
    ("tRFCab",   ("REFAB",),        None,                             "rank"),
    ("tMRR",     ("MRR",),          None,                             "rank"),
]
RANK_WIDE = ("PREA", "REFAB", "MRR")


class Issuer:
    def __init__(self, sp, seed, shorten=None):
        self.bench, self.cycle = booted(sp)
        self.reg = dict(self.bench.reg)
        if shorten:
            self.reg[shorten] -= 1
        self.random = random.Random(seed)
        self.last = {}
        self.acts = [[], []]
        self.open = [[None] * 8 for _ in range(2)]
        self.round = [0, 0]
        self.owed = [0, 0]
        self.next_tick = [self.cycle + self.reg["TREFI"]] * 2
        self.memory = {}
        self.expected = deque()
        self.windows = deque()
        self.issued = Counter()
        self.matched = 0
        self.mode = "mixed"
        self.active = (0, 1)
        self.refresh_at = [1, 1]
        self.refreshing = [False, False]
        self.check_data = shorten is None

    def _latest(self, scope, first, name, rank, bank):
        latest = None
        wide = first in RANK_WIDE or name in RANK_WIDE
        if scope == "any":
            keys = [(first, r) for r in range(2)]
        elif scope == "other rank":
            keys = [(first, 1 - rank)]
        elif scope == "rank" or (scope == "bank" and wide):
            keys = [(first, rank)]
        elif scope == "bank":
            keys = [(first, rank, bank)]
        elif wide:
            keys = []
        else:
            keys = [(first, rank, other) for other in range(8) if other != bank]
        for key in keys:
            value = self.last.get(key)
            if value is not None and (latest is None or value > latest):
                latest = value
        return latest

    def legal(self, name, rank, bank):
        for rule, first, second, scope in RULES:
            if second is not None and name not in second:
                continue
            for kind in first:
                latest = self._latest(scope, kind, name, rank, bank)
                if latest is not None and self.cycle - latest < self.reg[rule]:
                    return False
        if name == "ACT":
            acts = self.acts[rank]
            return len(acts) < 4 or self.cycle - acts[-4] >= self.reg["tFAW"]
        return True

    def issue(self, name, rank, bank=0, row=0, col=0):
        self.bench.cmd(self.cycle, name, rank, bank, row, col,
                       mrf=FIELD["REF_RATE"])
        self.last[(name, rank)] = self.cycle
        self.last[(name, rank, bank)] = self.cycle
        if name == "ACT":
            self.acts[rank].append(self.cycle)
        self.issued[name] += 1
        if name == "ACT":
            self.open[rank][bank] = row
        elif name == "PRE":
            self.open[rank][bank] = None
        elif name in ("PREA", "REFAB"):
            self.open[rank] = [None] * 8
        if name == "REFPB":
            self.round[rank] = (self.round[rank] + 1) % 8
            self.owed[rank] -= 1
        elif name == "REFAB":
            self.round[rank] = 0
            self.owed[rank] -= 8
        key = (rank, bank, self.open[rank][bank], col)
        if name == "WR":
            line = bytes(self.random.randrange(256) for _ in range(64))
            self.memory[key] = line
            start = self.cycle + self.bench.phy.wl
            for beat in range(4):
                data = int.from_bytes(line[16 * beat:16 * beat + 16], "little")
                self.windows.append((start + beat, data))
        elif name == "RD":
            line = self.memory.get(key, bytes(64))
            for beat in range(4):
                self.expected.append(
                    int.from_bytes(line[16 * beat:16 * beat + 16], "little"))

    def candidates(self):
        options = []
        for rank in range(2):
            target = self.round[rank]
            if self.owed[rank] >= self.refresh_at[rank]:
                self.refreshing[rank] = True
            if self.owed[rank] <= 0:
                self.refreshing[rank] = False
                self.refresh_at[rank] = self.random.randint(1, 6)
            if self.refreshing[rank]:
                if self.open[rank][target] is not None:
                    options.append((0, "PRE", rank, target))
                else:
                    options.append((0, "REFPB", rank, target))
            if (self.round[rank] == 0 and self.owed[rank] >= 2
                    and all(b is None for b in self.open[rank])):
                options.append((3, "REFAB", rank, 0))
            for bank in range(8):
                if self.refreshing[rank] and bank == target:
                    continue
                if self.open[rank][bank] is None:
                    if self.mode != "quiet" and rank in self.active:
                        options.append((1, "ACT", rank, bank))
                    continue
                options.append((2, "PRE", rank, bank))
                if rank not in self.active:
                    continue
                if self.mode in ("read", "mixed"):
                    options.append((1, "RD", rank, bank))
                if self.mode in ("write", "mixed"):
                    options.append((1, "WR", rank, bank))
            options += [(2, "PREA", rank, 0), (3, "MRR", rank, 0)]
        return options

    def step(self):
        for rank in range(2):
            if self.cycle >= self.next_tick[rank]:
                self.next_tick[rank] += self.reg["TREFI"]
                self.owed[rank] += 1
        if self.cycle % 64 == 0:
            self.mode = self.random.choice(("read", "write", "mixed", "quiet"))
            self.active = self.random.choice(((0,), (1,), (0, 1)))
        options = self.candidates()
        self.random.shuffle(options)
        weights = {0: 1.0, 1: 0.9, 2: 0.15, 3: 0.05}
        for priority, name, rank, bank in sorted(options, key=lambda o: o[0]):
            if self.random.random() > weights[priority]:
                continue
            if self.legal(name, rank, bank):
                row = self.random.randrange(4) if name == "ACT" else 0
                self.issue(name, rank, bank, row, self.random.randrange(4))
                break

        phy = self.bench.phy
        data = None
        while self.windows and self.windows[0][0] < self.cycle:
            self.windows.popleft()
        if self.windows and self.windows[0][0] == self.cycle:
            data = self.windows.popleft()[1]
        if data is not None or phy.writes:
            phy.write_beat(self.cycle, 1 if data is not None else 0, data)
        beat = phy.read_beat(self.cycle) if phy.reads else None
        if beat is not None:
            want = self.expected.popleft()
            if self.check_data:
                assert beat == want
            self.matched += 1
        self.cycle += 1

    def run(self, cycles):
        for _ in range(cycles):
            self.step()
        self.bench.device.advance(self.bench.time(self.cycle))
        return self.bench


@pytest.mark.parametrize("sp", range(4))
@pytest.mark.parametrize("seed", [1, 2])
def test_random_legal_traffic(sp, seed):
    issuer = Issuer(sp, seed)
    bench = issuer.run(4000)
    assert bench.device.errors == [] and bench.phy.own_errors == []
    for name in ("ACT", "RD", "WR", "PRE", "PREA", "REFPB", "MRR"):
        assert issuer.issued[name] >= 5, issuer.issued
    assert issuer.matched == 4 * issuer.issued["RD"] - len(issuer.expected)
    assert issuer.matched > 100


# tRC is left out because tRAS and tRPpb always reach it first. tFAW is left
# out because at SP0 it equals four tRRD and at the other set points the four
# ACTs cannot fit inside it, so legal traffic never meets it exactly.
SHORTENED = sorted({(rule, sp) for rule, *_ in RULES for sp in range(4)
                    if spec.timing_registers(sp)[rule] >= 2 and rule != "tRC"})


@pytest.mark.parametrize("rule, sp", SHORTENED,
                         ids=[f"{rule}-SP{sp}" for rule, sp in SHORTENED])
def test_random_traffic_with_short_register(rule, sp):
    bench = Issuer(sp, 7, shorten=rule).run(6000)
    assert rule in bench.rules()


def test_set_point_change_reloads_latencies():
    device = Lpddr4xChannel("ch0")
    phy = PhyCore(0, device, 3)
    phy.set_wl(5)
    assert device.wl == 5 and device.minimum["tWRPRE"] == 9 * 20.0 + 30.0
    phy.set_set_point(0)
    point = spec.SET_POINTS[0]
    assert (phy.wl, device.wl) == (point["WL"], point["WL"])
    assert phy.rd_latency == point["rd_latency"] and device.rl == point["RL"]


# -----------------------------------------------------------------------------
# DQ training support: MPC, leveling, lane eyes, oscillator
# -----------------------------------------------------------------------------
from pdm_tb import dqeye                                          # noqa: E402
from pdm_tb.dqeye import LaneEye, LevelEdge                       # noqa: E402
from pdm_tb.phy import MPC_CODES, MPC_NAMES, WL_LATENCY           # noqa: E402

DQ_FIELD = {name: code for code, name in enumerate(FIELD_NAMES)}


def dq_booted(sp=0, dq=True):
    bench, start = booted(sp)
    bench.device.enable_dq(dq)
    return bench, start


def mpc(bench, cycle, name, rank=0, seed=0):
    bench.cmd(cycle, "MPC", rank, mrf=MPC_CODES[name], mrv=seed)


def dq_mrw(bench, cycle, field, value, rank=0):
    bench.cmd(cycle, "MRW", rank, mrf=DQ_FIELD[field], mrv=value)


def drive(bench, cycle, beats):
    for index, beat in enumerate(beats):
        bench.phy.write_beat(cycle + index, 1, beat)


def collect(bench, first, last):
    beats = []
    for cycle in range(first, last):
        beat = bench.phy.read_beat(cycle) if bench.phy.reads else None
        if beat is not None:
            beats.append(beat)
    return beats


def lanes_word(values, width):
    word = 0
    for field, value in enumerate(values):
        word |= value << (width * field)
    return word


def set_lanes(bench, wl=(0,) * 4, wr=(0,) * 4, rd=(0,) * 4, vref=(0,) * 4):
    bench.phy.set_lanes(lanes_word(wl, 6), lanes_word(wr, 6), lanes_word(rd, 6),
                        lanes_word(vref, 7))


def test_mpc_frames_round_trip():
    operands = {"RDDQ_CAL": 0x43, "WR_FIFO": 0x47, "RD_FIFO": 0x41,
                "OSC_START": 0x4B, "OSC_STOP": 0x4D}
    assert MPC_NAMES == ("RDDQ_CAL", "WR_FIFO", "RD_FIFO", "OSC_START", "OSC_STOP")
    for name, operand in operands.items():
        for rank in (0, 1):
            frames = pack_command(name, rank)
            decoded = decode_frames(frames)
            assert (decoded.name, decoded.rank, decoded.op) == (name, rank, operand)
            assert len(frames) == (2 if name.startswith("OSC") else 4)


def test_new_fields_round_trip():
    shadow = ModeShadow()
    for field, ma, value in (("WR_LEV", 2, 1), ("RD_PAT_A", 32, 0xA5),
                             ("RD_PAT_B", 15, 0x3C)):
        decoded = decode_frames(pack_command("MRW", 0, mrf=DQ_FIELD[field], mrv=value,
                                             shadow=shadow))
        assert decoded.ma == ma and decode_field(DQ_FIELD[field], decoded.op) == value
    decoded = decode_frames(pack_command("MRW", 0, mrf=DQ_FIELD["LATENCY"], mrv=0x12,
                                         shadow=shadow))
    assert decoded.op == 0x92


def test_read_calibration_pattern_returns_like_rd():
    bench, start = dq_booted()
    s = start + 10
    dq_mrw(bench, s, "RD_PAT_A", 0x3C)
    dq_mrw(bench, s + bench.reg["tMRW"], "RD_PAT_B", 0x81)
    cycle = s + bench.reg["tMRW"] + bench.reg["tMRD"]
    mpc(bench, cycle, "RDDQ_CAL")
    beats = collect(bench, cycle, cycle + bench.phy.rd_latency + 4)
    assert beats == dqeye.rddq_cal_line(0x3C, 0x81)
    assert bench.device.errors == [] and bench.phy.own_errors == []


def test_write_fifo_round_trip_and_pattern_check():
    bench, start = dq_booted()
    s = start + 10
    mpc(bench, s, "WR_FIFO", seed=0x5B)
    drive(bench, s + bench.phy.wl, dqeye.fifo_line(0x5B))
    mpc(bench, s + 40, "RD_FIFO")
    assert collect(bench, s + 40, s + 100) == dqeye.fifo_line(0x5B)
    assert bench.device.errors == [] and bench.phy.own_errors == []

    mpc(bench, s + 100, "WR_FIFO", seed=0x11)
    drive(bench, s + 100 + bench.phy.wl, dqeye.fifo_line(0x12))
    assert any("WR_FIFO data" in error for error in bench.phy.own_errors)


def test_mpc_needs_closed_banks_and_data_spacing():
    bench, start = dq_booted()
    s = start + 10
    bench.cmd(s, "ACT", bank=3)
    mpc(bench, s + 30, "RDDQ_CAL")
    assert "MPC" in bench.rules()

    bench, start = dq_booted()
    s = start + 10
    mpc(bench, s, "RDDQ_CAL")
    mpc(bench, s + bench.reg["tCCD"] - 1, "RD_FIFO")
    assert "tCCD" in bench.rules()

    bench, start = dq_booted()
    s = start + 10
    mpc(bench, s, "RDDQ_CAL")
    mpc(bench, s + bench.reg["tRTW"] - 1, "WR_FIFO")
    assert "tRTW" in bench.rules()

    bench, start = dq_booted()
    s = start + 10
    mpc(bench, s, "WR_FIFO")
    mpc(bench, s + bench.reg["tWTR"] - 1, "RDDQ_CAL")
    assert "tWTR" in bench.rules()

    bench, start = dq_booted()
    s = start + 10
    mpc(bench, s, "RDDQ_CAL")
    mpc(bench, s + bench.reg["tRTW"], "WR_FIFO")
    mpc(bench, s + bench.reg["tRTW"] + bench.reg["tWTR"], "RD_FIFO")
    assert bench.device.errors == []


def test_leveling_rules():
    bench, start = dq_booted()
    s = start + 10
    bench.cmd(s, "ACT", bank=1)
    dq_mrw(bench, s + 30, "WR_LEV", 1)
    assert "WR_LEV" in bench.rules()

    bench, start = dq_booted()
    s = start + 10
    dq_mrw(bench, s, "WR_LEV", 1)
    step = bench.reg["tMRD"]
    for offset, name in enumerate(("REFAB", "MRR", "ZQSTART")):
        bench.cmd(s + step * (offset + 1), name, mrf=FIELD["REF_RATE"])
    mpc(bench, s + 4 * step, "RDDQ_CAL")
    assert bench.device.rule_counts["WR_LEV"] == 4
    bench.cmd(s + 5 * step, "REFAB", rank=1)
    dq_mrw(bench, s + 6 * step, "WR_LEV", 0)
    assert bench.device.rule_counts["WR_LEV"] == 4
    bench.cmd(s + 8 * step, "REFAB")
    assert bench.device.rule_counts["WR_LEV"] == 4
    assert not bench.device.ranks[0].leveling


def test_leveling_pulses_sample_each_lane_delay():
    bench, start = dq_booted()
    device = bench.device
    device.set_dq_eyes(0, 1, level=(LevelEdge(20), LevelEdge(40)))
    s = start + 10
    dq_mrw(bench, s, "WR_LEV", 1, rank=1)
    returned = []
    for index, (tap0, tap1) in enumerate(((10, 50), (25, 30), (19, 39), (20, 40))):
        set_lanes(bench, wl=(0, 0, tap0, tap1))
        bench.phy.wl_pulse(s + 20 + index)
    for cycle in range(s + 20, s + 40):
        level = bench.phy.wl_sample(cycle) if bench.phy.wl_returns else None
        if level is not None:
            returned.append((cycle, level))
    assert [cycle for cycle, _ in returned] == [s + 20 + WL_LATENCY + i for i in range(4)]
    assert [level for _, level in returned][:2] == [0b10, 0b01]
    assert returned[3][1] == 0b11
    assert bench.phy.own_errors == []

    bench, start = dq_booted()
    bench.phy.wl_pulse(start + 10)
    assert bench.phy.own_errors


def test_lane_eyes_corrupt_reads_per_lane():
    for dq in (False, True):
        bench, start = dq_booted(dq=dq)
        device = bench.device
        device.set_dq_eyes(0, 0, read=(LaneEye(20, 60, 10, 20), LaneEye(40, 60, 10, 20)))
        s = start + 10
        line = bytes(range(64))
        device.memory[(0, 2, 5, 3)] = line
        want = [int.from_bytes(line[16 * b:16 * b + 16], "little") for b in range(4)]
        bench.cmd(s, "ACT", bank=2, row=5)
        set_lanes(bench, rd=(20, 40, 0, 0), vref=(60, 60, 0, 0))
        bench.cmd(s + 20, "RD", bank=2, col=3)
        set_lanes(bench, rd=(20, 52, 0, 0), vref=(60, 60, 0, 0))
        bench.cmd(s + 40, "RD", bank=2, col=3)
        set_lanes(bench, rd=(20, 40, 0, 0), vref=(60, 81, 0, 0))
        bench.cmd(s + 60, "RD", bank=2, col=3)
        beats = collect(bench, s + 20, s + 120)
        assert beats[:4] == want
        expect = [1] if dq else []
        assert dqeye.failing_lanes(want, beats[4:8]) == expect
        assert dqeye.failing_lanes(want, beats[8:12]) == expect
        assert device.errors == []


def test_write_eye_reports_wr_and_corrupts_fifo():
    bench, start = dq_booted()
    device = bench.device
    vref = device.vref_dq(0)
    device.set_dq_eyes(0, 0, write=(LaneEye(30, vref, 8, 20), LaneEye(30, vref, 8, 20)))
    s = start + 10
    line = [0x1111 * (b + 1) for b in range(4)]
    bench.cmd(s, "ACT", bank=0, row=1)
    set_lanes(bench, wr=(30, 38, 0, 0))
    bench.cmd(s + 20, "WR", bank=0, col=1)
    drive(bench, s + 20 + bench.phy.wl, line)
    assert device.errors == []
    set_lanes(bench, wr=(21, 30, 0, 0))
    bench.cmd(s + 40, "WR", bank=0, col=2)
    drive(bench, s + 40 + bench.phy.wl, line)
    assert device.rule_counts["DQ write eye"] == 1
    stored = device.memory[(0, 0, 1, 2)]
    stored = [int.from_bytes(stored[16 * b:16 * b + 16], "little") for b in range(4)]
    assert dqeye.failing_lanes(line, stored) == [0]

    bench.cmd(s + 80, "PRE", bank=0)
    mpc(bench, s + 120, "WR_FIFO", seed=9)
    drive(bench, s + 120 + bench.phy.wl, dqeye.fifo_line(9))
    assert device.rule_counts["DQ write eye"] == 1
    mpc(bench, s + 160, "RD_FIFO")
    back = collect(bench, s + 160, s + 220)
    assert dqeye.failing_lanes(dqeye.fifo_line(9), back) == [0]


def test_write_delay_held_from_wr_to_last_beat():
    bench, start = dq_booted()
    s = start + 10
    line = [0x2222 * (b + 1) for b in range(4)]
    bench.cmd(s, "ACT", bank=0, row=1)
    set_lanes(bench, wr=(30, 30, 0, 0))
    bench.cmd(s + 20, "WR", bank=0, col=1)
    drive(bench, s + 20 + bench.phy.wl, line)
    set_lanes(bench, wr=(31, 31, 0, 0))
    bench.phy.write_beat(s + 24 + bench.phy.wl, 0, None)
    assert bench.phy.own_errors == []

    # A change after the WR and before its last beat
    bench.cmd(s + 40, "WR", bank=0, col=2)
    first = s + 40 + bench.phy.wl
    drive(bench, first, line[:2])
    set_lanes(bench, wr=(32, 31, 0, 0))
    drive(bench, first + 2, line[2:])
    assert len(bench.phy.own_errors) == 1
    assert "write DQ delay of rank 0 changed" in bench.phy.own_errors[0]

    # The rank of the burst, not the other rank, is judged
    bench.cmd(s + 60, "WR", bank=0, col=3)
    set_lanes(bench, wr=(32, 31, 5, 5))
    drive(bench, s + 60 + bench.phy.wl, line)
    assert len(bench.phy.own_errors) == 1


def test_write_eye_follows_vref_dq_and_drift():
    bench, start = dq_booted()
    device = bench.device
    shape = LaneEye(30, 50, 8, 20)
    device.set_dq_eyes(0, 0, write=(shape, shape))
    set_lanes(bench, wr=(30, 30, 0, 0))
    s = start + 10
    assert device.write_fails("WR_FIFO", 0, [30, 30], 0.0) != []
    dq_mrw(bench, s, "VREF_DQ", 50)
    assert device.vref_dq(0) == 50 and device.write_fails("WR_FIFO", 0, [30, 30], 0.0) == []
    assert device.errors == []

    device.set_drift(0, dqeye.RAMP_FASTEST, cycle=0)
    device.cycle = 2_000_000
    assert device.write_eyes(0)[0].centre_delay == 38
    assert device.write_fails("WR_FIFO", 0, [30, 30], 0.0) == []
    device.cycle = 2_250_000
    assert device.write_fails("WR_FIFO", 0, [30, 30], 0.0) == [0, 1]
    assert device.write_fails("WR_FIFO", 0, [39, 39], 0.0) == []


def test_vref_dq_sweep_keeps_slot_rule_quiet():
    bench, start = dq_booted()
    s = start + 10
    dq_mrw(bench, s, "VREF_DQ", 7)
    bench.cmd(s + 20, "ACT", bank=0)
    assert bench.device.errors == []
    bench, start = dq_booted(dq=False)
    s = start + 10
    dq_mrw(bench, s, "VREF_DQ", 7)
    bench.cmd(s + 20, "ACT", bank=0)
    assert "FSP" in bench.rules()


def test_oscillator_count_and_rules():
    bench, start = dq_booted()
    device = bench.device
    s = start + 10
    mrw = bench.reg["tMRW"]
    mpc(bench, s, "OSC_START")
    bench.cmd(s + mrw, "MRR", mrf=DQ_FIELD["OSC_LO"])
    assert "OSC" in bench.rules()

    bench, start = dq_booted()
    device = bench.device
    device.set_drift(0, -dqeye.RAMP_FASTEST, cycle=0)
    s = start + 10
    mpc(bench, s, "OSC_START")
    mpc(bench, s + 256, "OSC_STOP")
    count = dqeye.osc_count(device.drift[0].delay(s + 256), 256)
    bench.cmd(s + 256 + bench.reg["tMRD"], "MRR", mrf=DQ_FIELD["OSC_LO"])
    bench.cmd(s + 256 + bench.reg["tMRD"] + bench.reg["tCCD"], "MRR", mrf=DQ_FIELD["OSC_HI"])
    values = []
    for cycle in range(s + 256, s + 400):
        value = bench.phy.mrr_response(cycle) if bench.phy.mrrs else None
        if value is not None:
            values.append(value)
    assert values == [count & 0xFF, count >> 8]
    assert device.errors == []

    bench, start = dq_booted()
    s = start + 10
    dq_mrw(bench, s, "RD_PAT_A", 1)
    mpc(bench, s + bench.reg["tMRW"] - 1, "OSC_START")
    mpc(bench, s + 2 * bench.reg["tMRW"] - 1, "OSC_STOP")
    bench.cmd(s + 2 * bench.reg["tMRW"] + bench.reg["tMRD"] - 2, "ACT", bank=0)
    assert bench.device.rule_counts["tMRW"] == 1
    assert bench.device.rule_counts["tMRD"] == 1
    mpc(bench, s + 400, "OSC_STOP")
    assert bench.device.rule_counts["OSC"] == 1


def test_reset_clears_dq_state():
    bench, start = dq_booted()
    s = start + 10
    dq_mrw(bench, s, "WR_LEV", 1)
    bench.phy.wl_pulse(s + 5)
    bench.pins(s + 10, 0, 0)
    assert not bench.device.ranks[0].leveling and not bench.phy.wl_returns


def test_eye_closed_to_training_serves_traffic():
    bench, start = dq_booted()
    device = bench.device
    code = device.vref_dq(0)
    shape = LaneEye(30, code, 8, 20)
    device.set_dq_eyes(0, 0, read=(shape, shape), write=(shape, shape),
                       closed_to_training=True)
    assert device.write_fails("WR", 0, [30, 30], 0.0) == []
    assert device.write_fails("WR_FIFO", 0, [30, 30], 0.0) == [0, 1]
    assert device.read_fails("RD", 0, [30, 30], [code, code]) == []
    assert device.read_fails("RDDQ_CAL", 0, [30, 30], [code, code]) == [0, 1]
    assert device.read_fails("RD_FIFO", 0, [30, 30], [code, code]) == [0, 1]
    assert device.read_fails("RDDQ_CAL", 1, [30, 30], [code, code]) == []
    assert device.errors == []


# -----------------------------------------------------------------------------
# DQ training through the models
# -----------------------------------------------------------------------------
class DqFlow:
    """Drives one rank's DQ training steps through the PHY and device models
    and takes every pass decision from the data that comes back."""

    GAP = 80

    # The flow issues no refresh, so the debt check is left out
    def __init__(self, sp=0, rank=0):
        self.bench, self.cycle = booted(sp, check_refresh=False)
        self.bench.device.enable_dq()
        self.rank = rank
        self.wl = [0, 0, 0, 0]
        self.wr = [0, 0, 0, 0]
        self.rd = [0, 0, 0, 0]
        self.vref = [0, 0, 0, 0]
        self.seed = 0

    def step(self):
        self.cycle += self.GAP
        return self.cycle

    def lanes(self, field, values):
        getattr(self, field)[2 * self.rank:2 * self.rank + 2] = values
        set_lanes(self.bench, self.wl, self.wr, self.rd, self.vref)

    def read_line(self, name):
        start = self.step()
        mpc(self.bench, start, name, self.rank)
        return collect(self.bench, start, start + self.GAP)

    def level(self, samples, run):
        bench = self.bench
        dq_mrw(bench, self.step(), "WR_LEV", 1, self.rank)
        high = [[False] * 64, [False] * 64]
        for tap in range(64):
            self.lanes("wl", [tap, tap])
            start = self.step()
            for index in range(samples):
                bench.phy.wl_pulse(start + index)
            levels = []
            for cycle in range(start, start + samples + WL_LATENCY + 1):
                level = bench.phy.wl_sample(cycle) if bench.phy.wl_returns else None
                if level is not None:
                    levels.append(level)
            for lane in range(2):
                high[lane][tap] = dqeye.reads_high([v >> lane & 1 for v in levels], samples)
        dq_mrw(bench, self.step(), "WR_LEV", 0, self.rank)
        return [dqeye.expected_level(flags, run) for flags in high]

    def read_point(self, delay, vref):
        self.lanes("rd", [delay, delay])
        self.lanes("vref", [vref, vref])
        want = dqeye.rddq_cal_line(0x5A, 0x00)
        return dqeye.failing_lanes(want, self.read_line("RDDQ_CAL"))

    def write_point(self, delay, vref):
        bench = self.bench
        if bench.device.vref_dq(self.rank) != vref:
            dq_mrw(bench, self.step(), "VREF_DQ", vref, self.rank)
        self.lanes("wr", [delay, delay])
        self.seed = (self.seed + 1) & 0xFF
        start = self.step()
        mpc(bench, start, "WR_FIFO", self.rank, seed=self.seed)
        drive(bench, start + bench.phy.wl, dqeye.fifo_line(self.seed))
        return dqeye.failing_lanes(dqeye.fifo_line(self.seed), self.read_line("RD_FIFO"))


class PointCache:
    """Each point is run once and answers for both lanes."""

    def __init__(self, run):
        self.run = run
        self.failing = {}

    def point(self, delay, vref, lane):
        if (delay, vref) not in self.failing:
            self.failing[delay, vref] = self.run(delay, vref)
        return lane not in self.failing[delay, vref]


def lane_oracle(run, lane):
    cache = PointCache(run)
    if lane is None:
        return cache
    return lambda delay, vref: cache.point(delay, vref, lane)


def test_dq_training_through_models_matches_rule():
    rng = random.Random(61)
    read_cfg = dqeye.read_sweep()
    write_cfg = dqeye.write_sweep()
    for trial in range(3):
        rank = trial % 2
        flow = DqFlow(sp=trial, rank=rank)
        device = flow.bench.device
        dq_mrw(flow.bench, flow.step(), "RD_PAT_A", 0x5A, rank)
        dq_mrw(flow.bench, flow.step(), "RD_PAT_B", 0x00, rank)
        read = (dqeye.random_read_eye(rng), dqeye.random_read_eye(rng))
        write = dqeye.random_write_eyes(rng)
        edges = (dqeye.random_edge(rng), dqeye.random_edge(rng))
        device.set_dq_eyes(trial, rank, read, write, edges)

        levels = flow.level(2, 4)
        assert all(level in (edge.edge - 1, edge.edge) for level, edge in zip(levels, edges))

        results = []
        for lane in range(2):
            got = dqeye.expected_read(read_cfg, lane_oracle(flow.read_point, lane))
            want = dqeye.expected_read(read_cfg, read[lane].passes)
            assert (got.delay, got.vref, got.failed) == (want.delay, want.vref, want.failed)
            results.append(got)

        # RD_FIFO returns through the read path, so the read lanes go to
        # their results first
        flow.lanes("rd", [result.delay for result in results])
        flow.lanes("vref", [result.vref for result in results])
        oracle = lane_oracle(flow.write_point, None)
        got = dqeye.expected_write(write_cfg, [lambda d, v, lane=lane: oracle.point(d, v, lane)
                                               for lane in range(2)])
        want = dqeye.expected_write(write_cfg, [lane.passes for lane in write])
        assert (got.vref, got.delays, got.failed) == (want.vref, want.delays, want.failed)
        assert device.errors == [] and flow.bench.phy.own_errors == []

        start = flow.step()
        mpc(flow.bench, start, "OSC_START", rank)
        mpc(flow.bench, start + 256, "OSC_STOP", rank)
        assert device.ranks[rank].osc_count == dqeye.osc_count(32, 256)
