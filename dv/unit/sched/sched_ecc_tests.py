# =============================================================================
# sched_ecc_tests.py : scheduler unit tests with inline ECC
# =============================================================================

import cocotb

from sched_ecc_env import ChanWork, EccEnv, cache_policy, ecc_address
from sched_env import ECC_FILL, ECC_WB
from sched_model import RD, READ, RMW, TIM_3200, TZQCAL_3200, WR, WRITE


def summary(env, name):
    env.dut._log.info(
        f"{name}: {env.completed} entries completed, {len(env.fills)} fills, "
        f"{len(env.wbs)} write-backs, {env.withdrawn} withdrawn picks, "
        f"{env.pool_stalls} cycles without ECC credit, channel peak {env.chan_peak}, "
        f"max wait {env.max_wait} (bound {env.bound}), counts {env.cmd_counts}")


def column_cycle(work, name):
    cycles = [cyc for cyc, cmd in work.cmds if cmd == name]
    assert cycles, f"entry {work.entry} issued no {name}"
    return cycles[0]


def random_lines(p_req, mix, banks=None, rows=3):
    def source(env):
        rng = env.rng
        if len(env.pending) > 2 or rng.random() >= p_req:
            return
        kind = rng.choices((READ, WRITE, RMW), weights=mix)[0]
        if banks is None:
            rank, bank = rng.randrange(2), rng.randrange(8)
        else:
            rank, bank = rng.choice(banks)
        row = (bank * 7 + rng.randrange(rows)) & 0x7FFF
        env.queue(kind, rank, bank, row, rng.randrange(32), qos=rng.randrange(16))

    return source


def column_sequence(work):
    return [cmd for _, cmd in work.cmds if cmd in ("RD", "WR", "copy")]


class HostLog:
    """Column commands of host lines, kept by wrapping the accept check."""

    def __init__(self, env):
        self.cycles = {}
        accept = env._sched_accept

        def logged(cyc, cmd, rank, bank, row, entry, merge):
            line = env.entries.get(entry)
            if line is not None and not isinstance(line, ChanWork) and cmd in (RD, WR):
                self.cycles.setdefault(line.seq, []).append(cyc)
            accept(cyc, cmd, rank, bank, row, entry, merge)

        env._sched_accept = logged

    def first(self, line):
        assert line.seq in self.cycles, f"line {line.seq} issued no column command"
        return self.cycles[line.seq][0]


async def wait_state(env, work, state, limit=2000):
    start = env.cyc
    while work.state != state:
        assert env.cyc - start < limit, f"entry {work.entry} never reached {state}"
        await env.step()


@cocotb.test()
async def ecc_three_admission(dut):
    """A write-back alone, then a line admitted with a fill of the same ECC
    line and a second write-back, so three entries enter in one cycle."""
    env = EccEnv(dut, seed=61)
    await env.start()
    host = HostLog(env)
    data = (0, 1, 40, 3)
    ecc_line = ecc_address(*data)
    first = env.queue_wb_alone(ecc_line, full=True, eline=5)
    while first.adm is None:
        assert env.cyc < 100, "write-back alone never admitted"
        await env.step()
    fill = ChanWork(ECC_FILL, ecc_line, eline=5)
    second = ChanWork(ECC_WB, (1, 6, 0xE020, 9), eline=5, full=False)
    line = env.queue_ecc(RMW, *data, eline=5, fill=fill, wb=second)
    await env.drain(4000)
    summary(env, "ecc_three_admission")
    env.check()
    assert fill.adm == second.adm == line.adm, "the three entries were not admitted together"
    assert first.adm < fill.adm
    assert column_cycle(first, "WR") < column_cycle(fill, "RD"), "fill read before the write-back"
    assert fill.done_cyc < host.first(line), "line issued before its fill was done"
    assert column_sequence(second) == ["copy", "RD", "WR"]


@cocotb.test()
async def ecc_fill_wait(dut):
    """Two reads of one ECC line, the first with a fill and the second waiting
    on it, and the fill's done held back long after its RD."""
    env = EccEnv(dut, seed=62)
    await env.start()
    host = HostLog(env)
    fill = ChanWork(ECC_FILL, ecc_address(0, 2, 17, 8), eline=3)
    fill.hold_done = True
    first = env.queue_ecc(READ, 0, 2, 17, 8, eline=3, fill=fill)
    await wait_state(env, fill, "FILLWAIT")
    second = env.queue_ecc(READ, 0, 2, 17, 9, eline=3, wait_on=fill)
    await env.run(200)
    assert first.wait is None and second.wait is None, "a read issued before its fill was done"
    env.release_fill(fill, env.cyc + 5)
    await env.drain(4000)
    summary(env, "ecc_fill_wait")
    env.check()
    assert second.adm is not None and fill.done_cyc < host.first(first)
    assert fill.done_cyc < host.first(second)


@cocotb.test()
async def ecc_dr13_fill_reuse(dut):
    """Fill F issues its RD and keeps its entry. A second fill G arrives
    before F's done, and a read waiting on G must not be released by F's done."""
    env = EccEnv(dut, seed=63)
    await env.start()
    host = HostLog(env)
    fill_f = ChanWork(ECC_FILL, ecc_address(0, 3, 100, 0), eline=1)
    fill_f.hold_done = True
    env.queue_ecc(READ, 0, 3, 100, 0, eline=1, fill=fill_f)
    await wait_state(env, fill_f, "FILLWAIT")
    fill_g = ChanWork(ECC_FILL, ecc_address(1, 3, 300, 0), eline=2)
    fill_g.hold_done = True
    env.queue_ecc(READ, 1, 3, 300, 0, eline=2, fill=fill_g)
    await wait_state(env, fill_g, "FILLWAIT")
    waiter = env.queue_ecc(READ, 1, 3, 300, 1, eline=2, wait_on=fill_g)
    await env.run(40)
    assert fill_g.entry != fill_f.entry, f"fill G took entry {fill_f.entry} of a held fill"
    env.release_fill(fill_f, env.cyc + 1)
    await env.run(300)
    assert waiter.wait is None, "the read waiting on G issued after F's done"
    env.release_fill(fill_g, env.cyc + 1)
    await env.drain(4000)
    summary(env, "ecc_dr13_fill_reuse")
    env.check()
    assert fill_f.done_cyc + 250 < fill_g.done_cyc < host.first(waiter)


@cocotb.test()
async def ecc_write_back(dut):
    """Full and partial write-backs admitted with lines, with the copy done
    held back, issue WR, or RD, merge and WR, only after it."""
    env = EccEnv(dut, seed=64, copy_delay=40)
    await env.start()
    full = ChanWork(ECC_WB, (0, 4, 0xE011, 2), eline=7, full=True)
    partial = ChanWork(ECC_WB, (1, 0, 0xE012, 30), eline=8, full=False)
    env.queue_ecc(READ, 0, 0, 12, 4, eline=7, wb=full)
    env.queue_ecc(WRITE, 1, 5, 13, 4, eline=8, wb=partial)
    await env.drain(4000)
    summary(env, "ecc_write_back")
    env.check()
    for work in (full, partial):
        copy = [cyc for cyc, cmd in work.cmds if cmd == "copy"][0]
        assert copy >= work.adm + 45, "copy done earlier than driven"
        assert all(cyc > copy for cyc, cmd in work.cmds if cmd != "copy"), \
            "write-back issued before its copy was done"
    assert column_sequence(full) == ["copy", "WR"]
    assert column_sequence(partial) == ["copy", "RD", "WR"]


@cocotb.test()
async def ecc_flush(dut):
    """Write-backs admitted alone, as when the cache is flushed."""
    env = EccEnv(dut, seed=65)
    await env.start()
    rng = env.rng
    flush = [env.queue_wb_alone((rng.randrange(2), rng.randrange(8), 0xE000 | n, rng.randrange(32)),
                                full=rng.random() < 0.5, eline=n % 16) for n in range(40)]
    low = 0
    while env.wb_alone:
        await env.step()
        low += env.chan_peak > 0 and not (env.ecc_obs >> 13 & 1)
    await env.drain(6000)
    summary(env, "ecc_flush")
    env.check()
    for work in flush:
        expect = ["copy", "WR"] if work.full else ["copy", "RD", "WR"]
        assert column_sequence(work) == expect, f"write-back {work.entry}: {work.cmds}"
    assert low > 0, "sched_ready_ecc never fell while the pool filled"
    assert env.chan_peak >= 4


@cocotb.test()
async def ecc_col_hold(dut):
    """Reads that use ECC are withdrawn while ecc_col_hold is high, and writes
    that use ECC while ecc_copy_lines holds their cache line."""
    env = EccEnv(dut, seed=66)
    await env.start()
    env.p_hold = 0.08
    env.policy = cache_policy(p_fill=0.3, p_wb=0.2)
    env.source = random_lines(0.6, (3, 2, 1))
    await env.run(6000)
    await env.drain(20000)
    summary(env, "ecc_col_hold")
    dut._log.info(f"ecc_col_hold: {env.chan_col_in_hold} fill or write-back columns under hold")
    env.check()
    assert env.withdrawn > 20, "too few picks withdrawn under the hold"
    assert env.wr_line_held > 0, "no WR was withdrawn for its cache line"
    assert env.wr_under_hold > 0, "no WR of another line was accepted under the hold"
    assert env.completed > 500


@cocotb.test()
async def ecc_credits(dut):
    """Every line brings a fill and a write-back and fills return late, so the
    channel pool and merge lines limit admission."""
    env = EccEnv(dut, seed=67, fill_latency=(80, 160))
    await env.start()
    env.p_room_low = 0.01
    env.policy = cache_policy(p_fill=1.0, p_wb=1.0)
    env.source = random_lines(0.8, (2, 1, 2))
    await env.run(6000)
    await env.drain(20000)
    summary(env, "ecc_credits")
    env.check()
    assert env.pool_stalls > 500, "the pool never limited admission"
    assert env.write_only_credit > 0, "no write was credited on the smaller write reserve"
    assert env.chan_peak >= 5, "the channel pool never filled"
    assert env.completed > 150


@cocotb.test()
async def ecc_dr8_crossed_fills(dut):
    """Reads whose fills lie in each other's banks, under a short starvation
    threshold, all complete within the cycle watchdog."""
    env = EccEnv(dut, seed=68, starve=16)
    await env.start()
    fill_a = ChanWork(ECC_FILL, ecc_address(0, 0, 5, 0), eline=0)
    fill_b = ChanWork(ECC_FILL, ecc_address(0, 4, 9, 0), eline=1)
    first = env.queue_ecc(READ, 0, 0, 5, 0, eline=0, fill=fill_a)
    second = env.queue_ecc(READ, 0, 4, 9, 0, eline=1, fill=fill_b)
    env.policy = cache_policy(p_fill=1.0, p_wb=0.2)
    env.source = random_lines(0.7, (3, 1, 1), banks=[(0, 0), (0, 4)], rows=4)
    await env.run(4000)
    await env.drain(8000)
    summary(env, "ecc_dr8_crossed_fills")
    env.check()
    assert fill_a.bank == 4 and fill_b.bank == 0
    assert first.wait is not None and second.wait is not None
    assert env.completed > 100, "too few entries completed"


@cocotb.test()
async def ecc_random(dut):
    """Random traffic with ECC on, refresh, maintenance steals, holds and
    room drops."""
    env = EccEnv(dut, seed=69)
    await env.start()
    env.p_mrr = 0.01
    env.p_mrw = 0.004
    env.p_prea = 0.002
    env.p_refresh = 0.004
    env.p_derate = 0.002
    env.p_stop = 0.002
    env.p_zq = 0.002
    env.p_refab = 0.5
    env.p_hold = 0.02
    env.p_room_low = 0.005
    env.policy = cache_policy()
    env.source = random_lines(0.6, (3, 2, 1))
    await env.run(8000)
    await env.drain(20000)
    summary(env, "ecc_random")
    env.check()
    assert env.completed > 500, "too few entries completed"


@cocotb.test()
async def ecc_switch_stop(dut):
    """Set-point switches with ECC on. Holds, copies and fill completions go
    on while traffic is stopped, and the withdrawal of picks under a hold must
    work again after each resume."""
    env = EccEnv(dut, seed=71)
    await env.start()
    env.p_mrr = 0.01
    env.p_mrw = 0.004
    env.p_prea = 0.002
    env.p_refresh = 0.004
    env.p_zq = 0.002
    env.p_refab = 0.5
    env.p_hold = 0.03
    env.p_room_low = 0.005
    env.policy = cache_policy()
    env.source = random_lines(0.6, (3, 2, 1))
    slow = {name: min(255, 2 * value + 1) for name, value in TIM_3200.items()}
    sets = [(slow, 2 * TZQCAL_3200), (dict(TIM_3200), TZQCAL_3200)]
    gaps = [3, 2000, 12, 400, 4, 1000]
    withdrawn = []
    sched = dut.u_sched
    for index, gap in enumerate(gaps):
        await env.run(1200)
        tim, tzqcal = sets[index % 2]
        await env.switch(tim, tzqcal, gap)
        count = 0
        for _ in range(300):
            await env.step()
            count += int(sched.sched_cmd_valid_q.value) and int(sched.sched_cmd_col_held.value)
        withdrawn.append(count)
    await env.drain(20000)
    summary(env, "ecc_switch_stop")
    dut._log.info(f"ecc_switch_stop: entries held at each stop {env.stop_held}, picks withdrawn "
                  f"in the 300 cycles after each resume {withdrawn}")
    env.check()
    assert env.switches == len(gaps)
    lost = [line.seq for line in env.queued if line.wait is None]
    assert not lost, f"lines never issued: {lost[:8]}"
    assert sum(1 for count in withdrawn if count > 0) >= len(gaps) // 2, \
        "too few resumes saw a pick withdrawn"
