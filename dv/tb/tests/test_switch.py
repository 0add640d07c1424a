# =============================================================================
# test_switch.py : frequency switches between set points at the top
# =============================================================================

import math
import random
from collections import Counter, namedtuple

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from pdm_tb import env as tb
from pdm_tb import figures, spec
from pdm_tb.env import TopEnv, run_random
from pdm_tb.lpddr4x import FIELD_NAMES
from pdm_tb.phy import FreqBehaviour

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
RANKS = 2
RECOVERY = spec.RECOVERY_SP
TFC_NS = float(spec.tfc_ns())
EDGE_LIMIT = spec.BLACKOUT_EDGES_LIMIT
TICK_NS = spec.FSW_TICK_NS

# CA delay taps per set point: channel 0 rank 0, channel 0 rank 1, channel 1
# rank 0, channel 1 rank 1. Every tap differs so a wrong load shows.
CA_TAPS = [
    (0x05, 0x0A, 0x13, 0x1C),
    (0x21, 0x2A, 0x07, 0x0E),
    (0x30, 0x09, 0x16, 0x3F),
    (0x11, 0x02, 0x2D, 0x38),
]
CA_DELAY_OFFSET = 0x3C

# Ports 0 and 1 share a preloaded region, ports 2 and 3 roam over rows
REGIONS = [
    (0x0A00_0000, 0x2000),
    (0x0A00_0000, 0x0800),
    (0x3450_0000, 0x4_0000),
    (0xC000_0000, 0x4_0000),
]

# Every ordered pair of set points once, as one closed walk from SP3
PAIR_WALK = [3, 0, 1, 2, 3, 1, 0, 2, 1, 3, 2, 0, 3]

# MR4 device codes
CODE_COOL = spec.MR4_DEFAULT_CODE
CODE_DERATE = 6
CODE_HOT = 7

# Time-outs that fit twice the refresh budget of a blackout at the 1x rate
SHORT = 3

Command = namedtuple("Command", "time channel name rank mrf mrv clock")


def ca_word(sp):
    word = 0
    for index, tap in enumerate(CA_TAPS[sp]):
        word |= tap << (8 * index)
    return word


def field_name(mrf):
    return FIELD_NAMES[mrf] if mrf < len(FIELD_NAMES) else f"field {mrf}"


def slot_mrws(target, slot, rank):
    values = spec.mr_values(target)
    return ([("FSP_WR", slot)]
            + [(field, values[field][rank]) for field in spec.MR_FIELDS])


def status_rates(codes):
    value = 0
    for index, code in enumerate(codes):
        value |= spec.decode_ref_rate(code) << (4 * index)
    return value


# -----------------------------------------------------------------------------
# Traffic on all four ports
# -----------------------------------------------------------------------------
class Traffic:
    def __init__(self, env, seed, limit=6, write_share=0.5, max_beats=16,
                 regions=REGIONS):
        self.env = env
        self.seed = seed
        self.limit = limit
        self.write_share = write_share
        self.max_beats = max_beats
        self.regions = regions
        self.tasks = []
        self.rounds = 0

    async def preload(self):
        done = set()
        for port, (base, span) in enumerate(self.regions):
            if span <= 0x2000 and (base, span) not in done:
                await self.env.preload(base, span, port)
                done.add((base, span))

    def start(self):
        self.rounds += 1
        self.tasks = []
        for port, (base, span) in enumerate(self.regions):
            rng = random.Random(1000 * self.seed + 10 * self.rounds + port)
            self.tasks.append(cocotb.start_soon(run_random(
                self.env, port, rng, 1_000_000, base, span, limit=self.limit,
                write_share=self.write_share, max_beats=self.max_beats)))

    def cancel(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    async def stop(self, limit=400_000):
        self.cancel()
        await self.env.drain(limit)


class PortFeeds:
    """One feed task per port, started together and stopped with a drain."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.running = False
        self.tasks = []

    def start(self):
        self.running = True
        self.tasks = [cocotb.start_soon(self.feed(port)) for port in range(4)]

    def halt(self):
        self.running = False

    async def stop(self, limit=400_000):
        self.halt()
        for task in self.tasks:
            await task
        await self.env.drain(limit)


class Streams(PortFeeds):
    """Full-line writes streamed through every bank, and read back.

    Port p writes sequential lines of banks 4p to 4p + 3 (rank and bank)
    in turn and reads each line back 64 lines later, so every bank stays
    open on page hits."""

    def __init__(self, env, seed, writes=12, reads=6):
        super().__init__(env, seed)
        self.writes = writes
        self.reads = reads

    def address(self, port, line):
        position, stream = divmod(line, 4)
        pair = 4 * port + stream
        column, channel = divmod(position % 64, 2)
        row = 0x200 * port + position // 64
        return ((channel << 6) | (column << 7) | ((pair & 7) << 12)
                | ((pair >> 3) << 15) | (row << 16))

    async def feed(self, port):
        driver = self.env.ports[port]
        line = 0
        while self.running:
            open_writes, open_reads = driver.outstanding()
            if open_writes < self.writes:
                beats = [(self.rng.getrandbits(128), tb.FULL_STROBE)
                         for _ in range(4)]
                driver.write_nowait(self.address(port, line), beats, awid=port)
                line += 1
            elif line > 64 and open_reads < self.reads:
                driver.read_nowait(self.address(port, line - 64), 3, arid=port)
            else:
                await RisingEdge(self.env.dut.clk)


class RowStreams(PortFeeds):
    """Full-line writes from all four ports to one open row of one bank of
    rank 0, on both channels.

    Port p writes columns 8p to 8p + 7 of the row in turn. A WR every four
    cycles to one bank keeps tWRPRE running, so the bank never closes while
    the stream lasts. Refresh below URGENT yields to it, and the round cannot
    pass the bank once it is held, so the debt of rank 0 grows."""

    def __init__(self, env, seed, bank=5, row=0x2345, depth=8):
        super().__init__(env, seed)
        self.bank = bank
        self.row = row
        self.depth = depth
        self.lines = {}

    def address(self, port, line):
        column = 8 * port + (line >> 1) % 8
        channel = line & 1
        return ((self.row << 16) | (self.bank << 12) | (column << 7)
                | (channel << 6))

    async def feed(self, port):
        driver = self.env.ports[port]
        line = 0
        while self.running:
            if driver.outstanding()[0] < self.depth:
                address = self.address(port, line)
                beats = [(self.rng.getrandbits(128), tb.FULL_STROBE)
                         for _ in range(4)]
                self.lines[address] = (beats, driver.write_nowait(
                    address, beats, awid=port))
                line += 1
            else:
                await RisingEdge(self.env.dut.clk)


# -----------------------------------------------------------------------------
# Switching bench
# -----------------------------------------------------------------------------
class SwitchBench:
    def __init__(self, dut, boot=3, seed=1):
        self.dut = dut
        self.env = TopEnv(dut, sp=boot, seed=seed)
        self.log = self.env.log
        self.boot = boot
        self.sp = boot
        self.slots = [(None, False), (None, False)]
        self.op_slot = 0
        self.commands = []
        self.fspop_debts = []
        self.problems = []
        self.worst = {}
        self.report = False
        self.traffic = Traffic(self.env, seed)

    # -------------------------------------------------------------------------
    # Bring-up
    # -------------------------------------------------------------------------
    async def start(self, watchdog):
        await self.env.start(watchdog)
        for phy in self.env.phys:
            phy.core.listeners.append(self._command)

    def _command(self, channel, time, name, rank, mrf, mrv):
        self.commands.append(Command(time, channel, name, rank, mrf, mrv,
                                     self.env.freq.current_sp))
        if name == "MRW" and field_name(mrf) == "FSP_OP":
            device = self.env.devices[channel]
            self.fspop_debts.append(
                (time, channel, rank, device.refresh_debt(rank, time)))

    async def program(self, ref_cfg=None, timing=None):
        env = self.env
        await env.program()
        for sp, fields in (timing or {}).items():
            values = spec.set_point_values(sp)
            values.update(fields)
            for address, value in spec.register_writes({sp: values}):
                await env.write_reg(address, value)
        for sp in range(4):
            base = tb.REG_SP_BASE + tb.REG_SP_STRIDE * sp
            await env.write_reg(base + CA_DELAY_OFFSET, ca_word(sp))
        if ref_cfg is not None:
            await env.write_reg(tb.REG_REF_CFG, ref_cfg)

    async def initialize(self):
        await self.env.initialize()
        self.sp = self.boot
        self.slots = [(self.boot, True), (None, False)]
        self.op_slot = 0
        status = tb.fsw_status_fields(await self.env.read_reg(tb.REG_FSW_STATUS))
        self.check_slots(status, "after initialization")
        await self.check_running(self.boot, "after initialization")

    async def bring_up(self, watchdog=2_000_000, ref_cfg=None, timing=None,
                       preload=True):
        await self.start(watchdog)
        await self.program(ref_cfg, timing)
        await self.initialize()
        if preload:
            await self.traffic.preload()

    async def finish(self):
        if self.report:
            for (old, new), edges in sorted(self.worst.items()):
                figures.report(f"blackout_sp{old}_sp{new}_edges_outside_tfc={edges}")
        await self.env.finish()
        assert not self.problems, "; ".join(self.problems[:8])

    # -------------------------------------------------------------------------
    # Observation
    # -------------------------------------------------------------------------
    def now_ns(self):
        return self.env.clock.now_ps() / 1000

    def mark(self):
        return {"commands": len(self.commands),
                "requests": len(self.env.freq.records),
                "blackouts": len(self.env.blackouts),
                "time": self.now_ns()}

    def since(self, mark):
        return self.commands[mark["commands"]:]

    def ca_taps(self):
        dut = self.dut
        return tuple(int(getattr(dut, f"phy{channel}_ca_delay{rank}").value)
                     for channel in range(2) for rank in range(2))

    async def status(self):
        return tb.fsw_status_fields(await self.env.read_reg(tb.REG_FSW_STATUS))

    async def check_running(self, sp, where):
        env = self.env
        status = await env.read_reg(tb.REG_STATUS)
        current = (status >> tb.STATUS_CUR_SP_LSB) & 3
        assert current == sp, f"{where}: STATUS.CUR_SP {current}, expected {sp}"
        assert not status & tb.STATUS_FSW_BUSY, f"{where}: STATUS {status:#x} FSW_BUSY"
        assert env.freq.current_sp == sp, (
            f"{where}: the PHY clocks SP{env.freq.current_sp}, expected SP{sp}")
        taps = self.ca_taps()
        assert taps == CA_TAPS[sp], (
            f"{where}: CA delay outputs {taps}, expected SP{sp} {CA_TAPS[sp]}")

    def check_slots(self, fields, where):
        for slot in (0, 1):
            sp, valid = self.slots[slot]
            got_valid = fields[f"slot{slot}_valid"]
            assert got_valid == valid, (
                f"{where}: SLOT{slot}_VALID {int(got_valid)}, expected {int(valid)}")
            if valid:
                got_sp = fields[f"slot{slot}_sp"]
                assert got_sp == sp, f"{where}: SLOT{slot}_SP {got_sp}, expected {sp}"
        assert fields["op_slot"] == self.op_slot, (
            f"{where}: OP_SLOT {fields['op_slot']}, expected {self.op_slot}")

    async def take_irq(self, bit, where):
        """Check that exactly the switch interrupt bit is raised, then clear it."""
        env = self.env
        switch_bits = (tb.IRQ_FSW_DONE | tb.IRQ_FSW_ABORT | tb.IRQ_FSW_FATAL
                       | tb.IRQ_FSW_REFUSED)
        raised = await env.read_reg(tb.REG_IRQ_STATUS) & switch_bits
        assert raised == bit, (
            f"{where}: switch bits of IRQ_STATUS {raised:#x}, expected {bit:#x}")
        await env.write_reg(tb.REG_IRQ_STATUS, switch_bits)
        raised = await env.read_reg(tb.REG_IRQ_STATUS) & switch_bits
        assert raised == 0, f"{where}: IRQ_STATUS switch bits {raised:#x} after W1C"

    # -------------------------------------------------------------------------
    # Command checks of one switch
    # -------------------------------------------------------------------------
    def mrws(self, commands, channel, rank):
        return [c for c in commands
                if c.name == "MRW" and c.channel == channel and c.rank == rank]

    def check_slot_writes(self, commands, old, target, slot, outcome, where):
        """MRW order per rank: slot write, FSP-OP, and any write-back.

        outcome is "done", "before" (abort before FSP-OP, the slot write may
        be cut short) or "after" (abort after FSP-OP)."""
        for channel in range(2):
            for rank in range(RANKS):
                seen = self.mrws(commands, channel, rank)
                pairs = [(field_name(c.mrf), c.mrv) for c in seen]
                expected = slot_mrws(target, slot, rank)
                label = f"{where}: channel {channel} rank {rank}"
                if outcome == "before":
                    assert pairs == expected[:len(pairs)], (
                        f"{label} MRWs {pairs}, expected a prefix of {expected}")
                    continue
                expected = expected + [("FSP_OP", slot)]
                if outcome == "after":
                    expected.append(("FSP_OP", 1 - slot))
                assert pairs == expected, f"{label} MRWs {pairs}, expected {expected}"
                for command, (field, _) in zip(seen, expected):
                    back = field == "FSP_OP" and command.mrv == 1 - slot
                    clock = RECOVERY if back else old
                    assert command.clock == clock, (
                        f"{label} MRW {field}={command.mrv} at {command.time:.1f} ns "
                        f"sent at SP{command.clock}, expected SP{clock}")

    def fspop_times(self, commands, slot):
        return [c.time for c in commands
                if c.name == "MRW" and field_name(c.mrf) == "FSP_OP" and c.mrv == slot]

    def check_quiet(self, commands, start, end, where, allow_fspop=False):
        """No command in (start, end) except, when allowed, FSP-OP writes."""
        for command in commands:
            if not start < command.time < end:
                continue
            if allow_fspop and command.name == "MRW" and \
                    field_name(command.mrf) == "FSP_OP":
                continue
            raise AssertionError(
                f"{where}: {command.name} on channel {command.channel} at "
                f"{command.time:.1f} ns, inside the quiet window "
                f"{start:.1f} to {end:.1f} ns")

    def check_refresh_quiet(self, first_fspop, old, where):
        """Refresh, ZQ and their busy times end before the first FSP-OP MRW."""
        registers = spec.timing_registers(old)
        period = spec.SET_POINTS[old]["period_ns"]
        busy = {"REFPB": registers["tRFCpb"] * period,
                "REFAB": registers["tRFCab"] * period,
                "ZQLATCH": registers["tZQLAT"] * period}
        for channel in range(2):
            for rank in range(RANKS):
                last = {}
                for command in self.commands:
                    if command.time >= first_fspop:
                        break
                    if command.channel == channel and command.rank == rank:
                        last[command.name] = command.time
                for name, span in busy.items():
                    if name in last and first_fspop - last[name] < span - 1e-6:
                        self.problems.append(
                            f"{where}: channel {channel} rank {rank} {name} at "
                            f"{last[name]:.1f} ns, {first_fspop - last[name]:.1f} ns "
                            f"before FSP-OP, busy for {span:.1f} ns")
                if last.get("ZQSTART", -1) > last.get("ZQLATCH", -1):
                    self.problems.append(
                        f"{where}: channel {channel} rank {rank} ZQ calibration "
                        f"still open at FSP-OP")

    def last_refresh_gap(self, first_fspop, since_time):
        """ns from the last REFPB or REFAB issued after since_time to the
        FSP-OP."""
        times = [c.time for c in self.commands
                 if c.name in ("REFPB", "REFAB") and since_time <= c.time < first_fspop]
        return first_fspop - max(times) if times else None

    # -------------------------------------------------------------------------
    # Requests
    # -------------------------------------------------------------------------
    async def request(self, target, behaviours=()):
        """Request a switch and check that it is under way."""
        env = self.env
        if behaviours:
            env.freq.plan(*behaviours)
        mark = self.mark()
        await env.request_switch(target)

        # Every switch step takes longer than this, so BUSY must be seen
        await ClockCycles(self.dut.clk, 8)
        fields = await self.status()
        assert fields["busy"], f"request SP{self.sp} to SP{target}: BUSY low at once"
        status = await env.read_reg(tb.REG_STATUS)
        assert status & tb.STATUS_FSW_BUSY, (
            f"request SP{self.sp} to SP{target}: STATUS {status:#x} without FSW_BUSY")
        return mark

    async def outcome(self, limit):
        await self.env.wait_switch(limit=limit)
        await ClockCycles(self.dut.clk, 4)
        fields = await self.status()
        assert not fields["busy"], f"BUSY high again after the outcome: {fields}"
        return fields

    async def switch(self, target, behaviour=None, limit=400_000,
                     blackout=True, during=None):
        """One switch that must complete, with every check of a switch."""
        env = self.env
        old = self.sp
        slot = 1 - self.op_slot
        where = f"switch SP{old} to SP{target}"
        mark = await self.request(target, [behaviour] if behaviour else ())
        if during is not None:
            during()
        fields = await self.outcome(limit)

        # Status
        assert fields["done"] and not (fields["aborted"] or fields["fatal"]), (
            f"{where}: FSW_STATUS {fields}")
        assert fields["last_target"] == target, f"{where}: LAST_TARGET {fields}"
        assert not fields["refused"], f"{where}: REFUSED after an accepted request"
        self.sp = target
        self.slots[slot] = (target, True)
        self.op_slot = slot
        self.check_slots(fields, where)
        await self.check_running(target, where)
        await self.take_irq(tb.IRQ_FSW_DONE, where)

        # Handshake
        records = env.freq.records[mark["requests"]:]
        assert [r["sp"] for r in records] == [target], (
            f"{where}: frequency requests {[r['sp'] for r in records]}")
        record = records[0]
        assert record["t_ack"] is not None and record["t_ready"] is not None, (
            f"{where}: handshake record {record}")

        # Commands
        commands = self.since(mark)
        self.check_slot_writes(commands, old, target, slot, "done", where)
        times = self.fspop_times(commands, slot)
        first, last = min(times), max(times)
        self.check_quiet(commands, last, max(last + TFC_NS, record["t_ready"]),
                         where)
        self.check_refresh_quiet(first, old, where)

        # Blackout
        blackouts = env.blackouts[mark["blackouts"]:]
        assert len(blackouts) == 1, f"{where}: blackout records {blackouts}"
        meter = blackouts[0]
        assert (meter["old_sp"], meter["new_sp"]) == (old, target), (
            f"{where}: blackout record {meter}")
        edges = meter["edges_outside_tfc"]
        if blackout:
            assert edges is not None, f"{where}: blackout not closed {meter}"
            self.worst[(old, target)] = max(edges, self.worst.get((old, target), 0))
            if edges > EDGE_LIMIT:
                self.problems.append(f"{where}: {edges} blackout edges outside tFC, "
                                     f"limit {EDGE_LIMIT}")
        self.log.info("%s: %s edges outside tFC of %s", where, edges,
                      meter["edges_total"])
        return {"mark": mark, "fields": fields, "record": record,
                "blackout": meter, "first_fspop": first, "commands": commands}

    async def abort(self, target, step, cause=1, behaviours=(), limit=400_000,
                    expect_requests=None):
        """One switch that must abort back at the running set point."""
        env = self.env
        old = self.sp
        slot = 1 - self.op_slot
        where = f"abort SP{old} to SP{target} in step {step}"
        after = step >= tb.ABORT_STEP_ACK
        mark = await self.request(target, behaviours)
        fields = await self.outcome(limit)

        # Status
        assert fields["aborted"] and not (fields["done"] or fields["fatal"]), (
            f"{where}: FSW_STATUS {fields}")
        assert (fields["abort_step"], fields["abort_cause"]) == (step, cause), (
            f"{where}: ABORT_STEP {fields['abort_step']} ABORT_CAUSE "
            f"{fields['abort_cause']}, expected {step} and {cause}")
        assert fields["last_target"] == target, f"{where}: LAST_TARGET {fields}"
        commands = self.since(mark)
        written = {len(self.mrws(commands, channel, rank))
                   for channel in range(2) for rank in range(RANKS)}
        complete = step > tb.ABORT_STEP_MRW
        self.slots[slot] = (target, True) if complete else (None, False)
        self.check_slots(fields, where)
        await self.check_running(old, where)
        await self.take_irq(tb.IRQ_FSW_ABORT, where)

        # Commands and handshake
        records = env.freq.records[mark["requests"]:]
        requested = [r["sp"] for r in records]
        if after:
            self.check_slot_writes(commands, old, target, slot, "after", where)
            first = min(self.fspop_times(commands, slot))
            back = max(self.fspop_times(commands, 1 - slot))
            resume = max([back + TFC_NS] + [r["t_ready"] for r in records
                                            if r["t_ready"] is not None])
            self.check_quiet(commands, first, resume, where, allow_fspop=True)
            if expect_requests is None:
                expect_requests = [target, RECOVERY] + ([old] if old != RECOVERY else [])
            assert requested == expect_requests, (
                f"{where}: frequency requests {requested}, expected {expect_requests}")
        else:
            self.check_slot_writes(commands, old, target, slot, "before", where)
            assert requested == [], f"{where}: frequency requests {requested}"
            blackouts = env.blackouts[mark["blackouts"]:]
            assert blackouts == [], f"{where}: FSP-OP changes {blackouts}"
            if step == tb.ABORT_STEP_MRW:
                assert max(written) < len(slot_mrws(target, slot, 0)) and \
                    max(written) > 0, (
                        f"{where}: slot MRWs per rank {sorted(written)}, the slot "
                        "should be written in part")
            else:
                assert written == {len(slot_mrws(target, slot, 0))}, (
                    f"{where}: slot MRWs per rank {sorted(written)}")
        self.log.info("%s: requests %s, blackout records %s", where, requested,
                      env.blackouts[mark["blackouts"]:])
        return {"mark": mark, "fields": fields, "records": records,
                "commands": commands}

    # -------------------------------------------------------------------------
    # Traffic and time
    # -------------------------------------------------------------------------
    async def run_for(self, ns):
        await Timer(round(ns * 1000), unit="ps")

    async def wait_pending_mrr(self, limit_ns=40_000):
        start = self.now_ns()
        while not all(phy.core.mrrs for phy in self.env.phys):
            assert self.now_ns() - start < limit_ns, "no MRR pending on both channels"
            await ClockCycles(self.dut.clk, 4)

    async def pulse_reset(self):
        """Assert rst_n between edges, drop every request, release it."""
        dut = self.dut
        await Timer(round(self.env.clock_period_ns() * 1000 / 3), unit="ps")
        dut.rst_n.value = 0
        self.traffic.cancel()
        self.env.abandon_traffic()
        await ClockCycles(dut.clk, 12)
        for channel in range(2):
            assert int(getattr(dut, f"phy{channel}_reset_n").value) == 0, (
                f"phy{channel}_reset_n high during reset")
        assert int(dut.phy_freq_req.value) == 0, "phy_freq_req high during reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)
        fields = await self.status()
        word = await self.env.read_reg(tb.REG_FSW_STATUS)
        assert word == 0, f"FSW_STATUS {word:#x} after reset, fields {fields}"
        assert self.env.freq.current_sp == self.boot, (
            f"the PHY clocks SP{self.env.freq.current_sp} after reset")
        self.sp = self.boot


# -----------------------------------------------------------------------------
# Helpers of several cases
# -----------------------------------------------------------------------------
def set_codes(env, code):
    for device in env.devices:
        for rank in range(RANKS):
            device.set_temperature(code, rank=rank)


async def wait_rates(bench, code, limit_ns):
    want = status_rates([code] * 4)
    start = bench.now_ns()
    while True:
        status = await bench.env.read_reg(tb.REG_MR4_STATUS)
        if status == want:
            return
        assert bench.now_ns() - start < limit_ns, (
            f"MR4_STATUS {status:#06x}, expected {want:#06x} within {limit_ns} ns")
        await ClockCycles(bench.dut.clk, 64)


def peak_debt(env, time_ns):
    return max(device.refresh_debt(rank, time_ns)
               for device in env.devices for rank in range(RANKS))


def rank_debt(env, rank, time_ns):
    """Smaller debt of one rank over the two channels."""
    return min(device.refresh_debt(rank, time_ns) for device in env.devices)


def check_fspop_debts(bench, result, old, code):
    """Paydown leaves every rank eight ahead of its ticks at its last REFPB
    or REFAB (all-bank mode), so at FSP-OP the device may owe only the ticks
    since then, plus one for the phase between the two tick counts."""
    first = result["first_fspop"]
    registers = spec.timing_registers(old)
    tick_ns = (registers["TREFI"] * spec.SET_POINTS[old]["period_ns"]
               * float(spec.RATE_FACTOR[spec.decode_ref_rate(code)]))
    for time, channel, rank, debt in bench.fspop_debts:
        if time < first - 1e-6:
            continue
        last = max(c.time for c in bench.commands if c.name in ("REFPB", "REFAB")
                   and c.channel == channel and c.rank == rank and c.time < first)
        bound = -8 + math.ceil((time - last) / tick_ns) + 1
        assert debt <= bound, (
            f"channel {channel} rank {rank}: device owes {debt} at FSP-OP, "
            f"{time - last:.1f} ns after its last REFPB, at most {bound} allowed")


async def walk(bench, points, dwell_ns, behaviour=None):
    results = []
    for target in points:
        await bench.run_for(dwell_ns)
        results.append(await bench.switch(target, behaviour))
    return results


async def write_lines(bench, base, count, ports=(0, 1)):
    """Full-line writes with fresh data, queued without waiting."""
    env = bench.env
    lines = {}
    for index in range(count):
        address = base + 0x40 * index
        beats = [(env.rng.getrandbits(128), tb.FULL_STROBE) for _ in range(4)]
        port = ports[index % len(ports)]
        lines[address] = (beats, env.ports[port].write_nowait(address, beats,
                                                              awid=port))
    return lines


async def check_lines(bench, lines, port=2):
    for address, (beats, write) in lines.items():
        await write.done.wait()
        assert write.resp == 0, f"write {address:#x}: BRESP {write.resp}"
        read = await bench.env.ports[port].read(address, 3, arid=1)
        assert read.data == [value for value, _ in beats], (
            f"line {address:#x} reads back {read.data}")


async def running_bench(dut, seed, limit=None, **options):
    """Bench booted at SP3 with random traffic running."""
    bench = SwitchBench(dut, boot=3, seed=seed)
    await bench.bring_up(**options)
    if limit is not None:
        bench.traffic.limit = limit
    bench.traffic.start()
    return bench


async def resume_traffic(bench):
    await bench.traffic.preload()
    bench.traffic.start()
    await bench.run_for(2000)


async def settled_switch(bench, target, settle_ns=2000):
    await bench.switch(target)
    await bench.run_for(settle_ns)


async def recover(bench, target):
    await bench.program()
    await bench.initialize()
    await resume_traffic(bench)
    await settled_switch(bench, target)


async def end_traffic(bench):
    await bench.traffic.stop()
    await bench.finish()


# -----------------------------------------------------------------------------
# Every ordered pair
# -----------------------------------------------------------------------------
@cocotb.test()
async def switch_every_pair(dut):
    bench = SwitchBench(dut, boot=PAIR_WALK[0], seed=21)
    bench.report = True
    await bench.bring_up()

    # The walk runs twice, the second time under heavier traffic
    for limit in (6, 12):
        bench.traffic.limit = limit
        bench.traffic.start()
        await walk(bench, PAIR_WALK[1:], dwell_ns=4000)
        await bench.run_for(2000)
        await bench.traffic.stop()
    assert len(bench.worst) == 12, f"pairs measured {sorted(bench.worst)}"
    await bench.finish()


# -----------------------------------------------------------------------------
# Refresh owed and writes queued at the request
# -----------------------------------------------------------------------------
@cocotb.test()
async def switch_refresh_owed_writes_pending(dut):
    bench = SwitchBench(dut, boot=3, seed=31)
    env = bench.env

    # URGENT 52 below POSTPONE 60, the hot rate at SP2 (a quarter of the
    # interval, with three cycles of tPBR2PBR slack per REFPB) and page-hit
    # streams through every bank. Refresh still runs ahead most of the time,
    # so the request waits for a rank that owes two refreshes, ten short of
    # the paydown target.
    await bench.bring_up(ref_cfg=(52 << 8) | 60)
    await bench.switch(2, blackout=False)
    set_codes(env, CODE_HOT)
    await wait_rates(bench, CODE_HOT, 4 * spec.MR4_INTERVAL_NS)
    streams = Streams(env, seed=32)
    streams.start()
    start = bench.now_ns()
    while peak_debt(env, bench.now_ns()) < 2:
        assert bench.now_ns() - start < 60_000, (
            f"refresh debt reached only {peak_debt(env, bench.now_ns())}")
        await ClockCycles(dut.clk, 4)
    debt = peak_debt(env, bench.now_ns())
    lines = await write_lines(bench, 0x5600_0000, 48)
    await ClockCycles(dut.clk, 8)
    queued = sum(1 for _, write in lines.values() if not write.done.is_set())
    assert queued, "every write finished before the request"
    env.log.info("request with debt %d and %d writes queued", debt, queued)

    result = await bench.switch(1)
    check_fspop_debts(bench, result, 2, CODE_HOT)

    await bench.run_for(4000)
    await streams.stop()
    await check_lines(bench, lines)
    await bench.finish()


# -----------------------------------------------------------------------------
# MR4 rate change during a switch
# -----------------------------------------------------------------------------
async def derate_mid_switch(bench, path):
    """Derate between the request and the resume of the first switch, hot
    at the acknowledge of the second, then a third switch."""
    env = bench.env
    dut = bench.dut
    interval_ns = spec.MR4_INTERVAL_NS
    first, second, third = path

    await bench.switch(first, during=lambda: set_codes(env, CODE_DERATE))
    await wait_rates(bench, CODE_DERATE, 4 * interval_ns)
    assert await env.read_reg(tb.REG_IRQ_STATUS) & tb.IRQ_MR4, "no MR4 interrupt"
    assert all(rank.derated for device in env.devices for rank in device.ranks)
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_MR4)
    await bench.run_for(6000)

    set_codes(env, CODE_COOL)
    await wait_rates(bench, CODE_COOL, 4 * interval_ns)

    async def heat_at_ack():
        await RisingEdge(dut.phy_freq_ack)
        set_codes(env, CODE_HOT)

    heater = cocotb.start_soon(heat_at_ack())
    await bench.switch(second, FreqBehaviour(ready_delay_ns=120))
    assert heater.done(), "no acknowledge seen"
    await wait_rates(bench, CODE_HOT, 4 * interval_ns)
    await bench.run_for(6000)

    await bench.switch(third)
    await bench.run_for(8000)


async def derate_bench(dut, seed):
    bench = SwitchBench(dut, boot=3, seed=seed)
    await bench.bring_up()
    await bench.env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_MR4)
    bench.traffic.start()
    return bench


@cocotb.test()
async def switch_mr4_derate_mid_switch(dut):
    bench = await derate_bench(dut, seed=41)
    await derate_mid_switch(bench, (0, 1, 0))
    await end_traffic(bench)


@cocotb.test()
async def switch_mr4_derate_mid_switch_sp0(dut):
    bench = await derate_bench(dut, seed=42)
    await settled_switch(bench, 0, 3000)

    # The rate read at SP1 is applied at SP0, where derating is tightest
    await derate_mid_switch(bench, (1, 0, 2))
    await end_traffic(bench)


# -----------------------------------------------------------------------------
# Aborts before FSP-OP
# -----------------------------------------------------------------------------
async def abort_bench(dut, boot, seed, **options):
    bench = SwitchBench(dut, boot=boot, seed=seed)
    await bench.bring_up(**options)
    await bench.env.set_switch_timeouts(ack=SHORT, ready=SHORT, withdraw=SHORT)
    return bench


def hold_mrr_responses(env):
    """Withhold every MRR response while the returned flag is set."""
    held = {"on": True}
    for phy in env.phys:
        core = phy.core
        answer = core.mrr_response
        core.mrr_response = (lambda cycle, answer=answer:
                             None if held["on"] else answer(cycle))
    return held


async def aborting_bench(dut, seed, sp=None, settle_ns=3000):
    """Abort bench with traffic running, after a first switch to sp when
    given."""
    bench = await abort_bench(dut, boot=3, seed=seed)
    bench.traffic.start()
    if sp is not None:
        await bench.switch(sp)
    await bench.run_for(settle_ns)
    return bench


async def abort_then_switch(bench, target):
    """Traffic completes with its data, then the same switch succeeds."""
    await bench.env.set_switch_timeouts(ack=SHORT, ready=SHORT, withdraw=SHORT)
    await bench.run_for(3000)
    await settled_switch(bench, target, 3000)
    await end_traffic(bench)


@cocotb.test()
async def switch_abort_mrw(dut):
    bench = SwitchBench(dut, boot=3, seed=51)
    env = bench.env

    # With tMRW raised to ten cycles the slot write at SP3 needs 1.2 us. A
    # field of one, not zero, makes sure that the first MRWs go out.
    await bench.bring_up(timing={3: {"tMRW": 10}})
    await env.set_switch_timeouts(mrw=1, ack=SHORT, ready=SHORT, withdraw=SHORT)
    bench.traffic.start()
    await bench.run_for(2000)
    await bench.abort(0, tb.ABORT_STEP_MRW)
    await abort_then_switch(bench, 0)


@cocotb.test()
async def switch_abort_paydown(dut):
    bench = SwitchBench(dut, boot=3, seed=52)
    env = bench.env

    # tPBR2PBR of SP3 raised to eight cycles (160 ns). A rank that owes a
    # refresh at the request still owes five at the paydown, after at most
    # two in the slot write, and five need 640 ns.
    await bench.bring_up(timing={3: {"tPBR2PBR": 8}})
    streams = Streams(env, seed=53)
    streams.start()
    start = bench.now_ns()
    while peak_debt(env, bench.now_ns()) < 1:
        assert bench.now_ns() - start < 40_000, "no rank owes a refresh"
        await ClockCycles(dut.clk, 16)
    await env.set_switch_timeouts(paydown=0, ack=SHORT, ready=SHORT,
                                  withdraw=SHORT)
    await bench.abort(0, tb.ABORT_STEP_PAYDOWN)
    await streams.stop()
    bench.traffic.start()
    await abort_then_switch(bench, 0)


@cocotb.test()
async def switch_abort_ref_wait(dut):
    bench = await aborting_bench(dut, seed=53, settle_ns=2000)
    env = bench.env

    # MRR responses held back keep refresh busy after the hold-off
    held = hold_mrr_responses(env)
    await bench.wait_pending_mrr()
    await env.set_switch_timeouts(ref_wait=0, ack=SHORT, ready=SHORT,
                                  withdraw=SHORT)
    await bench.abort(0, tb.ABORT_STEP_REF_WAIT)
    held["on"] = False
    await abort_then_switch(bench, 0)


@cocotb.test()
async def switch_abort_drain(dut):
    bench = await abort_bench(dut, boot=3, seed=54)
    env = bench.env
    period = spec.SET_POINTS[3]["period_ns"]

    # Read-only traffic at 50 cycles of read latency (1 us at SP3)
    latency = 50
    for phy in env.phys:
        phy.rd_latency = latency
    bench.traffic.write_share = 0.0
    bench.traffic.limit = 10
    bench.traffic.start()
    await bench.run_for(3000)

    reads = []
    for phy in env.phys:
        phy.core.listeners.append(
            lambda channel, time, name, *fields: name == "RD" and reads.append(time))

    # The all-bank pull-in holds every bank of both ranks through its REFAB
    # burst, which outlasts the read latency, so every return would finish in
    # the paydown. An MR4 read left unanswered until 1.5 us after the paydown
    # keeps the refresh wait open, with no bank held, and reads run into the
    # drain.
    held = hold_mrr_responses(env)
    await bench.wait_pending_mrr()
    await env.set_switch_timeouts(drain=0, ack=SHORT, ready=SHORT,
                                  withdraw=SHORT)
    release = {}

    # Wait for -7, not -8, because the device model's debt of a rank has
    # been seen at -7 once the paydown had ended
    async def answer_after_paydown():
        while peak_debt(env, bench.now_ns()) > -7:
            await ClockCycles(dut.clk, 2)
        await bench.run_for(1500)
        release["time"] = bench.now_ns()
        held["on"] = False

    answering = cocotb.start_soon(answer_after_paydown())
    await bench.abort(0, tb.ABORT_STEP_DRAIN)
    assert answering.done(), "the switch ended with the MRR responses held"

    # Last RD before the answer returns later than a DRAIN time-out plus
    # eight cycles after it
    answered = release["time"]
    last = max((time for time in reads if time <= answered), default=None)
    window = latency * period - TICK_NS - 8 * period
    assert last is not None and answered - last < window, (
        f"last RD {last} ns before the MRR answer at {answered:.1f} ns, "
        f"more than {window:.1f} ns before it")

    await bench.traffic.stop()
    latency = max(point["rd_latency"] for point in spec.SET_POINTS)
    for phy in env.phys:
        phy.rd_latency = latency
    bench.traffic.write_share = 0.5
    bench.traffic.start()
    await abort_then_switch(bench, 0)


# -----------------------------------------------------------------------------
# Aborts after FSP-OP
# -----------------------------------------------------------------------------
def check_timeout(record, start_key, field, slack_ns, upper=True):
    """Withdrawal within the window that an 8-bit field of k gives."""
    span = record["t_withdraw"] - record[start_key]
    low = TICK_NS * field
    high = TICK_NS * (field + 1) + slack_ns
    assert span > low and (not upper or span <= high), (
        f"request withdrawn {span:.1f} ns after {start_key}, field {field} "
        f"allows more than {low} ns" + (f" and at most {high:.1f} ns" if upper else ""))


@cocotb.test()
async def switch_abort_no_ack_from_sp0(dut):
    bench = await aborting_bench(dut, seed=61, sp=0)
    result = await bench.abort(2, tb.ABORT_STEP_ACK,
                               behaviours=[FreqBehaviour(ack=False)])
    check_timeout(result["records"][0], "t_req", SHORT,
                  8 * spec.SET_POINTS[0]["period_ns"])
    await abort_then_switch(bench, 2)


@cocotb.test()
async def switch_abort_no_ready(dut):
    bench = await aborting_bench(dut, seed=62, sp=1)
    result = await bench.abort(0, tb.ABORT_STEP_READY,
                               behaviours=[FreqBehaviour(ready=False)])
    check_timeout(result["records"][0], "t_ack", SHORT, 0, upper=False)
    await abort_then_switch(bench, 0)


@cocotb.test()
async def switch_abort_late_ready(dut):
    bench = await aborting_bench(dut, seed=63, sp=2)
    result = await bench.abort(1, tb.ABORT_STEP_READY,
                               behaviours=[FreqBehaviour(late_ready_ns=400)])
    first = result["records"][0]
    assert first["t_ready"] is not None and first["t_ready"] > first["t_withdraw"], (
        f"late ready not given after the withdrawal: {first}")
    await abort_then_switch(bench, 1)


@cocotb.test()
async def switch_abort_wrong_tag(dut):
    bench = await aborting_bench(dut, seed=64, sp=0)
    await bench.abort(1, tb.ABORT_STEP_READY, cause=tb.ABORT_CAUSE_TAG,
                      behaviours=[FreqBehaviour(tag=2)])
    await abort_then_switch(bench, 1)


@cocotb.test()
async def switch_abort_no_ack_at_recovery(dut):
    bench = await aborting_bench(dut, seed=65)

    # The PHY still clocks SP3, so FSP-OP is written back without a request
    await bench.abort(1, tb.ABORT_STEP_ACK, behaviours=[FreqBehaviour(ack=False)],
                      expect_requests=[1])
    await abort_then_switch(bench, 1)


@cocotb.test()
async def switch_abort_no_ready_at_recovery(dut):
    bench = await aborting_bench(dut, seed=66)

    # The clock has moved to SP0, so SP3 is requested back, and only SP3
    await bench.abort(0, tb.ABORT_STEP_READY,
                      behaviours=[FreqBehaviour(ready=False)],
                      expect_requests=[0, RECOVERY])
    await abort_then_switch(bench, 0)


# -----------------------------------------------------------------------------
# Fatal return
# -----------------------------------------------------------------------------
@cocotb.test()
async def switch_fatal_return(dut):
    bench = await aborting_bench(dut, seed=71, sp=0)
    env = bench.env

    where = "fatal return SP0 to SP1"
    slot = 1 - bench.op_slot
    env.freq.plan(FreqBehaviour(ack=False), FreqBehaviour(ack=False))
    mark = await bench.request(1)
    fields = await bench.outcome(400_000)
    assert fields["fatal"] and fields["fatal_step"] == tb.FATAL_STEP_ACK, (
        f"{where}: FSW_STATUS {fields}")
    assert not fields["done"], f"{where}: DONE with FATAL"
    await bench.take_irq(tb.IRQ_FSW_FATAL, where)
    requested = [r["sp"] for r in env.freq.records[mark["requests"]:]]
    assert requested == [1, RECOVERY], f"{where}: frequency requests {requested}"
    assert int(dut.phy_freq_req.value) == 0, f"{where}: request not withdrawn"

    # Nothing but the FSP-OP writes reaches the DRAM from then on
    completed = [p.completed_reads for p in env.ports]
    await bench.run_for(4000)
    commands = bench.since(mark)
    first = min(bench.fspop_times(commands, slot))
    bench.check_quiet(commands, first, bench.now_ns(), where, allow_fspop=True)
    assert [p.completed_reads for p in env.ports] == completed, (
        f"{where}: reads completed after the fatal failure")

    # Refused afterwards
    requests = len(env.freq.records)
    await env.request_switch(2)
    await ClockCycles(dut.clk, 8)
    after = await bench.status()
    assert after["refused"] and after["fatal"], f"{where}: request after FATAL {after}"
    await bench.take_irq(tb.IRQ_FSW_REFUSED, where)
    assert len(env.freq.records) == requests, f"{where}: refused request reached the PHY"

    # Reset recovers
    await bench.pulse_reset()
    await recover(bench, 0)
    await end_traffic(bench)


# -----------------------------------------------------------------------------
# Reset during a switch
# -----------------------------------------------------------------------------
@cocotb.test()
async def switch_reset_mid_switch(dut):
    bench = await running_bench(dut, seed=81)
    env = bench.env
    await bench.run_for(2000)

    # During the slot MRWs
    mark = await bench.request(0)
    while not [c for c in bench.since(mark) if c.name == "MRW"]:
        await ClockCycles(dut.clk, 1)
    await ClockCycles(dut.clk, 2)
    await bench.pulse_reset()
    await recover(bench, 1)

    # During the blackout, with the acknowledge held back
    await bench.request(2, [FreqBehaviour(ack_delay=60)])
    await RisingEdge(dut.phy_freq_req)
    await ClockCycles(dut.clk, 20)
    assert int(dut.phy_freq_ack.value) == 0
    await bench.pulse_reset()
    await recover(bench, 2)

    # Between the acknowledge and the ready, on the new clock
    await bench.request(0, [FreqBehaviour(ready_delay_ns=3000)])
    await RisingEdge(dut.phy_freq_ack)
    await bench.run_for(400)
    assert env.freq.current_sp == 0 and int(dut.phy_freq_ready.value) == 0
    await bench.pulse_reset()
    await recover(bench, 0)
    await end_traffic(bench)


# -----------------------------------------------------------------------------
# Hot device and a long acknowledge to ready
# -----------------------------------------------------------------------------
@cocotb.test()
async def switch_hot_long_ack_to_ready(dut):
    bench = await running_bench(dut, seed=91, limit=10)
    env = bench.env
    await bench.switch(0)
    set_codes(env, CODE_HOT)
    await wait_rates(bench, CODE_HOT, 4 * spec.MR4_INTERVAL_NS)
    await bench.run_for(4000)

    # The time-out base counts the shorter period between acknowledge and
    # ready and refresh the longer one, so READY 6 (at most 1,792 ns of the
    # base) keeps both windows below POSTPONE plus eight hot intervals: SP2
    # clocked from SP0 runs the base four times slow, and SP0 clocked from
    # SP2 runs refresh four times fast.
    await env.set_switch_timeouts(ready=6)

    # SP0 to SP2, SP2 clocked right after the acknowledge and the ready
    # 5.5 us later, then heavy traffic
    await bench.switch(2, FreqBehaviour(change_delay_ns=0, ready_delay_ns=5500),
                       blackout=False)
    peak = peak_debt(env, bench.now_ns())
    for _ in range(40):
        await bench.run_for(1000)
        peak = max(peak, peak_debt(env, bench.now_ns()))

    # Back to SP0, where the fast clock runs in the window
    await bench.switch(0, FreqBehaviour(change_delay_ns=0, ready_delay_ns=1000),
                       blackout=False)
    for _ in range(10):
        await bench.run_for(1000)
        peak = max(peak, peak_debt(env, bench.now_ns()))
    figures.report(f"switch_hot_long_ack_to_ready_peak_device_debt={peak}")
    await end_traffic(bench)


# -----------------------------------------------------------------------------
# Refresh issued late before the blackout
# -----------------------------------------------------------------------------
@cocotb.test()
async def switch_refresh_late_before_blackout(dut):
    bench = await running_bench(dut, seed=101, limit=3)
    env = bench.env

    # Each request follows a REFPB by a different part of the per-bank
    # interval, so the paydown catches a tick at a different point. An
    # all-bank set point refreshes only from URGENT, so there the request
    # is placed by time alone.
    gaps = []
    for index, target in enumerate(PAIR_WALK[1:]):
        await bench.run_for(3000)
        count = len(bench.commands)
        while not spec.ALL_BANK_SP[bench.sp] and \
                not [c for c in bench.commands[count:] if c.name == "REFPB"]:
            await ClockCycles(dut.clk, 1)
        interval = float(spec.DEVICE["tREFIpb"][0])
        if index % 6:
            await bench.run_for(interval * (index % 6) / 6)
        result = await bench.switch(target)
        gap = bench.last_refresh_gap(result["first_fspop"],
                                     result["mark"]["time"])
        gaps.append(gap)
        env.log.info("SP%d: last paydown refresh %s ns before FSP-OP",
                     target, gap)
    late = [gap for gap in gaps if gap is not None]
    assert len(late) >= len(gaps) // 2, (
        f"only {len(late)} of {len(gaps)} switches refreshed in their paydown")
    figures.report(f"switch_refresh_late_min_refpb_to_fspop_ns={min(late):.1f}")
    worst = max(bench.worst.values())
    figures.report(f"switch_refresh_late_worst_edges_outside_tfc={worst}")
    await end_traffic(bench)


# -----------------------------------------------------------------------------
# Large refresh debt at the request
# -----------------------------------------------------------------------------
# REF_CFG fields, as after reset
URGENT   = 48
POSTPONE = 56

# Old set point, target, the rank 0 debt that the request waits for, and
# whether the row streams run on through the switch
DEBT_STEPS = [
    (0, 1, 16, False),
    (1, 2, 40, False),
    (2, 0, 24, True),
    (0, 1, 40, True),
]


@cocotb.test()
async def switch_refresh_debt_high(dut):
    bench = await running_bench(dut, seed=121, ref_cfg=(URGENT << 8) | POSTPONE)
    env = bench.env
    await bench.run_for(2000)
    await bench.switch(0)
    await bench.traffic.stop()

    for index, (old, target, goal, hold) in enumerate(DEBT_STEPS):
        assert bench.sp == old, f"step {index} starts at SP{bench.sp}"
        where = f"SP{old} to SP{target} at debt {goal}"
        streams = RowStreams(env, seed=122 + index)
        streams.start()
        start = bench.now_ns()
        while rank_debt(env, 0, bench.now_ns()) < goal:
            assert bench.now_ns() - start < 80_000, (
                f"{where}: rank 0 debt reached only "
                f"{rank_debt(env, 0, bench.now_ns())}")
            await ClockCycles(dut.clk, 4)
        debt = rank_debt(env, 0, bench.now_ns())

        # Random traffic joins at the request. Unless held, the streams end
        # there, and the random traffic keeps requests queued on both
        # channels through the paydown and the blackout.
        def handover():
            if not hold:
                streams.halt()
            bench.traffic.start()

        result = await bench.switch(target, during=handover)
        check_fspop_debts(bench, result, old, CODE_COOL)

        # Every paydown from such a debt must refresh, per bank or, at an
        # all-bank set point, by REFAB
        gap = bench.last_refresh_gap(result["first_fspop"],
                                     result["mark"]["time"])
        assert gap is not None, f"{where}: no refresh in the paydown"
        paid = [c for c in result["commands"] if c.name in ("REFPB", "REFAB")
                and c.time < result["first_fspop"]]
        counts = Counter((c.name, c.channel, c.rank) for c in paid)
        to_blackout = result["blackout"]["t_start"] - max(c.time for c in paid)
        pair = f"sp{old}_sp{target}" + ("_held" if hold else "")
        figures.report(f"switch_refresh_debt_high_{pair}_debt_at_request={debt}")
        for name in ("REFPB", "REFAB"):
            least = min(counts[name, channel, 0] for channel in range(2))
            figures.report(f"switch_refresh_debt_high_{pair}_rank0_"
                           f"{name.lower()}={least}")
        figures.report(f"switch_refresh_debt_high_{pair}_last_refresh_to_"
                       f"blackout_ns={to_blackout:.1f}")
        figures.report(f"switch_refresh_debt_high_{pair}_last_refresh_to_"
                       f"fspop_ns={gap:.1f}")
        figures.report(f"switch_refresh_debt_high_{pair}_edges_outside_tfc="
                       f"{result['blackout']['edges_outside_tfc']}")
        env.log.info("%s: debt %d at the request, refreshes before FSP-OP %s, "
                     "last refresh %.1f ns before the blackout and %.1f ns "
                     "before FSP-OP", where, debt, sorted(counts.items()),
                     to_blackout, gap)
        await bench.run_for(2000)
        bench.traffic.cancel()
        await streams.stop()
        await check_lines(bench, streams.lines)

    await bench.finish()


# -----------------------------------------------------------------------------
# Refused requests
# -----------------------------------------------------------------------------
@cocotb.test()
async def switch_refusals(dut):
    bench = SwitchBench(dut, boot=3, seed=111)
    env = bench.env
    await bench.start(watchdog=1_000_000)
    await bench.program()
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_FSW_REFUSED)

    # Before initialization
    await env.request_switch(0)
    await ClockCycles(dut.clk, 8)
    word = await env.read_reg(tb.REG_FSW_STATUS)
    assert word == tb.FSW_REFUSED, f"before init: FSW_STATUS {word:#x}"
    assert int(dut.irq.value) == 1, "irq low with FSW_REFUSED enabled and raised"
    await bench.take_irq(tb.IRQ_FSW_REFUSED, "before init")
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq high after W1C"
    assert env.freq.records == [] and bench.commands == [], "refused request acted"

    await bench.initialize()
    await resume_traffic(bench)

    # The running set point
    mark = bench.mark()
    await env.request_switch(3)
    fields = await bench.outcome(10_000)
    assert fields["done"] and fields["last_target"] == 3 and not fields["refused"], (
        f"running set point: FSW_STATUS {fields}")
    bench.check_slots(fields, "running set point")
    await bench.take_irq(tb.IRQ_FSW_DONE, "running set point")
    assert [c for c in bench.since(mark) if c.name in ("MRW", "PREA")] == []
    assert len(env.freq.records) == mark["requests"]

    # USABLE clear for the target
    before = await env.read_reg(tb.REG_FSW_STATUS)
    await env.set_usable(0xF & ~(1 << 1))
    mark = bench.mark()
    await env.request_switch(1)
    await bench.run_for(4000)
    word = await env.read_reg(tb.REG_FSW_STATUS)
    assert word == before | tb.FSW_REFUSED, (
        f"unusable target: FSW_STATUS {word:#x}, expected {before | tb.FSW_REFUSED:#x}")
    await bench.take_irq(tb.IRQ_FSW_REFUSED, "unusable target")
    assert [c for c in bench.since(mark) if c.name in ("MRW", "PREA")] == []
    assert len(env.freq.records) == mark["requests"]
    await bench.check_running(3, "unusable target")
    await env.set_usable(0xF)

    # A second request and INIT_START while busy
    mark = await bench.request(0, [FreqBehaviour(ack_delay=40)])
    await env.request_switch(2)
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    await ClockCycles(dut.clk, 8)
    fields = await bench.status()
    assert fields["busy"] and fields["refused"] and fields["last_target"] == 0, (
        f"second request while busy: FSW_STATUS {fields}")
    fields = await bench.outcome(400_000)
    assert fields["done"] and fields["refused"] and fields["last_target"] == 0, (
        f"first switch after a refused second one: FSW_STATUS {fields}")
    await bench.take_irq(tb.IRQ_FSW_DONE | tb.IRQ_FSW_REFUSED, "second request")
    assert [r["sp"] for r in env.freq.records[mark["requests"]:]] == [0]
    bench.sp, bench.op_slot = 0, 1
    bench.slots[1] = (0, True)
    bench.check_slots(fields, "second request")
    await bench.check_running(0, "second request")
    for channel in range(2):
        assert int(getattr(dut, f"phy{channel}_reset_n").value) == 1
    status = await env.read_reg(tb.REG_STATUS)
    assert status & tb.STATUS_INIT_DONE, f"STATUS {status:#x} after INIT_START"

    await bench.run_for(2000)
    await settled_switch(bench, 3)
    await end_traffic(bench)
