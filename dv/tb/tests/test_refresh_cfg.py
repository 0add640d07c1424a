# =============================================================================
# test_refresh_cfg.py : REF_CFG rewritten under row-miss traffic
# =============================================================================

from bisect import bisect_left, bisect_right
from fractions import Fraction
from math import ceil, floor

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from pdm_tb import env as tb
from pdm_tb import figures, spec
from pdm_tb.env import TopEnv
from pdm_tb.lpddr4x import EPS
from test_urgent_refresh import (
    CODE_HOT,
    RANK,
    RATE_HOT,
    SETTLE_LIMIT,
    TREFI,
    MissStreams,
    UrgentMeter,
    urgent_bound,
)

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
REG_REF_DEBT = 0x0E0
POSTPONE_LIMIT = 8 * spec.DEVICE["postpone_trefi"]
DEBT_FLOOR = -16

# A REF_DEBT read shows the debt of an earlier cycle. A window between two
# reads is taken as free of refresh only when no REFPB or REFAB of the rank
# falls in it or in this many cycles before it.
READ_LAG = 32

READ_BACK = 256

# Steps of each case: name, the debt of the rank awaited before the write
# (None for none), URGENT and POSTPONE as functions of the lowest and highest
# debt of the rank over both channels in the last read before the write, and
# the cycles of traffic after the write. The first step is the setting at
# traffic start.
#
# At SP0 the rank's debt wanders between a few and about 13 under the
# streams, so each lowered level is placed just below the highest debt that
# the last read shows. SP3 refreshes by REFAB bursts, and its debt climbs to
# URGENT whenever refresh yields.
STEPS = {
    0: [
        ("start",        None, lambda low, high: 24,               lambda low, high: 40, 3_500),
        ("lower urgent",    8, lambda low, high: high - 3,         lambda low, high: 40, 3_500),
        ("raise urgent", None, lambda low, high: 24,               lambda low, high: 40, 3_500),
        ("lower both",      8, lambda low, high: high - 2,         lambda low, high: high + 6,
         3_500),
        ("raise both",   None, lambda low, high: 56,               lambda low, high: 64, 3_500),
    ],
    3: [
        ("start",        None, lambda low, high: 40,               lambda low, high: 56, 2_000),
        ("lower urgent",   36, lambda low, high: 16,               lambda low, high: 56, 3_000),
        ("raise urgent", None, lambda low, high: 40,               lambda low, high: 56, 3_000),
        ("lower both",     36, lambda low, high: high - 8,         lambda low, high: high + 4,
         3_000),
        ("raise both",   None, lambda low, high: 56,               lambda low, high: 64, 3_000),
    ],
}
REACH_LIMIT = 12_000


def rank_debts(word):
    """REF_DEBT as signed debts indexed by 2 x channel + rank."""
    debts = []
    for index in range(4):
        value = (word >> (8 * index)) & 0xFF
        debts.append(value - 0x100 if value & 0x80 else value)
    return debts


def ref_cfg(urgent, postpone):
    return (urgent << 8) | postpone


# -----------------------------------------------------------------------------
# Urgent refresh meter with levels that change
# -----------------------------------------------------------------------------
class LevelMeter(UrgentMeter):
    """The urgent refresh meter of the urgent-refresh cases, with URGENT and
    POSTPONE changed by each REF_CFG write, and a record of the ACT and
    refresh commands of the metered rank.

    A wait open at a write is dropped, because the bound holds only with the
    registers unchanged. The next sample starts a new wait if the debt is
    then above the new level.

    The device model counts from the ZQLATCH of each rank and the controller
    from INIT_DONE, which puts rank 0 about two intervals ahead. The lowered
    levels here lie close to zero, where that lead would start waits at a
    debt that forces nothing, so the counted debt starts at INIT_DONE."""

    def __init__(self, env, rank, ratio, urgent, postpone):
        self.step = "start"
        self.acts = [[], []]
        self.refresh_cycles = [[], []]
        self.origin = [[0.0, 0.0], [0.0, 0.0]]
        super().__init__(env, rank, ratio, urgent, postpone)

    async def start_at_init_done(self):
        """Take the device's accrued intervals at the rise of irq, with only
        IRQ_ENABLE.INIT_DONE set, as the origin of the counted debt."""
        await RisingEdge(self.env.dut.irq)
        time = self.env.clock.now_ps() / 1000
        for channel, device in enumerate(self.env.devices):
            for index, rank in enumerate(device.ranks):
                if rank.debt_time is not None:
                    self.origin[channel][index] = rank.debt_acc + \
                        (time - rank.debt_time) / device._interval(rank)

    def debts(self, channel, rank_index, time):
        device = self.env.devices[channel]
        rank = device.ranks[rank_index]
        if rank.debt_time is None:
            return 0, 0
        accrued = rank.debt_acc + (time - rank.debt_time) / \
            device._interval(rank)
        native = floor(accrued + EPS) - rank.refs
        counted = floor((accrued - self.origin[channel][rank_index]) *
                        self.ratio + EPS) - self.refreshes[channel][rank_index]
        return native, counted

    def set_levels(self, step, urgent, postpone):
        self.step = step
        self.urgent = urgent
        self.postpone = postpone
        self.waits = [None, None]

    def begin(self, channel, cycle, debt, cause):
        super().begin(channel, cycle, debt, cause)
        self.waits[channel]["step"] = self.step

    def command(self, channel, time, name, rank, mrf, mrv):
        if rank == self.rank:
            if name == "ACT":
                self.acts[channel].append(self.env.cycle())
            elif name in ("REFPB", "REFAB"):
                self.refresh_cycles[channel].append(self.env.cycle())
        super().command(channel, time, name, rank, mrf, mrv)

    def refreshed(self, channel, first, last):
        """Whether the rank had a REFPB or REFAB in cycles first to last."""
        cycles = self.refresh_cycles[channel]
        return bisect_right(cycles, last) > bisect_left(cycles, first)

    def act_count(self, channel, first, last):
        cycles = self.acts[channel]
        return bisect_right(cycles, last) - bisect_left(cycles, first)


# -----------------------------------------------------------------------------
# REF_DEBT reads
# -----------------------------------------------------------------------------
class DebtReader:
    """REF_DEBT read back to back, each read kept with its first and last
    cycle and checked against POSTPONE in force and the floor of -16."""

    def __init__(self, env, postpone):
        self.env = env
        self.postpone = postpone
        self.reads = []
        self.problems = []

    async def read(self, step):
        env = self.env
        first = env.cycle()
        debts = rank_debts(await env.read_reg(REG_REF_DEBT))
        last = env.cycle()
        for index, debt in enumerate(debts):
            if not DEBT_FLOOR <= debt <= self.postpone:
                self.problems.append(
                    f"{step}: REF_DEBT read in cycles {first} to {last} shows "
                    f"channel {index >> 1} rank {index & 1} at {debt}, outside "
                    f"{DEBT_FLOOR} to POSTPONE {self.postpone}")
        record = (first, last, debts, step)
        self.reads.append(record)
        return record

    async def run(self, step, cycles):
        end = self.env.cycle() + cycles
        while self.env.cycle() < end:
            await self.read(step)

    async def reach(self, step, level):
        """Read until the metered rank's debt on either channel is at least
        level, and return the read."""
        start = self.env.cycle()
        while True:
            record = await self.read(step)
            if max(record[2][2 * channel + RANK] for channel in range(2)) >= level:
                return record
            assert self.env.cycle() - start < REACH_LIMIT, (
                f"{step}: the debt of rank {RANK} stayed below {level} for "
                f"{REACH_LIMIT} cycles, last REF_DEBT {record[2]}")

    def windows(self, step):
        """Pairs of consecutive reads of one step."""
        reads = [record for record in self.reads if record[3] == step]
        return zip(reads, reads[1:])


def held_and_free(meter, reader, step, level, channel, below=None):
    """ACTs to the metered rank in windows between two reads of a step, in
    which the rank's debt is shown to be at least level throughout, and
    below the given level at the second read.

    The first read shows the debt at level or above, and no refresh of the
    rank falls from READ_LAG cycles before it to the end of the second, so
    ticks alone move the debt and it cannot fall."""
    windows = 0
    acts = 0
    for before, after in reader.windows(step):
        if before[2][2 * channel + RANK] < level:
            continue
        if below is not None and after[2][2 * channel + RANK] >= below:
            continue
        if meter.refreshed(channel, before[0] - READ_LAG, after[1]):
            continue
        windows += 1
        acts += meter.act_count(channel, before[1] + 1, after[1])
    return windows, acts


# -----------------------------------------------------------------------------
# Case body
# -----------------------------------------------------------------------------
async def refresh_cfg_case(dut, sp, seed):
    steps = STEPS[sp]
    run_cycles = sum(step[4] for step in steps)
    env = TopEnv(dut, sp=sp, seed=seed)
    await env.start(watchdog=run_cycles + 4 * REACH_LIMIT + 2 * SETTLE_LIMIT)
    await env.program()
    sp_base = tb.REG_SP_BASE + tb.REG_SP_STRIDE * sp
    await env.write_reg(sp_base + 0x1C, TREFI[sp] | spec.ALL_BANK_SP[sp] << 16)
    urgent = steps[0][2](None, None)
    postpone = steps[0][3](None, None)
    await env.write_reg(tb.REG_REF_CFG, ref_cfg(urgent, postpone))
    timing = spec.timing_registers(sp)
    timing["TREFI"] = TREFI[sp]
    tick = TREFI[sp] * spec.RATE_FACTOR[RATE_HOT]
    env.set_temperature(CODE_HOT)

    period = Fraction(str(spec.SET_POINTS[sp]["period_ns"]))
    native = Fraction(spec.DEVICE["tREFIpb"][0])
    ratio = float(native / (TREFI[sp] * period))
    meter = LevelMeter(env, RANK, ratio, urgent, postpone)
    reader = DebtReader(env, postpone)
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_INIT_DONE)
    origin = cocotb.start_soon(meter.start_at_init_done())
    await env.initialize()
    await origin
    assert any(value for row in meter.origin for value in row), (
        "no device debt accrued at INIT_DONE")
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_INIT_DONE)
    await env.write_reg(tb.REG_IRQ_ENABLE, 0)

    # Hot rate on every rank before traffic
    start = env.cycle()
    while not all(rank.rate == RATE_HOT for device in env.devices
                  for rank in device.ranks):
        assert env.cycle() - start < SETTLE_LIMIT, "hot rate not read by MR4"
        await ClockCycles(dut.clk, 64)

    streams = MissStreams(env, seed)
    streams.start()
    meter.armed = True
    problems = []
    written = {}
    levels = []
    for index, (step, level, urgent_rule, postpone_rule, cycles) in enumerate(steps):
        if index:
            where = f"{step}, before the write"
            if level is None:
                record = await reader.read(where)
            else:
                record = await reader.reach(where, level)
            shown = [record[2][2 * channel + RANK] for channel in range(2)]
            urgent = urgent_rule(min(shown), max(shown))
            postpone = postpone_rule(min(shown), max(shown))
            lowest = 8 if spec.ALL_BANK_SP[sp] else 0
            assert lowest <= urgent <= postpone - 8 and postpone <= POSTPONE_LIMIT, (
                f"{step}: URGENT {urgent} and POSTPONE {postpone} from debts "
                f"{shown} are outside the legal range")
            await env.write_reg(tb.REG_REF_CFG, ref_cfg(urgent, postpone))
            env.log.info("%s: REF_CFG URGENT %d POSTPONE %d written by cycle "
                         "%d, REF_DEBT before %s", step, urgent, postpone,
                         env.cycle(), record[2])
            meter.set_levels(step, urgent, postpone)
            reader.postpone = postpone
        levels.append((urgent, postpone))
        written[step] = env.cycle()
        await reader.run(step, cycles)

        # ACT hold at and above URGENT. The level is raised by the ticks of
        # two read lags, so the debt was at URGENT well before each window and
        # the hold has had a few cycles to follow it. Where refresh pays the
        # debt quickly no window qualifies, and the count logged says so.
        held = int(ceil(Fraction(2 * READ_LAG, tick))) + 1
        for channel in range(2):
            windows, acts = held_and_free(meter, reader, step, urgent + held,
                                          channel)
            env.log.info("%s: channel %d, %d ACTs in %d windows at URGENT "
                         "%d + %d", step, channel, acts, windows, urgent, held)
            if acts:
                problems.append(
                    f"{step}: {acts} ACTs to channel {channel} rank {RANK} in "
                    f"{windows} windows with REF_DEBT at URGENT {urgent} + "
                    f"{held} or above and no refresh of the rank")

        # Raised URGENT lets ACTs through at the old level and above
        previous = levels[index - 1][0] if index else None
        if previous is not None and urgent > previous:
            seen = 0
            for channel in range(2):
                windows, acts = held_and_free(meter, reader, step, previous,
                                              channel, below=urgent)
                env.log.info("%s: channel %d, %d ACTs in %d windows at the "
                             "old URGENT %d", step, channel, acts, windows,
                             previous)
                seen += windows
                if windows and not acts:
                    problems.append(
                        f"{step}: no ACT to channel {channel} rank {RANK} in "
                        f"{windows} windows with REF_DEBT at the old "
                        f"URGENT {previous}, below the new {urgent}")
            if not seen:
                problems.append(
                    f"{step}: the debt of rank {RANK} never showed at the old "
                    f"URGENT {previous} without a refresh on either channel, "
                    f"so release of the ACT hold was not seen")
        peaks = [max(record[2][slot] for record in reader.reads
                     if record[3] == step) for slot in range(4)]
        env.log.info("%s: URGENT %d POSTPONE %d from cycle %d, REF_DEBT peaks "
                     "%s", step, urgent, postpone, written[step], peaks)

    meter.armed = False
    await streams.stop()
    meter.stop()
    await streams.read_back(READ_BACK)

    # Every wait against the bound, each with its own other-rank refreshes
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
    for step, *_ in steps:
        mine = [record for record in records if record["step"] == step]
        worst = max((record["delay"] for record in mine), default=None)
        env.log.info("%s: %d urgent waits, worst delay %s", step, len(mine),
                     worst)
    lowered = [step for index, (step, *_) in enumerate(steps)
               if index and levels[index][0] < levels[index - 1][0]]
    for step in lowered:
        if not any(record["step"] == step for record in records):
            problems.append(f"{step}: no urgent wait of rank {RANK} after "
                            f"URGENT was lowered")
    if records:
        figures.report(f"refresh_cfg_sp{sp}_waits={len(records)} "
                       f"worst_delay={max(r['delay'] for r in records)} "
                       f"bound={urgent_bound(timing, 0)} "
                       f"peak_device_debt={meter.peak}")
    if unbounded:
        problems.append(f"{len(unbounded)} waits held more than one MRR, "
                        f"ZQSTART or ZQLATCH, first {unbounded[0]}")
    if late:
        first = late[0]
        problems.append(
            f"{len(late)} of {len(records)} urgent waits past the bound, "
            f"first in step {first['step']} on channel {first['channel']} "
            f"from cycle {first['start']} ({first['cause']}, debt "
            f"{first['debt']}) to {first['name']} in cycle {first['end']}: "
            f"{first['delay']} cycles, bound {first['bound']} with "
            f"{first['others']} other-rank refreshes")
    if meter.peak > POSTPONE_LIMIT:
        problems.append(f"device debt peaked at {meter.peak}, limit "
                        f"{POSTPONE_LIMIT}")
    problems = reader.problems[:4] + problems
    assert not problems, f"SP{sp}: " + "; ".join(problems)
    await env.finish()


@cocotb.test()
async def refresh_cfg_under_traffic_sp0(dut):
    await refresh_cfg_case(dut, 0, seed=81)


# SP3 refreshes by REFAB bursts, as its refresh mode requires
@cocotb.test()
async def refresh_cfg_under_traffic_sp3(dut):
    await refresh_cfg_case(dut, 3, seed=83)
