# =============================================================================
# scrub_cases.py : cocotb cases of the scrubber
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from scrub_model import Walk, join, request_cycle, row_bits_of, split

END_DEFAULT = 0x1FF_FFFF
INTERVAL_DEFAULT = 0x400


# -----------------------------------------------------------------------------
# Environment: arbiter and channel stand-in with a reference check
# -----------------------------------------------------------------------------
class ScrubEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.en = 0
        self.ecc_off = {}
        self.interval = 0
        self.row_code = 2
        self.two_ranks = 1
        self.start = 0
        self.end = END_DEFAULT
        self.pause = {}
        self.grant_chance = 1.0
        self.latency = (1, 6)
        self.walk = None
        self.expect_line = 0
        self.expect_rise = None
        self.in_flight = None
        self.done_wraps = False
        self.expect_pass = False
        self.expect_on = 0
        self.holding = False
        self.granted = []
        self.passes = 0
        self.rises = []

    async def start_clock(self, watchdog=200_000):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        self._drive(0, 0)
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._watchdog(watchdog))

    async def _watchdog(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        raise AssertionError(f"cycle watchdog: test still running after {cycles} cycles")

    def paused(self, cycle):
        return not self.en or self.pause.get(cycle, False) or self.ecc_off.get(cycle, False)

    def configure(self, row_code=None, two_ranks=None, start=None, end=None, interval=None):
        """Configuration while EN is low; the reference walk follows it."""
        assert not self.en
        if row_code is not None:
            self.row_code = row_code
        if two_ranks is not None:
            self.two_ranks = two_ranks
        if start is not None:
            self.start = start
        if end is not None:
            self.end = end
        if interval is not None:
            self.interval = interval
        self.walk = Walk(self.row_code, self.two_ranks, self.start, self.end)

    def _drive(self, ready, done):
        dut = self.dut
        dut.cfg_scrub_en.value = self.en
        dut.cfg_scrub_interval.value = self.interval
        dut.cfg_scrub_start.value = self.start
        dut.cfg_scrub_end.value = self.end
        dut.cfg_two_ranks.value = self.two_ranks
        dut.cfg_row_bits.value = self.row_code
        dut.ecc_on.value = int(not self.ecc_off.get(self.cycle, False))
        dut.scrub_pause.value = int(self.pause.get(self.cycle, False))
        dut.arb_scrub_ready.value = ready
        dut.chan_scrub_done_valid.value = done

    async def step(self, en=None):
        """One cycle, with EN optionally changed from this cycle on."""
        dut = self.dut
        await FallingEdge(dut.clk)
        cycle = self.cycle
        position = int(dut.scrub_pos.value)
        pass_done = int(dut.scrub_pass_done.value)

        # Registered status of the previous cycle
        assert int(dut.scrub_on.value) == self.expect_on, f"cycle {cycle}: scrub_on"
        assert pass_done == int(self.expect_pass), f"cycle {cycle}: scrub_pass_done {pass_done}"
        self.passes += pass_done
        assert position == self.expect_line, (
            f"cycle {cycle}: position {position:#09x}, expected {self.expect_line:#09x}")

        # Inputs of this cycle, EN changes included
        en_rise = False
        if en is not None:
            en_rise = en and not self.en
            self.en = int(en)
        paused = self.paused(cycle)
        done = int(self.in_flight is not None and self.in_flight == cycle)
        self._drive(0, done)
        await Timer(1, unit="ns")

        # Request of this cycle: a pause masks it at once and withdraws it
        valid = int(dut.scrub_req_valid.value)
        line = join(int(dut.scrub_req_rank.value), int(dut.scrub_req_bank.value),
                    int(dut.scrub_req_row.value), int(dut.scrub_req_col.value))
        raised = self.holding or self.expect_rise == cycle
        if raised and paused:
            want = 0
            self.holding = False
            self.expect_rise = request_cycle(cycle, 0, self.paused) if self.en else None
        else:
            want = int(raised)
        assert valid == want, (
            f"cycle {cycle}: scrub_req_valid {valid}, expected {want} "
            f"(next request expected in cycle {self.expect_rise})")
        if valid:
            if not self.holding:
                self.rises.append(cycle)
            self.holding = True
            self.expect_rise = None
            assert self.in_flight is None, f"cycle {cycle}: request with a scrub in flight"
            assert line == self.expect_line, (
                f"cycle {cycle}: request {split(line)}, expected {split(self.expect_line)}")
            assert self.walk.usable(line), f"cycle {cycle}: line {split(line)} not usable"

        ready = int(valid and self.rng.random() < self.grant_chance)
        self._drive(ready, done)
        await Timer(1, unit="ns")

        # Reference of this cycle's events
        if ready:
            self.holding = False
            self.granted.append((cycle, line))
            self.expect_line, self.done_wraps = self.walk.step(line)
            self.in_flight = cycle + self.rng.randint(*self.latency)
        if en_rise:
            self.expect_line = self.walk.first()
        if done:
            self.in_flight = None
            self.expect_pass = self.done_wraps
        else:
            self.expect_pass = False
        if not self.en:
            self.expect_rise = None
            self.holding = False
        elif (done or en_rise) and self.in_flight is None:
            self.expect_rise = request_cycle(cycle, self.interval, self.paused)
        self.expect_on = int(not paused)

        await RisingEdge(dut.clk)
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def stop(self):
        """EN low, then wait for the scrub in flight to complete."""
        await self.step(en=0)
        while self.in_flight is not None:
            await self.step()
        await self.step()

    def lines_from(self, first, count):
        lines = [first]
        while len(lines) < count:
            lines.append(self.walk.step(lines[-1])[0])
        return lines


def last_usable_row(row_code):
    rows = 1 << row_bits_of(row_code)
    return rows - rows // 8 - 1


# -----------------------------------------------------------------------------
# Walk order
# -----------------------------------------------------------------------------
@cocotb.test()
async def scrub_walk_boundaries(dut):
    env = ScrubEnv(dut, 41)
    await env.start_clock()
    env.grant_chance = 0.6
    for row_code in (0, 1, 2, 3):
        top = last_usable_row(row_code)
        for two_ranks in (0, 1):
            # Across a row, the last rows of bank 6 and 7 and the rank or device end
            starts = [join(0, 2, 5, 27), join(0, 6, top - 1, 20), join(0, 7, top, 24)]
            if two_ranks:
                starts.append(join(1, 7, top, 28))
            for start in starts:
                env.configure(row_code=row_code, two_ranks=two_ranks, start=start,
                              end=END_DEFAULT, interval=0)
                env.granted.clear()
                await env.step(en=1)
                while len(env.granted) < 50:
                    await env.step()
                await env.stop()
                got = [line for _, line in env.granted]
                want = env.lines_from(env.walk.first(), len(got))
                assert got == want, f"rows {row_bits_of(row_code)} ranks {two_ranks + 1}"
    # The sequences above took the walk over every kind of boundary
    assert env.passes > 0


@cocotb.test()
async def scrub_carve_start(dut):
    env = ScrubEnv(dut, 42)
    await env.start_clock()
    cases = [
        # (row code, two ranks, START, first line requested)
        (0, 1, join(0, 3, 0x3800, 7), join(0, 4, 0, 0)),
        (0, 1, join(0, 3, 0xC000, 0), join(0, 4, 0, 0)),
        (0, 1, join(0, 7, 0x3900, 0), join(1, 0, 0, 0)),
        (0, 0, join(0, 7, 0x3900, 0), 0),
        (1, 1, join(1, 7, 0x7000, 31), 0),
        (1, 0, join(1, 2, 0x10, 3), join(0, 2, 0x10, 3)),
        (2, 0, join(0, 5, 0xE000, 9), join(0, 6, 0, 0)),
        (3, 1, join(1, 1, 0xFFFF, 31), join(1, 2, 0, 0)),
    ]
    for row_code, two_ranks, start, first in cases:
        env.configure(row_code=row_code, two_ranks=two_ranks, start=start, interval=3)
        env.granted.clear()
        await env.step(en=1)
        while len(env.granted) < 3:
            await env.step()
        await env.stop()
        assert env.granted[0][1] == first, (
            f"START {split(start)}: first request {split(env.granted[0][1])}, "
            f"expected {split(first)}")


@cocotb.test()
async def scrub_end_wrap(dut):
    env = ScrubEnv(dut, 43)
    await env.start_clock()
    env.latency = (1, 3)
    cases = [
        # Range inside a bank across a row end
        (2, 1, join(0, 1, 9, 20), join(0, 1, 10, 6), 19),
        # END in the carve-out closes the pass at the end of its bank
        (0, 1, join(0, 5, 0x37FF, 25), join(0, 5, 0x3A00, 0), 7),
        # END is the line before START, so the pass runs to the device end
        (1, 0, join(0, 7, 0x6FFF, 10), join(0, 7, 0x6FFF, 9), 22),
        # START in the carve-out, END a few lines into the next bank
        (0, 0, join(0, 3, 0x3F00, 0), join(0, 4, 0, 4), 5),
    ]
    for row_code, two_ranks, start, end, length in cases:
        env.configure(row_code=row_code, two_ranks=two_ranks, start=start, end=end,
                      interval=1)
        env.granted.clear()
        passes = env.passes
        await env.step(en=1)
        while len(env.granted) < 3 * length + 2:
            await env.step()
        await env.stop()
        got = [line for _, line in env.granted]
        first = env.walk.first()
        assert got == env.lines_from(first, len(got))
        starts = [index for index, line in enumerate(got) if line == first]
        assert starts[:4] == [0, length, 2 * length, 3 * length], (
            f"pass starts {starts[:4]}, expected a pass of {length} lines")
        assert env.passes - passes == 3, f"{env.passes - passes} passes counted"


# -----------------------------------------------------------------------------
# Interval, pause and EN
# -----------------------------------------------------------------------------
@cocotb.test()
async def scrub_interval_pause(dut):
    env = ScrubEnv(dut, 44)
    await env.start_clock()
    rng = env.rng
    for interval in (0, 1, 2, 5, 37):
        env.configure(row_code=2, two_ranks=1, start=join(0, 0, 100, 0), interval=interval)
        # Pause windows of one to a dozen cycles, now and then
        env.pause = {}
        base = env.cycle
        for _ in range(60):
            begin = base + rng.randint(0, 4000)
            for cycle in range(begin, begin + rng.randint(1, 12)):
                env.pause[cycle] = True
        env.granted.clear()
        env.grant_chance = 0.5
        await env.step(en=1)
        while len(env.granted) < 40:
            await env.step()
        # ECC off pauses too, with the position kept
        env.ecc_off = {cycle: True for cycle in range(env.cycle, env.cycle + 30)}
        await env.run(30)
        while len(env.granted) < 50:
            await env.step()
        await env.stop()
        got = [line for _, line in env.granted]
        assert got == env.lines_from(env.walk.first(), len(got)), f"interval {interval}"
        assert len(env.rises) >= 50
    env.pause = {}


@cocotb.test()
async def scrub_en_rise_reload(dut):
    env = ScrubEnv(dut, 45)
    await env.start_clock()
    env.configure(row_code=1, two_ranks=1, start=join(0, 2, 40, 0), interval=4)
    env.latency = (6, 9)
    await env.step(en=1)
    while len(env.granted) < 10:
        await env.step()

    # EN falls with a scrub in flight and rises again before it completes
    while env.in_flight is None:
        await env.step()
    await env.step(en=0)
    await env.step()
    env.start = join(1, 4, 7, 30)
    env.walk = Walk(env.row_code, env.two_ranks, env.start, env.end)
    await env.step(en=1)
    count = len(env.granted)
    while len(env.granted) < count + 4:
        await env.step()
    assert env.granted[count][1] == env.start, f"after EN rose: {split(env.granted[count][1])}"

    # EN low for a while, START moved, EN high: interval from the rise
    await env.stop()
    await env.run(20)
    env.configure(start=join(0, 6, 1, 2), interval=9)
    await env.step(en=1)
    rise = env.cycle
    count = len(env.granted)
    while len(env.granted) < count + 3:
        await env.step()
    assert env.granted[count][1] == join(0, 6, 1, 2)
    assert env.rises[-3] == rise + 9, f"request {env.rises[-3] - rise} cycles after EN rose"
    await env.stop()


@cocotb.test()
async def scrub_random(dut):
    env = ScrubEnv(dut, 46)
    await env.start_clock()
    rng = env.rng
    for _ in range(12):
        row_code = rng.randint(0, 3)
        top = last_usable_row(row_code)
        start = join(rng.getrandbits(1), rng.randint(0, 7), rng.choice([0, top - 1, top + 5,
                                                                         rng.randint(0, top)]),
                     rng.randint(0, 31))
        end = rng.choice([END_DEFAULT, start + rng.randint(0, 200), rng.getrandbits(25)])
        env.configure(row_code=row_code, two_ranks=rng.getrandbits(1), start=start,
                      end=end & 0x1FF_FFFF, interval=rng.choice([0, 0, 1, 3, 11]))
        env.pause = {}
        for _ in range(20):
            begin = env.cycle + rng.randint(0, 1500)
            for cycle in range(begin, begin + rng.randint(1, 8)):
                env.pause[cycle] = True
        env.grant_chance = rng.choice([1.0, 0.5, 0.1])
        env.latency = (1, rng.randint(1, 20))
        env.granted.clear()
        await env.step(en=1)
        await env.run(1000)
        await env.stop()
        got = [line for _, line in env.granted]
        assert got, "no scrub granted"
        assert got == env.lines_from(env.walk.first(), len(got))
    env.pause = {}
