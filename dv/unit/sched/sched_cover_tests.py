# =============================================================================
# sched_cover_tests.py : directed scheduler cases for coverage gaps
# =============================================================================

import cocotb

from sched_ecc_env import (
    ECC_FILL, ECC_LINES, ECC_WB, HOST_ENTRIES, ROW_TOP, ChanWork, EccEnv, ecc_address,
)
from sched_env import ENTRIES, SchedEnv
from sched_model import READ, WRITE, ZQLATCH
from sched_tests import competing, random_source


@cocotb.test()
async def cover_short_zq_calibration(dut):
    """A tZQCAL no longer than the engine's loop time loads a zero count, and
    every ZQLATCH must still keep the spacing model's tZQCAL."""
    env = SchedEnv(dut, seed=71, tzqcal=3)
    await env.start()
    await competing(env)
    env.p_zq = 0.02
    env.source = random_source(0.5, (3, 2, 1))
    await env.run(6000)
    await env.drain(20000)
    env.check()
    assert env.cmd_counts.get(ZQLATCH, 0) >= 5, env.cmd_counts


def miss_policy(misses):
    """Lines numbered in misses bring a write-back, and reads a fill too.
    Other lines hit."""

    def policy(env, line):
        rng = env.rng
        line.eline = rng.randrange(ECC_LINES)
        if line.seq in misses:
            if line.kind == READ:
                addr = ecc_address(line.rank, line.bank, line.row, line.col)
                line.fill = ChanWork(ECC_FILL, addr, line.eline)
            victim = (rng.randrange(2), rng.randrange(8), ROW_TOP | rng.randrange(64),
                      rng.randrange(32))
            line.wb = ChanWork(ECC_WB, victim, line.eline, True)

    return policy


def hits_then_misses(lines, threshold, misses):
    """Hits to a few lines while fewer than threshold host entries are held,
    then misses to lines of their own: reads while the channel holds fewer
    than six entries, whose fill and write-back take two, then full writes,
    whose write-back takes one."""
    count = [0]

    def source(env):
        rng = env.rng
        if len(env.pending) > 2:
            return
        valid = int(env.dut.u_sched.sched_valid_q.value)
        chan = bin(valid >> HOST_ENTRIES).count("1")
        if bin(valid & HOST_MASK).count("1") < threshold:
            rank, bank, row, col = rng.choice(lines)
            env.queue(rng.choice((READ, WRITE)), rank, bank, row, col, qos=rng.randrange(16))
        else:
            count[0] += 1
            kind = READ if chan < 6 else WRITE
            misses.add(env.queue(kind, 1, 6, 40 + count[0] // 32, count[0] % 32).seq)

    return source


HOST_MASK = (1 << HOST_ENTRIES) - 1

# Entries left held before each stop, and the host entries held by hits
# before the misses start in each stop
HELD_BEFORE_STOP = 8
THRESHOLDS = (13, 14, 15, 16, 17, 18)


@cocotb.test()
async def cover_full_pool_line_hazard(dut):
    """Traffic stops while lines keep coming. Hits to a few lines fill most
    host entries and wait on each other by line, then read misses take the
    last host entries and fill the channel's with their fills and
    write-backs, so all 32 entries are held. Every line must then complete
    in order."""
    env = EccEnv(dut, seed=72, fill_latency=(40, 80))
    await env.start()
    misses = set()
    env.policy = miss_policy(misses)
    lines = [(0, 1, 9, 3), (0, 1, 9, 4), (0, 2, 9, 3), (1, 1, 9, 3), (1, 5, 2, 0), (0, 3, 4, 7)]
    sched = dut.u_sched
    peak = 0
    full_with_hazard = 0
    for threshold in THRESHOLDS:
        # Traffic drains the pool to a few entries
        env.source = None
        while bin(int(sched.sched_valid_q.value)).count("1") > HELD_BEFORE_STOP:
            await env.step()

        # Stopped, hits and then misses take every entry
        env.source = hits_then_misses(lines, threshold, misses)
        env.traffic_en = 0
        env.stop_left = 600
        for _ in range(600):
            await env.step()
            valid = int(sched.sched_valid_q.value)
            peak = max(peak, bin(valid).count("1"))
            if valid == (1 << ENTRIES) - 1:
                held = [(line.rank, line.bank, line.row, line.col)
                        for line in env.entries.values() if hasattr(line, "col")]
                if len(held) != len(set(held)) and int(sched.sched_blocker.value) != 0:
                    full_with_hazard += 1
        env.source = None
        await env.run(200)
    env.source = None
    await env.drain(30000)
    dut._log.info(f"cover_full_pool_line_hazard: peak {peak} entries, "
                  f"{full_with_hazard} full cycles with a same-line pair")
    env.check()
    assert full_with_hazard > 0, f"pool peaked at {peak} entries without a full same-line hazard"
