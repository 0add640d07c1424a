# =============================================================================
# arb_cases.py : cocotb cases of the line arbiter
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

NUM_PORTS = 4
TOP_LEVEL = 15
KIND_READ, KIND_WRITE, KIND_RMW, KIND_SCRUB = 0, 1, 2, 5
SCRUB = 2 * NUM_PORTS
FULL_STRB = 0xFFFF


def pack(values, width):
    return sum((v & ((1 << width) - 1)) << (width * i) for i, v in enumerate(values))


class Line:
    def __init__(self, rng, port, write, qos=None, partial=False):
        self.port = port
        self.write = write
        self.partial = partial
        self.rank = rng.getrandbits(1)
        self.bank = rng.getrandbits(3)
        self.row = rng.getrandbits(16)
        self.col = rng.getrandbits(5)
        self.slot = rng.getrandbits(4)
        self.qos = rng.getrandbits(4) if qos is None else qos
        self.tag = rng.getrandbits(24)

    def beat(self, index):
        # Each beat names its line, port and index, so a wrong beat shows up
        return (self.tag << 8) | (self.port << 4) | index | (0xABCD << 112)

    def strb(self, index):
        return 0x7FFF if (self.partial and index == 1) else FULL_STRB


class ScrubLine:
    def __init__(self, rng):
        self.rank = rng.getrandbits(1)
        self.bank = rng.getrandbits(3)
        self.row = rng.getrandbits(16)
        self.col = rng.getrandbits(5)


# -----------------------------------------------------------------------------
# Environment: four ports, a scrub source, scheduler readies and a reference
# -----------------------------------------------------------------------------
class ArbEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rd_lines = [None] * NUM_PORTS
        self.wr_lines = [None] * NUM_PORTS
        self.rd_queue = [[] for _ in range(NUM_PORTS)]
        self.wr_queue = [[] for _ in range(NUM_PORTS)]
        self.wait = [0] * (2 * NUM_PORTS)
        self.max_wait = [0] * (2 * NUM_PORTS)
        self.port_qos = [0] * NUM_PORTS
        self.age = 64
        self.ready = (1, 1, 1)
        self.scrub = None
        self.scrub_queue = []
        self.scrub_ready = 1
        self.scrub_wait = 0
        self.scrub_grants = []
        self.aged_cycles = 0
        self.beat_line = None
        self.beat_index = 0
        self.expect_req = None
        self.expect_beat = None
        self.grants = []
        self.cycle = 0
        self.window = 0

    async def start(self, port_qos=(0, 0, 0, 0), age=64, watchdog=100_000, clock=True):
        dut = self.dut
        self.port_qos = list(port_qos)
        self.age = age
        if clock:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.cfg_port_qos.value = pack(self.port_qos, 4)
        dut.cfg_arb_age.value = age
        self._drive()
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 1)
        cocotb.start_soon(self._watchdog(watchdog))

    async def _watchdog(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        raise AssertionError(f"cycle watchdog: test still running after {cycles} cycles")

    def level(self, source):
        line = self.rd_lines[source] if source < NUM_PORTS else self.wr_lines[source - NUM_PORTS]
        port = source % NUM_PORTS
        effective = max(line.qos, self.port_qos[port])
        boost = min(TOP_LEVEL, self.wait[source] // max(1, self.age))
        return min(TOP_LEVEL, effective + boost)

    def scrub_eligible(self):
        return self.scrub is not None and self.scrub_ready and not self.window

    def scrub_aged(self):
        return self.scrub_wait >= max(1, self.age)

    def eligible(self, source):
        ready_rd, ready_wr, ready_rmw = self.ready
        if self.scrub_eligible() and self.scrub_aged():
            return False
        if source < NUM_PORTS:
            return self.rd_lines[source] is not None and ready_rd
        line = self.wr_lines[source - NUM_PORTS]
        if line is None or self.window:
            return False
        return ready_rmw if line.partial else ready_wr

    def _drive(self):
        dut = self.dut
        rd = self.rd_lines
        wr = self.wr_lines
        dut.port_rd_valid.value = pack([l is not None for l in rd], 1)
        dut.port_rd_rank.value = pack([l.rank if l else 0 for l in rd], 1)
        dut.port_rd_bank.value = pack([l.bank if l else 0 for l in rd], 3)
        dut.port_rd_row.value = pack([l.row if l else 0 for l in rd], 16)
        dut.port_rd_col.value = pack([l.col if l else 0 for l in rd], 5)
        dut.port_rd_qos.value = pack([l.qos if l else 0 for l in rd], 4)
        dut.port_rd_slot.value = pack([l.slot if l else 0 for l in rd], 4)
        dut.port_wr_valid.value = pack([l is not None for l in wr], 1)
        dut.port_wr_partial.value = pack([l.partial if l else 0 for l in wr], 1)
        dut.port_wr_rank.value = pack([l.rank if l else 0 for l in wr], 1)
        dut.port_wr_bank.value = pack([l.bank if l else 0 for l in wr], 3)
        dut.port_wr_row.value = pack([l.row if l else 0 for l in wr], 16)
        dut.port_wr_col.value = pack([l.col if l else 0 for l in wr], 5)
        dut.port_wr_qos.value = pack([l.qos if l else 0 for l in wr], 4)
        data = [0] * NUM_PORTS
        strb = [0] * NUM_PORTS
        for port, line in enumerate(wr):
            if line is not None:
                data[port] = line.beat(0)
                strb[port] = line.strb(0)
        if self.beat_line is not None:
            data[self.beat_line.port] = self.beat_line.beat(self.beat_index)
            strb[self.beat_line.port] = self.beat_line.strb(self.beat_index)
        dut.port_wr_data.value = pack(data, 128)
        dut.port_wr_strb.value = pack(strb, 16)
        dut.sched_ready_rd.value = self.ready[0]
        dut.sched_ready_wr.value = self.ready[1]
        dut.sched_ready_rmw.value = self.ready[2]
        scrub = self.scrub
        dut.scrub_req_valid.value = scrub is not None
        dut.scrub_req_rank.value = scrub.rank if scrub else 0
        dut.scrub_req_bank.value = scrub.bank if scrub else 0
        dut.scrub_req_row.value = scrub.row if scrub else 0
        dut.scrub_req_col.value = scrub.col if scrub else 0
        dut.sched_ready_scrub.value = self.scrub_ready

    async def step(self):
        """One cycle: present requests, check the grant, check registered outputs."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self._check_outputs()
        for port in range(NUM_PORTS):
            if self.rd_lines[port] is None and self.rd_queue[port]:
                self.rd_lines[port] = self.rd_queue[port].pop(0)
            if self.wr_lines[port] is None and self.wr_queue[port]:
                # A port with a write in its beat window presents nothing new
                if self.beat_line is None or self.beat_line.port != port:
                    self.wr_lines[port] = self.wr_queue[port].pop(0)
        if self.scrub is None and self.scrub_queue:
            self.scrub = self.scrub_queue.pop(0)
        self._drive()
        await Timer(1, unit="ns")

        rd_ready = int(dut.arb_rd_ready.value)
        wr_ready = int(dut.arb_wr_ready.value)
        scrub_ready = int(dut.arb_scrub_ready.value)
        grant = rd_ready | (wr_ready << NUM_PORTS) | (scrub_ready << SCRUB)
        assert grant & (grant - 1) == 0, f"cycle {self.cycle}: grants {grant:#05x}"
        self.expect_req = None
        self.expect_beat = None
        if self.beat_line is not None:
            self.expect_beat = (self.beat_index, self.beat_line.beat(self.beat_index),
                                self.beat_line.strb(self.beat_index))
        host_eligible = any(self.eligible(s) for s in range(2 * NUM_PORTS))
        aged = int(dut.arb_scrub_aged.value)
        expect_aged = int(self.scrub is not None and self.scrub_aged())
        assert aged == expect_aged, f"cycle {self.cycle}: arb_scrub_aged {aged}, model {expect_aged}"
        if expect_aged:
            self.aged_cycles += 1
        if scrub_ready:
            assert self.scrub_eligible(), f"cycle {self.cycle}: scrub granted, not eligible"
            assert not host_eligible, f"cycle {self.cycle}: scrub granted over a host line"
            line = self.scrub
            self.scrub = None
            self.expect_req = (KIND_SCRUB, 0, 0, 0, line.rank, line.bank, line.row, line.col)
            self.scrub_grants.append((self.cycle, self.scrub_wait))
            self.grants.append((self.cycle, SCRUB, self.scrub_wait))
        elif self.scrub_eligible() and not host_eligible:
            raise AssertionError(f"cycle {self.cycle}: eligible scrub left waiting")
        elif grant:
            source = grant.bit_length() - 1
            assert self.eligible(source), f"cycle {self.cycle}: source {source} not eligible"
            top = max(self.level(s) for s in range(2 * NUM_PORTS) if self.eligible(s))
            assert self.level(source) == top, (
                f"cycle {self.cycle}: source {source} at level {self.level(source)}, "
                f"top eligible level {top}")
            port = source % NUM_PORTS
            if source < NUM_PORTS:
                line = self.rd_lines[port]
                self.rd_lines[port] = None
                kind = KIND_READ
            else:
                line = self.wr_lines[port]
                self.wr_lines[port] = None
                kind = KIND_RMW if line.partial else KIND_WRITE
                self.expect_beat = (0, line.beat(0), line.strb(0))
            qos = max(line.qos, self.port_qos[port])
            self.expect_req = (kind, port, line.slot if kind == KIND_READ else None, qos,
                               line.rank, line.bank, line.row, line.col)
            self.grants.append((self.cycle, source, self.wait[source]))
        elif host_eligible:
            raise AssertionError(f"cycle {self.cycle}: no grant with an eligible request")
        if self.scrub is not None:
            self.scrub_wait += 1
        else:
            self.scrub_wait = 0

        # Waiting time of every presented request, granted or not
        for source in range(2 * NUM_PORTS):
            present = (self.rd_lines[source] if source < NUM_PORTS
                       else self.wr_lines[source - NUM_PORTS]) is not None
            if grant >> source & 1:
                self.wait[source] = 0
            elif present:
                self.wait[source] += 1
                self.max_wait[source] = max(self.max_wait[source], self.wait[source])
            else:
                self.wait[source] = 0

        # Beat window bookkeeping for the cycles after this one
        if self.beat_line is not None:
            self.beat_index += 1
            if self.beat_index == 4:
                self.beat_line = None
        if wr_ready:
            self.beat_line = line
            self.beat_index = 1
        self.window = 1 if self.beat_line is not None else 0

        await RisingEdge(dut.clk)
        self.cycle += 1

    def _check_outputs(self):
        dut = self.dut
        if self.expect_req is None:
            assert int(dut.arb_req_valid.value) == 0, f"cycle {self.cycle}: stray arb_req_valid"
        else:
            kind, port, slot, qos, rank, bank, row, col = self.expect_req
            assert int(dut.arb_req_valid.value) == 1, f"cycle {self.cycle}: arb_req_valid low"
            got = (int(dut.arb_req_kind.value), int(dut.arb_req_port.value),
                   int(dut.arb_req_qos.value), int(dut.arb_req_rank.value),
                   int(dut.arb_req_bank.value), int(dut.arb_req_row.value),
                   int(dut.arb_req_col.value))
            want = (kind, port, qos, rank, bank, row, col)
            assert got == want, f"cycle {self.cycle}: request {got}, expected {want}"
            if slot is not None:
                assert int(dut.arb_req_slot.value) == slot, f"cycle {self.cycle}: slot"
        if self.expect_beat is None:
            assert int(dut.arb_beat_valid.value) == 0, f"cycle {self.cycle}: stray beat"
        else:
            index, data, strb = self.expect_beat
            got = (int(dut.arb_beat_valid.value), int(dut.arb_beat_index.value),
                   int(dut.arb_beat_data.value), int(dut.arb_beat_strb.value))
            assert got == (1, index, data, strb), (
                f"cycle {self.cycle}: beat {got[:2]} {got[2]:#x}, expected index {index} "
                f"{data:#x}")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit):
        for _ in range(limit):
            busy = (any(self.rd_lines) or any(self.wr_lines) or any(self.rd_queue)
                    or any(self.wr_queue) or self.beat_line is not None
                    or self.scrub is not None or self.scrub_queue)
            if not busy and self.expect_req is None and self.expect_beat is None:
                return
            await self.step()
        raise AssertionError(f"requests still waiting after {limit} cycles")


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def arb_qos_order(dut):
    env = ArbEnv(dut, 21)
    await env.start(port_qos=(0, 0, 6, 0), age=0xFFFF)
    # Read levels 3, 9, 6 (port minimum over line QoS 1) and 12, one line each
    for port, qos in enumerate((3, 9, 1, 12)):
        env.rd_queue[port].append(Line(env.rng, port, False, qos=qos))
    await env.drain(20)
    order = [source for _, source, _ in env.grants]
    assert order == [3, 1, 2, 0], f"grant order {order}"

    # Equal levels rotate among the ports
    env.grants.clear()
    for port in range(NUM_PORTS):
        for _ in range(6):
            env.rd_queue[port].append(Line(env.rng, port, False, qos=5))
    env.port_qos = [0, 0, 0, 0]
    dut.cfg_port_qos.value = 0
    await env.drain(80)
    order = [source for _, source, _ in env.grants]
    for start in range(0, len(order) - 3, 4):
        assert sorted(order[start:start + 4]) == [0, 1, 2, 3], f"no rotation: {order}"


@cocotb.test()
async def arb_aging_bound(dut):
    age = 4
    env = ArbEnv(dut, 22)
    await env.start(age=age)
    # Port 0 reads at QoS 0 against three ports that always present QoS 15
    for port in range(1, NUM_PORTS):
        env.rd_queue[port] = [Line(env.rng, port, False, qos=15) for _ in range(200)]
    env.rd_queue[0] = [Line(env.rng, 0, False, qos=0) for _ in range(4)]
    await env.run(400)
    waits = [w for _, source, w in env.grants if source == 0]
    assert len(waits) == 4, f"port 0 granted {len(waits)} times in 400 cycles"
    bound = 15 * age + 8
    for wait in waits:
        assert 15 * age <= wait <= bound, f"port 0 waited {wait}, expected {15 * age} to {bound}"


@cocotb.test()
async def arb_write_window(dut):
    env = ArbEnv(dut, 23)
    await env.start(age=0xFFFF)
    for port in range(NUM_PORTS):
        env.wr_queue[port] = [Line(env.rng, port, True, qos=0, partial=(i % 3 == 0))
                              for i in range(8)]
        env.rd_queue[port] = [Line(env.rng, port, False, qos=0) for _ in range(8)]
    await env.drain(400)
    writes = [cycle for cycle, source, _ in env.grants if source >= NUM_PORTS]
    reads = [cycle for cycle, source, _ in env.grants if source < NUM_PORTS]
    assert len(writes) == 32 and len(reads) == 32
    gaps = [b - a for a, b in zip(writes, writes[1:])]
    assert min(gaps) >= 4, f"write grants {min(gaps)} cycles apart"
    inside = [c for c in reads if any(w < c < w + 4 for w in writes)]
    assert inside, "no read granted inside a beat window"
    # Writes of the four ports alternate rather than one port running ahead
    sources = [source for _, source, _ in env.grants if source >= NUM_PORTS]
    for start in range(0, 28, 4):
        assert sorted(sources[start:start + 4]) == [4, 5, 6, 7], f"write order {sources}"


@cocotb.test()
async def arb_random(dut):
    env = ArbEnv(dut, 24)
    await env.start(port_qos=(0, 2, 0, 7), age=3)
    rng = env.rng
    for port in range(NUM_PORTS):
        env.rd_queue[port] = [Line(rng, port, False) for _ in range(300)]
        env.wr_queue[port] = [Line(rng, port, True, partial=rng.random() < 0.3)
                              for _ in range(150)]
    for _ in range(3000):
        env.ready = (rng.random() < 0.8, rng.random() < 0.7, rng.random() < 0.6)
        await env.step()
    kinds = {source for _, source, _ in env.grants}
    assert kinds == set(range(2 * NUM_PORTS)), f"sources granted {sorted(kinds)}"


# -----------------------------------------------------------------------------
# Scrub source cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def arb_scrub_idle(dut):
    env = ArbEnv(dut, 31)
    await env.start(age=0xFFFF)
    rng = env.rng
    env.scrub_queue = [ScrubLine(rng) for _ in range(400)]
    for _ in range(1500):
        # Sparse host reads, so the channel is idle in some cycles only
        for port in range(NUM_PORTS):
            if rng.random() < 0.08:
                env.rd_queue[port].append(Line(rng, port, False))
        await env.step()
    assert env.scrub_grants, "scrub never granted"
    host = {cycle for cycle, source, _ in env.grants if source != SCRUB}
    scrub = {cycle for cycle, _ in env.scrub_grants}
    assert not host & scrub
    assert len(host) > 100, f"only {len(host)} host grants"


@cocotb.test()
async def arb_scrub_aging(dut):
    for seed, age in ((32, 8), (33, 1), (34, 0), (35, 50)):
        env = ArbEnv(dut, seed)
        await env.start(age=age, clock=(seed == 32))
        rng = env.rng
        for port in range(NUM_PORTS):
            env.rd_queue[port] = [Line(rng, port, False, qos=15) for _ in range(3000)]
            env.wr_queue[port] = [Line(rng, port, True, qos=15) for _ in range(3000)]
        env.scrub_queue = [ScrubLine(rng) for _ in range(3000)]
        await env.run(1200)
        waits = [wait for _, wait in env.scrub_grants]
        low = max(1, age)
        assert len(waits) >= 1200 // (low + 4) - 1, f"age {age}: {len(waits)} scrub grants"
        # An aged scrub waits for the end of a beat window at most
        assert all(low <= wait <= low + 3 for wait in waits), f"age {age}: waits {waits}"
        host = [source for _, source, _ in env.grants if source != SCRUB]
        assert len(host) > 1200 // (low + 4), f"age {age}: host lines starved"
        await FallingEdge(dut.clk)


@cocotb.test()
async def arb_scrub_beats(dut):
    env = ArbEnv(dut, 36)
    await env.start(age=2)
    rng = env.rng
    for port in range(NUM_PORTS):
        env.wr_queue[port] = [Line(rng, port, True, partial=rng.random() < 0.5)
                              for _ in range(400)]
    env.scrub_queue = [ScrubLine(rng) for _ in range(400)]
    await env.run(1000)
    writes = [cycle for cycle, source, _ in env.grants if NUM_PORTS <= source < SCRUB]
    scrubs = [cycle for cycle, _ in env.scrub_grants]
    assert len(scrubs) > 50 and len(writes) > 100
    inside = [c for c in scrubs if any(w < c <= w + 3 for w in writes)]
    assert not inside, f"scrub granted during write beats at {inside[:5]}"


@cocotb.test()
async def arb_scrub_ready_low(dut):
    env = ArbEnv(dut, 37)
    await env.start(age=4)
    rng = env.rng
    env.scrub_queue = [ScrubLine(rng) for _ in range(200)]
    for port in range(NUM_PORTS):
        env.rd_queue[port] = [Line(rng, port, False) for _ in range(2000)]
    # Held low for a long stretch, then toggled
    env.scrub_ready = 0
    await env.run(300)
    assert not env.scrub_grants, "scrub granted while its ready was low"
    assert env.aged_cycles >= 300 - 4, f"scrub aged in {env.aged_cycles} cycles"
    env.scrub_ready = 1
    await env.step()
    assert len(env.scrub_grants) == 1 and env.scrub_grants[0][1] == 300, env.scrub_grants
    for _ in range(1500):
        env.scrub_ready = int(rng.random() < 0.3)
        await env.step()
    assert len(env.scrub_grants) > 30, f"{len(env.scrub_grants)} scrub grants"


@cocotb.test()
async def arb_scrub_random(dut):
    env = ArbEnv(dut, 38)
    await env.start(port_qos=(1, 0, 3, 0), age=5)
    rng = env.rng
    for port in range(NUM_PORTS):
        env.rd_queue[port] = [Line(rng, port, False) for _ in range(250)]
        env.wr_queue[port] = [Line(rng, port, True, partial=rng.random() < 0.3)
                              for _ in range(120)]
    for _ in range(3000):
        env.ready = (rng.random() < 0.8, rng.random() < 0.7, rng.random() < 0.6)
        env.scrub_ready = int(rng.random() < 0.7)
        if env.scrub is None and not env.scrub_queue and rng.random() < 0.2:
            env.scrub_queue.append(ScrubLine(rng))
        await env.step()
    assert len(env.scrub_grants) > 20, f"{len(env.scrub_grants)} scrub grants"
