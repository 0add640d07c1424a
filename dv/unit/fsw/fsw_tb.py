# =============================================================================
# fsw_tb.py : cocotb tests of the initialization and set-point sequencer
# =============================================================================

import json
import os
from pathlib import Path

import cocotb

from fsw_checks import (Snapshot, check_abort_after, check_abort_before, check_done,
                        check_fatal, check_status, check_window, first, ranks_of)
from fsw_env import (MR_FIELDS, MRF_NAME, MRW, STATUS, ZQLATCH, ZQSTART, Behaviour, BenchError,
                     CAUSE_TIMEOUT, CAUSE_WRONG_TAG, Env, status_field)

INIT_LIMIT = 3000
SWITCH_LIMIT = 20000


# -----------------------------------------------------------------------------
# Common sequences
# -----------------------------------------------------------------------------
async def boot(dut, **settings):
    env = Env(dut, **settings)
    await env.reset()
    await env.run(2)
    env.init_start()
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    return env


def outcome(env):
    out = env.out
    return out["irq_done"] or out["irq_abort"] or out["irq_fatal"]


async def switch(env, target, *behaviours, refuse_at=(), init_at=()):
    """Request a switch and run to its outcome. Returns the request cycle and
    the state before it."""
    for behaviour in behaviours:
        env.phy.script.append(behaviour)
    before = Snapshot(env)
    env.request(target)
    await env.step()
    start = env.cycle
    for _ in range(SWITCH_LIMIT):
        await env.step()
        offset = env.cycle - start
        if offset in refuse_at:
            env.request(env.rng.randrange(4))
        if offset in init_at:
            env.init_start()
        if outcome(env):
            break
    else:
        raise BenchError(f"no outcome of the switch to SP{target} in {SWITCH_LIMIT} cycles")
    await env.run(6)
    return start, before


async def refused(env, target):
    """A refused request changes nothing but REFUSED."""
    word = env.out["status"]
    env.request(target)
    await env.step()
    start = env.cycle
    await env.run(8)
    pulses = env.find("irq_refused", start)
    if [e["cycle"] for e in pulses] != [start + 1]:
        env.error(f"FSW_REFUSED pulses {pulses} for a request in {start}")
    bit = 1 << STATUS["REFUSED"][0]
    if env.out["status"] != word | bit:
        env.error(f"status {env.out['status']:#x} after a refusal, was {word:#x}")
    for kind in ("irq_done", "irq_abort", "present", "direct", "busy"):
        if env.find(kind, start):
            env.error(f"refused request shows {kind}")
    if env.find("req", start + 1, value=1):
        env.error("refused request reached the PHY")


def write_figures(env, name, figures):
    folder = Path(os.environ.get("COCOTB_RESULTS_FILE", "results.xml")).resolve().parent
    path = folder / f"{name}.json"
    path.write_text(json.dumps(figures, indent=1, sort_keys=True))
    env.dut._log.info("figures in %s: %s", path, figures)


# -----------------------------------------------------------------------------
# Initialization
# -----------------------------------------------------------------------------
def check_init(env, start, boot_sp, two_ranks):
    """The sequence of section Initialization from a start in cycle start."""
    sp = env.sp[boot_sp]
    cfg = env.cfg
    reset = first(env.find("reset_n", start, value=1), "reset release")["cycle"]
    cke = first(env.find("cke", start, value=3 if two_ranks else 1), "CKE")
    done = first(env.find("init_done", start, value=1), "INIT_DONE")["cycle"]
    fall = [e["cycle"] for e in env.find("reset_n", start, value=0)]
    low_from = fall[0] if fall else start + 1
    if reset - low_from < cfg["init_reset"]:
        env.error(f"reset low for {reset - low_from} cycles, INIT_RESET {cfg['init_reset']}")
    if cke["cycle"] - reset < cfg["init_cke"]:
        env.error(f"CKE {cke} after reset release {reset}")
    directs = env.find("direct", start)
    ranks = ranks_of(env)
    for chan, name in enumerate(("mrv", "mrv1")):
        want = []
        for rank in ranks:
            fields = sp.fields[(chan, rank)]
            want += [(MRW, rank, "FSP_WR", 0), (MRW, rank, "FSP_OP", 0)]
            want += [(MRW, rank, field, fields[field]) for field in MR_FIELDS]
        got = [(e["cmd"], e["rank"], MRF_NAME[e["mrf"]], e[name]) for e in directs
               if e["cmd"] == MRW]
        if got != want:
            env.error(f"channel {chan} initialization writes {got}, expected {want}")
    mrws = [e for e in directs if e["cmd"] == MRW]
    if mrws[0]["cycle"] - cke["cycle"] < cfg["init_cmd"]:
        env.error("first MRW sooner than INIT_CMD after CKE")
    for earlier, later in zip(mrws, mrws[1:]):
        if earlier["rank"] == later["rank"] and later["cycle"] - earlier["cycle"] < sp.tmrw:
            env.error(f"MRWs in {earlier['cycle']} and {later['cycle']} closer than tMRW")
    zq = [(e["cmd"], e["rank"], e["cycle"]) for e in directs if e["cmd"] != MRW]
    want_zq = [(cmd, rank) for rank in ranks for cmd in (ZQSTART, ZQLATCH)]
    if [(cmd, rank) for cmd, rank, _ in zq] != want_zq:
        env.error(f"ZQ commands {zq}, expected {want_zq}")
    if zq[0][2] - mrws[-1]["cycle"] < sp.tmrd:
        env.error("ZQSTART sooner than tMRD after the last MRW")
    for index in range(0, len(zq), 2):
        if zq[index + 1][2] - zq[index][2] < sp.tzqcal:
            env.error("ZQLATCH sooner than tZQCAL after ZQSTART")
    if done - zq[-1][2] < sp.tzqlat:
        env.error("INIT_DONE sooner than tZQLAT after the last ZQLATCH")
    loads = env.find("load", start)
    if len(loads) != 1 or loads[0]["run_sp"] != boot_sp:
        env.error(f"timing loads {loads}, expected one of SP{boot_sp}")
    traffic = env.find("traffic_en", start, value=1)
    if not traffic or traffic[0]["cycle"] != done:
        env.error(f"traffic enabled {traffic}, INIT_DONE in {done}")
    check_status(env, {"BUSY": 0, "SLOT0_SP": boot_sp, "SLOT0_VALID": 1, "SLOT1_SP": 0,
                       "SLOT1_VALID": 0, "OP_SLOT": 0, "DONE": 0, "FATAL": 0})


@cocotb.test()
async def test_init_sequence(dut):
    """The boot sequence of section Initialization and the slot record."""
    for two_ranks, boot_sp in ((1, 3), (0, 1)):
        env = Env(dut, two_ranks=two_ranks, boot_sp=boot_sp, seed=3 + boot_sp)
        await env.reset()
        await env.run(2)
        if env.out["status"] != 0:
            env.error(f"status {env.out['status']:#x} before initialization")
        env.init_start()
        await env.step()
        start = env.cycle
        await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
        await env.run(4)
        check_init(env, start, boot_sp, two_ranks)
        env.finish()


# A channel accepts no command of its own later than the cycle after traffic
# stops, and the accepted command reaches the PHY port one cycle later.
RESET_AFTER_BUSY = 3


@cocotb.test()
async def test_init_second_start(dut):
    """A later INIT_START stops traffic and raises INIT_BUSY before RESET_n and
    CKE fall, so no command left in a channel meets the DRAM reset."""
    for two_ranks, boot_sp in ((1, 3), (0, 2)):
        env = await boot(dut, two_ranks=two_ranks, boot_sp=boot_sp, seed=5 + boot_sp)
        await env.run(20)
        env.init_start()
        await env.step()
        start = env.cycle
        await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "second initialization")
        await env.run(4)
        busy = first(env.find("init_busy", start, value=1), "INIT_BUSY")["cycle"]
        stop = first(env.find("traffic_en", start, value=0), "traffic stop")["cycle"]
        fall = first(env.find("reset_n", start, value=0), "RESET_n fall")["cycle"]
        cke = first(env.find("cke", start, value=0), "CKE fall")["cycle"]
        if stop > busy:
            env.error(f"traffic stopped in {stop}, INIT_BUSY rose in {busy}")
        if fall - busy < RESET_AFTER_BUSY or cke - busy < RESET_AFTER_BUSY:
            env.error(f"RESET_n fell in {fall} and CKE in {cke}, INIT_BUSY rose in {busy}, "
                      f"expected {RESET_AFTER_BUSY} cycles or more between")
        early = [e for e in env.find("direct", start) if e["cycle"] < fall]
        if early:
            env.error(f"direct commands {early} before the DRAM reset")
        check_init(env, start, boot_sp, two_ranks)
        env.finish()


# -----------------------------------------------------------------------------
# Switches
# -----------------------------------------------------------------------------
# Every ordered pair of set points from SP3: 3 2 1 0 3 1 2 0 2 3 0 1 3
PAIR_TOUR = (2, 1, 0, 3, 1, 2, 0, 2, 3, 0, 1, 3)


async def tour(env, targets, long_ready=False):
    figures = []
    for target in targets:
        behaviour = Behaviour.random(env.rng, long_ready)
        start, before = await switch(env, target, behaviour)
        figure = check_done(env, start, before, target)
        figure.update(old=before.run_sp, new=target)
        env.dut._log.info("switch SP%d to SP%d: %s", before.run_sp, target, figure)
        figures.append(figure)
        env.finish()
    return figures


@cocotb.test()
async def test_switch_every_pair(dut):
    """Every ordered pair of set points with two ranks and random stand-ins."""
    env = await boot(dut, seed=11)
    await tour(env, PAIR_TOUR)
    env.finish()


@cocotb.test()
async def test_switch_one_rank(dut):
    """Switches with one rank in use."""
    env = await boot(dut, seed=12, two_ranks=0, boot_sp=2)
    await tour(env, (0, 3, 1, 2))
    env.finish()


@cocotb.test()
async def test_switch_long_handshake(dut):
    """Readies well past tFC, so the resume follows the ready."""
    env = await boot(dut, seed=13, tfc_ns=(40, 60, 80, 100))
    await tour(env, (0, 3, 2, 1, 3), long_ready=True)
    env.finish()


@cocotb.test()
async def test_switch_idle_and_sparse(dut):
    """Without traffic every rank reads closed before its PREA, and with
    sparse traffic drained can read true from before the last command, so
    the registered answers are stale for a few cycles after each change."""
    for seed, p_sched in ((15, 0.0), (16, 0.1), (17, 0.15)):
        env = await boot(dut, seed=seed, p_sched=p_sched, drained_lag=2)
        await tour(env, PAIR_TOUR[:6])
        env.finish()


@cocotb.test()
async def test_switch_random(dut):
    """Random targets, view latency, stand-in delays and PHY answers, with
    refused second requests and ignored INIT_START during switches."""
    for seed in (21, 22, 23, 24):
        env = await boot(dut, seed=seed, view_latency=1 + seed % 2, p_ready=0.5 + 0.1 * (seed % 4),
                         accept_delay=(0, 1 + seed % 6), drained_lag=1 + seed % 2)
        for index in range(6):
            target = env.rng.choice([sp for sp in range(4) if sp != env.out["run_sp"]])
            behaviour = Behaviour.random(env.rng, long_ready=env.rng.random() < 0.3)
            if env.rng.random() < 0.3:
                behaviour.wrong = (behaviour.clock + 1,)
                behaviour.ready = behaviour.clock + 3
            # Step 1 alone takes longer than 20 cycles, so both land in the switch
            refuse_at = (env.rng.randint(2, 20),)
            init_at = (env.rng.randint(2, 20),) if index % 2 else ()
            start, before = await switch(env, target, behaviour, refuse_at=refuse_at,
                                         init_at=init_at)
            check_done(env, start, before, target)
            refusals = env.find("irq_refused", start)
            if len(refusals) != 1:
                env.error(f"{len(refusals)} refusals of the second request, expected one")
            if env.find("init_busy", start, value=1):
                env.error("INIT_START during a switch started initialization")
            check_status(env, {"REFUSED": 1})
            env.finish()


# Cycles from a withdrawal to the acknowledge falling, longer than steps 1 to
# 4 of the next switch
ACK_LOW_LATE = 4000


@cocotb.test()
async def test_request_after_ack_low(dut):
    """The PHY keeps the acknowledge of a switch high long after the
    withdrawal, so the next switch reaches step 5 with it still high and may
    raise its request only after the acknowledge has been seen low."""
    env = await boot(dut, seed=19)
    late = Behaviour(ack=2, clock=1, ready=4, ack_low=ACK_LOW_LATE)
    start, before = await switch(env, 1, late)
    check_done(env, start, before, 1)
    start, before = await switch(env, 2, Behaviour())
    figure = check_done(env, start, before, 2)
    low = first(env.find("ack", start, value=0), "acknowledge low")["cycle"]
    request = first(env.find("req", start, value=1), "request")["cycle"]
    if low <= figure["fspop"]:
        env.error(f"acknowledge low in cycle {low}, before the last FSP-OP write in cycle "
                  f"{figure['fspop']}, so step 5 began with it low")
    if request <= low:
        env.error(f"request in cycle {request}, acknowledge seen low only in cycle {low}")
    env.finish()


@cocotb.test()
async def test_blackout_share(dut):
    """Cycles of the sequencer from the traffic stop to the last FSP-OP and
    from the end of tFC and the ready to the resume, with channel answers
    that are true at once and a PHY that ends within tFC."""
    env = await boot(dut, seed=14, accept_delay=(0, 0), pull_delay=(1, 1), quiet_delay=(1, 1),
                     drained_lag=1, p_sched=0.0, p_ready=1.0)
    for chan in env.chan:
        chan.record = _fast_record(chan)
    figures = {}
    for target in PAIR_TOUR:
        behaviour = Behaviour(ack=1, clock=0, ready=1, ack_low=0)
        start, before = await switch(env, target, behaviour)
        figure = check_done(env, start, before, target)
        key = f"SP{before.run_sp}_to_SP{target}"
        figures[key] = {"stop_to_last_fspop": figure["to_fspop"],
                        "tfc_to_resume": figure["after_tfc"]}
        # The whole top-level budget outside tFC is 64 edges.
        if figure["to_fspop"] + figure["after_tfc"] > 64:
            env.error(f"{key}: the sequencer alone takes {figure} outside tFC")
        env.finish()
    write_figures(env, "blackout_share", figures)
    env.finish()


def _fast_record(chan):
    """Command rules of one cycle, so readiness is never the long pole."""
    original = chan.record

    def record(cycle, cmd, rank, source, bank=0):
        original(cycle, cmd, rank, source, bank)
        entry = chan.commands[-1]
        entry["prea_gap"] = 1
        entry["mr_gap"] = 1
        if "trpab" in entry:
            entry["trpab"] = 1
    return record


# -----------------------------------------------------------------------------
# Requests that complete at once or are refused
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_requests_refused_and_same(dut):
    """Refusals before and during initialization, for an unusable target and
    while busy, and immediate DONE for the running set point."""
    env = Env(dut, seed=31, usable=0b0111)
    await env.reset()
    await env.run(2)
    await refused(env, 1)
    env.init_start()
    await env.run(5)
    await refused(env, 2)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(3)

    # Unusable target, also when it is the running set point
    await refused(env, 3)
    env.dut.cfg_fsw_usable.value = 0b0111
    await refused(env, 3)
    env.dut.cfg_fsw_usable.value = 0b1111
    env.cfg["usable"] = 0b1111

    # Running set point: DONE at once and no command
    word = env.out["status"]
    env.request(3)
    await env.step()
    start = env.cycle
    await env.run(40)
    done = env.find("irq_done", start)
    if [e["cycle"] for e in done] != [start + 1]:
        env.error(f"FSW_DONE pulses {done} for the running set point")
    for kind in ("present", "direct", "busy", "load", "pullin", "irq_refused"):
        if env.find(kind, start):
            env.error(f"request for the running set point shows {kind}")
    if env.find("req", start + 1, value=1):
        env.error("request for the running set point reached the PHY")
    expect = dict((name, status_field(word, name)) for name in STATUS)
    expect.update(DONE=1, REFUSED=0, LAST_TARGET=3, ABORTED=0, ABORT_STEP=0, ABORT_CAUSE=0)
    check_status(env, expect)

    # An accepted switch clears REFUSED and a second request during it is
    # refused without disturbing it.
    env.dut.cfg_fsw_usable.value = 0b1110
    await refused(env, 0)
    env.dut.cfg_fsw_usable.value = 0b1111
    start, before = await switch(env, 0, Behaviour(ack=3, clock=1, ready=5),
                                 refuse_at=(3, 20))
    check_done(env, start, before, 0)
    accepted = [e for e in env.find("status", start) if e["cycle"] == start + 1]
    if not accepted or status_field(accepted[0]["value"], "REFUSED"):
        env.error("the accepted request did not clear REFUSED")
    if len(env.find("irq_refused", start)) != 2:
        env.error("second requests during the switch were not both refused")
    check_status(env, {"REFUSED": 1})
    env.finish()


# -----------------------------------------------------------------------------
# Aborts before FSP-OP
# -----------------------------------------------------------------------------
ABORT_BEFORE = (
    # step, field k, what is stuck
    ("MRW", 3, "port"),
    ("MRW", 0, "port"),
    ("PAYDOWN", 2, "pull"),
    ("REF_WAIT", 1, "quiet"),
    ("DRAIN", 2, "drain"),
    ("DRAIN", 4, "close"),
    ("DRAIN", 1, "mr_all"),
)


def make_stuck(env, what, on):
    chan = env.chan[1]
    if what == "port":
        chan.port_stuck = on
    elif what == "pull":
        chan.pull_stuck = on
    elif what == "quiet":
        chan.quiet_stuck = on
    elif what == "drain":
        chan.drain_stuck = on
    elif what == "close":
        chan.close_stuck[1] = on
    elif what == "mr_all":
        chan.mr_stuck = [on, on]
    elif what == "mr_rank1":
        chan.mr_stuck[1] = on


@cocotb.test()
async def test_abort_before_fspop(dut):
    """A time-out in each step before FSP-OP resumes traffic at the old set
    point, within the 256 ns window of its field, and a later switch works."""
    for index, (step, ticks, what) in enumerate(ABORT_BEFORE):
        boot_sp = (3, 0, 1)[index % 3]
        env = await boot(dut, seed=40 + index, boot_sp=boot_sp)
        env.set_timeout(step, ticks)
        target = (boot_sp + 1 + index % 3) % 4
        make_stuck(env, what, True)
        dut._log.info("abort case %s with %s stuck", step, what)
        start, before = await switch(env, target)
        check_abort_before(env, start, before, target, step, ticks)
        env.finish()
        make_stuck(env, what, False)
        env.set_timeout(step, 0xFF)
        start, before = await switch(env, target)
        check_done(env, start, before, target)
        env.finish()


@cocotb.test()
async def test_timeout_window(dut):
    """The PAYDOWN time-out at fields 0 to 5 and clocks of 2.5 and 20 ns."""
    for boot_sp in (0, 3):
        for ticks in (0, 1, 2, 5):
            env = await boot(dut, seed=50 + ticks + boot_sp, boot_sp=boot_sp)
            env.set_timeout("PAYDOWN", ticks)
            make_stuck(env, "pull", True)
            target = 1 if boot_sp != 1 else 2
            start, before = await switch(env, target)
            check_abort_before(env, start, before, target, "PAYDOWN", ticks)
            env.finish()


# -----------------------------------------------------------------------------
# Aborts after FSP-OP
# -----------------------------------------------------------------------------
def quick():
    return Behaviour(ack=2, clock=1, ready=4, ack_low=1)


ABORT_AFTER = (
    # name, boot, target, recovery, step, cause, skip, ticks, behaviours
    ("ack_missing", 0, 1, 3, "ACK", CAUSE_TIMEOUT, False, 2,
     (Behaviour(ack=None), quick(), quick())),
    ("ready_missing", 1, 0, 3, "READY", CAUSE_TIMEOUT, False, 1,
     (Behaviour(ack=3, clock=2, ready=None, ack_low=8), quick(), quick())),
    ("wrong_tag", 0, 2, 3, "READY", CAUSE_WRONG_TAG, False, 2,
     (Behaviour(ack=2, clock=1, ready=None, wrong=(3, 9)), quick(), quick())),
    ("late_ready", 2, 0, 3, "READY", CAUSE_TIMEOUT, False, 1,
     (Behaviour(ack=2, clock=1, ready=None, late=2),
      Behaviour(ack=3, clock=1, ready=6, wrong=(2,)), quick())),
    ("rec_is_old_ack_missing", 3, 0, 3, "ACK", CAUSE_TIMEOUT, True, 1,
     (Behaviour(ack=None),)),
    ("rec_is_old_ready_missing", 3, 1, 3, "READY", CAUSE_TIMEOUT, False, 0,
     (Behaviour(ack=2, clock=1, ready=None), quick())),
    ("rec_is_target", 1, 3, 3, "ACK", CAUSE_TIMEOUT, False, 3,
     (Behaviour(ack=None), quick(), quick())),
)


@cocotb.test()
async def test_abort_after_fspop(dut):
    """Time-outs after FSP-OP return through the recovery set point: FSP-OP
    written back only at the recovery clock and tFC after its request, tFC
    again before the old clock, and a late or wrong-tagged ready ignored."""
    for index, case in enumerate(ABORT_AFTER):
        name, boot_sp, target, rec, step, cause, skip, ticks, behaviours = case
        env = await boot(dut, seed=60 + index, boot_sp=boot_sp, recovery=rec)
        env.set_timeout(step, ticks)
        dut._log.info("abort case %s", name)
        start, before = await switch(env, target, *behaviours)
        check_abort_after(env, start, before, target, step, cause, skip, ticks,
                          known_clock=(step != "READY"))
        env.finish()
        env.set_timeout(step, 0xFF)
        start, before = await switch(env, target, quick())
        check_done(env, start, before, target)
        env.finish()


@cocotb.test()
async def test_abort_drain_after_first_fspop(dut):
    """With rank 1 not ready for its FSP-OP, the DRAIN time-out comes after
    the first FSP-OP and before any request."""
    env = await boot(dut, seed=71, boot_sp=1, recovery=3)
    env.set_timeout("DRAIN", 2)
    make_stuck(env, "mr_rank1", True)
    for behaviour in (quick(), quick()):
        env.phy.script.append(behaviour)
    before = Snapshot(env)
    env.request(2)
    await env.step()
    start = env.cycle
    await env.run_until(lambda e: status_field(e.out["status"], "ABORT_STEP"), SWITCH_LIMIT,
                        "DRAIN time-out")
    make_stuck(env, "mr_rank1", False)
    await env.run_until(outcome, SWITCH_LIMIT, "abort outcome")
    await env.run(6)
    writes = [e for e in env.find("direct", start) if e["cmd"] == MRW]
    if not writes or writes[0]["rank"] != 0 or writes[0]["mrv"] != 1 - before.op_slot:
        env.error(f"first FSP-OP {writes[:1]}, expected rank 0 to the new slot")
    if [e for e in env.find("req", start, value=1) if e["cycle"] < writes[1]["cycle"] and
            e["sp"] != env.cfg["recovery"]]:
        env.error("a request for the target was made before the DRAIN time-out")
    check_abort_after(env, start, before, 2, "DRAIN", CAUSE_TIMEOUT, False, 2)
    env.finish()


@cocotb.test()
async def test_fatal(dut):
    """A time-out while returning is fatal: traffic stays stopped, the hold
    stays on, later requests are refused and INIT_START is ignored."""
    cases = (
        ("ACK", (Behaviour(ack=None), Behaviour(ack=None))),
        ("READY", (Behaviour(ack=2, clock=1, ready=None), Behaviour(ack=2, clock=1,
                                                                     ready=None))),
        ("WITHDRAW", (Behaviour(ack=2, clock=1, ready=None, ack_low=None),)),
    )
    for index, (fatal_step, behaviours) in enumerate(cases):
        env = await boot(dut, seed=80 + index, boot_sp=0, recovery=3)
        step = "READY" if fatal_step != "ACK" else "ACK"
        env.set_timeout("ACK", 1)
        env.set_timeout("READY", 1)
        env.set_timeout("WITHDRAW", 1)
        start, before = await switch(env, 1, *behaviours)
        fatal = check_fatal(env, start, fatal_step)
        check_status(env, {"ABORT_STEP": 5 if step == "ACK" else 6, "LAST_TARGET": 1})
        if fatal_step == "WITHDRAW":
            check_window(env, first(env.find("req", start, value=0), "withdrawal")["cycle"],
                         fatal, 1, "WITHDRAW", known_clock=False)
        await env.run(200)
        await refused(env, 2)
        env.init_start()
        await env.run(20)
        if env.find("init_busy", start, value=1):
            env.error("INIT_START after a fatal failure started initialization")
        if env.out["traffic_en"] or not env.out["hold"]:
            env.error("traffic resumed or hold released after the fatal failure")
        env.finish()


# -----------------------------------------------------------------------------
# Frequency window of the recovery requests
# -----------------------------------------------------------------------------
def window_at(windows, cycle):
    value = 0
    for event in windows:
        if event["cycle"] > cycle:
            break
        value = event["value"]
    return value


@cocotb.test()
async def test_abort_recovery_window(dut):
    """fsw_freq_window is high from each acknowledge to its tagged ready for
    the recovery and return requests of an abort, as for a plain switch."""
    checked = 0
    for index, case in enumerate(ABORT_AFTER):
        name, boot_sp, target, rec, step, cause, skip, ticks, behaviours = case
        if skip:
            continue
        env = await boot(dut, seed=80 + index, boot_sp=boot_sp, recovery=rec)
        env.set_timeout(step, ticks)
        dut._log.info("recovery window case %s", name)
        start, before = await switch(env, target, *behaviours)
        abort_at = check_abort_after(env, start, before, target, step, cause, skip, ticks,
                                     known_clock=(step != "READY"))
        windows = env.find("window")
        for request in env.find("req", abort_at, value=1):
            ack = first(env.find("ack", request["cycle"], value=1), "acknowledge")["cycle"]
            ready = first(env.find("ready", ack, tag=request["sp"]), "tagged ready")["cycle"]
            low = [cycle for cycle in range(ack + 2, ready + 1)
                   if not window_at(windows, cycle)]
            if low or window_at(windows, ready + 2):
                env.error(f"{name}: window low in {low[:4]} or high after the ready for the "
                          f"SP{request['sp']} request, acknowledge {ack}, ready {ready}")
            checked += 1
        env.finish()
    assert checked >= 8, f"only {checked} recovery requests checked"
