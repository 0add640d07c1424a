# =============================================================================
# test_cbt.py : CA bus training in the device and PHY models
# =============================================================================

import os
import random
import sys
from math import ceil

import pytest

HERE = os.path.dirname(__file__)
for folder in (HERE, os.path.join(HERE, "..")):
    if folder not in sys.path:
        sys.path.insert(0, folder)

from pdm_tb import catref, eye, spec                    # noqa: E402
from pdm_tb.catref import SweepConfig                   # noqa: E402
from pdm_tb.phy import COMMAND_CODES                    # noqa: E402
from test_lpddr4x import FIELD, booted                  # noqa: E402

TFC_NS = float(spec.DEVICE["tFC"][0])


# -----------------------------------------------------------------------------
# Session helpers
# -----------------------------------------------------------------------------
class Session:
    """One CBT session driven in ns on a booted bench, with its own clock."""

    def __init__(self, bench, start):
        self.bench = bench
        self.phy = bench.phy
        self.device = bench.device
        self.sp = bench.sp
        self.time = bench.time(start)
        self.cycle = start
        self.samples = []

    def period(self):
        return spec.SET_POINTS[self.sp]["period_ns"]

    def step(self, cycles=1):
        for _ in range(cycles):
            self.time += self.period()
            self.cycle += 1
            if self.phy.ca_returns:
                value = self.phy.ca_sample(self.cycle)
                if value is not None:
                    self.samples.append((self.cycle, value))

    def command(self, name, rank=0, mrf=0, mrv=0, bank=0, gap=None):
        self.phy.command(self.cycle, self.time, COMMAND_CODES[name], rank,
                         bank=bank, mrf=mrf, mrv=mrv)
        reg = spec.timing_registers(self.sp)
        self.step(reg["tMRW"] if gap is None else gap)

    def mrw(self, field, value, rank=0):
        self.command("MRW", rank, mrf=FIELD[field], mrv=value)

    def write_slot(self, target, slot, ranks=(0, 1), vref=None):
        values = spec.mr_values(target)
        for rank in ranks:
            self.mrw("FSP_WR", slot, rank)
            for field in spec.MR_FIELDS:
                value = values[field][rank]
                if field == "VREF_CA" and vref is not None:
                    value = vref
                self.mrw(field, value, rank)
        self.step(spec.timing_registers(self.sp)["tMRD"])

    def change_clock(self, sp, stable_after_ns=60):
        """Request, unstable window and ready, as the frequency model does."""
        self.device.clock_request(self.time)
        self.device.set_clock_stable(False, self.time)
        self.time += stable_after_ns / 2
        self.phy.set_set_point(sp)
        self.sp = sp
        self.time += stable_after_ns / 2
        self.device.set_clock_stable(True, self.time)

    def wait_tfc(self):
        self.time += TFC_NS
        self.step()

    def pattern(self, rank, value, vref, tap):
        taps = list(self.device.ca_delay)
        taps[rank] = tap
        self.phy.ca_delays(taps)
        self.phy.ca_pattern(self.cycle, self.time, rank, value, vref)
        self.step()

    def delays(self, taps):
        self.phy.ca_delays(list(taps))

    def drain_samples(self, cycles=32):
        self.step(cycles)
        samples = self.samples
        self.samples = []
        return samples


def rules(device):
    return [rule for _, rule, _ in device.violations]


def enter(bench, start, target=0, rank=0, slot=1):
    session = Session(bench, start)
    session.write_slot(target, slot)
    session.command("CBTENTER", rank)
    session.change_clock(target)
    session.wait_tfc()
    return session


def leave(session, old, rank=0, vref=None, taps=(0, 0)):
    session.change_clock(old)
    session.wait_tfc()
    session.delays(taps)
    session.command("CBTEXIT", rank)
    if vref is not None:
        session.mrw("VREF_CA", vref, rank)


# -----------------------------------------------------------------------------
# Raw CA path
# -----------------------------------------------------------------------------
def test_open_bus_echoes_after_latency():
    bench, start = booted(3)
    session = enter(bench, start)
    bench.phy.set_ca_latency(4)
    sent = []
    for index in range(10):
        sent.append((session.cycle, index * 5 & 0x3F))
        session.pattern(0, index * 5 & 0x3F, 0x30, 12)
    samples = session.drain_samples()
    assert [value for _, value in samples] == [value for _, value in sent]
    assert [cycle for cycle, _ in samples] == [cycle + 4 for cycle, _ in sent]
    leave(session, 3)
    assert bench.device.errors == []
    assert bench.device.counts["CA pattern"] == 10


def test_jitter_keeps_order():
    bench, start = booted(3)
    session = enter(bench, start)
    bench.phy.set_ca_latency(2, jitter=5)
    values = [(7 * index + 1) & 0x3F for index in range(40)]
    for value in values:
        session.pattern(0, value, 0x20, 30)
    samples = session.drain_samples()
    assert [value for _, value in samples] == values
    cycles = [cycle for cycle, _ in samples]
    assert all(later > earlier for earlier, later in zip(cycles, cycles[1:]))
    assert bench.device.errors == []


def test_no_answer_outside_cbt():
    bench, start = booted(3)
    session = Session(bench, start)
    session.pattern(0, 0x15, 0x40, 3)
    assert session.drain_samples() == []
    assert rules(bench.device) == ["CBT"]


def test_other_rank_does_not_answer():
    bench, start = booted(3)
    session = enter(bench, start, rank=1)
    session.pattern(0, 0x15, 0x40, 3)
    session.pattern(1, 0x16, 0x40, 3)
    assert [value for _, value in session.drain_samples()] == [0x16]
    assert rules(bench.device) == ["CBT"]


def test_eye_decides_each_pattern():
    bench, start = booted(3)
    shape = eye.Eye(tc=30, vc=60, half_width=10, slope=8, shear=2)
    bench.device.set_eye(0, 0, shape)
    session = enter(bench, start)
    points = [(tap, code) for code in (40, 60, 80) for tap in range(0, 64, 3)]
    for tap, code in points:
        session.pattern(0, 0x2A, code, tap)
    samples = [value for _, value in session.drain_samples(64)]
    assert len(samples) == len(points)
    for (tap, code), value in zip(points, samples):
        assert (value == 0x2A) == shape.inside(tap, code), (tap, code, value)
    assert bench.device.errors == []


def test_eye_is_per_set_point_and_rank():
    bench, start = booted(3)
    bench.device.set_eye(0, 1, eye.ClosedEye())
    bench.device.set_eye(1, 0, eye.ClosedEye())
    session = enter(bench, start)
    session.pattern(0, 0x11, 0x40, 20)
    first = [value for _, value in session.drain_samples()]
    leave(session, 3)
    session.command("CBTENTER", 1)
    session.change_clock(0)
    session.wait_tfc()
    session.pattern(1, 0x11, 0x40, 20)
    second = [value for _, value in session.drain_samples()]
    leave(session, 3, rank=1)
    assert first == [0x11]
    assert len(second) == 1 and second[0] != 0x11
    assert bench.device.counts["CA pattern failed"] == 1
    assert bench.device.errors == []


@pytest.mark.parametrize("seed", range(4))
def test_sweep_through_the_phy_matches_the_reference(seed):
    """A whole training sent point by point through the PHY core, with edge
    noise, gives the reference result for the same eye."""
    rng = random.Random(seed)
    shape = eye.random_eye(rng, noise=True)
    cfg = SweepConfig(patterns=rng.choice((2, 4, 7)))
    bench, start = booted(3)
    bench.device.set_eye(0, 0, shape)
    bench.device.ca_patterns = cfg.patterns
    bench.phy.set_ca_latency(3, jitter=2)
    session = enter(bench, start)

    answers = []

    def oracle(tap, code, pattern, sequence):
        value = (sequence * 13 + 5) & 0x3F
        session.pattern(0, value, code, tap)
        while bench.phy.ca_returns:
            session.step()
        answers.extend(sample for _, sample in session.samples)
        session.samples = []
        return answers[-1] == value

    through_phy = catref.train(cfg, oracle)
    direct = catref.train(cfg, shape.passes)
    assert (through_phy.failed, through_phy.tap, through_phy.vref,
            through_phy.width) == (direct.failed, direct.tap, direct.vref,
                                   direct.width)
    assert through_phy.points == direct.points
    assert bench.device.counts["CA pattern failed"] > 0
    assert bench.device.errors == []


# -----------------------------------------------------------------------------
# Session rules
# -----------------------------------------------------------------------------
def test_legal_session_and_switch_to_trained_slot():
    bench, start = booted(3)
    shape = eye.Eye(tc=24, vc=50, half_width=10, slope=8, shear=0)
    device = bench.device
    for rank in range(2):
        device.set_eye(0, rank, shape)
    session = enter(bench, start)
    session.pattern(0, 0x01, 50, 24)
    leave(session, 3, vref=50)
    session.command("CBTENTER", 1)
    session.change_clock(0)
    session.wait_tfc()
    session.pattern(1, 0x02, 50, 24)
    leave(session, 3, rank=1, vref=50)
    assert device.errors == []

    # Switch with the trained code in both ranks and the trained delays
    for rank in range(2):
        device.expect_vref(0, rank, 50)
    session.write_slot(0, 1, vref=50)
    for rank in range(2):
        session.mrw("FSP_OP", 1, rank)
    session.change_clock(0)
    session.wait_tfc()
    session.delays((24, 24))
    session.command("ACT", 1, bank=2, gap=4)
    assert device.errors == []
    assert device.slot_holds(0, 1) == 0


def test_trained_code_required_once_expected():
    bench, start = booted(3)
    device = bench.device
    device.expect_vref(0, 0, 0x33)
    session = Session(bench, start)
    session.write_slot(0, 1)
    for rank in range(2):
        session.mrw("FSP_OP", 1, rank)
    session.change_clock(0)
    session.wait_tfc()
    session.command("PREA", 1, gap=4)
    assert device.errors == []
    session.command("PREA", 0, gap=4)
    assert rules(device) == ["FSP"]
    assert "VREF_CA 0xc expected 0x33" in device.errors[0]


def test_command_to_other_rank_during_cbt():
    bench, start = booted(3)
    session = Session(bench, start)
    session.command("CBTENTER", 0)
    session.command("PREA", 1, gap=4)
    session.mrw("FSP_WR", 1, 0)
    session.command("CBTENTER", 1)
    session.command("CBTEXIT", 0)
    assert rules(bench.device) == ["CBT", "CBT", "CBT"]


def test_exit_at_the_target_clock():
    bench, start = booted(3)
    session = enter(bench, start)
    session.command("CBTEXIT", 0)
    assert rules(bench.device) == ["CBT", "FSP"]
    assert "CBTEXIT to rank 0 at SP0, entered at SP3" in bench.device.errors[0]


def test_exit_with_the_delay_under_test():
    bench, start = booted(3)
    session = enter(bench, start)
    session.pattern(0, 0x3F, 40, 17)
    session.change_clock(3)
    session.wait_tfc()
    session.command("CBTEXIT", 0)
    assert rules(bench.device) == ["CBT delay"]
    bench.device.violations.clear()
    session.delays((0, 0))
    session.command("CBTENTER", 0)
    session.command("CBTEXIT", 0)
    assert rules(bench.device) == []


def test_pattern_before_tfc_and_inside_the_change():
    bench, start = booted(3)
    session = Session(bench, start)
    session.write_slot(0, 1)
    session.command("CBTENTER", 0)
    session.change_clock(0)
    session.pattern(0, 0x05, 40, 3)
    bench.device.set_clock_stable(False, session.time)
    session.time += TFC_NS
    session.pattern(0, 0x05, 40, 3)
    assert rules(bench.device) == ["tFC", "clock change"]


@pytest.mark.parametrize("skip", spec.MR_FIELDS)
def test_pattern_needs_the_whole_set_in_fsp_wr(skip):
    bench, start = booted(3)
    session = Session(bench, start)
    values = spec.mr_values(0)
    session.mrw("FSP_WR", 1, 0)
    for field in spec.MR_FIELDS:
        if field != skip:
            session.mrw(field, values[field][0], 0)
    session.command("CBTENTER", 0)
    session.change_clock(0)
    session.wait_tfc()
    session.pattern(0, 0x05, 40, 3)
    assert rules(bench.device) == ["CBT slot"]
    assert skip in bench.device.errors[0]


def test_pattern_needs_the_default_vref_ca():
    bench, start = booted(3)
    session = Session(bench, start)
    session.write_slot(0, 1, vref=0x44)
    session.command("CBTENTER", 0)
    session.change_clock(0)
    session.wait_tfc()
    session.pattern(0, 0x05, 40, 3)
    assert rules(bench.device) == ["CBT slot"]


def test_pattern_to_slot_of_other_set_point():
    bench, start = booted(3)
    session = Session(bench, start)
    session.write_slot(1, 1)
    session.command("CBTENTER", 0)
    session.change_clock(0)
    session.wait_tfc()
    session.pattern(0, 0x05, 40, 3)
    assert rules(bench.device) == ["CBT slot"]


def test_reset_leaves_cbt():
    bench, start = booted(3)
    session = enter(bench, start)
    session.pattern(0, 0x05, 40, 3)
    session.change_clock(3)
    bench.phy.pins(0, 0, session.time)
    assert bench.phy.ca_returns == type(bench.phy.ca_returns)()
    assert not any(rank.cbt for rank in bench.device.ranks)
    session.time += 1000
    bench.phy.pins(1, 0, session.time)
    assert bench.device.errors == []


# -----------------------------------------------------------------------------
# Commands through the eye (DR-14)
# -----------------------------------------------------------------------------
def test_command_outside_the_eye():
    bench, start = booted(3)
    device = bench.device
    shape = eye.Eye(tc=30, vc=spec.mr_values(0)["VREF_CA"][0], half_width=8,
                    slope=8, shear=0)
    device.set_eye(0, 0, shape)
    session = Session(bench, start)
    session.write_slot(0, 1)
    for rank in range(2):
        session.mrw("FSP_OP", 1, rank)
    session.change_clock(0)
    session.wait_tfc()
    session.delays((30, 5))
    session.command("PREA", 0, gap=4)
    session.command("PREA", 1, gap=4)
    assert device.errors == []
    session.delays((39, 5))
    session.command("PREA", 0, gap=4)
    assert rules(device) == ["CA eye"]
    assert "tap 39" in device.errors[0]


def test_closed_eye_fails_every_command():
    bench, start = booted(3)
    device = bench.device
    for rank in range(2):
        device.set_eye(0, rank, eye.ClosedEye())
    session = Session(bench, start)
    session.write_slot(0, 1)
    for rank in range(2):
        session.mrw("FSP_OP", 1, rank)
    assert device.errors == []
    session.change_clock(0)
    session.wait_tfc()
    for name in ("PREA", "REFPB", "ZQSTART"):
        session.command(name, 0, gap=ceil(300 / 2.5))
    session.mrw("FSP_WR", 0, 1)
    assert rules(device) == ["CA eye"] * 4


def test_eye_uses_the_operating_slot_vref():
    bench, start = booted(3)
    device = bench.device
    code = spec.mr_values(0)["VREF_CA"][0]
    device.set_eye(0, 0, eye.Eye(tc=30, vc=code + 40, half_width=8, slope=8,
                                 shear=0))
    session = Session(bench, start)
    session.write_slot(0, 1)
    for rank in range(2):
        session.mrw("FSP_OP", 1, rank)
    session.change_clock(0)
    session.wait_tfc()
    session.delays((30, 30))
    session.command("PREA", 0, gap=4)
    assert rules(device) == ["CA eye"]
    assert f"VREF(CA) {code:#x} of slot 1" in device.errors[0]


def test_recovery_mrw_crosses_a_closed_eye():
    bench, start = booted(0)
    device = bench.device
    device.set_eye(3, 0, eye.ClosedEye())
    session = Session(bench, start)
    session.write_slot(1, 1)
    for rank in range(2):
        session.mrw("FSP_OP", 1, rank)
    session.change_clock(3)
    for rank in range(2):
        session.mrw("FSP_OP", 0, rank)
    assert device.errors == []
    assert device.counts["recovery MRW"] == 2


def test_exit_after_a_failing_point_is_counted():
    bench, start = booted(3)
    bench.device.set_eye(0, 0, eye.ClosedEye())
    session = enter(bench, start)
    session.pattern(0, 0x05, 40, 3)
    leave(session, 3)
    assert bench.device.counts["CBTEXIT after a failing point"] == 1
    session.command("CBTENTER", 0)
    session.change_clock(0)
    session.wait_tfc()
    leave(session, 3)
    assert bench.device.counts["CBTEXIT after a failing point"] == 1
    assert bench.device.errors == []
