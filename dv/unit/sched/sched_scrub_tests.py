# =============================================================================
# sched_scrub_tests.py : scheduler unit tests of scrub entries
# =============================================================================

import cocotb

from sched_ecc_env import CHAN_ENTRIES, EccEnv, cache_policy
from sched_env import CHAN_FIRST, ENTRIES, SCRUB
from sched_model import RD, READ, RMW, WR, WRITE, scrub_grant_bound


def summary(env, name):
    scrubs = [line for line in env.queued if line.kind == SCRUB]
    env.dut._log.info(
        f"{name}: {env.completed} entries completed, {len(scrubs)} scrubs queued, "
        f"{len(env.scrub_log)} granted, {env.scrub_credits} cycles of scrub credit, "
        f"{env.scrub_ahead} host credits with a scrub ahead, {len(env.fills)} fills, "
        f"{len(env.wbs)} write-backs, {env.pool_stalls} cycles without ECC credit, "
        f"channel peak {env.chan_peak}, max wait {env.max_wait} (bound {env.bound}), "
        f"aged scrub waits {len(env.scrub_aged_waits)}, longest {max(env.scrub_aged_waits, default=0)}")


def commands(line):
    return [name for _, name in line.cmds]


def first_cycle(line, name):
    cycles = [cyc for cyc, cmd in line.cmds if cmd == name]
    assert cycles, f"line {line.seq} has no {name}"
    return cycles[0]


def scrub_source(fixed_share, banks=None, rows=3):
    """Offers a new scrub whenever none is queued, so one is on offer in
    every cycle."""

    def source(env):
        rng = env.rng
        if env.scrubs:
            return
        if banks is None:
            rank, bank = rng.randrange(2), rng.randrange(8)
        else:
            rank, bank = rng.choice(banks)
        row = (bank * 7 + rng.randrange(rows)) & 0x7FFF
        env.queue_scrub(rank, bank, row, rng.randrange(32), int(rng.random() < fixed_share))

    return source


def both(*sources):
    def source(env):
        for one in sources:
            one(env)

    return source


def host_lines(p_req, mix, rows=3):
    def source(env):
        rng = env.rng
        if len(env.pending) > 2 or rng.random() >= p_req:
            return
        kind = rng.choices((READ, WRITE, RMW), weights=mix)[0]
        rank, bank = rng.randrange(2), rng.randrange(8)
        row = (bank * 7 + rng.randrange(rows)) & 0x7FFF
        env.queue(kind, rank, bank, row, rng.randrange(32), qos=rng.randrange(16))

    return source


async def wait_done(env, line, limit=3000):
    start = env.cyc
    while line.state not in ("FREE", "DONE") or line.entry in env.entries:
        assert env.cyc - start < limit, f"watchdog: scrub {line.seq} in {line.state}"
        await env.step()


def check_scrubs(env):
    for line in env.queued:
        if line.kind != SCRUB or line.entry is None:
            continue
        names = commands(line)
        assert line.entry >= CHAN_FIRST, f"scrub in host entry {line.entry}"
        assert names.count("RD") == 1, f"scrub {line.seq}: {names}"
        assert names.count("WR") == line.fixed, f"scrub {line.seq} fixed {line.fixed}: {names}"
        if not line.fixed:
            assert line.freed is not None, f"scrub {line.seq} was not freed at its merge"


def check_aged(env):
    """Every aged scrub is granted within the grant bound, counted in cycles
    with traffic enabled and ECC room."""
    bound = scrub_grant_bound(env.tim, env.starve, ENTRIES, CHAN_ENTRIES, env.merge_latency,
                              env.fill_latency[1], env.wl)
    assert env.scrub_aged_waits, "no scrub reached its age"
    longest = max(env.scrub_aged_waits)
    assert longest <= bound, f"aged scrub waited {longest} > bound {bound}"


@cocotb.test()
async def scrub_clean_frees(dut):
    """A scrub whose line had no corrected word frees at its merge report
    without a WR, and a host write of the same line behind it goes ahead only
    then."""
    env = EccEnv(dut, seed=81)
    await env.start()
    scrub = env.queue_scrub(0, 2, 30, 5, fixed=0)
    await env.run(2)
    write = env.queue(WRITE, 0, 2, 30, 5)
    await wait_done(env, scrub)
    await env.drain(3000)
    summary(env, "scrub_clean_frees")
    env.check()
    assert commands(scrub) == ["RD", "merge"], commands(scrub)
    assert first_cycle(write, "WR") > scrub.freed


@cocotb.test()
async def scrub_fixed_writes(dut):
    """A scrub whose line had a corrected word issues a WR from its merge line
    and frees at its write done, and a read of the line waits for that WR."""
    env = EccEnv(dut, seed=82)
    await env.start()
    scrub = env.queue_scrub(1, 6, 44, 17, fixed=1)
    await env.run(2)
    read = env.queue(READ, 1, 6, 44, 17)
    await wait_done(env, scrub)
    await env.drain(3000)
    summary(env, "scrub_fixed_writes")
    env.check()
    assert commands(scrub) == ["RD", "merge", "WR"], commands(scrub)
    assert first_cycle(read, "RD") > first_cycle(scrub, "WR")


@cocotb.test()
async def scrub_host_race(dut):
    """A scrub and a host write of one line, in both orders and with both scrub
    outcomes. The later of the two waits for the earlier's final command."""
    env = EccEnv(dut, seed=83)
    await env.start()
    pairs = []
    for index, fixed in enumerate((0, 1, 0, 1)):
        row = 60 + index
        scrub = env.queue_scrub(0, 3, row, 9, fixed=fixed)
        await env.run(2)
        write = env.queue(RMW, 0, 3, row, 9)
        pairs.append(("scrub first", scrub, write))
        await env.drain(3000)
        write = env.queue(WRITE, 1, 5, row, 11)
        await env.run(1)
        scrub = env.queue_scrub(1, 5, row, 11, fixed=fixed)
        pairs.append(("write first", scrub, write))
        await env.drain(3000)
    summary(env, "scrub_host_race")
    env.check()
    check_scrubs(env)
    for order, scrub, write in pairs:
        if order == "scrub first":
            end = first_cycle(scrub, "WR") if scrub.fixed else scrub.freed
            assert first_cycle(write, "RD") > end, f"{order}, fixed {scrub.fixed}"
        else:
            assert first_cycle(scrub, "RD") > first_cycle(write, "WR"), f"{order}"


@cocotb.test()
async def scrub_credit_full_pool(dut):
    """More partial writes than merge lines, every one with a fill and a
    write-back, while a scrub is on offer in every cycle. The scrub credit and
    the host credits must count each other's needs, and everything drains
    under the cycle watchdog."""
    env = EccEnv(dut, seed=84, fill_latency=(60, 140))
    await env.start()
    env.p_room_low = 0.01
    env.policy = cache_policy(p_fill=1.0, p_wb=1.0)
    for index in range(40):
        env.queue(RMW, index % 2, (index // 2) % 8, 11 + index % 3, index % 32)
    env.source = both(scrub_source(0.5), host_lines(0.7, (1, 1, 3)))
    await env.run(5000)
    await env.drain(20000)
    summary(env, "scrub_credit_full_pool")
    env.check()
    check_scrubs(env)
    check_aged(env)
    assert len(env.scrub_log) >= 20, "too few scrubs granted"
    assert env.scrub_ahead > 0, "no host credit was judged with a scrub still to arrive"
    assert env.pool_stalls > 200, "the pool never limited admission"
    assert env.chan_peak >= 6, "the channel pool never filled"


@cocotb.test()
async def scrub_random(dut):
    """Random host traffic with ECC, refresh, maintenance, holds and room
    drops, and a scrub on offer in every cycle."""
    env = EccEnv(dut, seed=85)
    await env.start()
    env.p_mrr = 0.01
    env.p_mrw = 0.004
    env.p_prea = 0.002
    env.p_refresh = 0.004
    env.p_derate = 0.002
    env.p_stop = 0.002
    env.p_hold = 0.02
    env.p_room_low = 0.005
    env.policy = cache_policy()
    env.source = both(scrub_source(0.4, rows=2), host_lines(0.6, (3, 2, 1), rows=2))
    await env.run(8000)
    await env.drain(20000)
    summary(env, "scrub_random")
    env.check()
    check_scrubs(env)
    check_aged(env)
    assert len(env.scrub_log) >= 20, "too few scrubs granted"
    assert env.completed > 300


@cocotb.test()
async def scrub_free_after_pick(dut):
    """Clean scrubs wait for their merge reports on two banks whose rows host
    reads close and host writes reopen. When a waiting scrub forms an ACT or
    PRE candidate, its merge report is often brought forward to the next
    cycle, so the scrub is freed in the cycle after its candidate registered
    or in the cycle it registers again. No command may reach an entry freed
    since its candidate registered, and both orders must occur."""
    env = EccEnv(dut, seed=87, merge_latency=40)
    await env.start()
    rng = env.rng
    env.policy = cache_policy(p_fill=0.0, p_wb=0.0)
    pick = dut.u_sched.u_pick
    counts = {"after": 0, "during": 0, "moved": 0}

    def bring_forward(env, line):
        rd = max(cyc for cyc, name in line.cmds if name == "RD")
        when = env.cyc + 1
        if when < rd + 6 or when in env.merge_ret:
            return
        for due, merge in list(env.merge_ret.items()):
            if merge == line.merge and due > when:
                env.merge_ret[when] = env.merge_ret.pop(due)
                env.merge_fixed[when] = env.merge_fixed.pop(due, 0)
                counts["moved"] += 1

    def scrubs_and_lines(env):
        if not env.scrubs:
            env.queue_scrub(0, rng.randrange(2), 40 + rng.randrange(4), rng.randrange(32), 0)
        if len(env.pending) <= 2 and rng.random() < 0.6:
            kind, row = rng.choice(((READ, 60), (WRITE, 50)))
            env.queue(kind, 0, rng.randrange(2), row + rng.randrange(4), rng.randrange(32))
        forming = int(pick.pick_act_s1.value) | int(pick.pick_pre_s1.value)
        for line in list(env.entries.values()):
            if line.kind == SCRUB and line.state == "MERGE" and forming >> line.entry & 1 and \
                    rng.random() < 0.5:
                bring_forward(env, line)
        cand = int(pick.pick_act_q.value) | int(pick.pick_pre_q.value)
        counts["after"] += bin(cand & int(pick.pick_gone.value)).count("1")
        counts["during"] += bin(cand & int(pick.pick_gone_q.value)).count("1")

    env.source = scrubs_and_lines
    await env.run(12000)
    await env.drain(5000)
    summary(env, "scrub_free_after_pick")
    dut._log.info(f"candidates of freed entries: {counts['after']} freed in the next cycle, "
                  f"{counts['during']} freed in the registering cycle, {counts['moved']} "
                  f"reports brought forward, {env.late_row_cmds} row commands in the cycle "
                  f"of the free")
    env.check()
    check_scrubs(env)
    assert counts["after"] > 0, "no entry freed in the cycle after its candidate registered"
    assert counts["during"] > 0, "no entry freed in the cycle its candidate registered"


@cocotb.test()
async def scrub_ecc_off(dut):
    """ECC turned off and on again while the channel is idle, at random points
    of the scrub credit. No scrub credit is shown with ECC off."""
    env = EccEnv(dut, seed=86)
    await env.start()
    rng = env.rng
    for index in range(30):
        env.ecc_on = 1
        env.queue_scrub(index % 2, index % 8, 20 + index, index % 32, rng.getrandbits(1))
        await env.drain(3000)
        await env.run(rng.randrange(0, 4))
        env.ecc_on = 0
        await env.run(rng.randrange(2, 8))
    summary(env, "scrub_ecc_off")
    env.check()
    check_scrubs(env)
    assert len(env.scrub_log) == 30
