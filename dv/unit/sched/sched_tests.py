# =============================================================================
# sched_tests.py : scheduler and timing engine unit tests
# =============================================================================

import cocotb

from sched_env import SchedEnv, TestFailure
from sched_model import (
    ACT, MRR, MRW, PRE, RD, READ, REFPB, RMW, TIM_3200, TZQCAL_3200, WL_3200, WRITE, ZQLATCH,
    ZQSTART,
    urgent_delay_bound,
)


def random_source(p_req, mix, pool=None, reuse=0.15, rows=3):
    """Lines with page locality, some of them repeating a recent line."""
    recent = []

    def source(env):
        rng = env.rng
        if len(env.pending) > 2 or rng.random() >= p_req:
            return
        kind = rng.choices((READ, WRITE, RMW), weights=mix)[0]
        if pool is not None:
            rank, bank, row, col = rng.choice(pool)
        elif recent and rng.random() < reuse:
            rank, bank, row, col = rng.choice(recent)
        else:
            rank = rng.randrange(2)
            bank = rng.randrange(8)
            row = (bank * 7 + rng.randrange(rows)) & 0xFFFF
            col = rng.randrange(32)
        recent.append((rank, bank, row, col))
        del recent[:-8]
        env.queue(kind, rank, bank, row, col, qos=rng.randrange(16))

    return source


def report(env, name):
    waits = sorted(env.waits)
    median = waits[len(waits) // 2] if waits else 0
    env.dut._log.info(
        f"{name}: {env.completed} lines, {env.model.checked} commands checked, "
        f"{env.steals} stolen slots, {env.refreshes} refreshes, max wait {env.max_wait} "
        f"(bound {env.bound}), median wait {median}, counts {env.cmd_counts}")


async def competing(env):
    env.p_mrr = 0.01
    env.p_mrw = 0.004
    env.p_prea = 0.002
    env.p_refresh = 0.004
    env.p_derate = 0.002
    env.p_stop = 0.002
    env.p_zq = 0.002
    env.p_refab = 0.5


@cocotb.test()
async def random_mixed(dut):
    """Mixed kinds with refresh, maintenance steals, derating and traffic stops."""
    env = SchedEnv(dut, seed=11)
    await env.start()
    await competing(env)
    env.source = random_source(0.6, (3, 2, 1))
    await env.run(8000)
    await env.drain(20000)
    report(env, "random_mixed")
    env.check()
    assert env.completed > 1000, "too few lines completed"


@cocotb.test()
async def random_mpc_osc(dut):
    """Mixed kinds with MPC OSC_START and OSC_STOP among the steals, spaced as
    MRW, and the rank of the MPC permits changing."""
    env = SchedEnv(dut, seed=19)
    await env.start()
    await competing(env)
    env.p_osc = 0.01
    env.source = random_source(0.6, (3, 2, 1))
    await env.run(8000)
    await env.drain(20000)
    report(env, "random_mpc_osc")
    env.check()
    assert env.completed > 1000, "too few lines completed"
    assert env.cmd_counts.get(14, 0) > 40, f"only {env.cmd_counts.get(14, 0)} MPC steals"


@cocotb.test()
async def random_plain(dut):
    """Mixed kinds with no other command source."""
    env = SchedEnv(dut, seed=12)
    await env.start()
    env.source = random_source(0.6, (3, 2, 1))
    await env.run(8000)
    await env.drain(20000)
    report(env, "random_plain")
    env.check()
    assert env.completed > 1000, "too few lines completed"


@cocotb.test()
async def random_urgent(dut):
    """Mixed kinds with a short threshold, so many entries are urgent at once."""
    env = SchedEnv(dut, seed=41, starve=96)
    await env.start()
    await competing(env)
    env.source = random_source(0.7, (3, 2, 1))
    await env.run(8000)
    await env.drain(20000)
    report(env, "random_urgent")
    env.check()
    assert env.completed > 1000, "too few lines completed"


@cocotb.test()
async def refresh_race(dut):
    """Refresh claims the bank of an ACT already picked, in the cycle it is presented."""
    env = SchedEnv(dut, seed=51)
    await env.start()
    env.ref_race = True
    env.source = random_source(0.6, (3, 2, 1))
    await env.run(4000)
    await env.drain(20000)
    report(env, "refresh_race")
    dut._log.info(f"refresh_race: {env.races} blocks raised under a picked ACT")
    env.check()
    assert env.races > 20, "too few races"


@cocotb.test()
async def hazard_pool(dut):
    """Few lines shared by every kind, so most admissions carry blockers."""
    env = SchedEnv(dut, seed=23)
    await env.start()
    await competing(env)
    pool = [(0, 1, 9, 3), (0, 1, 9, 4), (0, 1, 10, 3), (1, 1, 9, 3), (0, 2, 9, 3), (1, 5, 2, 0)]
    env.source = random_source(0.8, (2, 2, 1), pool=pool)
    await env.run(6000)
    await env.drain(20000)
    report(env, "hazard_pool")
    env.check()
    assert env.completed > 500, "too few lines completed"


async def measure_rate(env, kind, banks, cycles, warm):
    col = [0]

    def source(e):
        if len(e.pending) < 4:
            bank = banks[col[0] % len(banks)]
            e.queue(kind, 0, bank, 0x55, col[0] % 32)
            col[0] += 1

    env.source = source
    start = env.cyc
    await env.run(cycles)
    env.source = None
    cycles_seen = [c for c in env.col_cycles if c >= start + warm]
    gaps = [b - a for a, b in zip(cycles_seen, cycles_seen[1:])]
    return gaps


@cocotb.test()
async def page_hit_rate(dut):
    """Streaming page hits must reach one column command every tCCD = 4 cycles."""
    env = SchedEnv(dut, seed=5)
    await env.start()
    results = {}
    for name, kind, banks in (("read one bank", READ, [0]), ("read four banks", READ, [0, 1, 2, 3]),
                              ("write one bank", WRITE, [4]), ("write four banks", WRITE, [4, 5, 6, 7])):
        gaps = await measure_rate(env, kind, banks, 800, 200)
        await env.drain(5000)
        results[name] = gaps
        dut._log.info(f"{name}: {len(gaps)} gaps, min {min(gaps)}, max {max(gaps)}, "
                      f"mean {sum(gaps) / len(gaps):.2f}")
    report(env, "page_hit_rate")
    env.check()
    for name, gaps in results.items():
        assert gaps and min(gaps) >= 4 and max(gaps) == 4, f"{name}: column gaps {sorted(set(gaps))}"


@cocotb.test()
async def dr1_window(dut):
    """A read or a write to a line admitted in each cycle after a write to it issues WR."""
    env = SchedEnv(dut, seed=3)
    await env.start()
    window = 4 + WL_3200 + 3
    cases = 0
    for probe_kind in (READ, WRITE):
        for delay in range(1, window + 1):
            target = (0, 3, 0x21, delay)
            first = env.queue(WRITE, *target)
            state = {"issued": None}

            def source(e, first=first, delay=delay, probe_kind=probe_kind, target=target, state=state):
                if state["issued"] is None and first.state == "DONE":
                    state["issued"] = e.cyc
                if state["issued"] is not None and e.cyc == state["issued"] + delay - 1:
                    state["probe"] = e.queue(probe_kind, *target)

            env.source = source
            for _ in range(400):
                await env.step()
                if "probe" in state and state["probe"].adm is not None:
                    break
            probe = state.get("probe")
            if probe is None or probe.adm is None:
                raise TestFailure(f"delay {delay}: probe never admitted")
            if probe.adm - state["issued"] != delay:
                raise TestFailure(f"delay {delay}: probe admitted {probe.adm - state['issued']} cycles after WR")
            await env.drain(2000)
            cases += 1

    # Back-to-back stream so the cycle of the WR itself is covered too
    for shift in range(4):
        for _ in range(shift):
            env.queue(READ, 0, 3, 0x21, 31)
        for _ in range(6):
            env.queue(WRITE, 0, 3, 0x21, 31)
            for _ in range(3):
                env.queue(READ, 0, 3, 0x21, 31)
        await env.drain(4000)
    report(env, "dr1_window")
    env.check()
    assert cases == 2 * window


@cocotb.test()
async def dr2_pipeline(dut):
    """Back-to-back same-line admissions while the blocking entry issues."""
    env = SchedEnv(dut, seed=4)
    await env.start()
    for first_kind in (READ, WRITE, RMW):
        for delay in range(0, 14):
            line = (1, 6, 0x3A, delay % 32)
            first = env.queue(first_kind, *line)
            for _ in range(delay):
                await env.step()
            env.queue(WRITE, *line)
            env.queue(READ, *line)
            env.queue(READ, *line)
            env.queue(RMW, *line)
            env.queue(READ, *line)
            await env.drain(3000)
            if first.adm is None:
                raise TestFailure("blocking line never admitted")
    report(env, "dr2_pipeline")
    env.check()


@cocotb.test()
async def starvation(dut):
    """A row miss and writes behind a stream of read hits turn urgent and issue.

    The stream runs for longer than the bound, so a victim that only issues once
    the stream stops fails the bound check.
    """
    starve = 64
    env = SchedEnv(dut, seed=8, starve=starve, wr_high=30, wr_low=2)
    await env.start()
    env.p_stop = 0.002
    col = [0]

    def source(e):
        if len(e.pending) < 2:
            e.queue(READ, 0, 2, 0x10, col[0] % 32, qos=0)
            col[0] += 1

    env.source = source
    await env.run(100)
    victims = [env.queue(READ, 0, 2, 0x11, 7), env.queue(WRITE, 0, 2, 0x10, 9),
               env.queue(RMW, 0, 2, 0x12, 1), env.queue(WRITE, 1, 5, 0x40, 2)]
    await env.run(env.bound + 2000)
    for victim in victims:
        if victim.wait is None:
            raise TestFailure(f"victim line {victim.seq} still waiting after {env.bound + 2000} cycles")
    await env.drain(5000)
    report(env, "starvation")
    dut._log.info(f"victim waits {[v.wait for v in victims]}, threshold {starve}, bound {env.bound}")
    env.check()


async def sequential_share(env, seed, warm=2000, cycles=20000):
    """Column share of sequential lines, two writes to one read, after a drain."""
    env.rng.seed(seed)
    streams = {"rd": [0, 0x100], "wr0": [0, 0x200], "wr1": [0, 0x300]}

    def next_line(name):
        count, base = streams[name]
        streams[name][0] += 1
        col = count % 32
        bank = (count // 32) % 8
        rank = (count // 256) % 2
        row = base + count // 512
        return rank, bank, row & 0xFFFF, col

    def source(e):
        while len(e.pending) < 3:
            name = e.rng.choices(("rd", "wr0", "wr1"), weights=(1, 1, 1))[0]
            e.queue(READ if name == "rd" else WRITE, *next_line(name), qos=0)

    env.source = source
    await env.run(warm)
    start_cycle = env.cyc
    start_lines = env.completed
    await env.run(cycles)
    lines = env.completed - start_lines
    share = lines * 4 / (env.cyc - start_cycle)
    await env.drain(5000)
    env.dut._log.info(f"seed {seed}: {lines} lines in {env.cyc - start_cycle} cycles, "
                      f"{100 * share:.1f}% of one line every 4 cycles")
    return share


@cocotb.test()
async def mixed_throughput(dut):
    """Two writes to one read of sequential lines, the traffic of the block's 80% target."""
    env = SchedEnv(dut, seed=21)
    await env.start()
    share = await sequential_share(env, 21)
    report(env, "mixed_throughput")
    env.check()
    assert share >= 0.80, f"column share {share:.3f} below 0.80"


@cocotb.test()
async def mixed_throughput_seeds(dut):
    """The same traffic from three further seeds, each over 20,000 cycles."""
    env = SchedEnv(dut, seed=1)
    await env.start()
    shares = [await sequential_share(env, seed) for seed in (1, 2, 3)]
    report(env, "mixed_throughput_seeds")
    env.check()
    low = [f"{share:.3f}" for share in shares if share < 0.80]
    assert not low, f"column share below 0.80 in {low}"


def slow_set():
    """A second register set, every value about twice the 3200 MT/s one."""
    slow = {name: min(255, 2 * value + 1) for name, value in TIM_3200.items()}
    slow["derate"] = 3
    slow["trc"] = 60
    return slow


@cocotb.test()
async def switch_stop(dut):
    """Set-point switches under traffic. Every bank is closed by PREA behind
    the scheduler, stops are short and long, lines are admitted while stopped,
    and each resume runs from a new register set."""
    env = SchedEnv(dut, seed=61)
    await env.start()
    await competing(env)
    env.source = random_source(0.7, (3, 2, 1))
    sets = [(slow_set(), 2 * TZQCAL_3200), (dict(TIM_3200), TZQCAL_3200)]
    gaps = [2, 3000, 16, 1500, 5, 60, 800, 3]
    for index, gap in enumerate(gaps):
        await env.run(1200)
        tim, tzqcal = sets[index % 2]
        await env.switch(tim, tzqcal, gap)
    await env.run(1200)
    await env.drain(20000)
    report(env, "switch_stop")
    dut._log.info(f"switch_stop: entries held at each stop {env.stop_held}, "
                  f"{env.adm_stopped} lines admitted while stopped")
    env.check()
    assert env.switches == len(gaps)
    lost = [line.seq for line in env.queued if line.wait is None]
    assert not lost, f"lines never issued: {lost[:8]}"
    assert min(env.stop_held) >= 4, "a stop held too few entries"
    assert env.adm_stopped > 20, "too few lines admitted while stopped"


@cocotb.test()
async def reinit_open_rows(dut):
    """Second initializations under traffic. The open-page policy leaves rows
    open when traffic stops, the DRAM reset of each start closes them, and the
    model requires an ACT before every later column command to those banks."""
    env = SchedEnv(dut, seed=67)
    await env.start()
    env.source = random_source(0.7, (3, 2, 1))
    opened = []
    for busy in (300, 40, 1000, 8):
        await env.run(1200)
        opened.append(await env.reinit(dict(TIM_3200), TZQCAL_3200, busy=busy))
    await env.run(1200)
    await env.drain(20000)
    report(env, "reinit_open_rows")
    dut._log.info(f"reinit_open_rows: banks open at each start {opened}")
    env.check()
    assert env.switches == 4
    assert min(opened) > 0, "a start found every bank closed"
    lost = [line.seq for line in env.queued if line.wait is None]
    assert not lost, f"lines never issued: {lost[:8]}"


@cocotb.test()
async def register_copy(dut):
    """Traffic after a reload follows the new copy, not the register inputs."""
    env = SchedEnv(dut, seed=31)
    await env.start()
    await competing(env)
    env.source = random_source(0.6, (3, 2, 1))
    await env.run(2000)
    slow = slow_set()
    await env.reload(slow, 800)
    env.source = random_source(0.6, (3, 2, 1))
    await env.run(4000)
    await env.drain(20000)
    report(env, "register_copy")
    env.check()
    assert env.model.t["trc"] == slow["trc"]
    assert env.completed > 500, "too few lines completed"


async def urgent_pressure(env, cycles, hot_rows=1):
    """Row misses on every bank of rank 0, hits on one bank's open row and
    some rank 1 traffic, while rank 0's refresh turns urgent on one held bank
    again and again, the hit bank most of the time. Returns the delays from
    each start of urgency to the REFPB, counted to the PHY command port, of
    the waits with at most one MRR, one ZQSTART and one ZQLATCH of rank 0."""
    rng = env.rng
    state = {"start": None, "next": 200, "hot": 3, "maint": None}
    delays = []
    crowded = []

    def source(env):
        cyc = env.cyc
        if len(env.pending) <= 3:
            pick = rng.random()
            if pick < 0.45:
                kind = rng.choice((READ, WRITE))
                env.queue(kind, 0, state["hot"], 90 + rng.randrange(hot_rows), rng.randrange(32))
            elif pick < 0.9:
                kind = rng.choice((READ, READ, WRITE))
                env.queue(kind, 0, rng.randrange(8), 100 + rng.randrange(200), rng.randrange(32))
            else:
                env.queue(READ, 1, rng.randrange(8), 100 + rng.randrange(200), rng.randrange(32))
        if state["start"] is not None and env.acc_prev is not None:
            cmd, rank, _ = env.acc_prev
            if rank == 0 and cmd in (MRR, ZQSTART, ZQLATCH):
                state["maint"][cmd] += 1
        if state["start"] is None:
            if cyc >= state["next"] and env.ref_state is None:
                bank = state["hot"] if rng.random() < 0.7 else rng.randrange(8)
                env.ref_bank = bank
                env.ref_block = 1 << bank
                env.ref_state = "wait"
                env.ref_since = cyc
                env.ref_urgent = 1
                state["start"] = cyc + 1
                state["maint"] = {MRR: 0, ZQSTART: 0, ZQLATCH: 0}
        elif env.ref_state == "hold" and env.ref_since == cyc:
            delay = cyc + 1 - state["start"]
            if max(state["maint"].values()) <= 1:
                delays.append(delay)
            else:
                crowded.append(delay)
            env.ref_urgent = 0
            state["start"] = None
            state["next"] = cyc + rng.randrange(4, 160)
            if rng.random() < 0.2:
                state["hot"] = rng.randrange(8)

    env.source = source
    await env.run(cycles)
    env.ref_urgent = 0
    return delays, crowded


@cocotb.test()
async def urgent_refresh_bound(dut):
    """Once rank 0's refresh is urgent its REFPB follows within the bound of
    the interface specification, at 3200 MT/s and with the slow register set,
    under ACT pressure on every bank of the rank and hits on the held bank."""
    env = SchedEnv(dut, seed=71)
    await env.start()
    env.p_mrr = 0.003
    env.p_zq = 0.001
    env.p_derate = 0.002
    results = []
    for tim, tzqcal in ((dict(TIM_3200), TZQCAL_3200), (slow_set(), 2 * TZQCAL_3200)):
        if tim != env.tim:
            env.source = None
            await env.reload(tim, tzqcal)
        bound = urgent_delay_bound(env.tim)
        delays, crowded = await urgent_pressure(env, 15000)
        results.append((bound, delays, crowded))
        dut._log.info(f"urgent_refresh_bound: {len(delays)} waits, longest {max(delays)}, "
                      f"bound {bound}, {len(crowded)} waits with more maintenance "
                      f"(longest {max(crowded, default=0)})")
    await env.drain(20000)
    report(env, "urgent_refresh_bound")
    env.check()
    for bound, delays, _ in results:
        assert len(delays) >= 50, f"only {len(delays)} urgent waits"
        assert max(delays) <= bound, f"REFPB {max(delays)} cycles after URGENT > bound {bound}"


@cocotb.test()
async def dr19_held_head_steals(dut):
    """Row misses on both ranks at 3200 MT/s with derating on and a short
    threshold, so a head is nearly always waiting. In each of the first three
    cycles of every hold of the head's presented command, a REFPB to another
    bank or to the head's own bank, an MRW or an MRR takes the slot, on the
    head's rank or the other one. The spacing model and the timing checker
    check every accepted command."""
    env = SchedEnv(dut, seed=191, starve=24)
    await env.start()
    env.head_steal_run = 3
    env.derate = 1
    env.head_steals = [(REFPB, True, 3), (REFPB, True, 0), (MRW, True, 0), (MRR, True, 0),
                       (REFPB, False, 0), (MRW, False, 0), (MRR, False, 0)]
    env.source = random_source(0.6, (3, 2, 1), rows=24)
    await env.run(40000)
    env.head_steals = None
    await env.drain(20000)
    report(env, "dr19_held_head_steals")
    stolen = env.head_stolen
    dut._log.info(f"dr19_held_head_steals: steals by kind and hold cycle {sorted(stolen.items())}, "
                  f"holds {len(env.head_runs)}, longest {max(env.head_runs, default=0)}")
    env.check()
    # Every kind in the first two cycles of a hold, and on the head's own rank
    # both in the first cycle and after the hold has lasted. A steal on the
    # other rank leaves the hold in place, and that rank's own spacing then
    # rules out most steals in the next cycle, so the third cycle of a hold is
    # checked for steals of any kind.
    for cmd in ("REFPB", "MRW", "MRR"):
        for run in range(env.head_steal_run - 1):
            count = sum(stolen.get((cmd, rank, run), 0) for rank in ("same rank", "other rank"))
            assert count >= 2, f"{cmd} in hold cycle {run}: {count} steals"
        count = stolen.get((cmd, "same rank", 0), 0)
        assert count >= 5, f"{cmd} on the head's rank in the first hold cycle: {count} steals"
        count = sum(stolen.get((cmd, "same rank", run), 0) for run in range(1, env.head_steal_run))
        assert count >= 3, f"{cmd} on the head's rank later in a hold: {count} steals"
    last = sum(count for key, count in stolen.items() if key[2] == env.head_steal_run - 1)
    assert last >= 10, f"{last} steals in hold cycle {env.head_steal_run - 1}"


@cocotb.test()
async def head_rank_pass(dut):
    """A row-hit RD of rank 0 waits behind a stream of row-hit RDs to rank 1
    with tCCD 4 below tRTRS 5, so each rank 1 RD restarts its tRTRS before
    its candidate can be formed. Once it is head, its RD must follow within
    the column step of the bound, S_col and the two cycles a new head takes
    to settle."""
    tim = dict(TIM_3200, trtrs=5)
    env = SchedEnv(dut, seed=83, tim=tim, starve=64)
    await env.start()
    env.queue(READ, 0, 0, 5, 0)
    env.queue(READ, 1, 0, 9, 0)
    await env.run(60)

    col = [1]

    def source(env):
        if len(env.pending) < 4:
            env.queue(READ, 1, 0, 9, col[0] % 32)
            col[0] += 1

    env.source = source
    await env.run(100)
    victim = env.queue(READ, 0, 0, 5, 1)
    head_bits = dut.u_sched.u_pick.pick_head
    head_at = None
    for _ in range(3000):
        await env.step()
        if head_at is None and victim.entry is not None and victim.cmds == [] and \
                int(head_bits.value) >> victim.entry & 1:
            head_at = env.cyc - 1
    await env.drain(20000)
    report(env, "head_rank_pass")
    env.check()

    # Column step of the scheduler description at this timing, no derating
    loop = 4
    t_col = max(tim["trcd"], tim["tccd"], tim["trtrs"], tim["trtw"], tim["twtr"], tim["twtrr"])
    u_col = max(tim["tccd"], tim["trtrs"], tim["trtw"], tim["twtr"], tim["twtrr"])
    s_col = t_col + loop + 3 * (u_col + loop)
    assert victim.cmds, "rank 0 RD never accepted"
    accepted = victim.cmds[0][0]
    passed = sum(1 for cyc in env.col_cycles if victim.adm < cyc < accepted)
    dut._log.info(f"head_rank_pass: rank 0 RD admitted {victim.adm}, head {head_at}, "
                  f"accepted {accepted}, {passed} rank 1 RDs ahead of it, S_col {s_col}")
    assert passed >= 16, f"only {passed} rank 1 RDs passed the rank 0 RD"
    assert head_at is not None, "rank 0 RD never head"
    assert accepted - head_at <= s_col + 2, \
        f"rank 0 RD accepted {accepted - head_at} cycles after it became head, S_col {s_col}"


@cocotb.test()
async def wr_hold_ranks(dut):
    """The issue unit holds the WRs of each rank at random, for a few cycles
    as an update window does and for hundreds of cycles as after a switch.
    No WR of a held rank may be accepted, and its ACTs, PREs and RDs go on."""
    env = SchedEnv(dut, seed=73)
    await env.start()
    plan = {0: [0, 0], 1: [0, 0]}

    def holds(env):
        value = 0
        for rank, (until, on) in plan.items():
            if env.cyc >= until:
                on = 1 - on
                length = env.rng.choice((env.rng.randrange(2, 14), env.rng.randrange(100, 700)))
                until = env.cyc + (length if on else env.rng.randrange(30, 400))
                plan[rank] = [until, on]
            value |= on << rank
        return value

    env.wr_hold_plan = holds
    env.source = random_source(0.6, (3, 3, 1), rows=8)
    await env.run(12000)
    env.wr_hold_plan = None
    env.wr_hold = 0
    await env.drain(20000)
    report(env, "wr_hold_ranks")
    dut._log.info(f"wr_hold_ranks: commands to a held rank {env.held_cmds}")
    env.check()
    assert env.completed > 1000, "too few lines completed"
    for cmd, name in ((RD, "RD"), (ACT, "ACT"), (PRE, "PRE")):
        assert env.held_cmds.get(cmd, 0) > 50, f"too few {name} to a held rank: {env.held_cmds}"


@cocotb.test()
async def wr_hold_opens_rows(dut):
    """Only WRs are queued, each to a closed bank, while both ranks hold their
    WRs as after a switch. The bus must turn to the held WRs, so every row is
    opened during the hold. A RD queued then must still pass them, and the
    WRs must follow soon after the hold ends."""
    env = SchedEnv(dut, seed=97)
    await env.start()
    env.wr_hold = 3
    writes = [env.queue(WRITE, rank, bank, 40 + bank, 2) for rank in (0, 1) for bank in (1, 6)]
    await env.run(400)
    for line in writes:
        row = env.model.open[line.rank * 8 + line.bank]
        assert row == line.row, \
            f"WR r{line.rank} b{line.bank} row {line.row} not opened during the hold, open {row}"
        assert not line.cmds, f"WR r{line.rank} b{line.bank} issued during the hold"
    dut._log.info(f"wr_hold_opens_rows: {env.cmd_counts.get(ACT, 0)} ACTs during the hold")

    read = env.queue(READ, 0, 3, 12, 0)
    await env.run(300)
    assert any(name == "RD" for _, name in read.cmds), \
        f"RD behind held WRs not issued: {read.cmds}"

    release = env.cyc
    env.wr_hold = 0
    await env.drain(4000)
    report(env, "wr_hold_opens_rows")
    env.check()
    late = [line for line in writes
            if next(cyc for cyc, name in line.cmds if name == "WR") - release > 60]
    assert not late, f"{len(late)} WRs later than 60 cycles after the hold ended"
