# =============================================================================
# test_eye.py : checks of the CA eye family and the reference sweep
# =============================================================================

import os
import random
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from pdm_tb import catref, eye  # noqa: E402
from pdm_tb.catref import SweepConfig, longest_run, train  # noqa: E402

CFG0_RESET = 0x0444_7C00
CFG1_RESET = 0x1004_0810


class Table:
    """Pass oracle from an explicit set of passing (tap, code) points."""

    def __init__(self, points):
        self.points = set(points)

    def passes(self, tap, code, pattern, sequence=0):
        return (tap, code) in self.points


def block(taps, codes):
    return [(tap, code) for tap in taps for code in codes]


# -----------------------------------------------------------------------------
# Eye family
# -----------------------------------------------------------------------------
def test_family_ranges_and_extent():
    rng = random.Random(11)
    for _ in range(100):
        shape = eye.random_eye(rng, noise=False)
        assert eye.HALF_WIDTH_RANGE[0] <= shape.half_width <= eye.HALF_WIDTH_RANGE[1]
        assert eye.SLOPE_RANGE[0] <= shape.slope <= eye.SLOPE_RANGE[1]
        assert eye.SHEAR_RANGE[0] <= shape.shear <= eye.SHEAR_RANGE[1]
        inside = [(t, v) for t in range(eye.TAPS) for v in range(eye.CODES) if shape.inside(t, v)]
        assert min(t for t, _ in inside) >= 0 and max(t for t, _ in inside) <= 63
        assert min(v for _, v in inside) >= 0 and max(v for _, v in inside) <= eye.CODE_LIMIT

        # Widest row at vc, centred on tc
        row = [t for t in range(eye.TAPS) if shape.inside(t, shape.vc)]
        assert row == list(range(shape.tc - shape.half_width, shape.tc + shape.half_width + 1))
        for code in range(eye.CODES):
            assert sum(shape.inside(t, code) for t in range(eye.TAPS)) <= len(row)
        assert shape.inside(*shape.centre) and not shape.edge(*shape.centre)


def test_edge_band_is_one_tap():
    shape = eye.Eye(tc=30, vc=60, half_width=10, slope=8, shear=3)
    for code in range(40, 81):
        row = [t for t in range(eye.TAPS) if shape.inside(t, code)]
        if not row:
            continue
        edges = [t for t in row if shape.edge(t, code)]
        assert row[0] in edges and row[-1] in edges
        assert all(t in (row[0], row[-1]) for t in edges)


def test_noise_only_at_edges_and_deterministic():
    rng = random.Random(12)
    fails = 0
    trials = 0
    for _ in range(15):
        shape = eye.random_eye(rng, noise=True)
        for tap in range(eye.TAPS):
            for code in range(0, eye.CODES, 2):
                for pattern in range(4):
                    answer = shape.passes(tap, code, pattern)
                    assert answer == shape.passes(tap, code, pattern, sequence=999)
                    if not shape.inside(tap, code):
                        assert not answer
                    elif not shape.edge(tap, code):
                        assert answer
                    else:
                        trials += 1
                        fails += not answer
    rate = fails / trials
    assert trials > 1000
    assert abs(rate - eye.EDGE_FAIL / 65536) < 0.03, rate


def test_noise_changes_with_seed():
    base = eye.Eye(tc=30, vc=60, half_width=10, slope=8, shear=0, noise=True, seed=1)
    other = eye.Eye(tc=30, vc=60, half_width=10, slope=8, shear=0, noise=True, seed=2)
    edge = [(t, v, p) for t in range(64) for v in range(128) for p in range(4) if base.edge(t, v)]
    assert any(base.passes(*key) != other.passes(*key) for key in edge)


def test_closed_and_narrow_eyes():
    assert not any(eye.ClosedEye().passes(t, v, 0) for t in range(64) for v in range(128))
    rng = random.Random(13)
    for min_width, tap_step in ((4, 4), (8, 4), (20, 2), (4, 1)):
        for _ in range(20):
            shape = eye.narrow_eye(rng, min_width, tap_step)
            widest = max(sum(shape.inside(t, v) for t in range(64)) for v in range(128))
            assert widest < min_width
            assert shape.tc % tap_step == 0 and shape.inside(shape.tc, shape.vc)


def test_phased_eye_switches_on_sequence():
    open_eye = eye.Eye(tc=30, vc=60, half_width=10, slope=8, shear=0)
    phased = eye.PhasedEye(eye.ClosedEye(), open_eye, switch_at=100)
    assert not phased.passes(30, 60, 0, 99)
    assert phased.passes(30, 60, 0, 100)
    assert phased.centre == (30, 60)


# -----------------------------------------------------------------------------
# Reference sweep: settings
# -----------------------------------------------------------------------------
def test_register_decode_of_reset_values():
    cfg = SweepConfig.from_registers(CFG0_RESET, CFG1_RESET)
    assert cfg == SweepConfig()
    assert cfg.codes() == list(range(0, 125, 4))
    assert cfg.coarse_taps() == list(range(0, 64, 4))


def test_code_list_limits():
    assert SweepConfig(vref_min=0, vref_max=127, vref_step=1).codes() == list(range(32))
    assert SweepConfig(vref_min=10, vref_max=9).codes() == []
    assert SweepConfig(vref_min=5, vref_max=5, vref_step=3).codes() == [5]
    assert SweepConfig(vref_min=7, vref_max=100, vref_step=0).codes() == [7] * 32
    assert SweepConfig(vref_min=100, vref_max=127, vref_step=15).codes() == [100, 115]
    assert SweepConfig(tap_step=15).coarse_taps() == [0, 15, 30, 45, 60]
    with pytest.raises(ValueError):
        SweepConfig(tap_step=0).coarse_taps()


def test_longest_run_takes_first():
    assert longest_run([]) is None
    assert longest_run([False, False]) is None
    assert longest_run([True]) == (0, 0)
    assert longest_run([True, True, False, True, True]) == (0, 1)
    assert longest_run([False, True, False, True, True, True]) == (3, 5)
    assert longest_run([True] * 5) == (0, 4)


# -----------------------------------------------------------------------------
# Reference sweep: rules on hand-built eyes
# -----------------------------------------------------------------------------
SMALL = SweepConfig(vref_min=8, vref_max=24, vref_step=4, tap_step=4, min_width=3, patterns=2)


def test_symmetric_grid_eye_is_found_exactly():
    for half_width, slope in ((8, 8), (12, 6), (16, 16), (9, 10)):
        shape = eye.Eye(tc=32, vc=64, half_width=half_width, slope=slope, shear=0)
        outcome = train(SweepConfig(), shape.passes)
        assert not outcome.failed
        assert (outcome.tap, outcome.vref, outcome.width) == (32, 64, 2 * half_width + 1)
        assert len(outcome.attempts) == 1


def test_equal_windows_of_one_code_take_lower_tap():
    # Code 16 alone passes, in two runs of three coarse taps
    table = Table(block([4, 8, 12], [16]) + block([32, 36, 40], [16]) + block(range(5, 12), [16]))
    outcome = train(SMALL, table.passes)
    attempt = outcome.attempts[0]
    assert attempt.coarse_tap == 8
    assert attempt.vref == 16
    assert (outcome.tap, outcome.width) == (8, 9)


def test_equal_widest_codes_take_lower_code():
    # Codes 12 and 20 both reach three coarse points, at different taps
    table = Table(block([0, 4, 8], [12]) + block([40, 44, 48], [20]) + block(range(0, 10), [12]))
    outcome = train(SMALL, table.passes)
    assert outcome.attempts[0].coarse_tap == 4
    assert outcome.attempts[0].vref == 12
    assert (outcome.tap, outcome.width) == (4, 10)


def test_vref_run_ties_and_shift_midpoint():
    # Codes 8 and 12 pass at tap 20, code 16 does not, codes 20 and 24 do
    points = block([16, 20, 24], [8, 12, 20, 24])
    table = Table(points + block(range(17, 29), [10]))
    outcome = train(SMALL, table.passes)
    attempt = outcome.attempts[0]
    assert attempt.coarse_tap == 20
    assert attempt.vref == 10
    assert (outcome.tap, outcome.width) == (22, 12)


def test_window_outside_centre_breaks_vref_run():
    # Code 16 passes at tap 20 only in a run shorter than its longest, so it
    # does not count as passing at the centre tap.
    points = block([16, 20, 24, 28], [12]) + block([20], [16]) + block([40, 44], [16])
    points += block([16, 20, 24], [20]) + block(range(14, 30), [12])
    outcome = train(SMALL, Table(points).passes)
    attempt = outcome.attempts[0]
    assert attempt.coarse_tap == 22
    assert attempt.vref == 12
    assert (outcome.tap, outcome.width) == (21, 16)


def test_fine_ties_take_lower_run():
    points = block([8, 12], [16]) + block(range(2, 7), [16]) + block(range(9, 13), [16])
    outcome = train(SMALL, Table(points).passes)
    assert outcome.attempts[0].vref == 16
    assert (outcome.tap, outcome.width) == (4, 5)


def test_one_failed_pattern_fails_the_point():
    base = Table(block(range(0, 64), [16]))

    def oracle(tap, code, pattern, sequence):
        return base.passes(tap, code, pattern) and not (tap == 40 and pattern == 1)

    outcome = train(SMALL, oracle)
    assert outcome.attempts[0].coarse_tap == 18
    assert (outcome.tap, outcome.width) == (19, 40)


def test_point_order_and_counts():
    outcome = train(SMALL, Table(block(range(0, 64), [16])).passes)
    points = outcome.points
    coarse = [(tap, code) for code in (8, 12, 16, 20, 24) for tap in range(0, 64, 4)]
    assert points == coarse + [(tap, 16) for tap in range(64)]


def test_narrow_fine_window_fails_twice():
    table = Table(block([8], [12, 16, 20]) + block([7, 8], [16]))
    outcome = train(SMALL, table.passes)
    assert outcome.failed
    assert [a.width for a in outcome.attempts] == [2, 2]
    assert len(outcome.points) == 2 * (5 * 16 + 64)


def test_closed_eye_skips_fine_pass():
    outcome = train(SMALL, eye.ClosedEye().passes)
    assert outcome.failed and outcome.tap is None
    assert len(outcome.points) == 2 * 5 * 16
    empty = train(SweepConfig(vref_min=50, vref_max=40), eye.ClosedEye().passes)
    assert empty.failed and empty.points == []


def test_retry_succeeds_on_second_attempt():
    cfg = SweepConfig()
    open_eye = eye.Eye(tc=32, vc=64, half_width=12, slope=8, shear=0)
    first = len(cfg.codes()) * len(cfg.coarse_taps()) * cfg.patterns
    outcome = train(cfg, eye.PhasedEye(eye.ClosedEye(), open_eye, first).passes)
    assert not outcome.failed
    assert [a.failed for a in outcome.attempts] == [True, False]
    assert (outcome.tap, outcome.vref, outcome.width) == (32, 64, 25)


def test_eye_closing_before_fine_pass_fails():
    cfg = SweepConfig()
    open_eye = eye.Eye(tc=32, vc=64, half_width=12, slope=8, shear=0)
    coarse = len(cfg.codes()) * len(cfg.coarse_taps()) * cfg.patterns
    outcome = train(cfg, eye.PhasedEye(open_eye, eye.ClosedEye(), coarse).passes)
    assert outcome.failed
    assert [a.width for a in outcome.attempts] == [0, 0]
    assert len(outcome.points) == 32 * 16 + 64 + 32 * 16


def test_sheared_eye_follows_the_shear():
    shape = eye.Eye(tc=30, vc=60, half_width=12, slope=8, shear=4)
    outcome = train(SweepConfig(), shape.passes)
    row = [t for t in range(64) if shape.inside(t, outcome.vref)]
    assert outcome.tap == (row[0] + row[-1]) >> 1
    assert outcome.width == len(row)


# -----------------------------------------------------------------------------
# Reference sweep over the family
# -----------------------------------------------------------------------------
def test_reference_sweep_accuracy_over_family():
    """The sweep as specified, on 240 noisy eyes, against the 95 % target."""
    rng = random.Random(7)
    hits = 0
    for _ in range(240):
        shape = eye.random_eye(rng, noise=True)
        outcome = train(SweepConfig(), shape.passes)
        assert not outcome.failed
        hits += eye.delay_hit(shape, outcome.tap)
    assert hits / 240 >= 0.95, hits / 240


def test_attempt_limit():
    assert catref.ATTEMPTS == 2
