# =============================================================================
# test_switch_models.py : clock timeline, blackout meter and switch checks
# =============================================================================

import os
import random
import sys
from math import ceil

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from pdm_tb import spec                               # noqa: E402
from pdm_tb.blackout import BlackoutMeter             # noqa: E402
from pdm_tb.clocking import ClockTimeline             # noqa: E402
from pdm_tb.lpddr4x import Lpddr4xChannel            # noqa: E402
from pdm_tb.phy import COMMAND_CODES, FreqBehaviour, PhyCore  # noqa: E402

FIELD = {name: code for code, name in enumerate(
    ("LATENCY", "NWR", "ODT_DQ", "ODT_CA", "VREF_DQ", "VREF_CA", "FSP_WR",
     "FSP_OP", "REF_RATE"))}
PERIOD = {sp: spec.period_ps(sp) for sp in range(4)}


# -----------------------------------------------------------------------------
# Reference clock: every edge listed one by one
# -----------------------------------------------------------------------------
class EdgeList:
    """Edges of a clock that starts high at half a period and changes at
    falling edges, built one edge at a time."""

    def __init__(self, period):
        self.period = period
        self.time = period // 2
        self.level = 1
        self.edges = [(self.time, 1)]

    def run_until(self, end):
        while True:
            step = self.period // 2
            if self.time + step > end:
                return
            self.time += step
            self.level ^= 1
            self.edges.append((self.time, self.level))

    def next_fall(self):
        if self.level == 0:
            self.run_until(self.time + self.period // 2)
        self.run_until(self.time + self.period // 2)
        return self.time

    def falls_up_to(self, time):
        return sum(1 for t, level in self.edges if not level and t <= time)

    def rises(self):
        return [t for t, level in self.edges if level]


def _timeline_and_edges(seed):
    rng = random.Random(seed)
    first = rng.choice(list(PERIOD.values()))
    edges = EdgeList(first)
    timeline = ClockTimeline(first, 0)
    for _ in range(12):
        edges.run_until(edges.time + rng.randrange(1, 400_000))
        fall = edges.next_fall()
        period = rng.choice(list(PERIOD.values()))
        timeline.change(fall, period)
        edges.period = period
    edges.run_until(edges.time + 300_000)
    return timeline, edges, rng


# -----------------------------------------------------------------------------
# Clock timeline
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("seed", range(6))
def test_cycle_counts_falling_edges(seed):
    timeline, edges, rng = _timeline_and_edges(seed)
    probes = [t for t, _ in edges.edges] + [rng.randrange(edges.time)
                                            for _ in range(300)]
    for time in probes:
        assert timeline.cycle(time) == edges.falls_up_to(time), time


@pytest.mark.parametrize("seed", range(6))
def test_rise_times(seed):
    timeline, edges, _ = _timeline_and_edges(seed)
    for index, time in enumerate(edges.rises()):
        assert timeline.rise_ps(index) == time
        assert timeline.cycle(time) == index


def test_single_period_matches_whole_periods():
    timeline = ClockTimeline(20_000, 0)
    for time in range(0, 400_000, 1_250):
        assert timeline.cycle(time) == time // 20_000


def test_change_in_the_past_refused():
    timeline = ClockTimeline(20_000, 0)
    timeline.change(100_000, 2_500)
    with pytest.raises(ValueError):
        timeline.change(60_000, 5_000)


def test_change_while_low_after_a_fall():
    # A reset inside a low phase restarts the low phase at the new period
    timeline = ClockTimeline(20_000, 0)
    timeline.change(105_000, 2_500)
    assert timeline.cycle(105_000) == 5
    assert timeline.rise_ps(5) == 106_250
    assert timeline.cycle(107_500) == 6


# -----------------------------------------------------------------------------
# Blackout meter on synthetic command streams
# -----------------------------------------------------------------------------
class Stream:
    """Commands of both channels placed on a timeline, one cycle at a time."""

    def __init__(self, sp):
        self.sp = sp
        self.timeline = ClockTimeline(PERIOD[sp], 0)
        self.meter = BlackoutMeter(self.timeline, lambda: self.sp)
        self.cycle = 10

    def issue(self, channel, name, rank=0, mrf=0, mrv=0, gap=1):
        self.meter.command(channel, _rise_ns(self, self.cycle), name, rank,
                           mrf, mrv)
        launched = self.cycle
        self.cycle += gap
        return launched

    def idle(self, cycles):
        self.cycle += cycles

    def change_clock(self, sp):
        """Clock change at the falling edge that ends the current cycle."""
        fall = self.timeline.rise_ps(self.cycle) \
            + self.timeline.period_at(self.timeline.rise_ps(self.cycle)) // 2
        self.timeline.change(fall, PERIOD[sp])
        self.sp = sp
        self.cycle += 1

    def write_slot(self, sp, slot):
        values = spec.mr_values(sp)
        for channel in range(2):
            for rank in range(2):
                self.issue(channel, "MRW", rank, FIELD["FSP_WR"], slot)
                for field in spec.MR_FIELDS:
                    self.issue(channel, "MRW", rank, FIELD[field],
                               values[field][rank])

    def fsp_op(self, slot, ranks=((0, 0), (0, 1), (1, 0), (1, 1))):
        last = None
        for channel, rank in ranks:
            last = self.issue(channel, "MRW", rank, FIELD["FSP_OP"], slot)
        return last


def _rise_ns(stream, cycle):
    return stream.timeline.rise_ps(cycle) / 1000


def test_blackout_with_a_clock_change():
    stream = Stream(3)
    stream.write_slot(3, 0)
    stream.write_slot(0, 1)
    last_traffic = stream.issue(0, "RD")
    stream.issue(1, "PREA", gap=3)
    stream.issue(0, "PREA", gap=2)
    fspop = stream.fsp_op(1)

    # Inside tFC the clock moves to SP0; traffic resumes after tFC
    stream.idle(2)
    stream.change_clock(0)
    while _rise_ns(stream, stream.cycle) <= _rise_ns(stream, fspop) + 250:
        stream.idle(1)
    stream.idle(4)
    end = stream.issue(1, "ACT")
    stream.issue(0, "WR")

    assert len(stream.meter.records) == 1
    record = stream.meter.records[0]
    assert (record["old_sp"], record["new_sp"]) == (3, 0)
    assert record["tfc_ns"] == 250
    assert record["cycle_start"] == last_traffic + 1
    assert record["cycle_fspop"] == fspop
    assert record["cycle_end"] == end
    assert record["t_start"] == _rise_ns(stream, last_traffic + 1)
    assert record["t_fspop"] == _rise_ns(stream, fspop)
    assert record["t_end"] == _rise_ns(stream, end)
    assert record["edges_total"] == end - last_traffic - 1

    # Outside tFC: the cycles up to the FSP-OP MRW and the four after tFC
    before = fspop - last_traffic - 1
    assert record["edges_outside_tfc"] == before + 4


def test_blackout_edge_at_the_end_of_tfc_is_inside():
    stream = Stream(0)
    stream.write_slot(0, 0)
    stream.write_slot(1, 1)
    last = stream.issue(0, "WR", gap=5)
    fspop = stream.fsp_op(1, ranks=((0, 0),))

    # 250 ns is exactly 100 cycles of 2.5 ns
    stream.idle(100 - 1)
    stream.idle(1)
    end = stream.issue(0, "ACT")
    record = stream.meter.records[0]
    assert _rise_ns(stream, fspop + 100) - _rise_ns(stream, fspop) == 250
    assert end == fspop + 101
    assert record["edges_outside_tfc"] == fspop - last - 1
    assert record["new_sp"] == 1


def test_abort_gives_two_records():
    stream = Stream(0)
    stream.write_slot(0, 0)
    stream.write_slot(1, 1)
    last = stream.issue(0, "RD", gap=20)
    first = stream.fsp_op(1)

    # Recovery clock, FSP-OP back to the old slot, then the old clock
    stream.idle(30)
    stream.change_clock(3)
    stream.idle(20)
    second = stream.fsp_op(0)
    stream.idle(20)
    stream.change_clock(0)
    stream.idle(10)
    end = stream.issue(1, "RD")

    records = stream.meter.records
    assert [(r["old_sp"], r["new_sp"]) for r in records] == [(0, 1), (3, 0)]
    assert [r["cycle_fspop"] for r in records] == [first, second]
    for record in records:
        assert record["cycle_start"] == last + 1
        assert record["cycle_end"] == end
        assert record["edges_total"] == end - last - 1
    assert records[1]["edges_outside_tfc"] > 0


def test_partial_fsp_op_then_write_back():
    # Time-out after the first FSP-OP MRW: only rank 0 of channel 0 moved
    stream = Stream(1)
    stream.write_slot(1, 0)
    stream.write_slot(2, 1)
    stream.issue(0, "ACT", gap=10)
    stream.fsp_op(1, ranks=((0, 0),))
    stream.idle(50)
    stream.change_clock(3)
    stream.fsp_op(0)
    stream.idle(30)
    stream.issue(0, "ACT")
    records = stream.meter.records
    assert [(r["old_sp"], r["new_sp"]) for r in records] == [(1, 2), (3, 1)]


def test_unchanged_fsp_op_opens_nothing():
    stream = Stream(3)
    stream.fsp_op(0)
    stream.issue(0, "ACT")
    assert stream.meter.records == []


def test_slot_partly_written_has_no_set_point():
    stream = Stream(3)
    stream.write_slot(3, 0)
    values = spec.mr_values(0)
    for channel in range(2):
        for rank in range(2):
            stream.issue(channel, "MRW", rank, FIELD["FSP_WR"], 1)
            for field in spec.MR_FIELDS[:-1]:
                stream.issue(channel, "MRW", rank, FIELD[field],
                             values[field][rank])
    stream.issue(0, "RD")
    stream.fsp_op(1)
    assert stream.meter.records[0]["new_sp"] is None
    assert stream.meter.records[0]["tfc_ns"] == 250


def test_meter_reset_closes_nothing():
    stream = Stream(3)
    stream.write_slot(0, 1)
    stream.issue(0, "RD")
    stream.fsp_op(1)
    stream.meter.reset()
    stream.issue(0, "ACT")
    assert stream.meter.records[0]["t_end"] is None
    assert stream.meter.fsp_op[0, 0] == 0


def _write_trained_slot(stream, sp, slot, codes):
    """Slot write of sp with the trained VREF(CA) code of each rank."""
    values = spec.mr_values(sp)
    for channel in range(2):
        for rank in range(2):
            stream.issue(channel, "MRW", rank, FIELD["FSP_WR"], slot)
            for field in spec.MR_FIELDS:
                value = values[field][rank]
                if field == "VREF_CA":
                    value = codes[channel, rank]
                stream.issue(channel, "MRW", rank, FIELD[field], value)


# Trained codes that differ from every default VREF_CA of the test set points
TRAINED_CODES = {(0, 0): 0x51, (0, 1): 0x52, (1, 0): 0x53, (1, 1): 0x54}


def _trained_stream(expected):
    stream = Stream(3)
    stream.write_slot(3, 0)
    for (channel, rank), code in expected.items():
        stream.meter.expect_vref(0, channel, rank, code)
    _write_trained_slot(stream, 0, 1, TRAINED_CODES)
    stream.issue(0, "RD")
    stream.fsp_op(1)
    return stream.meter.records[0]


def test_trained_slot_named_with_the_trained_codes():
    defaults = {spec.mr_values(0)["VREF_CA"][rank] for rank in range(2)}
    assert not defaults & set(TRAINED_CODES.values())
    assert _trained_stream(TRAINED_CODES)["new_sp"] == 0


def test_trained_slot_without_expected_codes_has_no_set_point():
    assert _trained_stream({})["new_sp"] is None


def test_trained_slot_with_one_rank_at_its_default_has_no_set_point():
    expected = dict(TRAINED_CODES)
    del expected[1, 1]
    assert _trained_stream(expected)["new_sp"] is None


def test_meter_reset_clears_the_trained_codes():
    stream = Stream(3)
    for (channel, rank), code in TRAINED_CODES.items():
        stream.meter.expect_vref(0, channel, rank, code)
    stream.meter.reset()
    stream.write_slot(3, 0)
    _write_trained_slot(stream, 0, 1, TRAINED_CODES)
    stream.issue(0, "RD")
    stream.fsp_op(1)
    assert stream.meter.records[0]["new_sp"] is None


# -----------------------------------------------------------------------------
# Behaviour arguments
# -----------------------------------------------------------------------------
def test_behaviour_defaults():
    behaviour = FreqBehaviour()
    assert (behaviour.ack, behaviour.ack_delay, behaviour.change,
            behaviour.change_delay_ns, behaviour.ready,
            behaviour.ready_delay_ns, behaviour.late_ready_ns,
            behaviour.tag) == (True, 4, True, 20, True, 60, None, None)


@pytest.mark.parametrize("options", [
    {"ack_delay": 0},
    {"ready": False, "late_ready_ns": 100},
    {"tag": 4},
    {"ready_delay_ns": -1},
])
def test_behaviour_refused(options):
    with pytest.raises(ValueError):
        FreqBehaviour(**options)


def test_listener_sees_every_command():
    device = Lpddr4xChannel("ch0")
    phy = PhyCore(1, device, 3)
    seen = []
    phy.listeners.append(lambda *args: seen.append(args))
    phy.command(5, 100.0, COMMAND_CODES["MRW"], 1, mrf=FIELD["FSP_OP"], mrv=1)
    phy.command(6, 120.0, 15)
    assert seen == [(1, 100.0, "MRW", 1, FIELD["FSP_OP"], 1)]
    assert ceil(spec.tfc_ns(0)) == 250
