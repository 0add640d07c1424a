# =============================================================================
# test_urgent_refresh.py : urgent refresh delay under row misses
# =============================================================================

import random
from fractions import Fraction
from math import floor

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from pdm_tb import env as tb
from pdm_tb import figures, spec
from pdm_tb.env import TopEnv
from pdm_tb.lpddr4x import EPS

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
# At SP0 the command slots outnumber what the row misses use, and the debt
# of the stream peaks near 16, so URGENT is programmed at 8 there. At SP3 it
# keeps its reset value.
URGENT = {0: 8, 3: 48}
POSTPONE = 56
CODE_HOT = 7
RATE_HOT = 6
RANK = 0

# TREFI per set point, chosen so that the quarter-rate interval is a whole
# number of cycles (48 at SP0, 6 at SP3) and below the device's 122 ns. Each
# set point keeps its refresh mode, so SP3 refreshes by REFAB bursts.
TREFI = {0: 192, 3: 24}

# Rows of the stream, one new row per line so that every access misses
ROW_BASE = 0x0100
DEPTH = 16
READ_BACK = 512
RUN_CYCLES = {0: 60_000, 3: 30_000}
SETTLE_LIMIT = 200_000


def line_address(row, bank, column, channel):
    return (row << 16) | (RANK << 15) | (bank << 12) | (column << 7) | \
        (channel << 6)


# -----------------------------------------------------------------------------
# Bound of the specification
# -----------------------------------------------------------------------------
def urgent_bound(timing, others):
    """Cycles from the start of an urgent wait to the rank's next REFPB or
    REFAB, with others refreshes of the other rank during the wait."""
    derate = timing["DERATE"]
    close = max(timing["tRAS"] + derate, timing["tRTP"] + 2,
                timing["tWRPRE"] + 2) + timing["tRPpb"] + derate + 16
    running = max(timing["tRFCpb"], timing["tPBR2PBR"], timing["tRFCab"]) + 6
    return max(close, running) + timing["tMRR"] + timing["tZQLAT"] + 12 + \
        others


# -----------------------------------------------------------------------------
# Row-miss streams on every bank of one rank
# -----------------------------------------------------------------------------
class MissStreams:
    """Port p sends single-line writes to banks p and p + 4 of rank 0 on both
    channels, each to a row the bank has not just opened.

    Writes alone keep a column command ready every tCCD, so every bank of the
    rank waits for its ACT and an ACT can issue each time tRRD runs out.
    Refresh below URGENT yields to them and falls behind, so the debt rises
    to URGENT. Reads would add bus turnarounds and leave gaps in the ACT stream,
    so the written lines are read back once the streams have stopped."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.running = False
        self.tasks = []
        self.written = []

    async def feed(self, port):
        driver = self.env.ports[port]
        rng = self.rng
        count = 0
        while self.running:
            writes, _ = driver.outstanding()
            if writes >= DEPTH:
                await RisingEdge(self.env.dut.clk)
                continue
            bank = port + 4 * (count & 1)
            channel = (count >> 1) & 1
            row = ROW_BASE + rng.randrange(1 << 12)
            column = rng.randrange(32)
            address = line_address(row, bank, column, channel)
            beats = [(rng.getrandbits(128), tb.FULL_STROBE) for _ in range(4)]
            driver.write_nowait(address, beats, awid=port)
            self.written.append(address)
            count += 1

    def start(self):
        self.running = True
        self.tasks = [cocotb.start_soon(self.feed(port)) for port in range(4)]

    async def stop(self):
        self.running = False
        for task in self.tasks:
            await task
        await self.env.drain(400_000)

    async def read_back(self, count):
        """Read a sample of the written lines, checked by the model."""
        sample = self.rng.sample(self.written, min(count, len(self.written)))
        for index, address in enumerate(sample):
            self.env.ports[index % 4].read_nowait(address, 3, arid=index % 4)
        await self.env.drain(400_000)


# -----------------------------------------------------------------------------
# Urgent refresh meter
# -----------------------------------------------------------------------------
class UrgentMeter:
    """Urgent waits of one rank per channel, from the debt of the device
    model, and the refresh that ends each on the PHY command port.

    The device model accrues its debt against its own interval (488 ns at
    1x). The specification's debt counts the programmed TREFI instead, so it
    is the device model's accrued intervals scaled by the ratio of the two,
    less the refreshes that the meter counts on the PHY command port. Its
    ticks may lie up to one interval apart from the controller's, so a wait
    is started only at a debt one above each level of the specification.

    The device model starts its debt at the ZQLATCH of initialization, and
    rank 0 is calibrated first, while the controller counts from traffic
    enable. This debt of rank 0 therefore runs a few intervals ahead of the
    specification's, and a wait can start early. That lengthens the delay
    measured, which makes the check stricter.

    The device model drops credit beyond its pull-in limit of 64, and the
    programmed interval, shorter than the device's, takes the device that far
    ahead before the end of the SP3 run. Its refresh count would then run
    ahead of the controller's debt, so the meter keeps its own."""

    def __init__(self, env, rank, ratio, urgent, postpone=POSTPONE):
        self.env = env
        self.rank = rank
        self.urgent = urgent
        self.postpone = postpone
        self.ratio = ratio
        self.armed = False
        self.waits = [None, None]
        self.records = []
        self.refreshes = [[0, 0], [0, 0]]
        self.peak = 0
        self.stray = []
        for phy in env.phys:
            phy.core.listeners.append(self.command)
        self.task = cocotb.start_soon(self.sample())

    def debts(self, channel, rank_index, time):
        """Device debt and specification debt of a rank, without accruing."""
        device = self.env.devices[channel]
        rank = device.ranks[rank_index]
        if rank.debt_time is None:
            return 0, 0
        accrued = rank.debt_acc + (time - rank.debt_time) / \
            device._interval(rank)
        native = floor(accrued + EPS) - rank.refs
        counted = floor(accrued * self.ratio + EPS) - \
            self.refreshes[channel][rank_index]
        return native, counted

    def begin(self, channel, cycle, debt, cause):
        self.waits[channel] = {"start": cycle, "debt": debt, "cause": cause,
                               "others": 0, "mrr": 0, "zqstart": 0,
                               "zqlatch": 0, "fallback": cause == "fallback"}

    def command(self, channel, time, name, rank, mrf, mrv):
        refresh = name in ("REFPB", "REFAB")
        if refresh:
            self.refreshes[channel][rank] += 8 if name == "REFAB" else 1
        if not self.armed:
            return
        wait = self.waits[channel]
        if rank != self.rank:
            if wait is not None and refresh:
                wait["others"] += 1
            return
        if wait is not None and name in ("MRR", "ZQSTART", "ZQLATCH"):
            wait[name.lower()] += 1
        if not refresh:
            return
        cycle = self.env.cycle()
        if wait is not None:
            self.records.append(dict(wait, channel=channel, end=cycle,
                                     delay=cycle - wait["start"], name=name))
            self.waits[channel] = None

        _, counted = self.debts(channel, rank, time)
        if counted >= self.urgent + 1:
            self.begin(channel, cycle + 1, counted, "after refresh")

    async def sample(self):
        env = self.env
        edge = FallingEdge(env.dut.clk)
        while True:
            await edge
            if not self.armed:
                continue
            time = env.clock.launch_ns()
            cycle = env.cycle()
            for channel, device in enumerate(env.devices):
                for rank in range(device.rank_count):
                    native, counted = self.debts(channel, rank, time)
                    self.peak = max(self.peak, native)
                    if rank != self.rank:
                        continue
                    wait = self.waits[channel]
                    if wait is None and counted >= self.urgent + 1:
                        self.begin(channel, cycle, counted, "urgent")
                    elif wait is not None and not wait["fallback"] and \
                            counted >= self.postpone - 4 + 1:
                        self.begin(channel, cycle + 1, counted, "fallback")

    def stop(self):
        self.armed = False
        self.task.cancel()


# -----------------------------------------------------------------------------
# Case body
# -----------------------------------------------------------------------------
async def urgent_case(dut, sp, seed):
    env = TopEnv(dut, sp=sp, seed=seed)
    await env.start(watchdog=RUN_CYCLES[sp] + 2 * SETTLE_LIMIT)
    await env.program()
    sp_base = tb.REG_SP_BASE + tb.REG_SP_STRIDE * sp
    await env.write_reg(sp_base + 0x1C, TREFI[sp] | spec.ALL_BANK_SP[sp] << 16)
    await env.write_reg(tb.REG_REF_CFG, (URGENT[sp] << 8) | POSTPONE)
    timing = spec.timing_registers(sp)
    timing["TREFI"] = TREFI[sp]
    env.set_temperature(CODE_HOT)

    # The specification's per-bank interval against the device model's, the
    # same ratio at every rate. The meter counts every refresh from the start.
    period = Fraction(str(spec.SET_POINTS[sp]["period_ns"]))
    native = Fraction(spec.DEVICE["tREFIpb"][0])
    ratio = float(native / (TREFI[sp] * period))
    meter = UrgentMeter(env, RANK, ratio, URGENT[sp])
    await env.initialize()

    # Every rank must run at the hot rate before the meter starts
    start = env.cycle()
    while not all(rank.rate == RATE_HOT for device in env.devices
                  for rank in device.ranks):
        assert env.cycle() - start < SETTLE_LIMIT, "hot rate not read by MR4"
        await ClockCycles(dut.clk, 64)

    # Both counts agree while the device has dropped no credit
    for channel, device in enumerate(env.devices):
        for rank in range(device.rank_count):
            own = device.ranks[rank].refs
            assert meter.refreshes[channel][rank] == own, (
                f"channel {channel} rank {rank}: {meter.refreshes[channel][rank]} "
                f"refreshes counted on the PHY command port, {own} by the device")

    streams = MissStreams(env, seed)
    streams.start()
    meter.armed = True
    await ClockCycles(dut.clk, RUN_CYCLES[sp])
    meter.armed = False
    await streams.stop()
    meter.stop()
    await streams.read_back(READ_BACK)

    # Every wait against the bound with its own count of other-rank refreshes
    records = meter.records
    late = []
    unbounded = []
    for record in records:
        if record["mrr"] > 1 or record["zqstart"] > 1 or record["zqlatch"] > 1:
            unbounded.append(record)
            continue
        record["bound"] = urgent_bound(timing, record["others"])
        if record["delay"] > record["bound"]:
            late.append(record)
    worst = max(records, key=lambda r: r["delay"] - r.get("bound", 0),
                default=None)
    env.log.info("SP%d: %d urgent waits, worst %s, peak device debt %d",
                 sp, len(records), worst, meter.peak)
    if worst is not None:
        figures.report(f"urgent_refpb_sp{sp}_waits={len(records)} "
                       f"worst_delay={max(r['delay'] for r in records)} "
                       f"bound={urgent_bound(timing, 0)} "
                       f"peak_device_debt={meter.peak}")
    assert records, (f"SP{sp}: no urgent wait of rank {RANK}, the device "
                     f"debt peaked at {meter.peak}")
    assert not unbounded, (f"SP{sp}: {len(unbounded)} waits held more than "
                           f"one MRR, ZQSTART or ZQLATCH, first "
                           f"{unbounded[0]}")
    if late:
        first = late[0]
        raise AssertionError(
            f"SP{sp}: {len(late)} of {len(records)} urgent waits past the "
            f"bound, first on channel {first['channel']} from cycle "
            f"{first['start']} ({first['cause']}, debt {first['debt']}) to "
            f"{first['name']} in cycle {first['end']}: {first['delay']} "
            f"cycles, bound {first['bound']} with {first['others']} "
            f"other-rank refreshes")
    assert meter.peak <= POSTPONE, (
        f"SP{sp}: device debt peaked at {meter.peak}, POSTPONE {POSTPONE}")
    await env.finish()


@cocotb.test()
async def urgent_refpb_row_misses_sp0(dut):
    await urgent_case(dut, 0, seed=71)


# SP3 refreshes by REFAB bursts, as its refresh mode requires
@cocotb.test()
async def urgent_refpb_row_misses_sp3(dut):
    await urgent_case(dut, 3, seed=73)
