# =============================================================================
# test_dqeye.py : checks of the DQ eye, edge and drift models
# =============================================================================

import os
import random
import sys
from fractions import Fraction

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from pdm_tb import dqeye  # noqa: E402
from pdm_tb.catref import SweepConfig  # noqa: E402
from pdm_tb.dqeye import LaneEye, LevelEdge  # noqa: E402

READ = dqeye.read_sweep()
WRITE = dqeye.write_sweep()
SMALL = SweepConfig(vref_min=8, vref_max=24, vref_step=4, tap_step=4, min_width=3, patterns=1)


class Table:
    def __init__(self, points):
        self.points = set(points)

    def passes(self, delay, vref):
        return (delay, vref) in self.points


def block(taps, codes):
    return [(tap, code) for tap in taps for code in codes]


# -----------------------------------------------------------------------------
# Brute-force rules
# -----------------------------------------------------------------------------
def brute_run(flags):
    """Longest run of True by trying every interval, lowest start on a tie."""
    flags = list(flags)
    best = None
    for start in range(len(flags)):
        for end in range(start, len(flags)):
            if all(flags[start:end + 1]) and (best is None or end - start > best[1] - best[0]):
                best = (start, end)
    return best


def brute_windows(cfg, passes):
    taps = cfg.coarse_taps()
    table = {}
    for code in cfg.codes():
        run = brute_run([passes(tap, code) for tap in taps])
        table[code] = None if run is None else (taps[run[0]], taps[run[1]])
    return table


def brute_centre(cfg, windows):
    sizes = [(window[1] - window[0], -index) for index, (code, window)
             in enumerate(zip(cfg.codes(), (windows[c] for c in cfg.codes()))) if window]
    if not sizes:
        return None
    _, negative = max(sizes)
    window = windows[cfg.codes()[-negative]]
    return (window[0] + window[1]) // 2


def brute_fine(cfg, passes, vref):
    run = brute_run([passes(tap, vref) for tap in range(64)])
    if run is None:
        return (True, None, 0)
    width = run[1] - run[0] + 1
    return (width < cfg.min_width, (run[0] + run[1]) // 2, width)


def brute_read(cfg, passes):
    windows = brute_windows(cfg, passes)
    centre = brute_centre(cfg, windows)
    if centre is None:
        return (True, None, None, 0)
    codes = cfg.codes()
    run = brute_run([windows[c] is not None and windows[c][0] <= centre <= windows[c][1]
                     for c in codes])
    vref = codes[run[0] + (run[1] - run[0]) // 2]
    failed, delay, width = brute_fine(cfg, passes, vref)
    return (failed, delay, vref, width)


def brute_write(cfg, lanes):
    codes = cfg.codes()
    windows = [brute_windows(cfg, lane) for lane in lanes]
    centres = [brute_centre(cfg, lane) for lane in windows]
    if None in centres:
        return (True, None, [None, None])
    hits = []
    for code in codes:
        hits.append(all(windows[l][code] is not None
                        and windows[l][code][0] <= centres[l] <= windows[l][code][1]
                        for l in range(2)))
    run = brute_run(hits)
    if run is None:
        return (True, None, [None, None])
    vref = codes[run[0] + (run[1] - run[0]) // 2]
    fines = [brute_fine(cfg, lane, vref) for lane in lanes]
    return (any(f[0] for f in fines), vref, [f[1] for f in fines])


def brute_level(edge_samples, samples, run):
    for tap in range(64 - run + 1):
        if all(len(edge_samples[t]) == samples and all(edge_samples[t])
               for t in range(tap, tap + run)):
            return tap
    return None


# -----------------------------------------------------------------------------
# Diamond
# -----------------------------------------------------------------------------
def test_diamond_rule_by_points():
    shape = LaneEye(30, 60, 10, 20)
    for delay in range(64):
        for vref in range(128):
            inside = 2 * abs(delay - 30) + abs(vref - 60) <= 20
            assert shape.passes(delay, vref) == inside
    assert shape.passes(20, 60) and shape.passes(40, 60) and not shape.passes(41, 60)
    assert shape.passes(30, 40) and shape.passes(30, 80) and not shape.passes(30, 81)
    assert shape.passes(25, 50) and not shape.passes(25, 49)


def test_diamond_rows_symmetric_and_widest_at_centre():
    rng = random.Random(21)
    for _ in range(200):
        shape = dqeye.random_read_eye(rng)
        widest = 0
        for vref in range(128):
            row = [t for t in range(64) if shape.passes(t, vref)]
            if not row:
                continue
            assert row == list(range(row[0], row[-1] + 1))
            assert row[0] + row[-1] == 2 * shape.centre_delay
            widest = max(widest, len(row))
        row = [t for t in range(64) if shape.passes(t, shape.centre_vref)]
        assert len(row) == widest == 2 * shape.half_width + 1


def test_family_fits_sweep_with_margin():
    rng = random.Random(22)
    for _ in range(300):
        for shape in (dqeye.random_read_eye(rng),) + dqeye.random_write_eyes(rng):
            assert 8 <= shape.half_width <= 20 and 16 <= shape.half_height <= 40
            assert shape.centre_delay - shape.half_width >= 2
            assert shape.centre_delay + shape.half_width <= 61
            assert shape.centre_vref - shape.half_height >= 4
            assert shape.centre_vref + shape.half_height <= 123
            assert not shape.passes(0, shape.centre_vref) and not shape.passes(63, shape.centre_vref)
        first, second = dqeye.random_write_eyes(rng)
        assert abs(first.centre_vref - second.centre_vref) <= 6


def test_shifted_and_closed_eyes():
    shape = LaneEye(30, 60, 10, 20)
    moved = shape.shifted(3)
    assert moved.centre == (33, 60) and moved.passes(43, 60) and not moved.passes(22, 60)
    assert not any(dqeye.ClosedLaneEye().passes(t, v) for t in range(64) for v in range(128))


# -----------------------------------------------------------------------------
# Leveling edge
# -----------------------------------------------------------------------------
def test_edge_filter_levels():
    rng = random.Random(23)
    edge = LevelEdge(20)
    seen = set()
    for _ in range(400):
        for tap in range(64):
            level = edge.sample(tap, rng)
            if tap < 19:
                assert level == 0
            elif tap >= 20:
                assert level == 1
            else:
                seen.add(level)
    assert seen == {0, 1}


def test_leveling_result_against_brute_force():
    rng = random.Random(24)
    for trial in range(400):
        edge = dqeye.random_edge(rng)
        assert 4 <= edge.edge <= 59
        samples = rng.randint(1, 6)
        run = rng.randint(1, 5)
        levels = {t: [edge.sample(t, rng) for _ in range(samples)] for t in range(64)}
        high = [dqeye.reads_high(levels[t], samples) for t in range(64)]
        result = dqeye.expected_level(high, run)
        assert result == brute_level(levels, samples, run)
        assert result in (edge.edge - 1, edge.edge)
        assert dqeye.delay_hit(edge.edge, result)


def test_leveling_result_on_speckled_levels():
    rng = random.Random(25)
    for _ in range(300):
        run = rng.randint(1, 8)
        high = [rng.random() < 0.7 for _ in range(64)]
        levels = {t: [int(high[t])] for t in range(64)}
        assert dqeye.expected_level(high, run) == brute_level(levels, 1, run)
    assert dqeye.expected_level([False] * 60 + [True] * 4, 4) == 60
    assert dqeye.expected_level([False] * 61 + [True] * 3, 4) is None
    assert not dqeye.reads_high([1, 1, 0], 3) and not dqeye.reads_high([1], 2)


def test_leveling_from_pulses_takes_last_attempt():
    rng = random.Random(27)
    for _ in range(200):
        edges = (dqeye.random_edge(rng), dqeye.random_edge(rng))
        samples = rng.randint(1, 4)
        pulses = []
        for attempt in range(rng.randint(1, 2)):
            levels = {}
            stop = rng.randint(40, 64)
            for tap in range(stop):
                for _ in range(samples):
                    bits = [edge.sample(tap, rng) for edge in edges]
                    levels.setdefault(tap, []).append(bits)
                    pulses.append(((tap, tap), bits[0] | bits[1] << 1))
        for lane in range(2):
            high = [t in levels and all(b[lane] for b in levels[t]) for t in range(64)]
            assert dqeye.level_from_pulses(pulses, lane, samples, 4) == \
                dqeye.expected_level(high, 4)

    # A tap visited again after a session stop counts from its last visit
    pulses = [((t, t), 0) for t in range(10)] + [((10, 10), 3), ((10, 10), 0)]
    pulses += [((10, 10), 3), ((10, 10), 3)]
    pulses += [((t, t), 3) for t in range(11, 14) for _ in range(2)]
    assert dqeye.level_from_pulses(pulses, 0, 2, 4) == 10
    assert dqeye.level_from_pulses(pulses, 1, 2, 4) == 10


def test_leveling_edge_one_reads_early_by_half_the_samples():
    rng = random.Random(26)
    early = 0
    for _ in range(2000):
        edge = LevelEdge(30)
        levels = [edge.sample(29, rng) for _ in range(2)]
        early += dqeye.reads_high(levels, 2)
    assert abs(early / 2000 - 0.25) < 0.04


# -----------------------------------------------------------------------------
# Register decode
# -----------------------------------------------------------------------------
def test_register_decode_of_reset_values():
    assert dqeye.LevelConfig.from_register(dqeye.DQT_CFG0_RESET) == dqeye.LevelConfig(2, 4, 4)
    assert READ.codes() == list(range(0, 128, 4))
    assert READ.coarse_taps() == list(range(0, 64, 4))
    assert (READ.min_width, READ.patterns, READ.delay_settle, READ.vref_settle) == (12, 1, 16, 16)
    assert WRITE.codes() == list(range(0, 128, 4))
    cfg = dqeye.write_sweep(cfg1=0x0852_3010, cfg2=0x0039_6414)
    assert cfg.codes() == list(range(20, 101, 9))
    assert (cfg.tap_step, cfg.min_width, cfg.patterns) == (5, 8, 3)
    read = dqeye.read_sweep(cfg1=0x0852_3010, cfg2=0x0039_6414)
    assert read.codes() == list(range(16, 49, 2))


# -----------------------------------------------------------------------------
# Expected results against brute force
# -----------------------------------------------------------------------------
def random_cfg(rng):
    return SweepConfig(vref_min=rng.randint(0, 40), vref_max=rng.randint(80, 127),
                       vref_step=rng.randint(1, 8), tap_step=rng.randint(1, 8),
                       min_width=rng.randint(1, 16), patterns=1)


def speckled(rng):
    points = set()
    for _ in range(rng.randint(1, 5)):
        shape = LaneEye(rng.randint(5, 58), rng.randint(10, 117), rng.randint(2, 12),
                        rng.randint(4, 30))
        points |= {(t, v) for t in range(64) for v in range(128) if shape.passes(t, v)}
    for _ in range(rng.randint(0, 300)):
        points.discard((rng.randrange(64), rng.randrange(128)))
    return Table(points)


def test_read_result_against_brute_force():
    rng = random.Random(31)
    for trial in range(120):
        cfg = READ if trial % 3 == 0 else random_cfg(rng)
        oracle = dqeye.random_read_eye(rng).passes if trial % 2 else speckled(rng).passes
        result = dqeye.expected_read(cfg, oracle)
        failed, delay, vref, width = brute_read(cfg, oracle)
        assert result.failed == failed
        assert (result.delay, result.vref, result.width) == (delay, vref, width)


def test_write_result_against_brute_force():
    rng = random.Random(32)
    for trial in range(120):
        cfg = WRITE if trial % 3 == 0 else random_cfg(rng)
        if trial % 2:
            lanes = [shape.passes for shape in dqeye.random_write_eyes(rng)]
        else:
            lanes = [speckled(rng).passes, speckled(rng).passes]
        result = dqeye.expected_write(cfg, lanes)
        failed, vref, delays = brute_write(cfg, lanes)
        assert result.failed == failed
        assert result.vref == vref
        if vref is not None:
            assert result.delays == delays


def test_even_code_run_takes_lower_middle_code():
    # Codes 8 to 20 hold tap 20, four codes: the chosen code is 12
    table = Table(block(range(16, 25), [8, 12, 16, 20]))
    result = dqeye.expected_read(SMALL, table.passes)
    assert (result.coarse_tap, result.vref, result.delay, result.width) == (20, 12, 20, 9)
    table = Table(block(range(16, 25), [8, 12, 16]))
    assert dqeye.expected_read(SMALL, table.passes).vref == 12


def test_read_ties_take_lower_tap_and_code():
    # Two equal windows at code 16, and code 20 as wide at other taps
    points = block([4, 8, 12], [16]) + block([32, 36, 40], [16, 20]) + block(range(3, 14), [16])
    result = dqeye.expected_read(SMALL, Table(points).passes)
    assert (result.coarse_tap, result.vref, result.delay, result.width) == (8, 16, 8, 11)


def test_read_window_not_holding_centre_breaks_run():
    points = block([16, 20, 24, 28], [12]) + block([20], [16]) + block([40, 44], [16])
    points += block([16, 20, 24], [20]) + block(range(14, 30), [12])
    result = dqeye.expected_read(SMALL, Table(points).passes)
    assert (result.coarse_tap, result.vref, result.delay, result.width) == (22, 12, 21, 16)


def test_write_code_needs_both_lanes():
    # Lane 0 holds its centre at codes 8 to 20, lane 1 at 16 to 24
    lane0 = Table(block(range(8, 21), [8, 12, 16, 20]))
    lane1 = Table(block(range(30, 43), [16, 20, 24]) + block(range(30, 38), [12]))
    result = dqeye.expected_write(SMALL, [lane0.passes, lane1.passes])
    assert not result.failed
    assert result.vref == 16 and result.delays == [14, 36]


def test_write_fails_on_narrow_lane():
    lane0 = Table(block(range(8, 21), [12, 16, 20]))
    lane1 = Table(block([31, 32], [12, 16, 20]) + block([33], [12, 20]))
    result = dqeye.expected_write(SMALL, [lane0.passes, lane1.passes])
    assert result.failed and result.fail_lane == 1 and result.vref == 16
    assert result.lanes[1].width == 2
    closed = dqeye.expected_write(SMALL, [lane0.passes, dqeye.ClosedLaneEye().passes])
    assert closed.failed and closed.fail_lane == 1


def test_min_width_and_full_window():
    assert dqeye.expected_read(SMALL, Table(block(range(10, 12), range(128))).passes).failed
    full = dqeye.expected_read(SMALL, Table(block(range(64), range(128))).passes)
    assert not full.failed and (full.delay, full.width, full.vref) == (31, 64, 16)
    closed = dqeye.expected_read(SMALL, dqeye.ClosedLaneEye().passes)
    assert closed.failed and closed.delay is None


def test_family_accuracy_by_rule():
    """The rule at the reset sweep against the 95 % target on 500 eyes per lane."""
    rng = random.Random(33)
    read_hits = write_hits = 0
    for _ in range(500):
        shape = dqeye.random_read_eye(rng)
        result = dqeye.expected_read(READ, shape.passes)
        read_hits += not result.failed and dqeye.delay_hit(shape.centre_delay, result.delay)
        pair = dqeye.random_write_eyes(rng)
        result = dqeye.expected_write(WRITE, [lane.passes for lane in pair])
        if not result.failed:
            write_hits += sum(dqeye.delay_hit(lane.centre_delay, delay)
                              for lane, delay in zip(pair, result.delays))
    assert read_hits / 500 >= 0.95
    assert write_hits / 1000 >= 0.95


# -----------------------------------------------------------------------------
# Data patterns
# -----------------------------------------------------------------------------
def test_read_calibration_pattern():
    line = dqeye.rddq_cal_line(0x5A, 0x00)
    words = dqeye.line_to_words(line)
    for index, word in enumerate(words):
        byte = 0xFF if (0x5A >> (index % 8)) & 1 else 0x00
        assert word == byte * 0x101
    words = dqeye.line_to_words(dqeye.rddq_cal_line(0x01, 0x0F))
    assert words[0] == 0xF0F0 and words[1] == 0x0F0F and words[8] == 0xF0F0
    assert dqeye.words_to_line(words) == dqeye.rddq_cal_line(0x01, 0x0F)


def test_fifo_pattern():
    words = dqeye.line_to_words(dqeye.fifo_line(0xA5))
    assert words[0] == 0xA55A
    for index in range(31):
        word = words[index]
        expect = (word >> 1) ^ (0xB400 if word & 1 else 0)
        assert words[index + 1] == expect
    assert words[1] == 0x52AD
    assert dqeye.fifo_line(0x00) != dqeye.fifo_line(0x01)


def test_lane_corruption_hits_only_failing_lanes():
    rng = random.Random(34)
    line = dqeye.fifo_line(0x3C)
    for lanes in ([0], [1], [0, 1]):
        bad = dqeye.corrupt_line(line, lanes, rng)
        assert dqeye.failing_lanes(line, bad) == lanes
        for beat, was in zip(bad, line):
            assert (beat ^ was) & ~dqeye.lane_mask(lanes) == 0
            for word in range(8):
                for lane in lanes:
                    assert (beat ^ was) >> (16 * word + 8 * lane) & 0xFF
    assert dqeye.corrupt_line(line, [], rng) == line


# -----------------------------------------------------------------------------
# Drift
# -----------------------------------------------------------------------------
def test_count_falls_as_delay_grows():
    for run in (64, 256, 1024):
        counts = [dqeye.osc_count(Fraction(d, 4), run) for d in range(40, 240)]
        assert all(a >= b for a, b in zip(counts, counts[1:]))
        assert counts[0] > counts[-1]
    assert dqeye.osc_count(32, 256) == 16 * 32
    assert dqeye.osc_count(33, 256) == 16 * 31
    assert dqeye.osc_count(32, 128) == 8 * 32
    assert dqeye.osc_count(0, 0xFFFF) == 0xFFFF
    assert dqeye.osc_count(70, 256) == 0


def test_correction_formula():
    assert dqeye.correction(100, 100, -1) == 0
    assert dqeye.correction(84, 100, -1) == 1
    assert dqeye.correction(85, 100, -1) == 0
    assert dqeye.correction(116, 100, -1) == -1
    assert dqeye.correction(115, 100, -1) == -1
    assert dqeye.correction(0, 4000, -16) == 127
    assert dqeye.correction(4000, 0, -16) == -128
    assert dqeye.correction(110, 100, 8) == 5
    assert dqeye.tracked_delay(60, 7) == 63 and dqeye.tracked_delay(2, -5) == 0


def test_tpc_makes_correction_follow_delay():
    for run in (16, 64, 128, 256):
        tpc = dqeye.tpc_for_run(run)
        assert tpc == -256 // run
        base = dqeye.osc_count(32, run)
        for step in range(-400, 401):
            delay = 32 + Fraction(step, 16)
            corr = dqeye.correction(dqeye.osc_count(delay, run), base, tpc)
            moved = delay - 32
            slack = Fraction(16, run)
            assert moved - 1 - slack < corr <= moved + slack
    assert dqeye.tpc_for_run(1) == -128 and dqeye.tpc_for_run(4096) == 0


def test_late_stop_costs_a_fraction_of_a_tap():
    run = dqeye.RUN_DEFAULT
    tpc = dqeye.tpc_for_run(run)
    for delay in (8, 32, 56):
        base = dqeye.osc_count(delay, run)
        for late in range(9):
            count = dqeye.osc_count(delay, run + late)
            assert count - base == late * (dqeye.OSC_ZERO - delay) // dqeye.OSC_SCALE
            assert dqeye.correction(count, base, tpc) == (-(count - base)) >> 4
    base = dqeye.osc_count(32, run)
    assert dqeye.correction(dqeye.osc_count(32, run + 1), base, tpc) == -1
    assert dqeye.correction(dqeye.osc_count(32, run + 8), base, tpc) == -1
    assert dqeye.correction(dqeye.osc_count(32, run + 9), base, tpc) == -2


def test_ramp_follows_rate_and_changes():
    ramp = dqeye.DriftRamp(delay=32)
    assert ramp.delay(10_000_000) == 32 and ramp.shift(10_000_000) == 0
    ramp.set_rate(dqeye.RAMP_FASTEST, 1_000_000)
    assert ramp.delay(1_000_000) == 32
    assert ramp.delay(2_000_000) == 36
    assert ramp.delay(1_125_000) == Fraction(32) + Fraction(1, 2)
    assert ramp.shift(1_124_999) == 0 and ramp.shift(1_125_000) == 1
    ramp.set_rate(-2, 2_000_000)
    assert ramp.delay(3_000_000) == 34 and ramp.rate == -2
    assert ramp.count(3_000_000, 256) == dqeye.osc_count(34, 256)
    shape = LaneEye(30, 60, 10, 20)
    assert ramp.eye(shape, 3_000_000).centre == (32, 60)


def track(rate, interval, latency, cycles, tracking=True, shape=None, late=None):
    """Spec tracker against the ramp. Returns the worst offset and misses.
    late() gives the cycles by which each OSC_STOP follows RUN."""
    shape = shape or LaneEye(24, 60, 8, 20)
    ramp = dqeye.DriftRamp(delay=32)
    run = dqeye.RUN_DEFAULT
    tpc = dqeye.tpc_for_run(run)
    baseline = ramp.count(0, run)
    ramp.set_rate(rate, 0)
    delay = shape.centre_delay
    worst = 0
    misses = 0
    measured = 0
    pending = None
    for cycle in range(0, cycles, 128):
        if tracking and cycle and cycle % interval == 0:
            stop = late() if late else 0
            corr = dqeye.correction(ramp.count(cycle, run + stop), baseline, tpc)
            pending = (cycle + latency, dqeye.tracked_delay(shape.centre_delay, corr))
            measured += 1
        if pending and cycle >= pending[0]:
            delay = pending[1]
            pending = None
        eye = ramp.eye(shape, cycle)
        worst = max(worst, abs(delay - eye.centre_delay))
        misses += not eye.passes(delay, 60)
    return worst, misses, measured, ramp.shift(cycles)


def test_fastest_ramp_tracked_within_one_tap():
    interval = dqeye.INTERVAL_DEFAULT
    cycles = 205 * interval
    for rate, centre in ((dqeye.RAMP_FASTEST, 24), (-dqeye.RAMP_FASTEST, 40)):
        shape = LaneEye(centre, 60, 8, 20)
        worst, misses, measured, moved = track(rate, interval, 2048, cycles, shape=shape)
        assert measured >= 200
        assert worst <= 1 and misses == 0
        assert abs(moved) > dqeye.HALF_WIDTH_RANGE[1]


def test_fastest_ramp_tracked_with_stops_two_cycles_late():
    interval = dqeye.INTERVAL_DEFAULT
    rng = random.Random(35)
    for rate, centre in ((dqeye.RAMP_FASTEST, 24), (-dqeye.RAMP_FASTEST, 40)):
        shape = LaneEye(centre, 60, 8, 20)
        worst, misses, _, _ = track(rate, interval, 2048, 205 * interval, shape=shape,
                                    late=lambda: rng.randint(0, 2))
        assert worst <= 1 and misses == 0
    worst, _, _, _ = track(dqeye.RAMP_FASTEST, interval, 2048, 205 * interval,
                           shape=LaneEye(24, 60, 8, 20), late=lambda: 4)
    assert worst >= 2


def test_fastest_ramp_untracked_leaves_eye():
    interval = dqeye.INTERVAL_DEFAULT
    worst, misses, measured, moved = track(dqeye.RAMP_FASTEST, interval, 2048, 205 * interval,
                                           tracking=False)
    assert measured == 0 and worst > 8 and misses > 0
    assert dqeye.RAMP_FASTEST * 200 * interval / 1e6 > dqeye.HALF_WIDTH_RANGE[1]


def test_ramp_past_budget_breaks_tracking():
    # Eight times the fastest ramp moves the centre a tap per interval
    worst, _, _, _ = track(8 * dqeye.RAMP_FASTEST, dqeye.INTERVAL_DEFAULT, 2048,
                           60 * dqeye.INTERVAL_DEFAULT)
    assert worst >= 2
