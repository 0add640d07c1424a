# =============================================================================
# catrain_tb.py : cocotb tests of the CA training engine
# =============================================================================

import dataclasses
import random

import cocotb

from catrain_env import CatEnv, Policy
from pdm_tb import catref, eye, figures
from pdm_tb.catref import SweepConfig

# Settle times of one cycle keep the long runs short. The PHY stand-in does
# not depend on them, so results are unchanged.
FAST = {"vref_settle": 1, "delay_settle": 1}

ACCURACY_EYES   = 200
ACCURACY_TARGET = 95.0

# Consecutive sessions without a completed point that fail an attempt, as the
# interface specification gives it
STALL_SESSIONS  = 4


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
class Table:
    """Pass oracle from an explicit set of passing (tap, code) points."""

    def __init__(self, points):
        self.points = set(points)

    def passes(self, tap, code, pattern, sequence=0):
        return (tap, code) in self.points


def block(taps, codes):
    return [(tap, code) for tap in taps for code in codes]


def coarse_points(cfg):
    return len(cfg.codes()) * len(cfg.coarse_taps())


def compare(env, label, cfg, oracle, observed, sent=True):
    """Check a training against the reference sweep and return the reference.
    With sent False no pattern may go out, so the points are not seen."""
    expected = catref.train(cfg, oracle.passes)
    if observed.result is None:
        env.error(f"{label}: the training gave no result")
        return expected
    failed, tap, vref, width = observed.result
    if bool(failed) != expected.failed:
        env.error(f"{label}: fail {failed}, expected {int(expected.failed)}")
    elif not expected.failed and (tap, vref, width) != (expected.tap, expected.vref,
                                                        expected.width):
        env.error(f"{label}: tap, code, width {(tap, vref, width)}, expected "
                  f"{(expected.tap, expected.vref, expected.width)}")
    points = expected.points if sent else []
    if observed.points != points:
        index = next((i for i, (a, b) in enumerate(zip(observed.points, points)) if a != b),
                     min(len(observed.points), len(points)))
        seen = observed.points[index] if index < len(observed.points) else None
        want = points[index] if index < len(points) else None
        env.error(f"{label}: {len(observed.points)} points, expected {len(points)}, first "
                  f"difference at point {index}: {seen}, expected {want}")
    attempt_fails = [len(expected.attempts[0].points)] if expected.attempts[0].failed else []
    if observed.attempt_fails != attempt_fails:
        env.error(f"{label}: cat_attempt_fail after {observed.attempt_fails} points, expected "
                  f"after {attempt_fails}")
    return expected


def finish(env):
    assert not env.errors, f"{len(env.errors)} errors, first: {env.errors[0]}"


def random_config(rng):
    while True:
        vref_min = rng.randint(0, 100)
        cfg = SweepConfig(
            vref_min=vref_min,
            vref_max=min(127, vref_min + rng.randint(0, 60)),
            vref_step=rng.randint(1, 8),
            tap_step=rng.randint(1, 15),
            min_width=rng.randint(2, 12),
            patterns=rng.randint(1, 6),
            vref_settle=rng.randint(0, 6),
            delay_settle=rng.randint(0, 6),
        )
        if coarse_points(cfg) <= 256:
            return cfg


def eye_in_range(rng, cfg, noise):
    shape = eye.random_eye(rng, noise=noise)
    return dataclasses.replace(shape, vc=rng.randint(cfg.vref_min, max(cfg.vref_min,
                                                                       cfg.vref_max)))


def set_phy(env, latency, jitter=0):
    env.latency = latency
    env.jitter = jitter


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_exact_random_eyes(dut):
    """Random sweep settings and eyes without noise, against the reference."""
    rng = random.Random(1)
    env = CatEnv(dut, 1)
    await env.begin(SweepConfig())
    passed = 0
    trainings = 30
    for index in range(trainings):
        cfg = random_config(rng)
        env.configure(cfg)
        set_phy(env, rng.randint(1, 5), rng.choice((0, 0, 3)))
        shape = eye_in_range(rng, cfg, noise=False)
        observed = await env.train(index % 2, shape.passes)
        expected = compare(env, f"training {index} {cfg} {shape}", cfg, shape, observed)
        passed += not expected.failed
    dut._log.info("%d of %d trainings succeeded", passed, trainings)
    assert passed >= trainings // 2, "too few passing eyes to exercise the fine pass"
    finish(env)


@cocotb.test()
async def test_tie_rules(dut):
    """Equal windows within a code, between codes, in the code run and in the fine pass."""
    cfg = SweepConfig(vref_min=8, vref_max=24, vref_step=4, tap_step=4, min_width=3, patterns=2,
                      **FAST)
    env = CatEnv(dut, 10)
    await env.begin(cfg)
    set_phy(env, 2)
    cases = [
        ("two runs in one code", block([4, 8, 12], [16]) + block([32, 36, 40], [16])
         + block(range(5, 12), [16])),
        ("two widest codes", block([0, 4, 8], [12]) + block([40, 44, 48], [20])
         + block(range(0, 10), [12])),
        ("two code runs", block([16, 20, 24], [8, 12, 20, 24]) + block(range(17, 29), [10])),
        ("window beside the centre", block([16, 20, 24, 28], [12]) + block([20], [16])
         + block([40, 44], [16]) + block([16, 20, 24], [20]) + block(range(14, 30), [12])),
        ("two fine runs", block([8, 12], [16]) + block(range(2, 7), [16])
         + block(range(9, 13), [16])),
        ("run reaching tap 63", block([52, 56, 60], [16, 20]) + block(range(40, 64), [18])),
    ]
    for index, (label, points) in enumerate(cases):
        observed = await env.train(index % 2, Table(points).passes)
        compare(env, label, cfg, Table(points), observed)
    finish(env)


@cocotb.test()
async def test_random_tables(dut):
    """Speckled pass tables with many runs and ties, against the reference."""
    rng = random.Random(11)
    env = CatEnv(dut, 11)
    await env.begin(SweepConfig())
    set_phy(env, 2, 1)
    for index in range(24):
        vref_min = rng.randint(0, 90)
        cfg = SweepConfig(vref_min=vref_min, vref_max=vref_min + rng.randint(8, 30),
                          vref_step=rng.randint(2, 6), tap_step=rng.randint(2, 8),
                          min_width=rng.randint(1, 6), patterns=rng.randint(1, 4), **FAST)
        density = rng.choice((0.3, 0.5, 0.7, 0.9))
        points = [(tap, code) for tap in range(64) for code in range(vref_min, cfg.vref_max + 1)
                  if rng.random() < density]
        env.configure(cfg)
        observed = await env.train(index % 2, Table(points).passes)
        compare(env, f"table {index} density {density} {cfg}", cfg, Table(points), observed)
    finish(env)


@cocotb.test()
async def test_accuracy(dut):
    """Trained delay within one tap of the eye centre over noisy eyes."""
    rng = random.Random(2)
    cfg = SweepConfig(**FAST)
    env = CatEnv(dut, 2)
    await env.begin(cfg)
    set_phy(env, 1)
    hits = 0
    for index in range(ACCURACY_EYES):
        shape = eye.random_eye(rng, noise=True)
        observed = await env.train(index % 2, shape.passes)
        compare(env, f"eye {index} {shape}", cfg, shape, observed)
        if observed.result is not None and not observed.result[0]:
            hits += eye.delay_hit(shape, observed.result[1])
    percent = 100.0 * hits / ACCURACY_EYES
    figures.report(f"catrain_accuracy_percent={percent:.1f} eyes={ACCURACY_EYES} "
                   f"target={ACCURACY_TARGET:.0f}")
    assert percent >= ACCURACY_TARGET, f"accuracy {percent:.1f} % below {ACCURACY_TARGET} %"
    finish(env)


@cocotb.test()
async def test_margin_stops(dut):
    """Sessions stopped by the margin resume where they stopped."""
    rng = random.Random(3)
    cfg = SweepConfig(vref_settle=3, delay_settle=2)
    env = CatEnv(dut, 3)
    await env.begin(cfg)
    set_phy(env, 2, 2)
    policy = Policy(stop_range=(30, 700), glitch=0.002, low_start=0.1)
    oracles = [eye.random_eye(rng, noise=True) for _ in range(5)]
    first = coarse_points(cfg) * cfg.patterns
    oracles.append(eye.PhasedEye(eye.ClosedEye(), eye.random_eye(rng, noise=True), first))
    oracles.append(eye.ClosedEye())
    empty = 0
    for index, oracle in enumerate(oracles):
        observed = await env.train(index % 2, oracle.passes, policy)
        compare(env, f"stopped training {index}", cfg, oracle, observed)
        empty += observed.empty_sessions
        if observed.stops < 2:
            env.error(f"stopped training {index} ended after {observed.stops} margin stops")
        if index < 2:
            whole = await env.train(index % 2, oracle.passes)
            compare(env, f"whole training {index}", cfg, oracle, whole)
            if whole.sessions != 1 or whole.result != observed.result:
                env.error(f"whole training {index} {whole.result} in {whole.sessions} sessions, "
                          f"stopped training {observed.result}")
        dut._log.info("training %d: %d sessions, %d stops, %d cycles", index, observed.sessions,
                      observed.stops, observed.cycles)
    if empty == 0:
        env.error("no session began with the margin out")
    finish(env)


@cocotb.test()
async def test_stalled_sessions(dut):
    """Sessions that complete no point fail the attempt after the stated number."""
    rng = random.Random(14)
    cfg = SweepConfig(vref_settle=6, delay_settle=5)
    env = CatEnv(dut, 14)
    await env.begin(cfg)
    set_phy(env, 2, 1)
    wide = eye.Eye(tc=32, vc=64, half_width=12, slope=8, shear=0)
    stalled = 2 * STALL_SESSIONS + 1

    # Margin out at every rise, or lost inside the settle time
    for label, policy in (("margin out at the rise", Policy(low_start=1.0)),
                          ("margin lost while settling", Policy(stop_range=(1, 4)))):
        for rank in (0, 1):
            observed = await env.train(rank, wide.passes, policy)
            if observed.result is None or not observed.result[0]:
                env.error(f"{label}, rank {rank}: result {observed.result}, expected a failure")
            if observed.points:
                env.error(f"{label}, rank {rank}: {len(observed.points)} points sent")
            if observed.attempt_fails != [0]:
                env.error(f"{label}, rank {rank}: cat_attempt_fail after "
                          f"{observed.attempt_fails} points, expected after [0]")
            if observed.sessions != stalled:
                env.error(f"{label}, rank {rank}: {observed.sessions} sessions, "
                          f"expected {stalled}")

    # One stalled session short of the limit, then the limit itself with a
    # retry that sweeps in full
    shape = eye.random_eye(rng, noise=True)
    observed = await env.train(0, shape.passes, Policy(low_first=STALL_SESSIONS - 1))
    compare(env, "stalled below the limit", cfg, shape, observed)
    if observed.sessions != STALL_SESSIONS:
        env.error(f"stalled below the limit: {observed.sessions} sessions, "
                  f"expected {STALL_SESSIONS}")
    expected = catref.train(cfg, wide.passes)
    observed = await env.train(1, wide.passes, Policy(low_first=STALL_SESSIONS + 1))
    if observed.attempt_fails != [0]:
        env.error(f"stalled at the limit: cat_attempt_fail after {observed.attempt_fails} "
                  "points, expected after [0]")
    if expected.attempts[0].failed or observed.result is None:
        env.error(f"stalled at the limit: reference attempt failed or no result "
                  f"{observed.result}")
    elif observed.result != (0, expected.tap, expected.vref, expected.width):
        env.error(f"stalled at the limit: result {observed.result}, expected "
                  f"{(0, expected.tap, expected.vref, expected.width)}")
    if observed.points != expected.points:
        env.error(f"stalled at the limit: {len(observed.points)} points, "
                  f"expected {len(expected.points)}")
    if observed.sessions != STALL_SESSIONS + 2:
        env.error(f"stalled at the limit: {observed.sessions} sessions, "
                  f"expected {STALL_SESSIONS + 2}")
    finish(env)


@cocotb.test()
async def test_restart_clears_place(dut):
    """A start after a stopped session begins the sweep again."""
    rng = random.Random(4)
    cfg = SweepConfig(**FAST)
    env = CatEnv(dut, 4)
    await env.begin(cfg)
    set_phy(env, 2)
    policy = Policy(stop_range=(300, 900))
    for rank_first, rank_next in ((0, 1), (1, 1), (0, 0)):
        partial = eye.random_eye(rng, noise=True)
        await env.train(rank_first, partial.passes, policy,
                        cut=lambda training, cycle: training.state == "between")
        await env.idle(5)
        shape = eye.random_eye(rng, noise=True)
        observed = await env.train(rank_next, shape.passes)
        compare(env, f"restart on rank {rank_next}", cfg, shape, observed)
    finish(env)


@cocotb.test()
async def test_start_after_abort(dut):
    """Run dropped inside a point with its samples lost, then a new start."""
    rng = random.Random(12)
    cfg = SweepConfig(vref_min=20, vref_max=100, vref_step=8, vref_settle=2, delay_settle=1)
    env = CatEnv(dut, 12)
    await env.begin(cfg)
    set_phy(env, 4, 2)
    coarse = coarse_points(cfg) * cfg.patterns
    for abort_after in (9, 301, coarse + 41, coarse + 250):
        shape = dataclasses.replace(eye.random_eye(rng, noise=True), vc=rng.randint(40, 80))
        observed = await env.train(rng.randint(0, 1), shape.passes, Policy(abort_after=abort_after))
        if observed.result is not None:
            env.error(f"abort after {abort_after} patterns: the training ended first")
        shape = dataclasses.replace(eye.random_eye(rng, noise=True), vc=rng.randint(40, 80))
        observed = await env.train(rng.randint(0, 1), shape.passes)
        compare(env, f"training after an abort at pattern {abort_after}", cfg, shape, observed)
    finish(env)


@cocotb.test()
async def test_closed_and_narrow(dut):
    """Eyes that fail both attempts, and a retry that succeeds."""
    rng = random.Random(5)
    cfg = SweepConfig(**FAST)
    env = CatEnv(dut, 5)
    await env.begin(cfg)
    set_phy(env, 3, 1)
    coarse = coarse_points(cfg)
    wide = eye.Eye(tc=32, vc=64, half_width=12, slope=8, shear=0)
    cases = [
        ("closed", cfg, eye.ClosedEye(), True, 2 * coarse),
        ("narrow", cfg, eye.narrow_eye(rng, 4, 4), True, 2 * (coarse + 64)),
        ("narrow at width 20", dataclasses.replace(cfg, min_width=20),
         eye.narrow_eye(rng, 20, 4), True, 2 * (coarse + 64)),
        ("closing before the fine pass", cfg,
         eye.PhasedEye(wide, eye.ClosedEye(), coarse * cfg.patterns), True, 2 * coarse + 64),
        ("opening for the retry", cfg,
         eye.PhasedEye(eye.ClosedEye(), wide, coarse * cfg.patterns), False, 2 * coarse + 64),
    ]
    for index, (label, case_cfg, oracle, fails, points) in enumerate(cases):
        env.configure(case_cfg)
        observed = await env.train(index % 2, oracle.passes)
        compare(env, label, case_cfg, oracle, observed)
        if observed.result is None or bool(observed.result[0]) != fails:
            env.error(f"{label}: result {observed.result}, expected fail {fails}")
        if len(observed.points) != points:
            env.error(f"{label}: {len(observed.points)} points, expected {points}")
    finish(env)


@cocotb.test()
async def test_attempt_fail_pulse(dut):
    """cat_attempt_fail pulses once where a first attempt fails and the retry
    starts, with sessions stopped by the margin, and never for a first
    attempt that passes."""
    rng = random.Random(13)
    cfg = SweepConfig(**FAST)
    env = CatEnv(dut, 13)
    await env.begin(cfg)
    set_phy(env, 2, 1)
    coarse = coarse_points(cfg)
    wide = eye.Eye(tc=32, vc=64, half_width=12, slope=8, shear=0)
    cases = [
        ("open eye", cfg, wide, []),
        ("closed", cfg, eye.ClosedEye(), [coarse]),
        ("narrow", cfg, eye.narrow_eye(rng, 4, 4), [coarse + 64]),
        ("opening for the retry", cfg,
         eye.PhasedEye(eye.ClosedEye(), wide, coarse * cfg.patterns), [coarse]),
        ("no code", dataclasses.replace(cfg, vref_min=90, vref_max=80), wide, [0]),
    ]
    for policy in (Policy(), Policy(stop_range=(40, 400))):
        for index, (label, case_cfg, oracle, pulses) in enumerate(cases):
            env.configure(case_cfg)
            observed = await env.train(index % 2, oracle.passes, policy)
            compare(env, label, case_cfg, oracle, observed)
            if observed.attempt_fails != pulses:
                env.error(f"{label}: cat_attempt_fail after {observed.attempt_fails} points, "
                          f"expected after {pulses}")
    finish(env)


@cocotb.test()
async def test_settle_and_rate(dut):
    """Settle times, back-to-back patterns and return latency on the port."""
    base = SweepConfig(vref_min=40, vref_max=80, vref_step=8, tap_step=8)
    env = CatEnv(dut, 6)
    await env.begin(base)
    shape = eye.Eye(tc=30, vc=60, half_width=12, slope=8, shear=2, noise=True, seed=6)
    cases = [
        (16, 8, 4, 1, 0),
        (16, 8, 4, 4, 3),
        (0, 0, 4, 1, 0),
        (3, 30, 1, 2, 1),
        (200, 2, 15, 3, 0),
        (1, 1, 4, 6, 2),
        (5, 3, 4, 20, 8),
    ]
    policy = Policy(stop_range=(100, 500))
    for index, (vref_settle, delay_settle, patterns, latency, jitter) in enumerate(cases):
        cfg = dataclasses.replace(base, vref_settle=vref_settle, delay_settle=delay_settle,
                                  patterns=patterns)
        env.configure(cfg)
        set_phy(env, latency, jitter)
        observed = await env.train(index % 2, shape.passes, policy)
        compare(env, f"settle case {index}", cfg, shape, observed)
        training_slack = env.last_training
        for name in ("tap", "code"):
            if not training_slack.settle_slack[name]:
                env.error(f"settle case {index}: no {name} change was checked")
        if len(training_slack.rise_slack) < 2:
            env.error(f"settle case {index}: fewer than two run rises were checked")
        slack = training_slack.settle_slack
        dut._log.info("settle case %d: cycles past the settle time, tap %d to %d, code %d to %d, "
                      "run rise %d to %d", index, min(slack["tap"]), max(slack["tap"]),
                      min(slack["code"]), max(slack["code"]), min(training_slack.rise_slack),
                      max(training_slack.rise_slack))
    finish(env)


@cocotb.test()
async def test_reset_mid_sweep(dut):
    """Reset in the coarse pass, the fine pass, between sessions and at the end."""
    rng = random.Random(7)
    cfg = SweepConfig(vref_min=20, vref_max=100, vref_step=8, tap_step=4, vref_settle=2,
                      delay_settle=2)
    env = CatEnv(dut, 7)
    await env.begin(cfg)
    set_phy(env, 3, 1)
    coarse = coarse_points(cfg) * cfg.patterns
    cuts = [
        ("coarse pass", lambda t, n: t.sequence > 200 and t.sequence % cfg.patterns == 1),
        ("fine pass", lambda t, n: t.sequence > coarse + 40 and t.sequence % cfg.patterns == 2),
        ("between sessions", lambda t, n: t.state == "between"),
        ("after the result", lambda t, n: t.done_cycle is not None),
    ]
    for label, cut in cuts:
        shape = dataclasses.replace(eye.random_eye(rng, noise=True), vc=rng.randint(40, 80))
        policy = Policy(stop_range=(400, 900)) if label == "between sessions" else Policy()
        observed = await env.train(rng.randint(0, 1), shape.passes, policy, cut=cut)
        if observed.result is not None and label != "after the result":
            env.error(f"reset in the {label}: training ended before the reset")
        await env.reset(rng.randint(1, 4))
        await env.idle(20)
        shape = dataclasses.replace(eye.random_eye(rng, noise=True), vc=rng.randint(40, 80))
        observed = await env.train(rng.randint(0, 1), shape.passes)
        compare(env, f"training after a reset in the {label}", cfg, shape, observed)
    finish(env)


@cocotb.test()
async def test_sweep_corners(dut):
    """Edge settings of CAT_CFG0 and CAT_CFG1."""
    cfg = SweepConfig(**FAST)
    env = CatEnv(dut, 8)
    await env.begin(cfg)
    set_phy(env, 2)
    flat = eye.Eye(tc=30, vc=60, half_width=10, slope=4, shear=0)
    top = eye.Eye(tc=30, vc=120, half_width=10, slope=4, shear=1)
    cases = [
        ("step zero", dataclasses.replace(cfg, vref_min=60, vref_max=100, vref_step=0,
                                          tap_step=8), flat),
        ("no code", dataclasses.replace(cfg, vref_min=90, vref_max=80), flat),
        ("single top code", dataclasses.replace(cfg, vref_min=127, vref_max=127,
                                                vref_step=15), top),
        ("codes stop below 128", dataclasses.replace(cfg, vref_min=116, vref_max=127), top),
        ("tap step 15", dataclasses.replace(cfg, tap_step=15), flat),
        ("tap step 1", dataclasses.replace(cfg, vref_min=50, vref_max=70, tap_step=1), flat),
        ("one pattern", dataclasses.replace(cfg, patterns=1), flat),
        ("fifteen patterns", dataclasses.replace(cfg, vref_min=40, vref_max=80, patterns=15),
         flat),
        ("width 63 at MIN_WIDTH 63",
         dataclasses.replace(cfg, vref_min=60, vref_max=68, min_width=63),
         Table([(tap, code) for tap in range(63) for code in range(60, 69)])),
        ("window at tap 63", dataclasses.replace(cfg, vref_min=60, vref_max=68),
         Table([(tap, code) for tap in range(50, 64) for code in range(60, 69)])),
    ]
    for index, (label, case_cfg, oracle) in enumerate(cases):
        env.configure(case_cfg)
        observed = await env.train(index % 2, oracle.passes)
        compare(env, label, case_cfg, oracle, observed)
    finish(env)


@cocotb.test()
async def test_delay_released_between_sessions(dut):
    """cat_delay_valid is low by the cycle after run falls."""
    rng = random.Random(9)
    cfg = SweepConfig(**FAST)
    env = CatEnv(dut, 9)
    await env.begin(cfg)
    set_phy(env, 2)
    shape = eye.random_eye(rng, noise=True)
    observed = await env.train(0, shape.passes, Policy(stop_range=(200, 800)))
    compare(env, "stopped training", cfg, shape, observed)
    if env.delay_held:
        env.error(f"cat_delay_valid high in {env.delay_held} cycles after run was low")
    finish(env)


@cocotb.test()
async def test_full_code_table(dut):
    """Sweeps of all 32 codes in which every code passes at the centre tap,
    so the longest run of codes fills the table."""
    cfg = SweepConfig(**FAST)
    env = CatEnv(dut, 10)
    await env.begin(cfg)
    set_phy(env, 2)
    open_eye = Table(block(range(8, 49), range(128)))
    cases = [
        ("codes 0 to 62", dataclasses.replace(cfg, vref_min=0, vref_max=62, vref_step=2,
                                              tap_step=8)),
        ("codes 3 to 127", dataclasses.replace(cfg, vref_min=3, vref_max=127, vref_step=4,
                                               tap_step=8)),
        ("codes 10 to 103 of 120", dataclasses.replace(cfg, vref_min=10, vref_max=120,
                                                       vref_step=3, tap_step=8)),
    ]
    for index, (label, case_cfg) in enumerate(cases):
        assert len(case_cfg.codes()) == 32, f"{label}: {len(case_cfg.codes())} codes"
        env.configure(case_cfg)
        observed = await env.train(index % 2, open_eye.passes)
        expected = compare(env, label, case_cfg, open_eye, observed)
        assert not expected.failed, f"{label}: the reference training failed"
    finish(env)
