# =============================================================================
# test_train.py : CA training of the set points at the top
# =============================================================================

import random
from collections import Counter, namedtuple
from dataclasses import replace
from fractions import Fraction
from math import ceil

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from pdm_tb import catref, eye, figures, spec
from pdm_tb import env as tb
from pdm_tb.catref import SweepConfig
from pdm_tb.env import TopEnv, run_random
from pdm_tb.lpddr4x import FIELD_NAMES
from pdm_tb.phy import FreqBehaviour

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
BOOT = 3
RANKS = 2
INDICES = [(channel, rank) for channel in range(2) for rank in range(RANKS)]

# Every ordered pair of set points once, as one closed walk from SP3, and
# the same walk in two halves
PAIR_WALK = [3, 0, 1, 2, 3, 1, 0, 2, 1, 3, 2, 0, 3]
WALK_HALVES = (PAIR_WALK[:7], PAIR_WALK[6:])

# Ports 0 and 1 share a preloaded region, ports 2 and 3 roam over rows
REGIONS = [
    (0x0B00_0000, 0x2000),
    (0x0B00_0000, 0x0800),
    (0x5460_0000, 0x4_0000),
    (0xA000_0000, 0x4_0000),
]

# MR4 device code of the hottest rate
CODE_HOT = 7
RATE_HOT = 6

# Sweeps: the reset sweep, a shorter one for the walks and a coarse one for
# the walk at the hottest rate
RESET_SWEEP = SweepConfig()
WALK_SWEEP = SweepConfig(vref_min=4, vref_max=124, vref_step=8, tap_step=8,
                         min_width=4, patterns=4, vref_settle=8,
                         delay_settle=4)
HOT_SWEEP = SweepConfig(vref_min=4, vref_max=124, vref_step=15, tap_step=15,
                        min_width=4, patterns=2, vref_settle=4,
                        delay_settle=2)
MARGIN_RESET = 16

# The training delay must land within one tap of the eye centre
ACCURACY_TARGET = 95.0
ACCURACY_ROUNDS = 3

# FSW_STATUS.BUSY is given this many cycles to rise after a request. Only
# training_switch_busy_in_first_read requires it in the first read.
BUSY_RISE = 16

Command = namedtuple("Command", "cycle time channel name rank mrf mrv clock")


def cfg_words(cfg, margin=MARGIN_RESET):
    cfg0 = cfg.vref_min | cfg.vref_max << 8 | cfg.vref_step << 16
    cfg0 |= cfg.tap_step << 20 | cfg.min_width << 24
    cfg1 = cfg.vref_settle | cfg.delay_settle << 8 | cfg.patterns << 16
    cfg1 |= margin << tb.CAT_CFG1_MARGIN_LSB
    return cfg0, cfg1


def field_name(mrf):
    return FIELD_NAMES[mrf] if mrf < len(FIELD_NAMES) else f"field {mrf}"


def default_vref(sp, rank):
    return spec.mr_values(sp)["VREF_CA"][rank]


def boot_eye(rng, sp, rank):
    """A member of the family that the boot values of sp pass cleanly."""
    code = default_vref(sp, rank)
    while True:
        shape = eye.random_eye(rng, noise=True)
        if shape.margin(shape.tc, code) >= 16:
            return shape


# -----------------------------------------------------------------------------
# Traffic on all four ports
# -----------------------------------------------------------------------------
class Traffic:
    def __init__(self, env, seed, limit=6):
        self.env = env
        self.seed = seed
        self.limit = limit
        self.tasks = []
        self.rounds = 0

    async def preload(self):
        done = set()
        for port, (base, span) in enumerate(REGIONS):
            if span <= 0x2000 and (base, span) not in done:
                await self.env.preload(base, span, port)
                done.add((base, span))

    def start(self):
        self.rounds += 1
        self.tasks = []
        for port, (base, span) in enumerate(REGIONS):
            rng = random.Random(1000 * self.seed + 10 * self.rounds + port)
            self.tasks.append(cocotb.start_soon(run_random(
                self.env, port, rng, 1_000_000, base, span, limit=self.limit)))

    def cancel(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    async def stop(self, limit=1_000_000):
        self.cancel()
        await self.env.drain(limit)

    def completed(self):
        return sum(port.completed_reads + port.completed_writes
                   for port in self.env.ports)


# -----------------------------------------------------------------------------
# Training bench
# -----------------------------------------------------------------------------
class TrainBench:
    def __init__(self, dut, case, seed=1, cfg=RESET_SWEEP,
                 margin=MARGIN_RESET, limit=6, boot=BOOT):
        self.dut = dut
        self.case = case
        self.boot = boot
        self.env = TopEnv(dut, sp=boot, seed=seed)
        self.log = self.env.log
        self.rng = random.Random(seed)
        self.cfg = cfg
        self.margin = margin
        self.sp = boot
        self.eyes = {}
        self.expected = {}
        self.restored = {}
        self.restored_vref_dq = {}
        self.commands = []
        self.problems = []
        self.figures = []
        self.busy_rises = []
        self.traffic = Traffic(self.env, seed, limit)

    # -------------------------------------------------------------------------
    # Eyes and their reference results
    # -------------------------------------------------------------------------
    def set_eye(self, sp, channel, rank, shape):
        self.eyes[sp, channel, rank] = shape
        self.env.set_eye(sp, channel, rank, shape)
        self.expected.pop(sp, None)

    def random_eyes(self, sp):
        """Eyes of the family that the reference sweep trains."""
        for channel, rank in INDICES:
            while True:
                if sp == self.boot:
                    shape = boot_eye(self.rng, sp, rank)
                else:
                    shape = eye.random_eye(self.rng, noise=True)
                if not catref.train(self.cfg, shape.passes).failed:
                    break
            self.set_eye(sp, channel, rank, shape)

    def reference(self, sp):
        """Outcome of the reference sweep per index, for the eyes of sp."""
        if sp not in self.expected:
            outcomes = []
            for channel, rank in INDICES:
                shape = self.eyes.get((sp, channel, rank))
                if shape is None:
                    raise AssertionError(f"SP{sp} channel {channel} rank {rank} "
                                         "has no eye, so its training has no "
                                         "defined result")
                outcomes.append(catref.train(self.cfg, shape.passes))
            self.expected[sp] = outcomes
        return self.expected[sp]

    def boot_delay_word(self):
        word = 0
        for index, (channel, rank) in enumerate(INDICES):
            shape = self.eyes.get((self.boot, channel, rank))
            if shape is not None:
                word |= shape.tc << (8 * index)
        return word

    # -------------------------------------------------------------------------
    # Bring-up
    # -------------------------------------------------------------------------
    async def bring_up(self, watchdog=8_000_000, ref_cfg=None, preload=True):
        env = self.env
        await env.start(watchdog)
        for model in env.phys:
            model.core.listeners.append(self._command)
        self.env.ca_delay_words[self.boot] = self.boot_delay_word()
        await self.program(ref_cfg)
        await env.initialize()
        self.sp = self.boot
        if preload:
            await self.traffic.preload()

    async def program(self, ref_cfg=None):
        env = self.env
        await env.program()
        cfg0, cfg1 = cfg_words(self.cfg, self.margin)
        await env.set_cat_config(cfg0, cfg1)
        if ref_cfg is not None:
            await env.write_reg(tb.REG_REF_CFG, ref_cfg)

    def _command(self, channel, time, name, rank, mrf, mrv):
        env = self.env
        self.commands.append(Command(env.cycle(), time, channel, name, rank,
                                     mrf, mrv, env.freq.current_sp))

    async def finish(self):
        await self.traffic.stop()
        if self.busy_rises:
            self.log.info("FSW_STATUS.BUSY first seen after %s cycles",
                          sorted(set(self.busy_rises), key=str))
        for line in self.figures:
            figures.report(line)
        await self.env.finish()
        assert not self.problems, "; ".join(self.problems[:8])

    def problem(self, text):
        self.log.error(text)
        self.problems.append(text)

    # -------------------------------------------------------------------------
    # Observation
    # -------------------------------------------------------------------------
    def ca_taps(self):
        dut = self.dut
        return [int(getattr(dut, f"phy{channel}_ca_delay{rank}").value)
                for channel, rank in INDICES]

    async def irq_bits(self, mask):
        """Raised bits of IRQ_STATUS within mask, cleared afterwards."""
        env = self.env
        raised = await env.read_reg(tb.REG_IRQ_STATUS) & mask
        if raised:
            await env.write_reg(tb.REG_IRQ_STATUS, raised)
        return raised

    async def current_sp(self):
        status = await self.env.read_reg(tb.REG_STATUS)
        return (status >> tb.STATUS_CUR_SP_LSB) & 3

    async def check_results(self, sp, where):
        """Result registers of sp against the reference sweep."""
        got = await self.env.read_training(sp)
        for index, (outcome, result) in enumerate(zip(self.reference(sp), got)):
            label = f"{where}: SP{sp} index {index}"
            if outcome.failed:
                if not result["failed"] or result["trained"]:
                    self.problem(f"{label} expected FAILED, flags {result}")
                continue
            want = (outcome.tap, outcome.vref, outcome.width, True, False)
            have = (result["tap"], result["vref"], result["width"],
                    result["trained"], result["failed"])
            if have != want:
                self.problem(f"{label} (tap, vref, width, trained, failed) "
                             f"{have}, reference {want}")
        return got

    def expect_trained(self, sp):
        for index, (channel, rank) in enumerate(INDICES):
            outcome = self.reference(sp)[index]
            if not outcome.failed:
                self.env.expect_trained_vref(sp, channel, rank, outcome.vref)

    # -------------------------------------------------------------------------
    # Training and switching
    # -------------------------------------------------------------------------
    async def train(self, target, limit=4_000_000):
        """Train target from the running set point and check the outcome."""
        env = self.env
        old = self.sp
        reference = self.reference(target)
        await self.irq_bits(tb.IRQ_CAT_DONE | tb.IRQ_CAT_FAIL)
        mark = len(self.commands)
        patterns = [device.counts["CA pattern"] for device in env.devices]
        start_cycle = env.cycle()
        start_ns = env.clock.now_ps() / 1000
        await env.start_training(target)
        status = await env.wait_training(limit)
        cycles = env.cycle() - start_cycle
        micros = (env.clock.now_ps() / 1000 - start_ns) / 1000
        where = f"training SP{target} from SP{old}"
        if not status["seen_busy"]:
            self.problem(f"{where}: CAT_STATUS.BUSY not seen after START")

        await self.check_results(target, where)
        failed = any(outcome.failed for outcome in reference)
        want_irq = tb.IRQ_CAT_FAIL if failed else tb.IRQ_CAT_DONE
        raised = await self.irq_bits(tb.IRQ_CAT_DONE | tb.IRQ_CAT_FAIL)
        if raised != want_irq:
            self.problem(f"{where}: training bits of IRQ_STATUS {raised:#x}, "
                         f"expected {want_irq:#x}")
        if status["target"] != target:
            self.problem(f"{where}: CAT_STATUS.TARGET {status['target']}")
        current = await self.current_sp()
        if current != old or env.freq.current_sp != old:
            self.problem(f"{where}: ended at CUR_SP {current}, PHY "
                         f"SP{env.freq.current_sp}")

        sessions = self.check_sessions(self.commands[mark:], target, old,
                                       reference, where)
        total = sum(sessions.values())
        self.check_pattern_count(patterns, reference, total, where)
        if status["sessions"] not in (min(total, 15),
                                      min(sessions[RANKS - 1], 15)):
            self.problem(f"{where}: CAT_STATUS.SESSIONS {status['sessions']}, "
                         f"{total} sessions seen")
        self.figures.append(
            f"{self.case}_sp{target}_from_sp{old}_sessions={total} "
            f"per_rank={[sessions[rank] for rank in range(RANKS)]} "
            f"cycles={cycles} time_us={micros:.1f}")
        self.log.info("%s: %d sessions, %d cycles, %.1f us", where, total,
                      cycles, micros)
        if not failed:
            self.expect_trained(target)
        return sessions

    def check_pattern_count(self, before, reference, sessions, where):
        """Patterns per channel against the reference's points. A session
        that ends on the other channel's margin drops the point in progress
        and sends it again in full, so each session end may add one point."""
        for channel, device in enumerate(self.env.devices):
            sent = device.counts["CA pattern"] - before[channel]
            want = sum(len(reference[2 * channel + rank].points)
                       for rank in range(RANKS)) * self.cfg.patterns
            extra = sent - want
            repeated = extra % self.cfg.patterns == 0 and \
                0 <= extra <= self.cfg.patterns * max(sessions - 1, 0)
            if not repeated:
                self.problem(f"{where}: channel {channel} got {sent} patterns, "
                             f"reference sweep {want} in {sessions} sessions")

    def check_sessions(self, commands, target, old, reference, where):
        """Command stream of a training, per channel: slot set written at the
        old clock before the first CBTENTER, nothing at the target's clock,
        and the chosen VREF(CA) after the last exit of a trained rank."""
        sessions = Counter()
        for channel in range(2):
            stream = [c for c in commands if c.channel == channel]
            at_target = [c for c in stream if c.clock == target]
            if at_target:
                self.problem(f"{where}: channel {channel} {at_target[0].name} "
                             f"at the target's clock")
            enters = [i for i, c in enumerate(stream) if c.name == "CBTENTER"]
            if not enters:
                self.problem(f"{where}: channel {channel} never entered CBT")
                continue
            self.check_slot_write(stream[:enters[0]], target, channel, where)
            for rank in range(RANKS):
                count = sum(1 for c in stream
                            if c.name == "CBTENTER" and c.rank == rank)
                if channel == 0:
                    sessions[rank] = count
                elif count != sessions[rank]:
                    self.problem(f"{where}: rank {rank} had {sessions[rank]} "
                                 f"sessions on channel 0, {count} on channel 1")
                exits = [i for i, c in enumerate(stream)
                         if c.name == "CBTEXIT" and c.rank == rank]
                if len(exits) != count:
                    self.problem(f"{where}: channel {channel} rank {rank} "
                                 f"entered {count} times, exited {len(exits)}")
                outcome = reference[2 * channel + rank]
                vref_writes = [c for c in stream[exits[-1]:] if c.name == "MRW"
                               and field_name(c.mrf) == "VREF_CA"
                               and c.rank == rank] if exits else []
                if outcome.failed and vref_writes:
                    self.problem(f"{where}: channel {channel} rank {rank} "
                                 "failed and still had VREF_CA written")
                if not outcome.failed and (
                        not vref_writes or vref_writes[0].mrv != outcome.vref):
                    shown = vref_writes[0].mrv if vref_writes else None
                    self.problem(f"{where}: channel {channel} rank {rank} "
                                 f"VREF_CA after CBTEXIT {shown}, reference "
                                 f"{outcome.vref}")
        return sessions

    def check_slot_write(self, stream, target, channel, where):
        values = spec.mr_values(target)
        for rank in range(RANKS):
            writes = [c for c in stream if c.name == "MRW" and c.rank == rank]
            selects = [i for i, c in enumerate(writes)
                       if field_name(c.mrf) == "FSP_WR"]
            if not selects:
                self.problem(f"{where}: channel {channel} rank {rank} no FSP_WR "
                             "before CBTENTER")
                continue
            after = writes[selects[-1]:]
            seen = {field_name(c.mrf): c.mrv for c in after[1:]}
            want = {field: values[field][rank] for field in spec.MR_FIELDS}
            code = self.restored_vref_dq.get((target, channel, rank))
            if code is not None:
                want["VREF_DQ"] = code
            got = {field: seen.get(field) for field in spec.MR_FIELDS}
            if got != want:
                self.problem(f"{where}: channel {channel} rank {rank} slot "
                             f"write before CBTENTER {got}, expected {want}")

    async def restore_vref_dq(self, sp, codes):
        """DQ results of sp as software restores them, with VALID set, the
        VREF(DQ) code of each index from codes and every lane field zero."""
        env = self.env
        for index, (channel, rank) in enumerate(INDICES):
            await env.write_dq_results(sp, channel, rank, [0, 0], [0, 0], [0, 0],
                                       [0, 0], codes[index], 0)
            self.restored_vref_dq[sp, channel, rank] = codes[index]
            env.expect_vref_dq(sp, channel, rank, codes[index])
        status = await env.read_dqt_status()
        await env.write_reg(tb.REG_DQT_STATUS,
                            status["valid"] | 1 << sp | status["stale"] << 4)

    async def switch(self, target, limit=4_000_000):
        env = self.env
        await self.irq_bits(tb.IRQ_FSW_DONE)
        status = tb.fsw_status_fields(await env.switch(target, limit,
                                                       rise=BUSY_RISE))
        where = f"switch SP{self.sp} to SP{target}"
        self.busy_rises.append(env.busy_rise)
        if not status["done"] or status["aborted"] or status["refused"]:
            self.problem(f"{where}: FSW_STATUS {status}")
        if await self.irq_bits(tb.IRQ_FSW_DONE) != tb.IRQ_FSW_DONE:
            self.problem(f"{where}: IRQ_STATUS.FSW_DONE not raised")
        current = await self.current_sp()
        self.sp = current
        if current != target or env.freq.current_sp != target:
            self.problem(f"{where}: CUR_SP {current}, PHY SP{env.freq.current_sp}")
        got = await env.read_training(target)
        taps = self.ca_taps()
        want = [result["tap"] for result in got]
        if taps != want:
            self.problem(f"{where}: CA delay outputs {taps}, CA_DELAY {want}")
        return status

    async def switch_outcome(self, where, limit=4_000_000, poll=64):
        """FSW_STATUS fields at the end of a request that may train first,
        and whether BUSY was high in the first read after the request. BUSY
        must be high while the training of the request runs, once BUSY_RISE
        cycles have passed."""
        env = self.env
        start = env.cycle()
        reported = False
        seen = False
        first = None
        while True:
            status = await env.read_reg(tb.REG_FSW_STATUS)
            training = await env.read_reg(tb.REG_CAT_STATUS) & tb.CAT_BUSY
            busy = bool(status & tb.FSW_BUSY)
            if first is None:
                first = busy
            seen = seen or busy
            settled = env.cycle() - start > BUSY_RISE
            if not busy and not training and (seen or settled):
                return tb.fsw_status_fields(status), first
            if not busy and training and settled and not reported:
                self.problem(f"{where}: FSW_STATUS.BUSY low while the "
                             "training of the request runs")
                reported = True
            if env.cycle() - start > limit:
                raise AssertionError(f"{where}: FSW_STATUS {status:#x} after "
                                     f"{limit} cycles")
            await ClockCycles(self.dut.clk, poll if seen else 4)

    async def wait_rate(self, rate, limit=400_000):
        """Until every rank of both channels shows rate in MR4_STATUS."""
        env = self.env
        want = sum(rate << (4 * index) for index in range(4))
        start = env.cycle()
        while (await env.read_reg(tb.REG_MR4_STATUS)) & 0x7777 != want:
            if env.cycle() - start > limit:
                raise AssertionError(f"MR4_STATUS not at rate {rate}")
            await ClockCycles(self.dut.clk, 256)

    def accuracy(self, sp):
        hits = 0
        for index, (channel, rank) in enumerate(INDICES):
            outcome = self.reference(sp)[index]
            shape = self.eyes[sp, channel, rank]
            if not outcome.failed and eye.delay_hit(shape, outcome.tap):
                hits += 1
        return hits


# -----------------------------------------------------------------------------
# Walk over every pair
# -----------------------------------------------------------------------------
async def _walk(dut, case, seed, cfg, hot, walk=PAIR_WALK, quiet_at=()):
    bench = TrainBench(dut, case, seed=seed, cfg=cfg)
    for sp in range(4):
        bench.random_eyes(sp)
    await bench.bring_up()
    env = bench.env
    if hot:
        env.set_temperature(CODE_HOT)
    if BOOT not in quiet_at:
        bench.traffic.start()
    if hot:
        await bench.wait_rate(RATE_HOT)

    # A walk that starts elsewhere goes there with results restored by
    # software from the reference sweep
    if walk[0] != BOOT:
        results = [{"tap": o.tap, "vref": o.vref, "width": o.width}
                   for o in bench.reference(walk[0])]
        await env.restore_training(walk[0], results)
        bench.expect_trained(walk[0])
        await bench.traffic.stop()
        await bench.switch(walk[0])
        bench.traffic.start()

    for old, target in zip(walk, walk[1:]):
        if bench.sp != old:
            raise AssertionError(f"the walk is at SP{bench.sp}, not SP{old}: "
                                 + "; ".join(bench.problems[:4]))
        quiet = old in quiet_at
        if quiet:
            await bench.traffic.stop()
        done = bench.traffic.completed()
        await bench.train(target)
        await bench.switch(target)
        if quiet:
            bench.traffic.start()
        await ClockCycles(dut.clk, 400)
        if bench.traffic.completed() == done:
            bench.problem(f"no AXI request completed around the training of "
                          f"SP{target} from SP{old}")
    return bench


@cocotb.test()
async def training_every_pair(dut):
    bench = await _walk(dut, "training_every_pair", 11, WALK_SWEEP, hot=False)
    await bench.finish()


# At SP3 and the quarter rate, per-bank refresh cannot run ahead of its ticks
# while traffic runs, so traffic is stopped for the trainings and switches
# requested there. training_hot_from_sp3_under_traffic keeps it running.
async def _hot_walk(dut, case, seed, walk):
    bench = await _walk(dut, case, seed, HOT_SWEEP, hot=True, walk=walk,
                        quiet_at=(BOOT,))
    for device in bench.env.devices:
        assert all(rank.rate == RATE_HOT for rank in device.ranks), (
            f"{device.name} did not run at the hottest rate")
    await bench.finish()


@cocotb.test()
async def training_hot_every_pair_from_sp3(dut):
    await _hot_walk(dut, "training_hot_every_pair_from_sp3", 12, WALK_HALVES[0])


@cocotb.test()
async def training_hot_every_pair_from_sp0(dut):
    await _hot_walk(dut, "training_hot_every_pair_from_sp0", 14, WALK_HALVES[1])


@cocotb.test()
async def training_hot_from_sp3_under_traffic(dut):
    bench = TrainBench(dut, "training_hot_from_sp3_under_traffic", seed=13, cfg=HOT_SWEEP, limit=1)
    bench.random_eyes(0)
    await bench.bring_up()
    bench.env.set_temperature(CODE_HOT)
    bench.traffic.start()
    await bench.wait_rate(RATE_HOT)
    await bench.train(0)
    await bench.switch(0)
    await bench.finish()


# -----------------------------------------------------------------------------
# DR-17: hottest rate and a long acknowledge to ready in every session
# -----------------------------------------------------------------------------
LONG_READY_NS     = 500
LONG_WATCHDOG     = 1_000_000
DEVICE_DEBT_LIMIT = 8 * spec.DEVICE["postpone_trefi"]
HOT_INTERVAL_NS   = (Fraction(spec.DEVICE["tREFIpb"][0])
                     * spec.RATE_FACTOR[RATE_HOT])

# REF_CFG.POSTPONE after reset, and the highest debt at the end of a session
# that lets an escalated paydown to -16 meet the burst limit at this rate
POSTPONE          = 0x38
SESSION_END_LIMIT = 48

# Ticks of the point in progress when the margin runs out
POINT_SLACK       = 3


def window_ticks(running, requested, ready_ns=LONG_READY_NS):
    """Ticks counted from the acknowledge to the ready of a request whose
    clock starts at the acknowledge, with refresh time advanced by the longer
    period on every edge of the requested clock."""
    longest = max(spec.period_ps(running), spec.period_ps(requested))
    edges = ceil(Fraction(ready_ns * 1000, spec.period_ps(requested))) + 1
    return ceil(edges * Fraction(longest, 1000) / HOT_INTERVAL_NS) + 1


def session_margin(old, target):
    """CAT_CFG1.MARGIN that covers the return of a session to the old clock
    and ends it at or below SESSION_END_LIMIT at the quarter rate."""
    return (POSTPONE - SESSION_END_LIMIT + window_ticks(target, old)
            + POINT_SLACK)


async def sample_device_debt(bench, peaks):
    env = bench.env
    while True:
        now = env.clock.now_ps() / 1000
        for channel, device in enumerate(env.devices):
            for rank in range(RANKS):
                debt = device.refresh_debt(rank, now)
                peaks[channel, rank] = max(peaks.get((channel, rank), debt),
                                           debt)
        await ClockCycles(bench.dut.clk, 8)


async def train_long(bench, target):
    old = bench.sp
    margin = session_margin(old, target)
    cfg0, cfg1 = cfg_words(bench.cfg, margin)
    await bench.env.set_cat_config(cfg0, cfg1)
    freq = bench.env.freq
    mark = len(freq.records)
    await bench.train(target)
    records = freq.records[mark:]
    where = f"training SP{target} from SP{old}"
    if len(records) < 2:
        bench.problem(f"{where}: {len(records)} frequency requests")
    for record in records:
        gap = (record["t_ready"] or 0) - (record["t_ack"] or 0)
        if record["t_ready"] is None or gap < LONG_READY_NS:
            bench.problem(f"{where}: request for SP{record['sp']} at "
                          f"{record['t_req']:.1f} ns, acknowledge to ready "
                          f"{gap:.1f} ns")
        elif record["t_change"] - record["t_ack"] > spec.period_ps(3) / 1000:
            bench.problem(f"{where}: clock of SP{record['sp']} started "
                          f"{record['t_change'] - record['t_ack']:.1f} ns "
                          "after the acknowledge")
    bench.figures.append(f"training_hot_long_ack_to_ready_sp{target}_from_"
                         f"sp{old}_margin={margin} requests={len(records)}")
    return records


@cocotb.test()
async def training_hot_long_ack_to_ready(dut):
    bench = TrainBench(dut, "training_hot_long_ack_to_ready", seed=17,
                       cfg=HOT_SWEEP)
    for sp in (0, BOOT):
        bench.random_eyes(sp)
    await bench.bring_up(watchdog=LONG_WATCHDOG)
    env = bench.env
    env.set_temperature(CODE_HOT)
    await bench.wait_rate(RATE_HOT)
    peaks = {}
    sampler = cocotb.start_soon(sample_device_debt(bench, peaks))

    # Every request from here on, switches included, clocks the new set
    # point at the acknowledge and gives the ready 500 ns later. The queue
    # is never allowed to run dry, so no request takes the default answer.
    long = FreqBehaviour(change_delay_ns=0, ready_delay_ns=LONG_READY_NS)
    env.freq.plan(*[long] * 2000)

    # SP0 from SP3 with traffic stopped, each session returning to the
    # 20 ns clock, then SP3 from SP0 under traffic, each session entering it
    await train_long(bench, 0)
    await bench.switch(0)
    bench.traffic.start()
    await train_long(bench, BOOT)
    await bench.traffic.stop()
    await bench.switch(BOOT)
    if not env.freq.queue:
        bench.problem("the planned answers ran out, so a request had the "
                      "default acknowledge to ready")
    env.freq.queue.clear()

    sampler.cancel()
    for device in env.devices:
        if not all(rank.rate == RATE_HOT for rank in device.ranks):
            bench.problem(f"{device.name} did not run at the hottest rate")
    peak = max(peaks.values())
    bench.figures.append(f"training_hot_long_ack_to_ready_peak_device_debt="
                         f"{peak} limit={DEVICE_DEBT_LIMIT} "
                         f"cycles={env.cycle()} watchdog={LONG_WATCHDOG}")
    if peak > DEVICE_DEBT_LIMIT:
        bench.problem(f"device debt reached {peak}, limit {DEVICE_DEBT_LIMIT}")
    await bench.finish()


# -----------------------------------------------------------------------------
# A closed eye at the top set point
# -----------------------------------------------------------------------------
@cocotb.test()
async def training_fails_at_top_set_point(dut):
    bench = TrainBench(dut, "training_fails_at_top_set_point", seed=21)
    for channel, rank in INDICES:
        bench.set_eye(0, channel, rank, eye.ClosedEye())
    await bench.bring_up()
    env = bench.env
    await env.set_needs(1 << 0)
    bench.traffic.start()

    # The switch trains SP0 first, fails twice and is refused
    mark = len(bench.commands)
    patterns = [device.counts["CA pattern"] for device in env.devices]
    await bench.irq_bits(0x7FF)
    where = "switch to SP0 with a closed eye"
    await env.request_switch(0)
    status, _ = await bench.switch_outcome(where)
    if not status["refused"] or status["done"] or status["aborted"]:
        bench.problem(f"{where}: FSW_STATUS {status}")
    raised = await bench.irq_bits(tb.IRQ_CAT_FAIL | tb.IRQ_CAT_DONE
                                  | tb.IRQ_FSW_REFUSED | tb.IRQ_FSW_DONE)
    if raised != tb.IRQ_CAT_FAIL | tb.IRQ_FSW_REFUSED:
        bench.problem(f"{where}: IRQ_STATUS bits {raised:#x}")
    usable = await env.read_usable()
    if usable != 0xE:
        bench.problem(f"{where}: USABLE {usable:#x}, expected 0xe")
    env.fsw_usable = usable
    if await bench.current_sp() != BOOT or env.freq.current_sp != BOOT:
        bench.problem(f"{where}: not back at SP{BOOT}")

    # Rank 0 failed on both channels, and no rank is trained
    results = await env.read_training(0)
    for index, result in enumerate(results):
        if result["trained"]:
            bench.problem(f"{where}: index {index} TRAINED")
        if index % 2 == 0 and not result["failed"]:
            bench.problem(f"{where}: index {index} not FAILED")
    stream = bench.commands[mark:]
    closed = catref.train(bench.cfg, eye.ClosedEye().passes)
    per_rank = len(closed.points) * bench.cfg.patterns
    for channel, device in enumerate(env.devices):
        sent = device.counts["CA pattern"] - patterns[channel]
        trained_ranks = 1 + int(results[2 * channel + 1]["failed"])
        if sent != trained_ranks * per_rank:
            bench.problem(f"{where}: channel {channel} sent {sent} patterns, "
                          f"{trained_ranks} closed ranks take {per_rank} each")
        vref_writes = [c for c in stream if c.channel == channel
                       and c.name == "MRW" and field_name(c.mrf) == "VREF_CA"]
        if len(vref_writes) != RANKS:
            bench.problem(f"{where}: channel {channel} {len(vref_writes)} "
                          f"VREF_CA writes, expected the {RANKS} of the slot")
    bench.figures.append(
        f"training_fails_at_top_set_point_sp0_sessions="
        f"{sum(1 for c in stream if c.channel == 0 and c.name == 'CBTENTER')}")

    # A new request is refused at once and sends nothing
    mark = len(bench.commands)
    await env.request_switch(0)
    status = tb.fsw_status_fields(await env.wait_switch())
    if not status["refused"]:
        bench.problem(f"second request for SP0: FSW_STATUS {status}")
    sent = [c.name for c in bench.commands[mark:]
            if c.name in ("MRW", "CBTENTER", "CBTEXIT")]
    if sent:
        bench.problem(f"second request for SP0 sent {sent[:4]}")
    if await bench.irq_bits(tb.IRQ_FSW_REFUSED) != tb.IRQ_FSW_REFUSED:
        bench.problem("second request for SP0: IRQ_STATUS.FSW_REFUSED not raised")

    # Every other set point still switches, under traffic
    for target in (1, 2, 1, 3):
        done = bench.traffic.completed()
        await bench.switch(target)
        await ClockCycles(dut.clk, 600)
        if bench.traffic.completed() == done:
            bench.problem(f"traffic stood still after the switch to SP{target}")
    await bench.finish()


# -----------------------------------------------------------------------------
# A failing rank whose last session ends for the margin
# -----------------------------------------------------------------------------
# Five codes and eight taps, so that both attempts of a closed rank, 80
# points, fit in one or two sessions at SP3.
FAIL_SWEEP = SweepConfig(vref_min=16, vref_max=48, vref_step=8, tap_step=8,
                         min_width=4, patterns=4, vref_settle=8,
                         delay_settle=4)
REG_CAT_FAIL_LOG = 0x0D4
# Each MARGIN step moves the session end by one tick (24 cycles at SP3), and
# each VREF_SETTLE step moves the last point of the closed rank by about ten
# cycles, so that in some trainings a session ends for the margin while that
# point is still completing.
FAIL_MARGINS = range(4, 28)
FAIL_VREF_SETTLES = (8, 9, 10)


def cat_fail_log(word):
    return {"sp": word & 3, "chan": (word >> 2) & 3, "rank": (word >> 4) & 1,
            "retry": (word >> 5) & 1, "count": word >> 16}


@cocotb.test()
async def training_fail_log_at_margin_end(dut):
    bench = TrainBench(dut, "training_fail_log_at_margin_end", seed=51,
                       cfg=FAIL_SWEEP, boot=0)
    bench.random_eyes(0)
    for rank in range(RANKS):
        while True:
            shape = eye.random_eye(bench.rng, noise=True)
            if not catref.train(bench.cfg, shape.passes).failed:
                break
        bench.set_eye(3, 0, rank, shape)
    bench.set_eye(3, 1, 0, eye.ClosedEye())
    bench.set_eye(3, 1, 1, eye.ClosedEye())
    await bench.bring_up()
    env = bench.env
    bench.traffic.start()
    reference = bench.reference(3)

    # Channel 1 rank 0 fails twice at SP3 in every training, so each one
    # adds a RETRY 0 and a RETRY 1 entry naming channel 1, and rank 1 is not
    # trained.
    count = cat_fail_log(await env.read_reg(REG_CAT_FAIL_LOG))["count"]
    sessions = []
    for settle in FAIL_VREF_SETTLES:
        for margin in FAIL_MARGINS:
            where = (f"training SP3 from SP0 with MARGIN {margin} and "
                     f"VREF_SETTLE {settle}")
            cfg0, cfg1 = cfg_words(replace(bench.cfg, vref_settle=settle), margin)
            await env.set_cat_config(cfg0, cfg1)
            await bench.irq_bits(tb.IRQ_CAT_DONE | tb.IRQ_CAT_FAIL)
            mark = len(bench.commands)
            await env.start_training(3)
            status = await env.wait_training()
            if not status["seen_busy"]:
                bench.problem(f"{where}: CAT_STATUS.BUSY not seen after START")
            sessions.append(sum(1 for c in bench.commands[mark:]
                                if c.channel == 0 and c.name == "CBTENTER"))
            log = cat_fail_log(await env.read_reg(REG_CAT_FAIL_LOG))
            want = {"sp": 3, "chan": 0b10, "rank": 0, "retry": 1,
                    "count": count + 2}
            if log != want:
                bench.problem(f"{where}: CAT_FAIL_LOG {log}, expected {want}")
            count = log["count"]
            raised = await bench.irq_bits(tb.IRQ_CAT_DONE | tb.IRQ_CAT_FAIL)
            if raised != tb.IRQ_CAT_FAIL:
                bench.problem(f"{where}: training bits of IRQ_STATUS {raised:#x}")
            results = await env.read_training(3)
            if not results[2]["failed"] or results[2]["trained"]:
                bench.problem(f"{where}: channel 1 rank 0 {results[2]}")
            outcome = reference[0]
            want_result = (outcome.tap, outcome.vref, outcome.width, True)
            have = (results[0]["tap"], results[0]["vref"], results[0]["width"],
                    results[0]["trained"])
            if have != want_result:
                bench.problem(f"{where}: channel 0 rank 0 {have}, reference "
                              f"{want_result}")
            if await bench.current_sp() != 0 or env.freq.current_sp != 0:
                bench.problem(f"{where}: not back at SP0")
            env.fsw_usable = await env.read_usable()
            if env.fsw_usable >> 3 & 1:
                bench.problem(f"{where}: USABLE {env.fsw_usable:#x} after the "
                              "failure")
            if len(bench.problems) > 4:
                break
        if len(bench.problems) > 4:
            break
    bench.figures.append(f"training_fail_log_at_margin_end_sessions={sessions}")
    await bench.finish()


# -----------------------------------------------------------------------------
# Reset with the DRAM in CBT
# -----------------------------------------------------------------------------
@cocotb.test()
async def training_reset_mid_session(dut):
    bench = TrainBench(dut, "training_reset_mid_session", seed=31)
    bench.random_eyes(0)
    await bench.bring_up()
    env = bench.env
    bench.traffic.start()
    await env.start_training(0)

    # Wait for patterns at the target's clock
    start = env.cycle()
    while not (any(rank.cbt for device in env.devices for rank in device.ranks)
               and env.freq.current_sp == 0
               and env.devices[0].counts["CA pattern"] > 200):
        if env.cycle() - start > 1_000_000:
            raise AssertionError("no training session reached SP0")
        await ClockCycles(dut.clk, 16)

    # Assert between edges, as an asynchronous reset would
    await Timer(env.period_ps // 3, unit="ps")
    dut.rst_n.value = 0
    bench.traffic.cancel()
    env.abandon_traffic()
    await ClockCycles(dut.clk, 2)
    for channel in range(2):
        assert int(getattr(dut, f"phy{channel}_reset_n").value) == 0, (
            f"phy{channel}_reset_n high during reset")
        assert int(getattr(dut, f"phy{channel}_cke").value) == 0, (
            f"phy{channel}_cke set during reset")
        assert int(getattr(dut, f"phy{channel}_ca_valid").value) == 0, (
            f"phy{channel}_ca_valid high during reset")
    assert env.freq.current_sp == BOOT
    assert not any(rank.cbt for device in env.devices for rank in device.ranks)
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4)

    status = tb.cat_status_fields(await env.read_reg(tb.REG_CAT_STATUS))
    if status["busy"]:
        bench.problem(f"CAT_STATUS {status} after reset")
    flags = await env.read_reg(env.cat_register(0, tb.CAT_FLAGS))
    if flags:
        bench.problem(f"CAT_FLAGS of SP0 {flags:#x} after reset")

    # Re-initialization, then a whole training and a switch under traffic
    bench.sp = BOOT
    await bench.program()
    await env.initialize()
    await bench.traffic.preload()
    bench.traffic.start()
    await bench.train(0)
    await bench.switch(0)
    await ClockCycles(dut.clk, 2000)
    await bench.finish()


# -----------------------------------------------------------------------------
# Sessions stopped by the refresh margin
# -----------------------------------------------------------------------------
@cocotb.test()
async def training_stopped_by_refresh_margin(dut):
    # A point may start only while the debt is at most POSTPONE less MARGIN,
    # 56 - 50 = 6 here, so each session holds a few hundred points at SP0.
    bench = TrainBench(dut, "training_stopped_by_refresh_margin", seed=41,
                       margin=50)
    bench.random_eyes(0)
    await bench.bring_up()
    env = bench.env
    bench.traffic.start()

    exits = [device.counts["CBTEXIT after a failing point"]
             for device in env.devices]
    stopped = await bench.train(0)
    failing = [device.counts["CBTEXIT after a failing point"] - before
               for device, before in zip(env.devices, exits)]
    if min(stopped.values()) < 2:
        bench.problem(f"margin of 50 gave sessions {dict(stopped)}, "
                      "expected more than one per rank")
    if min(failing) < 1:
        bench.problem(f"no session ended at a failing point {failing}")

    # The same eyes in one session per rank give the same results
    first = await env.read_training(0)
    cfg0, cfg1 = cfg_words(bench.cfg, MARGIN_RESET)
    await env.set_cat_config(cfg0, cfg1)
    whole = await bench.train(0)
    second = await env.read_training(0)
    if second != first:
        bench.problem(f"stopped training {first}, whole training {second}")
    if sum(whole.values()) >= sum(stopped.values()):
        bench.problem(f"the reset margin took {dict(whole)} sessions, the "
                      f"margin of 50 {dict(stopped)}")
    await bench.switch(0)
    await ClockCycles(dut.clk, 2000)
    await bench.finish()


# -----------------------------------------------------------------------------
# DR-9: the first switch to an untrained top set point
# -----------------------------------------------------------------------------
@cocotb.test()
async def training_first_switch_untrained_top(dut):
    bench = TrainBench(dut, "training_first_switch_untrained_top", seed=51)
    bench.random_eyes(0)
    await bench.bring_up()
    env = bench.env
    await env.set_needs(1 << 0)
    bench.expect_trained(0)
    bench.traffic.start()

    mark = len(bench.commands)
    await bench.irq_bits(0x7FF)
    where = "first switch to SP0"
    await env.request_switch(0)
    status, _ = await bench.switch_outcome(where)
    if not status["done"] or status["refused"] or status["aborted"]:
        bench.problem(f"{where}: FSW_STATUS {status}")
    raised = await bench.irq_bits(0x7FF & ~tb.IRQ_MR4)
    if raised != tb.IRQ_CAT_DONE | tb.IRQ_FSW_DONE:
        bench.problem(f"{where}: IRQ_STATUS bits {raised:#x}")
    bench.sp = 0
    await bench.check_results(0, where)
    stream = bench.commands[mark:]
    fspop = [i for i, c in enumerate(stream)
             if c.name == "MRW" and field_name(c.mrf) == "FSP_OP"]
    if not fspop:
        raise AssertionError(f"{where}: no FSP-OP write")
    bench.check_sessions(stream[:fspop[0]], 0, BOOT, bench.reference(0), where)

    # The switch after the training writes the trained codes in step 1
    last_exit = max(i for i, c in enumerate(stream) if c.name == "CBTEXIT")
    for channel in range(2):
        for rank in range(RANKS):
            writes = [c for c in stream[last_exit:] if c.channel == channel
                      and c.rank == rank and c.name == "MRW"
                      and field_name(c.mrf) == "VREF_CA"]
            want = bench.reference(0)[2 * channel + rank].vref
            if not writes or writes[-1].mrv != want:
                bench.problem(f"{where}: channel {channel} rank {rank} VREF_CA "
                              f"writes {[c.mrv for c in writes]}, last must be "
                              f"{want}")
    taps = bench.ca_taps()
    want = [outcome.tap for outcome in bench.reference(0)]
    if taps != want:
        bench.problem(f"{where}: CA delay outputs {taps}, reference {want}")
    cycles = stream[-1].cycle - stream[0].cycle if stream else 0
    bench.figures.append(f"training_first_switch_untrained_top_cycles={cycles}")

    # Once trained, the next switch to SP0 does not train again
    await bench.switch(BOOT)
    mark = len(bench.commands)
    await bench.switch(0)
    if any(c.name == "CBTENTER" for c in bench.commands[mark:]):
        bench.problem("a switch to trained SP0 entered CBT")
    await ClockCycles(dut.clk, 2000)
    await bench.finish()


# -----------------------------------------------------------------------------
# Session slot write of a set point with restored DQ results
# -----------------------------------------------------------------------------
@cocotb.test()
async def training_restored_vref_dq(dut):
    bench = TrainBench(dut, "training_restored_vref_dq", seed=71)
    bench.random_eyes(0)
    await bench.bring_up()

    # Codes apart from MR_RANKn and from each other on every index
    register = spec.mr_values(0)["VREF_DQ"]
    codes = [(register[rank] + 5 + 3 * index) & 0x7F
             for index, (_, rank) in enumerate(INDICES)]
    await bench.restore_vref_dq(0, codes)
    await bench.train(0)
    await bench.finish()


# -----------------------------------------------------------------------------
# Accuracy at the top set point
# -----------------------------------------------------------------------------
@cocotb.test()
async def training_accuracy_top(dut):
    bench = TrainBench(dut, "training_accuracy_top", seed=61)
    bench.random_eyes(0)
    await bench.bring_up()
    bench.traffic.start()
    hits = 0
    eyes = 0
    for round_index in range(ACCURACY_ROUNDS):
        if round_index:
            bench.random_eyes(0)
        await bench.train(0)
        got = await bench.env.read_training(0)
        for index, (channel, rank) in enumerate(INDICES):
            shape = bench.eyes[0, channel, rank]
            eyes += 1
            if got[index]["trained"] and eye.delay_hit(shape, got[index]["tap"]):
                hits += 1
        await bench.switch(0)
        await ClockCycles(dut.clk, 1000)
        await bench.switch(BOOT)
    percent = 100.0 * hits / eyes
    bench.figures.append(f"training_top_accuracy_percent={percent:.1f} "
                         f"eyes={eyes} target={ACCURACY_TARGET:.0f}")
    if percent < ACCURACY_TARGET:
        bench.problem(f"accuracy {percent:.1f} % below {ACCURACY_TARGET} %")
    await bench.finish()


# -----------------------------------------------------------------------------
# FSW_STATUS.BUSY right after a request that trains first
# -----------------------------------------------------------------------------
@cocotb.test()
async def training_switch_busy_in_first_read(dut):
    bench = TrainBench(dut, "training_switch_busy_in_first_read", seed=71)
    bench.random_eyes(0)
    await bench.bring_up(preload=False)
    env = bench.env

    # A plain switch, then one that trains SP0 first
    for target, needs in ((1, 0), (BOOT, 0), (0, 1 << 0)):
        await env.set_needs(needs)
        if needs:
            bench.expect_trained(0)
        await env.request_switch(target)
        status = tb.fsw_status_fields(await env.read_reg(tb.REG_FSW_STATUS))
        where = f"request for SP{target} with NEEDS {needs:#x}"
        if not status["busy"]:
            bench.problem(f"{where}: FSW_STATUS.BUSY low in the first read "
                          f"after the request, {status}")
        status, _ = await bench.switch_outcome(where)
        if not status["done"]:
            bench.problem(f"{where}: FSW_STATUS {status}")
    await bench.finish()
