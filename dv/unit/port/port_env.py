# =============================================================================
# port_env.py : channel models, monitors and stimulus for the port
# =============================================================================

import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (
    AxiARMonitor,
    AxiARSource,
    AxiAWMonitor,
    AxiAWSource,
    AxiBMonitor,
    AxiBSink,
    AxiRMonitor,
    AxiRSink,
    AxiWMonitor,
    AxiWSource,
)

from port_model import (
    BURST_FIXED,
    BURST_INCR,
    BURST_WRAP,
    LINE_BYTES,
    AddressMap,
    ModelError,
    PortModel,
    beat_addresses,
    beat_lanes,
    Poison,
    default_line,
)

PORT_INDEX = 2


class WatchdogError(ModelError):
    pass
FULL_MASK = (1 << 64) - 1


# -----------------------------------------------------------------------------
# Channel model
# -----------------------------------------------------------------------------
class ChannelModel:
    """One DRAM channel seen from the port: arbiter grants, memory, read return."""

    def __init__(self, dut, index, rng, poison, rd_ready=0.6, wr_ready=0.6,
                 ret_rate=0.7, latency=(2, 40), foreign=0.1, in_order=False):
        self.dut = dut
        self.index = index
        self.rng = rng
        self.poison = poison
        self.rd_ready_rate = rd_ready
        self.wr_ready_rate = wr_ready
        self.ret_rate = ret_rate
        self.latency = latency
        self.foreign = foreign
        self.in_order = in_order
        self.memory = {}
        self.read_lines = Counter()
        self.write_lines = Counter()
        self.pending = []
        self.write_beats = None
        self.write_hold = 0
        self.rd_ready = 0
        self.wr_ready = 0
        self.sig = {name: getattr(dut, name.replace("C", str(index), 1)) for name in (
            "port_rdC_valid", "arb_rdC_ready", "port_rdC_rank", "port_rdC_bank",
            "port_rdC_row", "port_rdC_col", "port_rdC_qos", "port_rdC_slot",
            "port_wrC_valid", "arb_wrC_ready", "port_wrC_partial", "port_wrC_rank",
            "port_wrC_bank", "port_wrC_row", "port_wrC_col", "port_wrC_qos",
            "port_wrC_data", "port_wrC_strb")}
        self.ret = {name: getattr(dut, f"chan{index}_ret_{name}") for name in (
            "valid", "port", "slot", "beat", "data", "err")}
        self.sig["arb_rdC_ready"].value = 0
        self.sig["arb_wrC_ready"].value = 0
        self.ret["valid"].value = 0

    def line(self, coords):
        if coords not in self.memory:
            self.memory[coords] = default_line(self.index, coords)
        return self.memory[coords]

    def coords(self, kind):
        rank = int(self.sig[f"port_{kind}C_rank"].value)
        bank = int(self.sig[f"port_{kind}C_bank"].value)
        row = int(self.sig[f"port_{kind}C_row"].value)
        col = int(self.sig[f"port_{kind}C_col"].value)
        return (rank, bank, row, col)

    def idle(self):
        return not self.pending and self.write_beats is None

    def step(self, cycle):
        """Called after each rising edge with the values of the cycle that ended."""
        sig = self.sig

        # Read grant
        if self.rd_ready and int(sig["port_rdC_valid"].value):
            coords = self.coords("rd")
            slot = int(sig["port_rdC_slot"].value)
            if any(entry["slot"] == slot for entry in self.pending):
                raise ModelError(f"channel {self.index} slot {slot} requested twice")
            qos = int(sig["port_rdC_qos"].value)
            self.read_lines[(self.index, coords, qos)] += 1
            self.pending.append(dict(slot=slot, data=bytes(self.line(coords)), coords=coords,
                                     beat=0, due=cycle + self.rng.randint(*self.latency)))

        # Write grant and the three beats after it
        if self.write_beats is not None:
            self.write_beats.append((int(sig["port_wrC_data"].value),
                                     int(sig["port_wrC_strb"].value)))
            if len(self.write_beats) == 4:
                self.apply_write()
        elif self.wr_ready and int(sig["port_wrC_valid"].value):
            self.write_coords = self.coords("wr")
            self.write_qos = int(sig["port_wrC_qos"].value)
            self.write_partial = int(sig["port_wrC_partial"].value)
            self.write_beats = [(int(sig["port_wrC_data"].value),
                                 int(sig["port_wrC_strb"].value))]
            self.write_hold = 3

        # Grants for the next cycle
        self.rd_ready = int(self.rng.random() < self.rd_ready_rate)
        if self.write_hold:
            self.write_hold -= 1
            self.wr_ready = 0
        else:
            self.wr_ready = int(self.rng.random() < self.wr_ready_rate)
        sig["arb_rdC_ready"].value = self.rd_ready
        sig["arb_wrC_ready"].value = self.wr_ready

        # Read return, lines in random order, beats of a line in order
        due = [entry for entry in self.pending if entry["due"] <= cycle]
        if due and self.rng.random() < self.ret_rate:
            entry = due[0] if self.in_order else self.rng.choice(due)
            beat = entry["beat"]
            self.ret["valid"].value = 1
            self.ret["port"].value = PORT_INDEX
            self.ret["slot"].value = entry["slot"]
            self.ret["beat"].value = beat
            self.ret["data"].value = int.from_bytes(entry["data"][16 * beat:16 * beat + 16],
                                                    "little")
            self.ret["err"].value = int(self.poison.beat(self.index, entry["coords"], beat))
            entry["beat"] += 1
            if entry["beat"] == 4:
                self.pending.remove(entry)
        elif self.rng.random() < self.foreign:
            # Beats for another port must be ignored
            self.ret["valid"].value = 1
            self.ret["port"].value = self.rng.choice([p for p in range(4) if p != PORT_INDEX])
            self.ret["slot"].value = self.rng.randrange(16)
            self.ret["beat"].value = self.rng.randrange(4)
            self.ret["data"].value = self.rng.getrandbits(128)
            self.ret["err"].value = self.rng.randrange(2)
        else:
            self.ret["valid"].value = 0

    def apply_write(self):
        data = bytearray(LINE_BYTES)
        mask = 0
        for beat, (value, strb) in enumerate(self.write_beats):
            data[16 * beat:16 * beat + 16] = value.to_bytes(16, "little")
            mask |= strb << (16 * beat)
        if mask == 0:
            raise ModelError(f"channel {self.index} write line with no strobe")
        if self.write_partial != int(mask != FULL_MASK):
            raise ModelError(f"channel {self.index} partial flag {self.write_partial} "
                             f"for mask {mask:#x}")
        line = self.line(self.write_coords)
        for index in range(LINE_BYTES):
            if (mask >> index) & 1:
                line[index] = data[index]
        self.write_lines[(self.index, self.write_coords, self.write_qos, mask)] += 1
        self.write_beats = None


# -----------------------------------------------------------------------------
# Test environment
# -----------------------------------------------------------------------------
def pause_gen(rng, rate):
    while True:
        yield int(rng.random() < rate)


class PortEnv:
    def __init__(self, dut, seed, two_ranks=1, row_bits=2, bank_xor=1, poison=False,
                 channel_args=None, ecc_on=0, poison_lines=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.amap = AddressMap(two_ranks, row_bits, bank_xor, ecc_on)
        self.poison = Poison(poison, poison_lines)
        self.model = PortModel(self.amap, self.poison)
        if os.environ.get("PORT_TRACE"):
            self.model.trace_line = int(os.environ["PORT_TRACE"], 0) >> 6
            self.model.log = dut._log.info
        self.cfg = (two_ranks, row_bits, bank_xor, ecc_on)
        self.channel_args = channel_args or {}
        self.cycle = 0
        self.decerr_seen = []
        self.errors = []
        self.last_progress = 0
        self.w_rate = []
        self.r_rate = []
        self.ar_rate = []
        self.ar_tags = deque()
        self.watchdog = 5000
        self.fatal = None

    async def start(self, init_wait=20):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.cfg_two_ranks.value = self.cfg[0]
        dut.cfg_row_bits.value = self.cfg[1]
        dut.cfg_bank_xor.value = self.cfg[2]
        dut.cfg_ecc_on.value = self.cfg[3]
        dut.fsw_init_done.value = 0
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_axi_{name}").value = 0
        self.channels = [ChannelModel(dut, index, random.Random(self.rng.random()), self.poison,
                                      **self.channel_args) for index in range(2)]
        self.model.channels = self.channels
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        bus = AxiBus.from_prefix(dut, "s_axi")
        self.bus = bus
        reset = dict(reset=dut.rst_n, reset_active_level=False)
        self.aw_mon = AxiAWMonitor(bus.write.aw, dut.clk, **reset)
        self.w_mon = AxiWMonitor(bus.write.w, dut.clk, **reset)
        self.b_mon = AxiBMonitor(bus.write.b, dut.clk, **reset)
        self.ar_mon = AxiARMonitor(bus.read.ar, dut.clk, **reset)
        self.r_mon = AxiRMonitor(bus.read.r, dut.clk, **reset)
        cocotb.start_soon(self.cycle_loop())
        cocotb.start_soon(self.monitor_loop(self.aw_mon, self.on_aw))
        cocotb.start_soon(self.monitor_loop(self.w_mon, self.on_w))
        cocotb.start_soon(self.monitor_loop(self.b_mon, self.on_b))
        cocotb.start_soon(self.monitor_loop(self.ar_mon, self.on_ar))
        cocotb.start_soon(self.monitor_loop(self.r_mon, self.on_r))

        # Nothing is accepted before initialization completes
        for _ in range(init_wait):
            await RisingEdge(dut.clk)
            if int(dut.s_axi_awready.value) or int(dut.s_axi_arready.value):
                raise ModelError("AW or AR ready before fsw_init_done")
        dut.fsw_init_done.value = 1

    def raw_drivers(self, aw_pause=0.2, w_pause=0.2, ar_pause=0.2, b_pause=0.3, r_pause=0.3):
        reset = dict(reset=self.dut.rst_n, reset_active_level=False)
        bus = self.bus
        self.aw_src = AxiAWSource(bus.write.aw, self.dut.clk, **reset)
        self.w_src = AxiWSource(bus.write.w, self.dut.clk, **reset)
        self.b_sink = AxiBSink(bus.write.b, self.dut.clk, **reset)
        self.ar_src = AxiARSource(bus.read.ar, self.dut.clk, **reset)
        self.r_sink = AxiRSink(bus.read.r, self.dut.clk, **reset)
        rng = self.rng
        self.aw_src.set_pause_generator(pause_gen(random.Random(rng.random()), aw_pause))
        self.w_src.set_pause_generator(pause_gen(random.Random(rng.random()), w_pause))
        self.ar_src.set_pause_generator(pause_gen(random.Random(rng.random()), ar_pause))
        self.b_sink.set_pause_generator(pause_gen(random.Random(rng.random()), b_pause))
        self.r_sink.set_pause_generator(pause_gen(random.Random(rng.random()), r_pause))
        cocotb.start_soon(self.drain(self.b_sink))
        cocotb.start_soon(self.drain(self.r_sink))

    async def drain(self, sink):
        while True:
            await sink.recv()

    async def monitor_loop(self, monitor, handler):
        while True:
            item = await monitor.recv()
            try:
                handler(item)
            except ModelError as err:
                self.errors.append(str(err))
            self.last_progress = self.cycle

    def on_aw(self, t):
        self.model.aw(int(t.awid), int(t.awaddr), int(t.awlen), int(t.awsize), int(t.awburst),
                      int(t.awqos))

    def on_w(self, t):
        self.model.w(int(t.wdata), int(t.wstrb))

    def on_b(self, t):
        self.model.b(int(t.bid), int(t.bresp))

    def on_ar(self, t):
        tag = self.ar_tags.popleft() if self.ar_tags else None
        self.model.ar(int(t.arid), int(t.araddr), int(t.arlen), int(t.arsize), int(t.arburst),
                      int(t.arqos), tag)

    def on_r(self, t):
        self.model.r(int(t.rid), int(t.rdata), int(t.rresp), int(t.rlast))

    async def cycle_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle % 5000 == 0:
                dut._log.info(f"cycle {self.cycle}: {self.model.writes_done} writes, "
                              f"{self.model.reads_done} reads done")
            try:
                for chan in self.channels:
                    chan.step(self.cycle)
                if int(dut.port_decerr_valid.value):
                    self.decerr_seen.append((int(dut.port_decerr_addr.value),
                                             int(dut.port_decerr_write.value)))
                # A burst accepted before this edge and not yet answered keeps
                # the port busy
                if self.model.outstanding and int(dut.port_idle.value):
                    raise ModelError(f"port_idle high with {self.model.outstanding} "
                                     "bursts outstanding")
                busy = self.model.outstanding or not self.drivers_idle()
                if not busy:
                    self.last_progress = self.cycle
                elif self.cycle - self.last_progress > self.watchdog:
                    raise WatchdogError(f"watchdog: no AXI handshake for {self.watchdog} "
                                        f"cycles, {self.model.outstanding} bursts outstanding")
                self.w_rate.append(int(dut.s_axi_wvalid.value) & int(dut.s_axi_wready.value))
                self.r_rate.append(int(dut.s_axi_rvalid.value) & int(dut.s_axi_rready.value))
                self.ar_rate.append(int(dut.s_axi_arvalid.value) & int(dut.s_axi_arready.value))
            except WatchdogError as err:
                self.fatal = str(err)
                self.dut._log.error(self.fatal)
                return
            except ModelError as err:
                self.errors.append(f"cycle {self.cycle}: {err}")

    async def tick(self):
        await RisingEdge(self.dut.clk)
        self.check_errors()

    def check_errors(self):
        if self.fatal:
            raise WatchdogError(self.fatal)
        if self.errors:
            raise ModelError("; ".join(self.errors[:5]) + f" ({len(self.errors)} errors)")

    async def wait_done(self):
        """Wait until every burst is answered, with a cycle watchdog."""
        while True:
            await self.tick()
            self.check_errors()
            if self.model.outstanding == 0 and self.drivers_idle() and all(
                    chan.idle() for chan in self.channels):
                break
        for _ in range(10):
            await RisingEdge(self.dut.clk)
        self.check_errors()
        if not int(self.dut.port_idle.value):
            raise ModelError("port_idle low after every burst was answered")
        self.model.finish_checks(self.channels, self.decerr_seen)

    def drivers_idle(self):
        for name in ("aw_src", "w_src", "ar_src"):
            src = getattr(self, name, None)
            if src is not None and not src.idle():
                return False
        return True


# -----------------------------------------------------------------------------
# Random burst stimulus
# -----------------------------------------------------------------------------
class BurstGen:
    def __init__(self, env, ids=16, window=0x10000, base=0x0012_0000, far=0.1, above=0.0,
                 bursts=(0.6, 0.2, 0.2), max_len=64, sparse=0.3, zero=0.05,
                 w_first=0.5, max_out=10):
        self.env = env
        self.rng = random.Random(env.rng.random())
        self.ids = ids
        self.window = window
        self.base = base
        self.far = far
        self.above = above
        self.bursts = bursts
        self.max_len = max_len
        self.sparse = sparse
        self.zero = zero
        self.w_first = w_first
        self.max_out = max_out
        self.write_busy = Counter()
        self.read_busy = Counter()
        self.write_open = []
        self.read_open = []
        self.write_out = 0
        self.read_out = 0
        env.model.on_write_done = self.write_done
        env.model.on_read_done = self.read_done

    def pick_burst(self):
        rng = self.rng
        amap = self.env.amap
        burst = rng.choices([BURST_INCR, BURST_WRAP, BURST_FIXED], weights=self.bursts)[0]
        size = rng.randrange(5)
        nbytes = 1 << size
        if burst == BURST_WRAP:
            length = rng.choice([1, 3, 7, 15])
        elif burst == BURST_FIXED:
            length = rng.randrange(min(self.max_len, 16))
        else:
            length = rng.randrange(self.max_len) if rng.random() < 0.9 else rng.randrange(256)
        roll = rng.random()
        if roll < self.above:
            addr = rng.randrange(amap.size, 1 << 32)
        elif roll < self.above + self.far:
            addr = rng.randrange(0, amap.size)
        else:
            addr = self.base + rng.randrange(self.window)
        if burst == BURST_WRAP or rng.random() < 0.5:
            addr &= ~(nbytes - 1)
        if burst == BURST_INCR:
            # Stay inside the 4 KB page
            room = (0x1000 - (addr & 0xFFF) + (addr & (nbytes - 1))) // nbytes
            length = min(length, max(room - 1, 0))
        addr &= 0xFFFFFFFF
        return addr, length, size, burst

    def lines(self, addr, length, size, burst):
        return {a >> 6 for a in beat_addresses(addr, length, size, burst)}

    def write_done(self, cmd):
        lines = self.write_open.pop(0)
        self.write_busy.subtract(lines)
        self.write_out -= 1

    def read_done(self, cmd):
        lines = cmd["tag"]
        self.read_busy.subtract(lines)
        self.read_out -= 1

    def strobes(self, addr, length, size, burst):
        rng = self.rng
        mode = rng.random()
        out = []
        for index, beat_addr in enumerate(beat_addresses(addr, length, size, burst)):
            strb = 0
            for lane in beat_lanes(beat_addr, size, index == 0):
                strb |= 1 << lane
            if mode < self.zero:
                strb = 0
            elif mode < self.zero + self.sparse:
                strb &= rng.getrandbits(16)
            out.append(strb)
        return out

    async def writer(self, count):
        env = self.env
        clk = env.dut.clk
        for _ in range(count):
            while self.write_out >= self.max_out:
                await env.tick()
            while True:
                addr, length, size, burst = self.pick_burst()
                lines = self.lines(addr, length, size, burst)
                if not any(self.read_busy[line] > 0 for line in lines):
                    break
                await env.tick()
            self.write_busy.update(lines)
            self.write_open.append(lines)
            self.write_out += 1
            awid = self.rng.randrange(self.ids)
            aw = env.aw_src._transaction_obj()
            aw.awid = awid
            aw.awaddr = addr
            aw.awlen = length
            aw.awsize = size
            aw.awburst = burst
            aw.awlock = self.rng.randrange(2)
            aw.awcache = self.rng.randrange(16)
            aw.awprot = self.rng.randrange(8)
            aw.awqos = self.rng.randrange(16)
            beats = []
            for index, strb in enumerate(self.strobes(addr, length, size, burst)):
                w = env.w_src._transaction_obj()
                w.wdata = self.rng.getrandbits(128)
                w.wstrb = strb
                w.wlast = int(index == length)
                beats.append(w)
            delay = self.rng.randrange(8)
            if self.rng.random() < self.w_first:
                for w in beats:
                    await env.w_src.send(w)
                # Hold the AW until the first W beat of this burst is out
                while env.w_src.count() >= len(beats):
                    await env.tick()
                for _ in range(delay + 1):
                    await env.tick()
                await env.aw_src.send(aw)
            else:
                await env.aw_src.send(aw)
                for _ in range(delay):
                    await env.tick()
                for w in beats:
                    await env.w_src.send(w)
            if self.rng.random() < 0.3:
                for _ in range(self.rng.randrange(6)):
                    await env.tick()

    async def reader(self, count):
        env = self.env
        clk = env.dut.clk
        for _ in range(count):
            while self.read_out >= self.max_out:
                await env.tick()
            while True:
                addr, length, size, burst = self.pick_burst()
                lines = self.lines(addr, length, size, burst)
                if not any(self.write_busy[line] > 0 for line in lines):
                    break
                await env.tick()
            self.read_busy.update(lines)
            self.read_out += 1
            ar = env.ar_src._transaction_obj()
            ar.arid = self.rng.randrange(self.ids)
            ar.araddr = addr
            ar.arlen = length
            ar.arsize = size
            ar.arburst = burst
            ar.arlock = self.rng.randrange(2)
            ar.arcache = self.rng.randrange(16)
            ar.arprot = self.rng.randrange(8)
            ar.arqos = self.rng.randrange(16)
            env.ar_tags.append(lines)
            await env.ar_src.send(ar)
            if self.rng.random() < 0.3:
                for _ in range(self.rng.randrange(6)):
                    await env.tick()

