# =============================================================================
# test_starve.py : line waits against the starvation bound
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, Combine, FallingEdge

from pdm_tb import env as tb
from pdm_tb import figures, spec, starve
from pdm_tb.env import BURST_INCR, TopEnv, random_beats, random_burst
from test_urgent_refresh import CODE_HOT, RATE_HOT, SETTLE_LIMIT, MissStreams

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
# REF_CFG and SCHED_STARVE keep their reset values
POSTPONE = 56
URGENT = 48
STARVE = 0x400

# Writes in flight per port, so that no channel holds more lines than its
# 24 host entries and every line is admitted soon after its AW
DEPTH = 10
ROW_BASE = 0x0200
READ_BACK = 256
RUN_CYCLES = {0: 40_000, 3: 20_000}
WR_LIMIT = 20_000

ACT_CODE = 1
WR_CODE = 3


def line_address(row, rank, bank, column, channel):
    return (row << 16) | (rank << 15) | (bank << 12) | (column << 7) | (channel << 6)


# B of the scheduler description's table of the test configuration at the
# quarter rate with two ranks, computed there with M of 14 cycles and drift
# tracking at its reset intervals
TABLED = {0: 414368, 3: 370752}
TABLED_MERGE = 14


def figure(sp, merge):
    """The bound at a set point of the test configuration at the hot rate."""
    terms = starve.set_point_terms(sp, STARVE, POSTPONE, URGENT, merge=merge, tracking=True)
    return None if terms is None else terms["B"]


# -----------------------------------------------------------------------------
# Row misses on every bank of both ranks
# -----------------------------------------------------------------------------
class BothRankMisses(MissStreams):
    """Port p writes single lines to banks p and p + 4 of both ranks on both
    channels, each line to a row that its bank has not opened before."""

    def __init__(self, env, seed):
        super().__init__(env, seed)
        self.requests = []

    async def feed(self, port):
        driver = self.env.ports[port]
        rng = self.rng
        count = 0
        while self.running:
            writes, _ = driver.outstanding()
            if writes >= DEPTH:
                await FallingEdge(self.env.dut.clk)
                continue
            bank = port + 4 * (count & 1)
            rank = (count >> 1) & 1
            channel = (count >> 2) & 1
            row = ROW_BASE + count
            address = line_address(row, rank, bank, rng.randrange(32), channel)
            beats = [(rng.getrandbits(128), tb.FULL_STROBE) for _ in range(4)]
            self.requests.append(driver.write_nowait(address, beats, awid=port))
            self.written.append(address)
            count += 1


# -----------------------------------------------------------------------------
# Line wait meter
# -----------------------------------------------------------------------------
class LineWaits:
    """Wait of every line from its AW handshake to its WR on the PHY command
    port. The row of a WR is the row of the last ACT to its bank."""

    def __init__(self, env, requests):
        self.env = env
        self.requests = requests
        self.rows = {}
        self.seen = set()
        self.waits = []
        self.unmatched = []
        self.task = cocotb.start_soon(self.sample())

    async def sample(self):
        dut = self.env.dut
        ports = [(getattr(dut, f"phy{c}_cmd_valid"), getattr(dut, f"phy{c}_cmd"),
                  getattr(dut, f"phy{c}_cmd_rank"), getattr(dut, f"phy{c}_cmd_bank"),
                  getattr(dut, f"phy{c}_cmd_row"), getattr(dut, f"phy{c}_cmd_col"))
                 for c in range(2)]
        edge = FallingEdge(dut.clk)
        pending = {}
        taken = 0
        while True:
            await edge
            cycle = self.env.cycle()
            while taken < len(self.requests):
                request = self.requests[taken]
                pending[request.address & ~0x3F] = request
                taken += 1
            for channel, (valid, name, rank, bank, row, col) in enumerate(ports):
                if not int(valid.value):
                    continue
                code = int(name.value)
                key = (channel, int(rank.value), int(bank.value))
                if code == ACT_CODE:
                    self.rows[key] = int(row.value)
                elif code == WR_CODE:
                    address = line_address(self.rows.get(key, -1), key[1], key[2],
                                           int(col.value), channel)
                    request = pending.pop(address, None)
                    if request is None or request.aw_cycle is None:
                        self.unmatched.append((cycle, key, int(col.value)))
                    else:
                        self.waits.append((cycle - request.aw_cycle, address, cycle))

    def worst(self):
        return max(self.waits, default=(0, None, None))

    def stop(self):
        self.task.cancel()


# -----------------------------------------------------------------------------
# Case body
# -----------------------------------------------------------------------------
async def starve_case(dut, sp, seed):
    bound = TABLED[sp]
    computed = figure(sp, TABLED_MERGE)
    own = figure(sp, starve.merge_latency(sp))
    env = TopEnv(dut, sp=sp, seed=seed)
    await env.start(watchdog=RUN_CYCLES[sp] + 2 * SETTLE_LIMIT)
    await env.program()
    env.set_temperature(CODE_HOT)
    await env.initialize()

    start = env.cycle()
    while not all(rank.rate == RATE_HOT for device in env.devices for rank in device.ranks):
        assert env.cycle() - start < SETTLE_LIMIT, "hot rate not read by MR4"
        await ClockCycles(dut.clk, 64)

    before = [dict(phy.commands) for phy in env.phys]
    streams = BothRankMisses(env, seed)
    meter = LineWaits(env, streams.requests)
    streams.start()
    await ClockCycles(dut.clk, RUN_CYCLES[sp])
    # B responses can come before the WR, so the meter runs until every
    # written line has had its WR or the limit passes
    await streams.stop()
    start = env.cycle()
    while len(meter.waits) + len(meter.unmatched) < len(streams.requests) and \
            env.cycle() - start < WR_LIMIT:
        await ClockCycles(dut.clk, 16)
    meter.stop()
    await streams.read_back(READ_BACK)

    refreshes = {name: sum(phy.commands.get(name, 0) - seen.get(name, 0)
                           for phy, seen in zip(env.phys, before))
                 for name in ("REFPB", "REFAB")}
    worst, address, cycle = meter.worst()
    env.log.info("SP%d: %d lines, worst wait %d cycles (line 0x%x at cycle %s), tabled "
                 "bound %d, computed %s, with the top's own M of %d cycles %s", sp,
                 len(meter.waits), worst, address or 0, cycle, bound, computed,
                 starve.merge_latency(sp), own)
    figures.report(f"starve_top_sp{sp}_lines={len(meter.waits)} worst_wait={worst} "
                   f"bound={bound} refpb={refreshes['REFPB']} refab={refreshes['REFAB']}")
    assert computed == bound, f"SP{sp}: computed bound {computed} against the table's {bound}"
    if spec.ALL_BANK_SP[sp]:
        assert refreshes["REFPB"] == 0 and refreshes["REFAB"] > 0, (
            f"SP{sp}: all-bank refresh gave {refreshes}")
    else:
        assert refreshes["REFPB"] > 0, f"SP{sp}: per-bank refresh gave {refreshes}"
    assert not meter.unmatched, f"SP{sp}: WR of no written line, first {meter.unmatched[0]}"
    assert len(meter.waits) == len(streams.requests), (
        f"SP{sp}: {len(streams.requests)} lines written, {len(meter.waits)} WRs seen")
    late = [wait for wait in meter.waits if wait[0] > bound + spec.COMMAND_PATH_CYCLES]
    assert not late, (f"SP{sp}: {len(late)} lines past the bound {bound}, first "
                      f"0x{late[0][1]:x} waited {late[0][0]} cycles to cycle {late[0][2]}")
    await env.finish()


@cocotb.test()
async def starve_row_misses_sp3_hot(dut):
    await starve_case(dut, 3, seed=101)


@cocotb.test()
async def starve_row_misses_sp0_hot(dut):
    await starve_case(dut, 0, seed=103)


# -----------------------------------------------------------------------------
# Random reads against the head step
# -----------------------------------------------------------------------------
# Reads and writes in flight are limited apart, so every port holds its 16
# reads while writes fill in. Most bursts are whole lines of up to 32 beats.
# Every port covers the same row of every bank of both ranks, so nearly every
# access is a row hit on one rank or the other. The bound checkers watch the
# scheduler, and the model checks every line read after its write.
HEAD_STARVE = 64
HEAD_READS = 16
HEAD_WRITES = 8
HEAD_READ_SHARE = 0.7
HEAD_REGION = 0x1_0000
HEAD_BASE = 0x0B00_0000
HEAD_REQUESTS = 1500
HEAD_BEATS = 32
HEAD_WHOLE_LINES = 0.7


async def split_random(env, port, rng, count, base, span):
    driver = env.ports[port]
    for _ in range(count):
        read = rng.random() < HEAD_READ_SHARE
        while True:
            writes, reads = driver.outstanding()
            if (reads < HEAD_READS) if read else (writes < HEAD_WRITES):
                break
            await FallingEdge(env.dut.clk)
        if rng.random() < HEAD_WHOLE_LINES:
            address = base + 0x40 * rng.randrange(span // 0x40)
            room = (0x1000 - (address & 0xFFF)) // 16
            length, size, burst = rng.randrange(min(HEAD_BEATS, room)), 4, BURST_INCR
        else:
            address, length, size, burst = random_burst(
                rng, base, span, max_beats=HEAD_BEATS, bursts=(BURST_INCR,))
        ident = rng.randrange(4)
        if read:
            driver.read_nowait(address, length, arid=ident, burst=burst, size=size)
        else:
            beats = random_beats(rng, address, length, size, burst)
            driver.write_nowait(address, beats, awid=ident, burst=burst, size=size)


@cocotb.test()
async def starve_head_random_reads_sp0(dut):
    env = TopEnv(dut, sp=0, seed=107)
    await env.bring_up(watchdog=400_000)
    await env.write_reg(tb.REG_SCHED_STARVE, HEAD_STARVE)
    timing = spec.timing_registers(0)
    assert (timing["tCCD"], timing["tRTRS"]) == (4, 5), (
        f"SP0 tCCD {timing['tCCD']} and tRTRS {timing['tRTRS']}, 4 and 5 expected")

    regions = [(HEAD_BASE, HEAD_REGION)] * 4
    tasks = [cocotb.start_soon(split_random(env, port, random.Random(107 * 10 + port),
                                            HEAD_REQUESTS, base, span))
             for port, (base, span) in enumerate(regions)]
    await Combine(*tasks)
    await env.drain(200_000)
    await env.finish()
