# =============================================================================
# dqtrain_tb.py : cocotb tests of the DQ training engine
# =============================================================================

import dataclasses
import random

import cocotb

from dqtrain_env import MR, RD, WR, DqtConfig, DqtEnv, Policy, Timing, random_lanes
from pdm_tb import dqeye, figures

# Settle times of one or two cycles keep the long runs short. The stand-ins
# do not depend on them, so results are unchanged.
FAST = {"vref_settle": 2, "delay_settle": 1, "lev_settle": 2}

ACCURACY_EYES   = 200
ACCURACY_TARGET = 95.0

STEP_NAMES = {dqeye.STEP_LEVELING: "leveling", dqeye.STEP_READ: "read eye",
              dqeye.STEP_WRITE: "write eye"}

# Logged step of a baseline that the tracker gave up
STEP_BASELINE = 0


# -----------------------------------------------------------------------------
# Expected outcome
# -----------------------------------------------------------------------------
def expected_attempt(cfg, lanes, samples):
    """(step, failing lanes, results) of one attempt, step 0 when it passes.
    Leveling is judged from the samples the PHY stand-in returned."""
    count = max(cfg.lev_samples, 1)
    run = max(cfg.lev_run, 1)
    levels = []
    for lane in range(2):
        taps = samples[lane]
        high = [dqeye.reads_high(taps.get(tap, []), count) for tap in range(64)]
        levels.append(dqeye.expected_level(high, run))
    failing = [lane for lane in range(2) if levels[lane] is None]
    if failing:
        return dqeye.STEP_LEVELING, failing, None
    reads = [dqeye.expected_read(cfg.read_sweep(), lanes.read[lane].passes) for lane in range(2)]
    failing = [lane for lane in range(2) if reads[lane].failed]
    if failing:
        return dqeye.STEP_READ, failing, None
    write = dqeye.expected_write(cfg.write_sweep(), [eye.passes for eye in lanes.write])
    if write.failed:
        failing = [lane for lane, result in enumerate(write.lanes) if result.failed]
        return dqeye.STEP_WRITE, failing or [0, 1], None
    return 0, [], {"wl": levels, "rd": [result.delay for result in reads],
                   "rd_vref": [result.vref for result in reads], "wr": write.delays,
                   "vref_dq": write.vref}


def compare(env, label, lanes, observed, first=None):
    """Check a training against the expected outcome of each attempt and
    return the results of the last one, None when it fails. first holds the
    eyes of the first attempt where they differ from those of the repeat."""
    cfg = env.cfg
    if not observed.done:
        env.error(f"{label}: the training gave no result")
        return None
    expected = [expected_attempt(cfg, first if first is not None and index == 0 else lanes,
                                 samples) for index, samples in enumerate(observed.samples)]
    first_step, first_lanes, _ = expected[0]
    if first_step and len(observed.attempt_fails) == 0:
        env.error(f"{label}: {STEP_NAMES[first_step]} should fail the first attempt")
        return None
    for index, (step, lane, _) in enumerate(observed.attempt_fails):
        want_step, want_lanes, _ = expected[index]
        if (step, lane in want_lanes) != (want_step, True):
            env.error(f"{label}: attempt {index + 1} failed with step {step} lane {lane}, "
                      f"expected step {want_step} on lanes {want_lanes}")
    step, failing, results = expected[-1]
    if bool(step) != observed.failed:
        env.error(f"{label}: rank fail {int(observed.failed)}, expected step {step}")
        return None
    if step:
        if (observed.fail_step, observed.fail_lane in failing) != (step, True):
            env.error(f"{label}: failed with step {observed.fail_step} lane "
                      f"{observed.fail_lane}, expected step {step} on lanes {failing}")
        return None
    seen = observed.results
    got = {"wl": [seen["wl"] & 63, seen["wl"] >> 6], "wr": [seen["wr"] & 63, seen["wr"] >> 6],
           "rd": [seen["rd"] & 63, seen["rd"] >> 6],
           "rd_vref": [seen["rd_vref"] & 127, seen["rd_vref"] >> 7], "vref_dq": seen["vref_dq"]}
    for name, value in results.items():
        if got[name] != value:
            env.error(f"{label}: {name} {got[name]}, expected {value}")
    if seen["base"] != observed.baseline:
        env.error(f"{label}: baseline {seen['base']}, the tracker returned {observed.baseline}")
    training = env.last
    if training.vref_writes and training.vref_writes[-1] != results["vref_dq"]:
        env.error(f"{label}: last VREF_DQ write {training.vref_writes[-1]}, chosen "
                  f"{results['vref_dq']}")
    return got


def finish(env):
    assert not env.errors, f"{len(env.errors)} errors, first: {env.errors[0]}"


def random_config(rng):
    vref_min = rng.randint(0, 40)
    wr_min = rng.randint(0, 40)
    return DqtConfig(
        lev_samples=rng.randint(0, 4), lev_run=rng.randint(0, 6), lev_settle=rng.randint(0, 6),
        delay_settle=rng.randint(0, 5), vref_settle=rng.randint(0, 5),
        rd_vref_min=vref_min, rd_vref_max=rng.randint(90, 127), rd_vref_step=rng.randint(4, 10),
        tap_step=rng.randint(2, 8), min_width=rng.randint(2, 12),
        wr_vref_min=wr_min, wr_vref_max=rng.randint(90, 127), wr_vref_step=rng.randint(4, 10),
        patterns=rng.randint(1, 3), rd_pat_a=rng.randrange(256), rd_pat_b=rng.randrange(256))


async def run(env, rank, lanes, label, **options):
    observed = await env.train(rank, lanes, **options)
    return observed, compare(env, label, lanes, observed)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_accuracy(dut):
    """Leveling, read eye and write eye of 200 random eyes per lane, each
    against the model's edge or centre within one tap, and every result
    against the expected sweep."""
    rng = random.Random(24)
    cfg = DqtConfig(rd_vref_step=8, wr_vref_step=8, **FAST)
    env = DqtEnv(dut, 24)
    await env.begin(cfg, Timing(read_latency=4, osc_latency=8))
    hits = {name: [0, 0] for name in ("leveling", "read", "write")}
    for index in range(ACCURACY_EYES):
        lanes = random_lanes(rng)
        _, got = await run(env, index % 2, lanes, f"eye {index}")
        if got is None:
            continue
        for lane in range(2):
            hits["leveling"][lane] += dqeye.delay_hit(lanes.edges[lane].edge, got["wl"][lane])
            hits["read"][lane] += dqeye.delay_hit(lanes.read[lane].centre_delay, got["rd"][lane])
            hits["write"][lane] += dqeye.delay_hit(lanes.write[lane].centre_delay,
                                                   got["wr"][lane])
    low = []
    for name, counts in hits.items():
        for lane in range(2):
            percent = 100.0 * counts[lane] / ACCURACY_EYES
            figures.report(f"dqtrain_{name}_accuracy_percent lane={lane} {percent:.1f} "
                           f"eyes={ACCURACY_EYES} target={ACCURACY_TARGET:.0f}")
            if percent < ACCURACY_TARGET:
                low.append(f"{name} lane {lane} {percent:.1f} %")
    assert not low, f"accuracy below {ACCURACY_TARGET} %: {low}"
    finish(env)


@cocotb.test()
async def test_random_settings(dut):
    """Random sweep settings, permits, latencies and waiting refreshes,
    against the expected sweep."""
    rng = random.Random(5)
    env = DqtEnv(dut, 5)
    await env.begin(DqtConfig(**FAST))
    passed = 0
    trainings = 12
    for index in range(trainings):
        env.configure(random_config(rng))
        env.timing = Timing.random(rng)
        policy = Policy(pending=rng.choice((0.0, 0.01, 0.05)))
        _, got = await run(env, rng.randrange(2), random_lanes(rng), f"training {index} "
                           f"{env.cfg}", policy=policy)
        passed += got is not None
    dut._log.info("%d of %d trainings passed", passed, trainings)
    assert passed >= trainings // 2, "too few passing trainings to reach the write eye"
    finish(env)


@cocotb.test()
async def test_permit_lead(dut):
    """Permits that rise as soon as the spacing allows, with no waiting
    refresh: a permit seen in cycle c holds for an accept in c + 2, so every
    command must clear its rules, many of them with no cycle to spare."""
    rng = random.Random(13)
    env = DqtEnv(dut, 13)
    await env.begin(DqtConfig(rd_vref_step=15, wr_vref_step=15, tap_step=8, patterns=2,
                              **FAST))
    for index in range(6):
        gaps = {(a, b): rng.randint(5, 12) for a in (MR, RD, WR) for b in (MR, RD, WR)}
        env.timing = Timing(gaps=gaps, read_latency=rng.randint(2, 12))
        await run(env, index % 2, random_lanes(rng), f"lead {index}")
    dut._log.info("%d commands at the first cycle their rules allow", env.stats["tight"])
    finish(env)
    assert env.stats["tight"] >= 200, f"only {env.stats['tight']} commands without slack"


@cocotb.test()
async def test_refresh_in_point(dut):
    """Refreshes that start to wait inside long points: the trainer holds
    the rest of the point until the refresh has gone, and the results are
    unchanged."""
    rng = random.Random(14)
    env = DqtEnv(dut, 14)
    await env.begin(DqtConfig(rd_vref_step=15, wr_vref_step=15, tap_step=8, patterns=4,
                              **FAST))
    for index in range(6):
        env.timing = Timing.random(rng)
        policy = Policy(pending=rng.choice((0.02, 0.05)))
        await run(env, index % 2, random_lanes(rng), f"in point {index}", policy=policy)
    dut._log.info("%d refreshes inside a point", env.stats["refresh_in_point"])
    finish(env)
    assert env.stats["refresh_in_point"] >= 50, \
        f"only {env.stats['refresh_in_point']} refreshes inside a point"


@cocotb.test()
async def test_refresh_at_leveling_exit(dut):
    """A refresh of the other rank starts to wait at the end of every
    leveling tap with the margin in: the exit after the last tap waits until
    the refresh has gone, and the results are unchanged."""
    rng = random.Random(21)
    env = DqtEnv(dut, 21)
    await env.begin(DqtConfig(rd_vref_step=15, wr_vref_step=15, tap_step=8, **FAST))
    for index in range(16):
        env.timing = Timing.random(rng)
        await run(env, index % 2, random_lanes(rng), f"exit {index}",
                  policy=Policy(tap_refresh=True))
    dut._log.info("%d leveling exits behind a refresh", env.stats["exit_behind_refresh"])
    finish(env)
    assert env.stats["exit_behind_refresh"] >= 8, \
        f"only {env.stats['exit_behind_refresh']} leveling exits behind a refresh"


@cocotb.test()
async def test_closed_lanes(dut):
    """A lane without a leveling run, a read eye or a write eye fails its step
    with that lane, the whole training runs once more and the rank fails."""
    rng = random.Random(7)
    env = DqtEnv(dut, 7)
    await env.begin(DqtConfig(rd_vref_step=8, wr_vref_step=8, **FAST))
    for step in (dqeye.STEP_LEVELING, dqeye.STEP_READ, dqeye.STEP_WRITE):
        for lane in range(2):
            lanes = random_lanes(rng)
            if step == dqeye.STEP_LEVELING:
                lanes.edges[lane] = dqeye.LevelEdge(70)
            elif step == dqeye.STEP_READ:
                lanes.read[lane] = dqeye.ClosedLaneEye()
            else:
                lanes.write[lane] = dqeye.ClosedLaneEye()
            label = f"{STEP_NAMES[step]} closed on lane {lane}"
            observed, _ = await run(env, lane, lanes, label)
            if not observed.failed or (observed.fail_step, observed.fail_lane) != (step, lane):
                env.error(f"{label}: fail {observed.failed} step {observed.fail_step} lane "
                          f"{observed.fail_lane}")
            if [entry[:2] for entry in observed.attempt_fails] != [(step, lane)] * 2:
                env.error(f"{label}: attempts {observed.attempt_fails}")
            # The repeat starts again with leveling from tap 0.
            if len(observed.bursts) != 2 or not observed.bursts[1] or \
                    observed.bursts[1][0][0] != 0:
                env.error(f"{label}: the second attempt did not level from tap 0")
    finish(env)


@cocotb.test()
async def test_retry_passes(dut):
    """A first attempt that fails, on each step in turn, is repeated in full,
    and the repeat's results are kept."""
    rng = random.Random(8)
    env = DqtEnv(dut, 8)
    await env.begin(DqtConfig(rd_vref_step=8, wr_vref_step=8, **FAST))
    for step in (dqeye.STEP_LEVELING, dqeye.STEP_READ, dqeye.STEP_WRITE):
        lanes = random_lanes(rng)
        good = dataclasses.replace(lanes, read=list(lanes.read), write=list(lanes.write),
                                   edges=list(lanes.edges))
        lane = rng.randrange(2)
        if step == dqeye.STEP_LEVELING:
            lanes.edges[lane] = dqeye.LevelEdge(70)
        elif step == dqeye.STEP_READ:
            lanes.read[lane] = dqeye.ClosedLaneEye()
        else:
            lanes.write[lane] = dqeye.ClosedLaneEye()

        def reopen(env, attempt, good=good):
            env.lanes.read[:] = good.read
            env.lanes.write[:] = good.write
            env.lanes.edges[:] = good.edges

        closed = dataclasses.replace(lanes, read=list(lanes.read), write=list(lanes.write),
                                     edges=list(lanes.edges))
        label = f"{STEP_NAMES[step]} closed on lane {lane} in the first attempt"
        observed = await env.train(rank=lane, lanes=lanes, switch=reopen)
        if [entry[:2] for entry in observed.attempt_fails] != [(step, lane)]:
            env.error(f"{label}: attempts {observed.attempt_fails}")
        if compare(env, label, good, observed, first=closed) is None:
            env.error(f"{label}: the repeat did not pass")
    finish(env)


@cocotb.test()
async def test_leveling_sessions(dut):
    """The refresh margin runs out inside leveling: the engine leaves
    leveling after the tap, waits for the margin, enters again and resumes
    at the saved tap, and the result is unchanged."""
    rng = random.Random(9)
    env = DqtEnv(dut, 9)
    await env.begin(DqtConfig(lev_samples=3, lev_settle=3, rd_vref_step=15, wr_vref_step=15,
                              vref_settle=2, delay_settle=1))
    cuts = 0
    for index in range(10):
        lanes = random_lanes(rng)
        # Late edges give long sweeps, so a session is cut several times.
        lanes.edges = [dqeye.LevelEdge(rng.randint(40, 59)) for _ in range(2)]
        policy = Policy(cut_range=(5, 120), recover_range=(2, 60), pending=0.01)
        observed, _ = await run(env, index % 2, lanes, f"sessions {index}", policy=policy)
        cuts += observed.cuts
        if observed.entries < observed.cuts:
            env.error(f"sessions {index}: {observed.entries} entries for {observed.cuts} cuts")
    dut._log.info("%d sessions cut by the margin", cuts)
    assert cuts >= 20, f"only {cuts} sessions cut"
    finish(env)


@cocotb.test()
async def test_leveling_long_settle(dut):
    """The refresh margin runs out inside the LEV_SETTLE wait of every
    session, as at the slowest set point at the hot rate: every session is
    entered from its own pull-in, runs one tap and resumes at the next, and
    the result is unchanged."""
    rng = random.Random(14)
    env = DqtEnv(dut, 14)
    settle = 40
    await env.begin(DqtConfig(lev_samples=3, lev_settle=settle, rd_vref_step=15,
                              wr_vref_step=15, vref_settle=2, delay_settle=1))
    for index in range(4):
        lanes = random_lanes(rng)
        lanes.edges = [dqeye.LevelEdge(rng.randint(20, 40)) for _ in range(2)]
        policy = Policy(cut_range=(1, settle - 8), recover_range=(2, 30), pending=0.01)
        observed, _ = await run(env, index % 2, lanes, f"long settle {index}", policy=policy)
        taps = len(observed.bursts[-1])
        if observed.entries < taps:
            env.error(f"long settle {index}: {observed.entries} sessions for {taps} taps")
    finish(env)


@cocotb.test()
async def test_baseline_pullin(dut):
    """Refresh is pulled in ahead of every oscillator baseline request and
    released before it, also when the run falls while the count is awaited
    and the request is repeated, and the baseline is the returned count."""
    rng = random.Random(13)
    env = DqtEnv(dut, 13)
    await env.begin(DqtConfig(rd_vref_step=15, wr_vref_step=15, **FAST),
                    timing=Timing(osc_latency=300))
    requests = 0
    trainings = 8
    for index in range(trainings):
        policy = Policy(pending=0.01, pullin_range=(20, 150), run_drop=0.002,
                        drop_range=(1, 40))
        observed, _ = await run(env, index % 2, random_lanes(rng), f"baseline {index}",
                                policy=policy)
        requests += observed.baseline_requests
    dut._log.info("%d baseline requests in %d trainings", requests, trainings)
    assert requests > trainings, f"only {requests} baseline requests"
    finish(env)


@cocotb.test()
async def test_run_drops(dut):
    """fsw_dqt_run falls at random, inside points and between them: nothing
    goes out while it is low, points in progress are run again and the
    results are unchanged."""
    rng = random.Random(10)
    env = DqtEnv(dut, 10)
    await env.begin(DqtConfig(rd_vref_step=12, wr_vref_step=12, patterns=2, **FAST))
    drops = 0
    for index in range(8):
        env.timing = Timing.random(rng)
        policy = Policy(run_drop=0.003, drop_range=(1, 40), pending=0.01,
                        cut_range=(20, 200) if index % 2 else None)
        observed, _ = await run(env, index % 2, random_lanes(rng), f"drops {index}",
                                policy=policy)
        drops += observed.drops
    dut._log.info("%d run drops", drops)
    assert drops >= 40, f"only {drops} run drops"
    finish(env)


@cocotb.test()
async def test_reset_mid_training(dut):
    """Reset at random cycles of a training, from random initial state:
    every output is idle in and after reset, and a new training then gives
    the expected results."""
    rng = random.Random(11)
    env = DqtEnv(dut, 11)
    cfg = DqtConfig(rd_vref_step=15, wr_vref_step=15, **FAST)
    await env.begin(cfg)
    for index in range(6):
        lanes = random_lanes(rng)
        stop = rng.randint(10, 6000)

        def cut(training, cycle, stop=stop, begin=env.now):
            return cycle - begin >= stop

        await env.train(index % 2, lanes, policy=Policy(pending=0.01), cut=cut)
        await env.reset(rng.randint(1, 4))
        await env.idle(rng.randint(1, 10))
        await run(env, rng.randrange(2), random_lanes(rng), f"after reset {index}")
    finish(env)


@cocotb.test()
async def test_restart_mid_training(dut):
    """A start at random cycles of a training, on either rank and without a
    reset, as after an abort: a rank left in leveling is taken out of it
    first, the returns in flight are waited out and the new training gives
    the expected results."""
    rng = random.Random(12)
    env = DqtEnv(dut, 12)
    await env.begin(DqtConfig(rd_vref_step=15, wr_vref_step=15, **FAST))
    for index in range(8):
        stop = rng.randint(10, 4000) if index % 2 else rng.randint(10, 400)

        def cut(training, cycle, stop=stop, begin=env.now):
            return cycle - begin >= stop

        await env.train(rng.randrange(2), random_lanes(rng), policy=Policy(pending=0.01),
                        cut=cut)
        await run(env, rng.randrange(2), random_lanes(rng), f"restart {index}")
    finish(env)


@cocotb.test()
async def test_baseline_given_up(dut):
    """The tracker gives the baseline up after its late runs. The attempt
    fails with the baseline step on lane 0 and the whole training runs once
    more. A second give-up fails the rank, and a baseline that the repeat
    measures passes it with the repeat's results."""
    rng = random.Random(13)
    env = DqtEnv(dut, 13)
    await env.begin(DqtConfig(rd_vref_step=8, wr_vref_step=8, **FAST))
    checked = {1: 0, 2: 0}
    for index in range(6):
        lanes = random_lanes(rng)
        fails = 1 + index % 2
        env.base_fails = fails
        label = f"baseline given up {fails} times, training {index}"
        observed = await env.train(index % 2, lanes)
        expected = [expected_attempt(env.cfg, lanes, samples) for samples in observed.samples]
        if any(step for step, _, _ in expected):
            # An eye that fails its sweep never reaches the baseline
            env.base_fails = 0
            continue
        attempts = [entry[:2] for entry in observed.attempt_fails]
        if attempts != [(STEP_BASELINE, 0)] * fails:
            env.error(f"{label}: attempts {attempts}")
        if fails == 2:
            if not observed.failed or (observed.fail_step, observed.fail_lane) != \
                    (STEP_BASELINE, 0):
                env.error(f"{label}: fail {observed.failed} step {observed.fail_step} lane "
                          f"{observed.fail_lane}")
        elif observed.failed or observed.baseline is None:
            env.error(f"{label}: fail {observed.failed}, baseline {observed.baseline}")
        else:
            repeat = dataclasses.replace(observed, attempt_fails=[],
                                         samples=observed.samples[-1:])
            compare(env, label, lanes, repeat)
        if env.base_fails:
            env.error(f"{label}: {env.base_fails} baseline requests not made")
        checked[fails] += 1
    assert checked[1] >= 2 and checked[2] >= 2, f"too few trainings reached the baseline: {checked}"
    finish(env)


# -----------------------------------------------------------------------------
# Empty sweeps
# -----------------------------------------------------------------------------
class OpenLaneEye:
    def passes(self, delay, vref):
        return True


def failed_on_lane_zero(env, label, observed, step):
    """Both attempts and the rank fail on the step, logged on lane 0."""
    if [entry[:2] for entry in observed.attempt_fails] != [(step, 0)] * 2:
        env.error(f"{label}: attempts {observed.attempt_fails}, expected step {step} on lane 0 "
                  "twice")
    if not observed.failed or (observed.fail_step, observed.fail_lane) != (step, 0):
        env.error(f"{label}: fail {observed.failed} step {observed.fail_step} lane "
                  f"{observed.fail_lane}, expected step {step} lane 0")


@cocotb.test()
async def test_empty_code_range(dut):
    """A VREF range whose minimum lies above its maximum holds no code, so
    its coarse pass has no passing point on either lane. The step fails on
    lane 0 with no point or VREF_DQ write, twice, and the rank fails."""
    rng = random.Random(31)
    env = DqtEnv(dut, 31)
    await env.begin(DqtConfig(**FAST))
    for index in range(4):
        low = rng.randint(0, 100)
        high = rng.randint(low + 1, 127)
        if index % 2:
            step = dqeye.STEP_WRITE
            cfg = DqtConfig(rd_vref_step=12, wr_vref_min=high, wr_vref_max=low, **FAST)
            codes = cfg.write_sweep().codes()
        else:
            step = dqeye.STEP_READ
            cfg = DqtConfig(rd_vref_min=high, rd_vref_max=low, **FAST)
            codes = cfg.read_sweep().codes()
        if codes:
            env.error(f"range {high} to {low}: the model sweeps codes {codes}")
        env.configure(cfg)
        label = f"{STEP_NAMES[step]} from {high} to {low}"
        observed, _ = await run(env, index % 2, random_lanes(rng), label)
        failed_on_lane_zero(env, label, observed, step)
        points = observed.points["write" if step == dqeye.STEP_WRITE else "read"]
        if points:
            env.error(f"{label}: {points} points of the empty sweep")
        if step == dqeye.STEP_WRITE and env.last.vref_writes:
            env.error(f"{label}: VREF_DQ writes {env.last.vref_writes}")
    finish(env)


@cocotb.test()
async def test_no_patterns(dut):
    """A PATTERNS of zero issues no read, so every eye point passes whatever
    the eyes, and the results are those of eyes open at every point."""
    rng = random.Random(32)
    env = DqtEnv(dut, 32)
    await env.begin(DqtConfig(**FAST))
    for index in range(4):
        cfg = DqtConfig(rd_vref_min=rng.randint(0, 40), rd_vref_step=rng.randint(6, 15),
                        wr_vref_min=rng.randint(0, 40), wr_vref_step=rng.randint(6, 15),
                        tap_step=rng.randint(2, 8), min_width=rng.randint(2, 40), patterns=0,
                        **FAST)
        env.configure(cfg)
        lanes = random_lanes(rng)
        label = f"no patterns {index} {cfg}"
        observed = await env.train(index % 2, lanes)
        opened = dataclasses.replace(lanes, read=[OpenLaneEye()] * 2, write=[OpenLaneEye()] * 2)
        if compare(env, label, opened, observed) is None:
            env.error(f"{label}: the training did not pass")
        if observed.points != {"read": 0, "write": 0}:
            env.error(f"{label}: reads issued {observed.points}")
    finish(env)


@cocotb.test()
async def test_write_no_common_code(dut):
    """Write eyes whose lanes pass at codes far apart: each lane has its
    coarse window, but no code passes at the centre taps of both lanes, so
    the write eye fails on lane 0, twice, and the rank fails."""
    rng = random.Random(33)
    env = DqtEnv(dut, 33)
    cfg = DqtConfig(rd_vref_step=8, wr_vref_step=4, **FAST)
    await env.begin(cfg)
    for index in range(4):
        lanes = random_lanes(rng)
        low = dqeye.LaneEye(rng.randint(24, 40), rng.randint(30, 40), 12, rng.randint(16, 20))
        high = dqeye.LaneEye(rng.randint(24, 40), rng.randint(90, 100), 12, rng.randint(16, 20))
        lanes.write = [low, high] if index % 2 else [high, low]
        write = dqeye.expected_write(cfg.write_sweep(), [eye.passes for eye in lanes.write])
        windows = [dqeye.coarse_windows(cfg.write_sweep(), eye.passes) for eye in lanes.write]
        if not write.failed or write.lanes or not all(any(lane) for lane in windows):
            env.error(f"write eyes {lanes.write}: the model does not fail them on the code")
        label = f"write eyes apart {index}"
        observed, _ = await run(env, index % 2, lanes, label)
        failed_on_lane_zero(env, label, observed, dqeye.STEP_WRITE)
    finish(env)
