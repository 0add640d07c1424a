# =============================================================================
# env.py : top-level testbench environment of pdm_top
# =============================================================================

import logging
import random
from collections import deque

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import (
    ClockCycles,
    Combine,
    Event,
    FallingEdge,
    RisingEdge,
    Timer,
)
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.axi_channels import (
    AxiARSource,
    AxiAWSource,
    AxiBSink,
    AxiRSink,
    AxiWSource,
)

from pdm_tb import refmodel
from pdm_tb.clocking import ClockDriver
from pdm_tb.refmodel import BURST_FIXED, BURST_INCR, BURST_WRAP, RefModel

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
REG_ID          = 0x000
REG_CTRL        = 0x004
REG_STATUS      = 0x008
REG_IRQ_STATUS  = 0x010
REG_IRQ_ENABLE  = 0x014
REG_DECERR_ADDR = 0x018
REG_DECERR_INFO = 0x01C
REG_SCHED_WM    = 0x020
REG_SCHED_STARVE = 0x024
REG_SCHED_QOS   = 0x028
REG_ARB_AGE     = 0x02C
REG_PORT_QOS    = 0x030
REG_REF_CFG     = 0x034
REG_INIT_RESET  = 0x038
REG_INIT_CKE    = 0x03C
REG_INIT_CMD    = 0x040
REG_MR4_STATUS  = 0x044
REG_ECC_CTRL    = 0x048
REG_ECC_COUNT   = (0x050, 0x054)
REG_ECC_CE_ADDR = (0x058, 0x068)
REG_ECC_CE_INFO = (0x05C, 0x06C)
REG_ECC_UE_ADDR = (0x060, 0x070)
REG_ECC_UE_INFO = (0x064, 0x074)
REG_FSW_CTRL    = 0x080
REG_FSW_STATUS  = 0x084
REG_FSW_TIMEOUT0 = 0x088
REG_FSW_TIMEOUT1 = 0x08C
REG_CAT_CTRL    = 0x090
REG_CAT_CFG0    = 0x094
REG_CAT_CFG1    = 0x098
REG_CAT_STATUS  = 0x09C
REG_SP_BASE     = 0x100
REG_SP_STRIDE   = 0x040
REG_CAT_BASE    = 0x200
REG_CAT_STRIDE  = 0x010
REG_DQT_CTRL    = 0x240
REG_DQT_CFG     = (0x244, 0x248, 0x24C, 0x250)
REG_DQT_STATUS  = 0x254
REG_DQT_FAIL_LOG = 0x258
REG_DRIFT_BASE  = 0x260
REG_DRIFT_STRIDE = 0x010
REG_DRIFT_STATUS = 0x2A0
REG_DQ_BASE     = 0x400
REG_DQ_STRIDE   = 0x010

# Offsets inside a set-point block and a training result block
SP_VREF_CA      = 0x38
SP_CA_DELAY     = 0x3C
CAT_VREF        = 0x00
CAT_WIDTH       = 0x04
CAT_FLAGS       = 0x08
DRIFT_INTERVAL  = 0x00
DRIFT_RUN       = 0x04
DRIFT_LIMIT     = 0x08
DQ_WL           = 0x00
DQ_WR           = 0x04
DQ_RD           = 0x08
DQ_VREF         = 0x0C

ID_VALUE        = 0x5044_4D43

CTRL_INIT_START = 1 << 0
CTRL_TWO_RANKS  = 1 << 1
CTRL_ROW_LSB    = 2
CTRL_BANK_XOR   = 1 << 4
CTRL_BOOT_LSB   = 6
CTRL_REF_EN     = 1 << 8
CTRL_MR4_EN     = 1 << 9
CTRL_ZQ_EN      = 1 << 10

STATUS_INIT_DONE = 1 << 0
STATUS_INIT_BUSY = 1 << 1
STATUS_CH0_IDLE = 1 << 4
STATUS_CH1_IDLE = 1 << 5
STATUS_ECC_ON   = 1 << 6
STATUS_ECC_BUSY = 1 << 7
STATUS_CUR_SP_LSB = 2
STATUS_FSW_BUSY = 1 << 8
STATUS_DQT_BUSY = 1 << 10
STATUS_INIT_FAIL = 1 << 11

IRQ_INIT_DONE   = 1 << 0
IRQ_DECERR      = 1 << 1
IRQ_MR4         = 1 << 2
IRQ_ECC_CE      = 1 << 3
IRQ_ECC_UE      = 1 << 4
IRQ_FSW_DONE    = 1 << 5
IRQ_FSW_ABORT   = 1 << 6
IRQ_FSW_FATAL   = 1 << 7
IRQ_FSW_REFUSED = 1 << 8
IRQ_CAT_DONE    = 1 << 9
IRQ_CAT_FAIL    = 1 << 10
IRQ_DRIFT       = 1 << 14
IRQ_DQT_FAIL    = 1 << 15

# DQT_CTRL fields
DQT_RETRAIN     = 1 << 0
DQT_EN          = 1 << 1
DQT_DRIFT_EN    = 1 << 2

# CAT_CTRL, CAT_CFG1 and CAT_STATUS fields
CAT_CTRL_START      = 1 << 0
CAT_CTRL_TARGET_LSB = 4
CAT_CTRL_NEEDS_LSB  = 8
CAT_CFG0_RESET      = 0x0444_7C00
CAT_CFG1_RESET      = 0x1004_0810
CAT_CFG1_MARGIN_LSB = 24
CAT_BUSY            = 1 << 0
CAT_TARGET_LSB      = 1
CAT_RANK            = 1 << 3
CAT_SESSIONS_LSB    = 4
CAT_FLAGS_FAILED_LSB = 4

# FSW_CTRL fields
FSW_CTRL_REQ          = 1 << 0
FSW_CTRL_TARGET_LSB   = 4
FSW_CTRL_USABLE_LSB   = 8
FSW_CTRL_RECOVERY_LSB = 14
FSW_CTRL_RESET        = 0xCF00

# FSW_STATUS fields
FSW_BUSY            = 1 << 0
FSW_DONE            = 1 << 1
FSW_ABORTED         = 1 << 2
FSW_FATAL           = 1 << 3
FSW_REFUSED         = 1 << 4
FSW_LAST_TARGET_LSB = 8
FSW_ABORT_STEP_LSB  = 12
FSW_ABORT_CAUSE_LSB = 16
FSW_SLOT0_SP_LSB    = 20
FSW_SLOT0_VALID     = 1 << 22
FSW_SLOT1_SP_LSB    = 24
FSW_SLOT1_VALID     = 1 << 26
FSW_OP_SLOT         = 1 << 28
FSW_FATAL_STEP_LSB  = 30

# ABORT_STEP, ABORT_CAUSE and FATAL_STEP codes
ABORT_STEP_MRW      = 1
ABORT_STEP_PAYDOWN  = 2
ABORT_STEP_REF_WAIT = 3
ABORT_STEP_DRAIN    = 4
ABORT_STEP_ACK      = 5
ABORT_STEP_READY    = 6
ABORT_STEP_DQT      = 7
ABORT_CAUSE_TIMEOUT = 1
ABORT_CAUSE_TAG     = 2
ABORT_CAUSE_DQT     = 3
FATAL_STEP_ACK      = 1
FATAL_STEP_READY    = 2
FATAL_STEP_WITHDRAW = 3

# FSW_TIMEOUT0 and FSW_TIMEOUT1 fields, register and lsb
FSW_TIMEOUT_FIELDS = {
    "mrw":      (REG_FSW_TIMEOUT0, 0),
    "paydown":  (REG_FSW_TIMEOUT0, 8),
    "ref_wait": (REG_FSW_TIMEOUT0, 16),
    "drain":    (REG_FSW_TIMEOUT0, 24),
    "ack":      (REG_FSW_TIMEOUT1, 0),
    "ready":    (REG_FSW_TIMEOUT1, 8),
    "withdraw": (REG_FSW_TIMEOUT1, 16),
}


def fsw_status_fields(status):
    """FSW_STATUS split into its named fields."""
    return {
        "busy":        bool(status & FSW_BUSY),
        "done":        bool(status & FSW_DONE),
        "aborted":     bool(status & FSW_ABORTED),
        "fatal":       bool(status & FSW_FATAL),
        "refused":     bool(status & FSW_REFUSED),
        "last_target": (status >> FSW_LAST_TARGET_LSB) & 3,
        "abort_step":  (status >> FSW_ABORT_STEP_LSB) & 7,
        "abort_cause": (status >> FSW_ABORT_CAUSE_LSB) & 3,
        "slot0_sp":    (status >> FSW_SLOT0_SP_LSB) & 3,
        "slot0_valid": bool(status & FSW_SLOT0_VALID),
        "slot1_sp":    (status >> FSW_SLOT1_SP_LSB) & 3,
        "slot1_valid": bool(status & FSW_SLOT1_VALID),
        "op_slot":     int(bool(status & FSW_OP_SLOT)),
        "fatal_step":  (status >> FSW_FATAL_STEP_LSB) & 3,
    }

ROW_CODE = {14: 0, 15: 1, 16: 2}

FULL_STROBE = 0xFFFF


def cat_status_fields(status):
    """CAT_STATUS split into its named fields."""
    return {
        "busy":     bool(status & CAT_BUSY),
        "target":   (status >> CAT_TARGET_LSB) & 3,
        "rank":     int(bool(status & CAT_RANK)),
        "sessions": (status >> CAT_SESSIONS_LSB) & 0xF,
    }


def random_pause(rng, probability):
    while True:
        yield rng.random() < probability


# -----------------------------------------------------------------------------
# Channel sources that report the handshake cycle
# -----------------------------------------------------------------------------
class _AcceptMixin:
    on_accept = None
    now = None

    async def _run(self):
        clock_edge = RisingEdge(self.clock)
        current = None
        while True:
            await clock_edge
            ready_sample = bool(self.ready.value)
            valid_sample = bool(self.valid.value)
            if current is not None and ready_sample and valid_sample:
                if self.on_accept is not None:
                    self.on_accept(current, self.now())
                current = None
            if (ready_sample and valid_sample) or not valid_sample:
                if not self.queue.empty() and not self.pause:
                    current = self.queue.get_nowait()
                    self.bus.drive(current)
                    self.dequeue_event.set()
                    self.valid.value = 1
                    self.active = True
                else:
                    self.valid.value = 0
                    current = None
                    self.active = not self.queue.empty()
                    if self.queue.empty():
                        self.idle_event.set()
                        self.active_event.clear()
                        await self.active_event.wait()


class TimedAWSource(_AcceptMixin, AxiAWSource):
    pass


class TimedARSource(_AcceptMixin, AxiARSource):
    pass


# -----------------------------------------------------------------------------
# Requests
# -----------------------------------------------------------------------------
class WriteRequest:
    def __init__(self, address, beats, awid, burst, size, qos, lock, lead):
        self.address = address
        self.beats = beats
        self.awid = awid
        self.burst = burst
        self.size = size
        self.length = len(beats) - 1
        self.qos = qos
        self.lock = lock
        self.lead = lead
        self.done = Event()
        self.resp = None
        self.aw_cycle = None
        self.b_cycle = None
        self.aborted = False


class ReadRequest:
    def __init__(self, address, length, arid, burst, size, qos, lock):
        self.address = address
        self.length = length
        self.arid = arid
        self.burst = burst
        self.size = size
        self.qos = qos
        self.lock = lock
        self.done = Event()
        self.data = []
        self.resp = []
        self.ar_cycle = None
        self.end_cycle = None
        self.aborted = False

    def bytes(self):
        out = bytearray()
        for beat, addresses in enumerate(
                refmodel.beat_lanes(self.address, self.length, self.size,
                                    self.burst)):
            for byte_address in addresses:
                lane = byte_address % 16
                out.append((self.data[beat] >> (8 * lane)) & 0xFF)
        return bytes(out)


def beats_from_bytes(address, data, size=4, burst=BURST_INCR, strobes=None):
    """W beats of a burst that carries data from address, AXI lane layout."""
    nbytes = 1 << size
    count = -(-(len(data) + (address % nbytes)) // nbytes)
    if burst == BURST_FIXED:
        count = -(-len(data) // nbytes)
    beats = []
    index = 0
    for beat, addresses in enumerate(
            refmodel.beat_lanes(address, count - 1, size, burst)):
        value = 0
        strobe = 0
        for byte_address in addresses:
            if index >= len(data):
                break
            lane = byte_address % 16
            value |= data[index] << (8 * lane)
            strobe |= 1 << lane
            index += 1
        if strobes is not None:
            strobe &= strobes[beat]
        beats.append((value, strobe))
    return beats


# -----------------------------------------------------------------------------
# Host port driver
# -----------------------------------------------------------------------------
class HostPort:
    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.log = logging.getLogger(f"cocotb.tb.port{index}")
        dut = env.dut
        clock = dut.clk
        bus = AxiBus.from_prefix(dut, f"s{index}_axi")
        self.aw = TimedAWSource(bus.write.aw, clock, dut.rst_n, False)
        self.w = AxiWSource(bus.write.w, clock, dut.rst_n, False)
        self.b = AxiBSink(bus.write.b, clock, dut.rst_n, False)
        self.ar = TimedARSource(bus.read.ar, clock, dut.rst_n, False)
        self.r = AxiRSink(bus.read.r, clock, dut.rst_n, False)
        for source in (self.aw, self.ar):
            source.now = env.cycle
        self.aw.on_accept = self._aw_accepted
        self.ar.on_accept = self._ar_accepted
        for sink in (self.b, self.r):
            sink.log.setLevel(logging.WARNING)
        for source in (self.aw, self.w, self.ar):
            source.log.setLevel(logging.WARNING)
        self.aw_feed = Queue()
        self.aw_waiting = deque()
        self.ar_waiting = deque()
        self.writes = deque()
        self.reads = {}
        self.completed_writes = 0
        self.completed_reads = 0
        self.tasks = [cocotb.start_soon(self._feed_aw()),
                      cocotb.start_soon(self._take_b()),
                      cocotb.start_soon(self._take_r())]

    # -------------------------------------------------------------------------
    # Submission
    # -------------------------------------------------------------------------
    def write_nowait(self, address, beats, awid=0, burst=BURST_INCR, size=4,
                     qos=0, lock=0, lead=0):
        refmodel.check_burst_legal(address, len(beats) - 1, size, burst)
        request = WriteRequest(address, beats, awid, burst, size, qos, lock,
                               lead)
        for index, (value, strobe) in enumerate(beats):
            beat = self.w._transaction_obj()
            beat.wdata = value
            beat.wstrb = strobe
            beat.wlast = int(index == len(beats) - 1)
            self.w.send_nowait(beat)
        self.aw_feed.put_nowait(request)
        return request

    async def write(self, address, beats, **options):
        request = self.write_nowait(address, beats, **options)
        await request.done.wait()
        return request

    async def write_bytes(self, address, data, strobes=None, **options):
        size = options.pop("size", 4)
        burst = options.pop("burst", BURST_INCR)
        beats = beats_from_bytes(address, data, size, burst, strobes)
        return await self.write(address, beats, size=size, burst=burst,
                                **options)

    def read_nowait(self, address, length, arid=0, burst=BURST_INCR, size=4,
                    qos=0, lock=0):
        refmodel.check_burst_legal(address, length, size, burst)
        request = ReadRequest(address, length, arid, burst, size, qos, lock)
        beat = self.ar._transaction_obj()
        beat.arid = arid
        beat.araddr = address
        beat.arlen = length
        beat.arsize = size
        beat.arburst = burst
        beat.arqos = qos
        beat.arlock = lock
        self.ar_waiting.append(request)
        self.reads.setdefault(arid, deque())
        self.ar.send_nowait(beat)
        return request

    async def read(self, address, length, **options):
        request = self.read_nowait(address, length, **options)
        await request.done.wait()
        return request

    def outstanding(self):
        reads = sum(len(q) for q in self.reads.values()) + len(self.ar_waiting)
        writes = len(self.writes) + len(self.aw_waiting) + self.aw_feed.qsize()
        return writes, reads

    def idle(self):
        writes, reads = self.outstanding()
        return writes == 0 and reads == 0 and self.aw_feed.empty()

    # -------------------------------------------------------------------------
    # Backpressure
    # -------------------------------------------------------------------------
    def set_backpressure(self, rng, aw=0.0, w=0.0, b=0.0, ar=0.0, r=0.0):
        for channel, probability in ((self.aw, aw), (self.w, w), (self.b, b),
                                     (self.ar, ar), (self.r, r)):
            if probability:
                channel.set_pause_generator(random_pause(rng, probability))
            else:
                # Clearing the generator leaves a paused channel paused
                channel.clear_pause_generator()
                channel.pause = False

    # -------------------------------------------------------------------------
    # Channel handling
    # -------------------------------------------------------------------------
    async def _feed_aw(self):
        while True:
            request = await self.aw_feed.get()
            if request.lead:
                await ClockCycles(self.env.dut.clk, request.lead)
            beat = self.aw._transaction_obj()
            beat.awid = request.awid
            beat.awaddr = request.address
            beat.awlen = request.length
            beat.awsize = request.size
            beat.awburst = request.burst
            beat.awqos = request.qos
            beat.awlock = request.lock
            self.aw_waiting.append(request)
            await self.aw.send(beat)

    def _aw_accepted(self, beat, cycle):
        request = self.aw_waiting.popleft()
        request.aw_cycle = cycle
        self.writes.append(request)
        self.env.model.write_address(self.index, request.awid, request.address,
                                     request.length, request.size,
                                     request.burst, request.beats, cycle,
                                     request.lock)

    def _ar_accepted(self, beat, cycle):
        request = self.ar_waiting.popleft()
        request.ar_cycle = cycle
        self.reads[request.arid].append(request)
        self.env.model.read_address(self.index, request.arid, request.address,
                                    request.length, request.size,
                                    request.burst, cycle, request.lock)

    async def _take_b(self):
        while True:
            beat = await self.b.recv()
            cycle = self.env.cycle()
            bid = int(beat.bid)
            bresp = int(beat.bresp)
            self.env.model.write_response(self.index, bid, bresp, cycle)
            request = self.writes.popleft()
            request.resp = bresp
            request.b_cycle = cycle
            self.completed_writes += 1
            request.done.set()

    async def _take_r(self):
        while True:
            beat = await self.r.recv()
            cycle = self.env.cycle()
            rid = int(beat.rid)
            data = int(beat.rdata)
            rresp = int(beat.rresp)
            last = int(beat.rlast)
            self.env.model.read_beat(self.index, rid, data, rresp, last, cycle)
            request = self.reads[rid][0]
            request.data.append(data)
            request.resp.append(rresp)
            if last:
                self.reads[rid].popleft()
                request.end_cycle = cycle
                self.completed_reads += 1
                request.done.set()

    def abandon(self):
        """Drop every request after a reset of the design."""
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.clear()
        while not self.aw_feed.empty():
            self.aw_feed.get_nowait().aborted = True
        pending = list(self.aw_waiting) + list(self.writes) + list(self.ar_waiting)
        for queue in self.reads.values():
            pending += list(queue)
            queue.clear()
        for request in pending:
            request.aborted = True
            request.done.set()
        self.aw_waiting.clear()
        self.ar_waiting.clear()
        self.writes.clear()
        for task in self.tasks[:1]:
            task.cancel()
        self.tasks[0] = cocotb.start_soon(self._feed_aw())


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------
def random_burst(rng, base, span, max_beats=16, bursts=(BURST_INCR, BURST_WRAP,
                                                        BURST_FIXED)):
    """A legal burst inside [base, base + span) as (address, length, size, burst)."""
    burst = rng.choice(bursts)
    size = rng.randrange(5)
    nbytes = 1 << size
    if burst == BURST_WRAP:
        counts = [c for c in (2, 4, 8, 16)
                  if c <= max(2, max_beats) and c * nbytes <= span]
        if not counts:
            return random_burst(rng, base, span, max_beats, (BURST_INCR,))
        count = rng.choice(counts)
        address = base + rng.randrange(span // nbytes) * nbytes
        total = count * nbytes
        if (address // total) * total < base:
            address = base + (address - base) % total
        return address, count - 1, size, burst
    if burst == BURST_FIXED:
        count = rng.randint(1, min(16, max_beats))
        address = base + rng.randrange(span)
        address = min(address, base + span - nbytes)
        return address, count - 1, size, burst
    count = rng.randint(1, max_beats)
    address = base + rng.randrange(span)
    aligned = address & ~(nbytes - 1)
    room = min(base + span, (address | 0xFFF) + 1) - aligned
    count = max(1, min(count, room // nbytes))
    return address, count - 1, size, burst


def random_beats(rng, address, length, size, burst, sparse=0.3, empty=0.05):
    beats = []
    for addresses in refmodel.beat_lanes(address, length, size, burst):
        lanes = 0
        for byte_address in addresses:
            lanes |= 1 << (byte_address % 16)
        pick = rng.random()
        if pick < empty:
            strobe = 0
        elif pick < empty + sparse:
            strobe = lanes & rng.getrandbits(16)
        else:
            strobe = lanes
        beats.append((rng.getrandbits(128), strobe))
    return beats


async def run_random(env, port, rng, count, base, span, limit=8, ids=4,
                     write_share=0.5, max_beats=16, lead=0.1,
                     bursts=(BURST_INCR, BURST_WRAP, BURST_FIXED), lock=0.05):
    """Random reads and writes from one port, at most limit in flight."""
    driver = env.ports[port]
    pending = deque()
    for _ in range(count):
        while len(pending) >= limit:
            await pending.popleft().done.wait()
        address, length, size, burst = random_burst(rng, base, span, max_beats,
                                                    bursts)
        awid = rng.randrange(ids)
        locked = int(rng.random() < lock)
        qos = rng.randrange(16)
        if rng.random() < write_share:
            beats = random_beats(rng, address, length, size, burst)
            delay = rng.randint(1, 12) if rng.random() < lead else 0
            pending.append(driver.write_nowait(address, beats, awid=awid,
                                               burst=burst, size=size, qos=qos,
                                               lock=locked, lead=delay))
        else:
            pending.append(driver.read_nowait(address, length, arid=awid,
                                              burst=burst, size=size, qos=qos,
                                              lock=locked))
        if rng.random() < 0.2:
            await ClockCycles(env.dut.clk, rng.randint(1, 8))
    for request in pending:
        await request.done.wait()


def set_pauses(env, seed, pause):
    """The same pause share on every channel of every port."""
    for port in range(4):
        rng = random.Random(seed * 10 + port)
        env.ports[port].set_backpressure(rng, aw=pause, w=pause, b=pause,
                                         ar=pause, r=pause)


async def random_ports(env, seed, regions, count, limit=10, ids=4,
                       max_beats=32, **options):
    """run_random on every port at once, each over its own region."""
    tasks = []
    for port, (base, span) in enumerate(regions):
        rng = random.Random(seed * 100 + port)
        tasks.append(cocotb.start_soon(run_random(
            env, port, rng, count, base, span, limit=limit, ids=ids,
            write_share=0.5, max_beats=max_beats, **options)))
    await Combine(*tasks)


# -----------------------------------------------------------------------------
# Frequency model and blackout meter
# -----------------------------------------------------------------------------
def attach_switch_models(dut, clock, sp, phys, devices, ranks, log=None):
    """Frequency model and blackout meter wired to running PHY models."""
    from pdm_tb.blackout import BlackoutMeter
    from pdm_tb.phy import FreqModel

    freq = FreqModel(dut, clock, sp, cores=[model.core for model in phys],
                     devices=devices, log=log)
    meter = BlackoutMeter(clock.timeline, lambda: freq.current_sp,
                          ranks=ranks)
    for model in phys:
        model.time_source = clock.launch_ns
        model.core.listeners.append(meter.command)
    freq.reset_listeners.append(meter.reset)
    return freq, meter


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class TopEnv:
    def __init__(self, dut, sp=3, row_bits=16, two_ranks=True, bank_xor=False,
                 phy=True, bfm="driver", seed=1, dq=False):
        from pdm_tb import spec

        self.dut = dut
        self.spec = spec
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.rng = random.Random(seed)
        self.sp = sp
        self.row_bits = row_bits
        self.two_ranks = two_ranks
        self.bank_xor = bank_xor
        # The device model scales the power-up waits by spec.INIT_SCALE, and
        # the same scaled figures are programmed here.
        waits = spec.init_cycles(sp)
        self.init_reset = waits["INIT_RESET"]
        self.init_cke = waits["INIT_CKE"]
        self.init_cmd = waits["INIT_CMD"]
        self.clock = ClockDriver(dut.clk, spec.period_ps(sp))
        self.model = RefModel(row_bits, two_ranks, log=self.log)
        self.model.configure(row_bits, two_ranks, bank_xor)
        self.use_phy = phy
        self.bfm = bfm
        self.devices = []
        self.phys = []
        self.ports = []
        self.masters = []
        self.watchdog_task = None
        self.freq = None
        self.meter = None
        self.blackouts = []
        self.fsw_target = 0
        self.fsw_usable = 0xF
        self.fsw_recovery = spec.RECOVERY_SP
        self.cat_needs = 0
        self.cat_patterns = 4
        self.ca_delay_words = {}
        self.eye_table = {}
        self.dq = dq
        self.dq_table = {}

    # -------------------------------------------------------------------------
    # Set-point data
    # -------------------------------------------------------------------------
    def set_point_period(self, sp):
        point = self.spec.SET_POINTS[sp]
        for key in ("period_ns", "tck_ns", "clk_ns"):
            if isinstance(point, dict) and key in point:
                return point[key]
            if hasattr(point, key):
                return getattr(point, key)
        raise KeyError(f"no clock period in SET_POINTS[{sp}]")

    def set_point_writes(self, sp, margin_cycles=0):
        """Absolute register addresses and values of one set-point block."""
        values = self.spec.set_point_values(sp, margin_cycles)
        writes = []
        for address, value in self.spec.register_writes({sp: values}):
            if address < REG_SP_BASE:
                address += REG_SP_BASE + REG_SP_STRIDE * sp
            writes.append((address, value))
        return writes

    # -------------------------------------------------------------------------
    # Clock
    # -------------------------------------------------------------------------
    def cycle(self):
        """Whole clk periods since the clock started, across period changes.

        At a falling edge this is the number of rising edges so far, and at a
        rising edge the number before it, as a count of whole periods from
        time zero gives at a single period."""
        return self.clock.cycle()

    def clock_period_ns(self):
        return self.clock.period_ps / 1000

    @property
    def period_ps(self):
        return self.clock.period_ps

    def set_temperature(self, code, channel=None, rank=None):
        """MR4 refresh-rate code of the devices, read at their next MR4."""
        channels = range(len(self.devices)) if channel is None else [channel]
        for index in channels:
            self.devices[index].set_temperature(code, rank)

    # -------------------------------------------------------------------------
    # Bring-up
    # -------------------------------------------------------------------------
    async def start(self, watchdog=200_000):
        dut = self.dut

        # Give rst_n a falling edge before the first clock edge. The
        # asynchronous reset flops only react to the edge, and from a random
        # initial state a level that starts low would leave them unreset.
        dut.rst_n.value = 1
        dut.clk.value = 0
        self._idle_inputs()
        await Timer(self.period_ps // 4, unit="ps")
        dut.rst_n.value = 0
        await Timer(self.period_ps // 4, unit="ps")
        self.clock.start()
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        if self.use_phy:
            await self._start_phy()
        if self.bfm == "master":
            for index in range(4):
                master = AxiMaster(AxiBus.from_prefix(dut, f"s{index}_axi"),
                                   dut.clk, dut.rst_n, reset_active_level=False)
                for channel in (master.write_if, master.read_if):
                    channel.log.setLevel(logging.WARNING)
                self.masters.append(master)
        else:
            self.ports = [HostPort(self, index) for index in range(4)]
        self.set_watchdog(watchdog)
        await self.reset()

    def _idle_inputs(self):
        dut = self.dut
        for index in range(4):
            for name in ("awvalid", "wvalid", "arvalid"):
                getattr(dut, f"s{index}_axi_{name}").value = 0
            for name in ("bready", "rready"):
                getattr(dut, f"s{index}_axi_{name}").value = 0
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pprot.value = 0
        dut.apb_pstrb.value = 0xF
        for channel in range(2):
            getattr(dut, f"phy{channel}_wl_valid").value = 0
            getattr(dut, f"phy{channel}_wl_level").value = 0
        if not self.use_phy:
            for channel in range(2):
                getattr(dut, f"phy{channel}_rd_valid").value = 0
                getattr(dut, f"phy{channel}_mrr_valid").value = 0
                getattr(dut, f"phy{channel}_ca_sample_valid").value = 0
                if self.dq:
                    getattr(dut, f"phy{channel}_wl_valid").value = 0

        # The boot set point is clocked from reset and never changes here
        dut.phy_freq_ack.value = 0
        dut.phy_freq_ready.value = 1
        dut.phy_freq_ready_sp.value = self.sp

    async def _start_phy(self):
        from pdm_tb import lpddr4x, phy

        ranks = 2 if self.two_ranks else 1
        for channel in range(2):
            device = lpddr4x.Lpddr4xChannel(f"ch{channel}", ranks=ranks,
                                            row_bits=self.row_bits)
            device.enable_dq(self.dq)
            model = phy.PhyModel(self.dut, channel, device, sp=self.sp,
                                 drive_dq=self.dq)
            self.devices.append(device)
            self.phys.append(model)
        for (sp, channel, rank), shape in self.eye_table.items():
            self.devices[channel].set_eye(sp, rank, shape)
        for (sp, channel, rank), lanes in self.dq_table.items():
            self.devices[channel].set_dq_eyes(sp, rank, **lanes)
        for model in self.phys:
            model.start()
        self.freq, self.meter = attach_switch_models(
            self.dut, self.clock, self.sp, self.phys, self.devices, ranks,
            self.log)
        self.blackouts = self.meter.records
        self.freq.reset_listeners.append(self._after_reset)
        self.freq.start()

    def _after_reset(self):
        self.fsw_target = 0
        self.fsw_usable = 0xF
        self.fsw_recovery = self.spec.RECOVERY_SP
        self.cat_needs = 0
        self.set_ca_patterns(4)

    async def reset(self, cycles=8):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)

    def set_watchdog(self, cycles):
        if self.watchdog_task is not None:
            self.watchdog_task.cancel()
        self.watchdog_task = cocotb.start_soon(self._watchdog(cycles))

    async def _watchdog(self, cycles):
        await self.clock.wait_cycles(cycles)
        state = [port.outstanding() for port in self.ports]
        found = [error for device in self.devices for error in device.errors]
        if self.freq is not None:
            found += self.freq.errors
        raise AssertionError(f"watchdog: test still running after {cycles} cycles, "
                             f"(writes, reads) outstanding per port {state}, "
                             f"model errors {found[:4]}")

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    async def read_reg(self, offset, error=False):
        return await self.apb.read(offset, error_expected=error)

    async def write_reg(self, offset, value, strobe=-1, error=False):
        await self.apb.write(offset, value, strb=strobe, error_expected=error)

    def ctrl_value(self, start=False, ref=True, mr4=True, zq=True):
        value = ROW_CODE[self.row_bits] << CTRL_ROW_LSB
        value |= self.sp << CTRL_BOOT_LSB
        if self.two_ranks:
            value |= CTRL_TWO_RANKS
        if self.bank_xor:
            value |= CTRL_BANK_XOR
        if ref:
            value |= CTRL_REF_EN
        if mr4:
            value |= CTRL_MR4_EN
        if zq:
            value |= CTRL_ZQ_EN
        if start:
            value |= CTRL_INIT_START
        return value

    async def program(self, **features):
        for sp in range(4):
            for address, value in self.set_point_writes(sp):
                await self.write_reg(address, value)
            if sp in self.ca_delay_words:
                await self.write_reg(self.sp_register(sp, SP_CA_DELAY),
                                     self.ca_delay_words[sp])
        await self.write_reg(REG_INIT_RESET, self.init_reset)
        await self.write_reg(REG_INIT_CKE, self.init_cke)
        await self.write_reg(REG_INIT_CMD, self.init_cmd)
        await self.write_reg(REG_CTRL, self.ctrl_value(**features))

    async def initialize(self, limit=400_000, **features):
        await self.write_reg(REG_CTRL, self.ctrl_value(start=True, **features))
        start = self.cycle()
        while True:
            status = await self.read_reg(REG_STATUS)
            if status & STATUS_INIT_DONE:
                break
            if self.cycle() - start > limit:
                raise AssertionError(f"INIT_DONE not set after {limit} cycles")
            await ClockCycles(self.dut.clk, 16)
        self.log.info("initialization done after %d cycles", self.cycle() - start)

    async def bring_up(self, watchdog=200_000, **features):
        await self.start(watchdog)
        await self.program(**features)
        await self.initialize(**features)

    # -------------------------------------------------------------------------
    # Frequency switch
    # -------------------------------------------------------------------------
    def fsw_ctrl_value(self, request=False):
        value = (self.fsw_target & 3) << FSW_CTRL_TARGET_LSB
        value |= (self.fsw_usable & 0xF) << FSW_CTRL_USABLE_LSB
        value |= (self.fsw_recovery & 3) << FSW_CTRL_RECOVERY_LSB
        if request:
            value |= FSW_CTRL_REQ
        return value

    async def request_switch(self, target):
        self.fsw_target = target
        await self.write_reg(REG_FSW_CTRL, self.fsw_ctrl_value(request=True))

    async def wait_switch(self, limit=200_000, poll=16, rise=0):
        """Poll FSW_STATUS until BUSY is low and return the status word.

        With rise, a BUSY that is not yet high is awaited for that many
        cycles, and busy_rise holds the cycles until it was first seen high
        (None if it never was)."""
        start = self.cycle()
        self.busy_rise = None
        while True:
            status = await self.read_reg(REG_FSW_STATUS)
            if status & FSW_BUSY and self.busy_rise is None:
                self.busy_rise = self.cycle() - start
            if not status & FSW_BUSY and (self.busy_rise is not None
                                          or self.cycle() - start >= rise):
                return status
            if self.cycle() - start > limit:
                raise AssertionError(f"FSW_STATUS {status:#010x}: switch still "
                                     f"busy after {limit} cycles")
            await ClockCycles(self.dut.clk, poll)

    async def switch(self, target, limit=200_000, rise=0):
        await self.request_switch(target)
        return await self.wait_switch(limit, rise=rise)

    async def set_switch_timeouts(self, mrw=255, paydown=255, ref_wait=255,
                                  drain=255, ack=255, ready=255, withdraw=255):
        values = {"mrw": mrw, "paydown": paydown, "ref_wait": ref_wait,
                  "drain": drain, "ack": ack, "ready": ready,
                  "withdraw": withdraw}
        words = {REG_FSW_TIMEOUT0: 0, REG_FSW_TIMEOUT1: 0}
        for name, value in values.items():
            if not 0 <= value <= 255:
                raise ValueError(f"time-out {name} = {value} does not fit 8 bits")
            register, lsb = FSW_TIMEOUT_FIELDS[name]
            words[register] |= value << lsb
        for register, word in words.items():
            await self.write_reg(register, word)

    async def set_usable(self, mask):
        self.fsw_usable = mask & 0xF
        await self.write_reg(REG_FSW_CTRL, self.fsw_ctrl_value())

    async def set_recovery(self, sp):
        self.fsw_recovery = sp & 3
        await self.write_reg(REG_FSW_CTRL, self.fsw_ctrl_value())

    # -------------------------------------------------------------------------
    # CA training
    # -------------------------------------------------------------------------
    @staticmethod
    def sp_register(sp, offset):
        return REG_SP_BASE + REG_SP_STRIDE * sp + offset

    @staticmethod
    def cat_register(sp, offset):
        return REG_CAT_BASE + REG_CAT_STRIDE * sp + offset

    def set_eye(self, sp, channel, rank, shape):
        """CA eye of one rank of one channel at a set point, None for open.
        Eyes set before start are given to the devices when they are made."""
        self.eye_table[sp, channel, rank] = shape
        if self.devices:
            self.devices[channel].set_eye(sp, rank, shape)

    def expect_trained_vref(self, sp, channel, rank, code):
        """VREF(CA) the device must hold for a trained set point."""
        self.devices[channel].expect_vref(sp, rank, code)

    def expect_vref_dq(self, sp, channel, rank, code):
        """VREF(DQ) the device must hold for a set point with VALID DQ
        results."""
        self.devices[channel].expect_vref_dq(sp, rank, code)

    def set_ca_patterns(self, patterns):
        self.cat_patterns = patterns
        for device in self.devices:
            device.ca_patterns = max(patterns, 1)

    async def set_cat_config(self, cfg0=CAT_CFG0_RESET, cfg1=CAT_CFG1_RESET):
        await self.write_reg(REG_CAT_CFG0, cfg0)
        await self.write_reg(REG_CAT_CFG1, cfg1)
        self.set_ca_patterns((cfg1 >> 16) & 0xF)

    def cat_ctrl_value(self, target=0, start=False):
        value = (target & 3) << CAT_CTRL_TARGET_LSB
        value |= (self.cat_needs & 0xF) << CAT_CTRL_NEEDS_LSB
        if start:
            value |= CAT_CTRL_START
        return value

    async def set_needs(self, mask):
        self.cat_needs = mask & 0xF
        await self.write_reg(REG_CAT_CTRL, self.cat_ctrl_value())

    async def start_training(self, target):
        await self.write_reg(REG_CAT_CTRL, self.cat_ctrl_value(target, True))

    async def wait_training(self, limit=2_000_000, poll=64, rise=64):
        """Poll CAT_STATUS until BUSY has been high and is low again, and
        return its fields. BUSY is given rise cycles to appear, and
        "seen_busy" tells whether it did."""
        start = self.cycle()
        seen = False
        while True:
            status = await self.read_reg(REG_CAT_STATUS)
            busy = bool(status & CAT_BUSY)
            seen = seen or busy
            if not busy and (seen or self.cycle() - start > rise):
                fields = cat_status_fields(status)
                fields["seen_busy"] = seen
                return fields
            if self.cycle() - start > limit:
                raise AssertionError(f"CAT_STATUS {status:#x}: training still "
                                     f"busy after {limit} cycles")
            await ClockCycles(self.dut.clk, poll if seen else 4)

    async def read_training(self, sp):
        """Results of a set point per index 2 * channel + rank."""
        delays = await self.read_reg(self.sp_register(sp, SP_CA_DELAY))
        vrefs = await self.read_reg(self.cat_register(sp, CAT_VREF))
        widths = await self.read_reg(self.cat_register(sp, CAT_WIDTH))
        flags = await self.read_reg(self.cat_register(sp, CAT_FLAGS))
        results = []
        for index in range(4):
            results.append({
                "tap":     (delays >> (8 * index)) & 0x3F,
                "vref":    (vrefs >> (8 * index)) & 0x7F,
                "width":   (widths >> (8 * index)) & 0x3F,
                "trained": bool(flags >> index & 1),
                "failed":  bool(flags >> (CAT_FLAGS_FAILED_LSB + index) & 1),
            })
        return results

    async def restore_training(self, sp, results):
        """Write results per index as software restores them."""
        delays = vrefs = widths = flags = 0
        for index, result in enumerate(results):
            if result is None:
                continue
            delays |= result["tap"] << (8 * index)
            vrefs |= result["vref"] << (8 * index)
            widths |= result["width"] << (8 * index)
            flags |= 1 << index
        await self.write_reg(self.sp_register(sp, SP_CA_DELAY), delays)
        await self.write_reg(self.cat_register(sp, CAT_VREF), vrefs)
        await self.write_reg(self.cat_register(sp, CAT_WIDTH), widths)
        await self.write_reg(self.cat_register(sp, CAT_FLAGS), flags)

    async def read_usable(self):
        return (await self.read_reg(REG_FSW_CTRL) >> FSW_CTRL_USABLE_LSB) & 0xF

    # -------------------------------------------------------------------------
    # DQ training and drift tracking
    # -------------------------------------------------------------------------
    @staticmethod
    def drift_register(sp, offset):
        return REG_DRIFT_BASE + REG_DRIFT_STRIDE * sp + offset

    @staticmethod
    def dq_register(sp, channel, rank, offset):
        return REG_DQ_BASE + REG_DQ_STRIDE * (4 * sp + 2 * channel + rank) + offset

    def set_dq_eyes(self, sp, channel, rank, read=None, write=None, level=None):
        """Lane pairs of one rank: read and write eyes and leveling edges.
        Pairs set before start are given to the devices when they are made."""
        lanes = {"read": read, "write": write, "level": level}
        self.dq_table[sp, channel, rank] = lanes
        if self.devices:
            self.devices[channel].set_dq_eyes(sp, rank, **lanes)

    def set_drift(self, channel, rank, rate):
        """Ramp of a rank's DQS-to-DQ delay from now, in taps per million
        cycles."""
        self.devices[channel].set_drift(rank, rate, self.phys[channel].cycle)

    def write_eyes(self, channel, rank):
        return self.devices[channel].write_eyes(rank, self.phys[channel].cycle)

    async def set_dqt(self, enable=True, drift=False, retrain=False):
        value = (DQT_EN if enable else 0) | (DQT_DRIFT_EN if drift else 0)
        value |= DQT_RETRAIN if retrain else 0
        await self.write_reg(REG_DQT_CTRL, value)

    async def read_dq_results(self, sp):
        """Result registers of a set point per index 2 * channel + rank."""
        results = []
        for channel in range(2):
            for rank in range(2):
                wl = await self.read_reg(self.dq_register(sp, channel, rank, DQ_WL))
                wr = await self.read_reg(self.dq_register(sp, channel, rank, DQ_WR))
                rd = await self.read_reg(self.dq_register(sp, channel, rank, DQ_RD))
                vref = await self.read_reg(self.dq_register(sp, channel, rank, DQ_VREF))
                results.append({
                    "wl":       [wl & 0x3F, (wl >> 8) & 0x3F],
                    "wr":       [wr & 0x3F, (wr >> 8) & 0x3F],
                    "rd":       [rd & 0x3F, (rd >> 8) & 0x3F],
                    "rd_vref":  [(rd >> 16) & 0x7F, (rd >> 24) & 0x7F],
                    "vref_dq":  vref & 0x7F,
                    "baseline": vref >> 16,
                })
        return results

    async def write_dq_results(self, sp, channel, rank, wl, wr, rd, rd_vref, vref_dq,
                               baseline):
        """Result registers of one index, lanes given as pairs, as software
        restores a trained set point."""
        words = {
            DQ_WL:   wl[0] | wl[1] << 8,
            DQ_WR:   wr[0] | wr[1] << 8,
            DQ_RD:   rd[0] | rd[1] << 8 | rd_vref[0] << 16 | rd_vref[1] << 24,
            DQ_VREF: vref_dq | baseline << 16,
        }
        for offset, word in words.items():
            await self.write_reg(self.dq_register(sp, channel, rank, offset), word)

    async def read_dqt_status(self):
        status = await self.read_reg(REG_DQT_STATUS)
        return {"valid": status & 0xF, "stale": (status >> 4) & 0xF}

    async def read_drift_status(self, channel, rank):
        word = await self.read_reg(REG_DRIFT_STATUS + 4 * (2 * channel + rank))
        corr = (word >> 16) & 0xFF
        return {"count": word & 0xFFFF, "corr": corr - 256 if corr & 0x80 else corr}

    async def read_dqt_fail_log(self):
        word = await self.read_reg(REG_DQT_FAIL_LOG)
        return {"valid": bool(word & 1), "sp": (word >> 1) & 3,
                "channel": (word >> 3) & 1, "rank": (word >> 4) & 1,
                "step": (word >> 5) & 3, "lane": (word >> 7) & 1,
                "retry": (word >> 8) & 1}

    # -------------------------------------------------------------------------
    # Traffic helpers
    # -------------------------------------------------------------------------
    async def drain(self, limit=100_000):
        start = self.cycle()
        while not all(port.idle() for port in self.ports):
            if self.cycle() - start > limit:
                stuck = [port.outstanding() for port in self.ports]
                raise AssertionError(f"traffic did not drain in {limit} cycles, "
                                     f"outstanding {stuck}")
            await ClockCycles(self.dut.clk, 8)

    async def preload(self, base, span, port=0):
        """Fill a region with random data so that reads of it are checked."""
        driver = self.ports[port]
        address = base
        while address < base + span:
            size = min(0x1000 - (address & 0xFFF), base + span - address)
            beats = [(self.rng.getrandbits(128), FULL_STROBE)
                     for _ in range(size // 16)]
            driver.write_nowait(address, beats, awid=port)
            address += size
        await self.drain()

    async def quiesce(self, limit=100_000):
        """Drain the ports, then wait until both channels report idle."""
        await self.drain(limit)
        start = self.cycle()
        idle = STATUS_CH0_IDLE | STATUS_CH1_IDLE
        while (await self.read_reg(REG_STATUS)) & idle != idle:
            if self.cycle() - start > limit:
                raise AssertionError(f"channels not idle after {limit} cycles")
            await ClockCycles(self.dut.clk, 8)

    def abandon_traffic(self):
        for port in self.ports:
            port.abandon()
        self.model.reset()

    # -------------------------------------------------------------------------
    # Inline ECC
    # -------------------------------------------------------------------------
    async def set_ecc(self, on, limit=50_000):
        """Request an ECC mode and wait until it is in force."""
        await self.write_reg(REG_ECC_CTRL, int(bool(on)))

        # The model takes the new mode at once, which is exact only while no
        # traffic is queued, because a request accepted before ECC_BUSY
        # rises still runs in the old mode.
        self.model.set_ecc(on, self.cycle())
        start = self.cycle()
        while True:
            status = await self.read_reg(REG_STATUS)
            if bool(status & STATUS_ECC_ON) == bool(on) and \
                    not status & STATUS_ECC_BUSY:
                return self.cycle() - start
            if self.cycle() - start > limit:
                raise AssertionError(f"STATUS {status:#x}: ECC {int(on)} not "
                                     f"in force after {limit} cycles")
            await ClockCycles(self.dut.clk, 4)

    async def evict_ecc_lines(self):
        """Write back and invalidate both ECC line caches."""
        await self.quiesce()
        await self.set_ecc(False)
        await self.set_ecc(True)

    async def read_ecc(self, channel):
        count = await self.read_reg(REG_ECC_COUNT[channel])
        return {
            "ce_count": count & 0xFFFF,
            "ue_count": count >> 16,
            "ce": (await self.read_reg(REG_ECC_CE_ADDR[channel]),
                   await self.read_reg(REG_ECC_CE_INFO[channel])),
            "ue": (await self.read_reg(REG_ECC_UE_ADDR[channel]),
                   await self.read_reg(REG_ECC_UE_INFO[channel])),
        }

    async def check_ecc(self, channels=(0, 1)):
        """Compare the ECC counters, logs and IRQ bits with the model."""
        problems = []
        status = await self.read_reg(REG_IRQ_STATUS)
        for channel in channels:
            got = await self.read_ecc(channel)
            want = self.model.ecc_expected(channel)
            for kind in (refmodel.CE, refmodel.UE):
                low, high = want["count"][kind]
                value = got[f"{kind}_count"]
                if not low <= value <= high:
                    span = f"{low}" if low == high else f"{low} to {high}"
                    problems.append(f"channel {channel} {kind.upper()} count "
                                    f"{value}, expected {span}")
                if got[kind] not in want["log"][kind]:
                    shown = ", ".join(f"({a:#x}, {i:#x})"
                                      for a, i in sorted(want["log"][kind]))
                    problems.append(f"channel {channel} {kind.upper()} "
                                    f"ADDR/INFO ({got[kind][0]:#x}, "
                                    f"{got[kind][1]:#x}), expected {shown}")
                bit = IRQ_ECC_CE if kind == refmodel.CE else IRQ_ECC_UE
                if want["irq"][kind] and not status & bit:
                    problems.append(f"IRQ_STATUS {status:#x} without "
                                    f"ECC_{kind.upper()}")
        assert not problems, "; ".join(problems)

    def line_key(self, address):
        """Channel and device key of the data line of a host address."""
        channel, rank, bank, row, column = refmodel.decode(
            address, self.row_bits, self.two_ranks, self.bank_xor)
        return channel, (rank, bank, row, column)

    def ecc_key(self, address):
        """Channel, device key of the ECC line and sector of a host address."""
        return refmodel.ecc_line(address, self.row_bits, self.two_ranks,
                                 self.bank_xor)

    def ecc_address(self, address):
        """Host address of the ECC line of a host address."""
        return refmodel.ecc_host_address(address, self.row_bits,
                                         self.two_ranks, self.bank_xor)

    def inject_data(self, address, word, bits):
        """Flip data bits (0 to 63) of one stored word of a line."""
        channel, key = self.line_key(address)
        self.devices[channel].flip_bits(key, [64 * word + bit for bit in bits])
        self.model.inject(address, word, data_bits=bits)

    def inject_check(self, address, word, bits):
        """Flip bits of a word's check byte in the carve-out.

        The effect is defined only while the ECC line is not cached, so the
        caller first forces it out (for example with evict_ecc_lines)."""
        channel, key, sector = self.ecc_key(address)
        self.devices[channel].flip_bits(
            key, [64 * sector + 8 * word + bit for bit in bits])
        self.model.inject(address, word, check_bits=bits)

    def stored_line(self, address):
        channel, key = self.line_key(address)
        return self.devices[channel].read_raw(key)

    def stored_sector(self, address):
        channel, key, sector = self.ecc_key(address)
        line = self.devices[channel].read_raw(key)
        return line[8 * sector:8 * sector + 8]

    async def zero_lines(self, addresses, port=0):
        """Full writes of zero to every listed line."""
        driver = self.ports[port]
        for address in sorted(set(a & ~0x3F for a in addresses)):
            driver.write_nowait(address, [(0, FULL_STROBE)] * 4, awid=port)
        await self.drain()

    async def zero_with_check_bytes(self, base, span, port=0):
        """Zero a region and its carve-out sectors while ECC is off."""
        lines = list(range(base & ~0x3F, base + span, 0x40))
        await self.zero_lines(lines, port)
        await self.zero_lines([self.ecc_address(a) for a in lines], port)

    # -------------------------------------------------------------------------
    # Throughput counters
    # -------------------------------------------------------------------------
    async def count_beats(self, cycles):
        """Data-bus beats per channel over exactly cycles rising edges."""
        dut = self.dut
        signals = [(dut.phy0_wr_valid, dut.phy0_rd_valid),
                   (dut.phy1_wr_valid, dut.phy1_rd_valid)]
        phy_start = [p.rd_beats + p.wr_beats for p in self.phys]
        beats = [0, 0]
        edge = RisingEdge(dut.clk)
        for _ in range(cycles):
            await edge
            for channel, (write, read) in enumerate(signals):
                beats[channel] += int(write.value) + int(read.value)
        phy_beats = [(p.rd_beats + p.wr_beats) - start
                     for p, start in zip(self.phys, phy_start)]
        return beats, phy_beats

    # -------------------------------------------------------------------------
    # Command monitor
    # -------------------------------------------------------------------------
    def watch_commands(self):
        """Record every PHY command as (cycle, channel, name code, rank, bank, col)."""
        self.commands = []
        self.command_task = cocotb.start_soon(self._watch_commands())

    async def _watch_commands(self):
        dut = self.dut
        ports = [(getattr(dut, f"phy{c}_cmd_valid"), getattr(dut, f"phy{c}_cmd"),
                  getattr(dut, f"phy{c}_cmd_rank"), getattr(dut, f"phy{c}_cmd_bank"),
                  getattr(dut, f"phy{c}_cmd_col")) for c in range(2)]
        edge = FallingEdge(dut.clk)
        while True:
            await edge
            for channel, (valid, name, rank, bank, col) in enumerate(ports):
                if int(valid.value):
                    self.commands.append((self.cycle(), channel, int(name.value),
                                          int(rank.value), int(bank.value),
                                          int(col.value)))

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    async def finish(self, drain=True):
        if drain and self.ports:
            await self.drain()
        await ClockCycles(self.dut.clk, 16)
        problems = []
        if self.model.errors:
            problems.append(f"reference model: {self.model.errors[:3]}")
        if self.freq is not None and self.freq.errors:
            problems.append(f"frequency handshake: {self.freq.errors[:5]}")
        now = self.clock.now_ps() / 1000
        for device in self.devices:
            device.finish(now)
        # The PHY model lists the device model's errors with its own
        for channel, (model, device) in enumerate(zip(self.phys, self.devices)):
            own = [e for e in model.errors if e not in device.errors]
            if own:
                problems.append(f"PHY model {channel}: {own[:5]}")
            if device.errors:
                problems.append(f"device model {channel}: {list(device.errors)[:5]}")
        self.log.info("reference model: %s", self.model.stats)
        if self.model.stats["bytes_only_checks"]:
            self.log.warning("%d line checks fell back to per-byte checking",
                             self.model.stats["bytes_only_checks"])
        if self.watchdog_task is not None:
            self.watchdog_task.cancel()
        assert not problems, "; ".join(problems)


__all__ = ["TopEnv", "HostPort", "beats_from_bytes", "random_burst",
           "random_beats", "run_random", "BURST_FIXED", "BURST_INCR",
           "BURST_WRAP", "FULL_STROBE"]
