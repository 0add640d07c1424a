# =============================================================================
# test_throughput.py : data-bus efficiency at 3200 MT/s
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from pdm_tb import dqeye, figures, spec
from pdm_tb import env as tb
from pdm_tb.env import TopEnv

TARGET = 0.80
WINDOW = 20_000
WARMUP = 2_000
WRITES_IN_FLIGHT = 16
READS_IN_FLIGHT = 8
MIXED_READS_IN_FLIGHT = 16
MIXED_WARMUP = 3_000
SAMPLE_EVERY = 64

# Minimums of an 8 Gb x16 LPDDR4X-3200 device in 2.5 ns cycles, which SP0
# must program for the mixed-stream figure to be the requirement's
SP0_MINIMUMS = {"tRCD": 8, "tRPpb": 8, "tRAS": 17, "tCCD": 4, "tRTRS": 5,
                "tRTW": 9, "tWTR": 12, "WL": 4}

# The restored baseline lies one tap away from the device's count, so the
# first measurement of every rank moves its write delay by a tap and opens an
# update window. Tracking is enabled as the window opens, and the first
# measurement of every rank must fall inside it.
BASELINE_OFFSET = 16
TRAINED_DELAY = 32

# In-order master traffic
IN_ORDER_WRITES = 16
IN_ORDER_READS = 16
IN_ORDER_UNACCEPTED = 2
IN_ORDER_IDS = 64
IN_ORDER_ROWS = 8
IN_ORDER_ROW_BITS = 14
IN_ORDER_RD_LATENCY = 10
WRITE_SHARE = 2 / 3

# SP0 of the in-order cases, programmed over the set point's own values.
# The set-up holds tRTP, tWRPRE and tRFCpb below the device's minimums, which
# the device model rejects, so every rule is raised to at least its minimum.
IN_ORDER_SP0 = {
    "tRCD":   8,
    "tRPpb":  8,
    "tRPab":  9,
    "tRAS":   17,
    "tRC":    25,
    "tRRD":   4,
    "tFAW":   16,
    "tRTP":   3,
    "tWRPRE": 15,
    "tCCD":   4,
    "tRTRS":  5,
    "tRTW":   9,
    "tWTR":   12,
    "tWTRR":  9,
    "WL":     4,
    "TREFI":  192,
    "tRFCpb": 36,
}


class Stream:
    """Sequential 64-byte lines through one bank, row by row."""

    def __init__(self, bank, rank=0, row=0):
        self.bank = bank
        self.rank = rank
        self.row = row
        self.line = 0

    def next(self):
        column, channel = divmod(self.line, 2)
        return self.advance(column, channel)

    def advance(self, column, channel):
        address = (channel << 6) | (column << 7) | (self.bank << 12)
        address |= (self.rank << 15) | (self.row << 16)
        self.line += 1
        if self.line == 64:
            self.line = 0
            self.row = (self.row + 1) & 0xFFFF
        return address


class PairStream:
    """Sequential 64-byte lines through the rows of two banks, a whole row of
    one bank and then the same row of the other."""

    def __init__(self, banks, rank=0, row=0):
        self.streams = [Stream(bank, rank, row) for bank in banks]
        self.turn = 0
        self.line = 0

    def next(self):
        address = self.streams[self.turn].next()
        self.line += 1
        if self.line == 64:
            self.line = 0
            self.turn ^= 1
        return address


class LinearStream:
    """Consecutive 64-byte lines from a base address, as the host sees them."""

    def __init__(self, base):
        self.address = base

    def next(self):
        address = self.address
        self.address = (self.address + 64) & 0xFFFF_FFFF
        return address

    def head(self):
        """Rank, bank after BANK_XOR, and row of the next line."""
        row = self.address >> 16
        bank = ((self.address >> 12) & 7) ^ (row & 7)
        return (self.address >> 15) & 1, bank, row


class BlockStream:
    """Consecutive lines of a port's 4 KB blocks, wrapping after the last.
    Each block is one row of one bank of rank 0 on both channels, the two
    banks of the port taking turns row by row."""

    def __init__(self, port, rows=IN_ORDER_ROWS):
        self.blocks = [(row << 16) | ((2 * port + half) << 12)
                       for row in range(rows) for half in range(2)]
        self.line = 0

    def next(self):
        block, line = divmod(self.line, 64)
        self.line = (self.line + 1) % (64 * len(self.blocks))
        return self.blocks[block] | (line << 6)


class ScatteredStream(Stream):
    """Lines of one row at random columns and channels, 64 per row, so the
    stream keeps its row open but touches its row's four ECC lines per
    channel in turn."""

    def __init__(self, rng, bank, rank=0, row=0):
        super().__init__(bank, rank, row)
        self.rng = rng

    def next(self):
        return self.advance(self.rng.randrange(32), self.rng.randrange(2))


# -----------------------------------------------------------------------------
# Traffic
# -----------------------------------------------------------------------------
def own_banks(port):
    return (Stream(bank=port, row=0x100 * port),
            Stream(bank=port + 4, row=0x100 * port))


# Eight streams of four live ECC lines per channel each, twice what a
# channel's ECC line cache holds
def scattered_banks(port):
    rng = random.Random(0x5C47 + port)
    return (ScatteredStream(rng, bank=port, row=0x100 * port),
            ScatteredStream(rng, bank=port + 4, row=0x100 * port))


# The row bases differ in their low three bits, so BANK_XOR starts the eight
# streams in eight different banks. Writes advance twice as fast as reads and
# the ports drift apart, so streams run into each other's banks on both ranks.
def shared_banks(port):
    row = 0x400 * port + 2 * port
    return (LinearStream(row << 16),
            LinearStream((row + 0x201) << 16))


async def feed(env, port, stop, rng, writes, reads):
    driver = env.ports[port]
    pattern = [1, 1, 0]
    step = 0
    while not stop["done"]:
        open_writes, open_reads = driver.outstanding()
        kind = pattern[step % 3]
        if kind and open_writes < WRITES_IN_FLIGHT:
            address = writes.next()
            beats = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
            driver.write_nowait(address, beats, awid=port)
            step += 1
        elif not kind and open_reads < READS_IN_FLIGHT:
            driver.read_nowait(reads.next(), 3, arid=port)
            step += 1
        else:
            await RisingEdge(env.dut.clk)


async def feed_mixed(env, port, stop, rng, stream):
    """One stream, each line a write with probability 2/3, reads and writes
    in flight limited apart."""
    driver = env.ports[port]
    write = rng.random() < 2 / 3
    while not stop["done"]:
        open_writes, open_reads = driver.outstanding()
        if write and open_writes < WRITES_IN_FLIGHT:
            beats = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
            driver.write_nowait(stream.next(), beats, awid=port)
        elif not write and open_reads < MIXED_READS_IN_FLIGHT:
            driver.read_nowait(stream.next(), 3, arid=port)
        else:
            await RisingEdge(env.dut.clk)
            continue
        write = rng.random() < 2 / 3


def mixed_stream(port):
    return (PairStream((port, port + 4), row=0x100 * port),)


class InOrderMaster:
    """A master that issues its bursts in order from a queue of two entries
    that the port has not yet accepted, AW and AR together. A request is
    presented only behind requests of its own kind, so a write held at
    awready holds back the read behind it."""

    def __init__(self, env, port, stream, rng):
        self.driver = env.ports[port]
        self.clock = env.dut.clk
        self.stream = stream
        self.rng = rng
        self.waiting = []
        self.write = rng.random() < WRITE_SHARE
        self.holds = {"queue": 0, "order": 0, "writes": 0, "reads": 0}

    @staticmethod
    def accepted(request):
        if isinstance(request, tb.WriteRequest):
            return request.aw_cycle is not None
        return request.ar_cycle is not None

    def hold(self):
        """Why the next request waits, or None when it can be issued."""
        self.waiting = [request for request in self.waiting
                        if not self.accepted(request)]
        if len(self.waiting) >= IN_ORDER_UNACCEPTED:
            return "queue"
        if any(isinstance(request, tb.WriteRequest) != self.write
               for request in self.waiting):
            return "order"
        writes, reads = self.driver.outstanding()
        if self.write and writes >= IN_ORDER_WRITES:
            return "writes"
        if not self.write and reads >= IN_ORDER_READS:
            return "reads"
        return None

    def issue(self):
        address = self.stream.next()
        identifier = self.rng.randrange(IN_ORDER_IDS)
        if self.write:
            beats = [(self.rng.getrandbits(128), tb.FULL_STROBE) for _ in range(4)]
            request = self.driver.write_nowait(address, beats, awid=identifier)
        else:
            request = self.driver.read_nowait(address, 3, arid=identifier)
        self.waiting.append(request)
        self.write = self.rng.random() < WRITE_SHARE

    # Acceptance is looked at on the falling edge, after the rising edge that
    # accepted, so a request of the other kind is presented at the next edge.
    async def run(self, stop):
        edge = FallingEdge(self.clock)
        while not stop["done"]:
            reason = self.hold()
            if reason is None:
                self.issue()
            else:
                self.holds[reason] += 1
                await edge


async def feed_in_order(env, port, stop, rng, stream):
    master = InOrderMaster(env, port, stream, random.Random(rng.getrandbits(32)))
    await master.run(stop)
    env.log.info("port %d cycles held by %s", port, master.holds)


def in_order_blocks(rows):
    return lambda port: (BlockStream(port, rows),)


def in_order_sp0_values():
    """SP0 register values of the in-order cases, and the rules raised to
    the device's minimums."""
    values = spec.set_point_values(0)
    raised = {}
    for name, cycles in IN_ORDER_SP0.items():
        if name.startswith("t") and cycles < values[name]:
            raised[name] = (cycles, values[name])
        else:
            values[name] = cycles
    return values, raised


async def program_in_order_sp0(env):
    """SP0 timing of the in-order cases and the PHY read latency."""
    for model in env.phys:
        model.rd_latency = IN_ORDER_RD_LATENCY
    values, raised = in_order_sp0_values()
    for name, (typed, minimum) in raised.items():
        env.log.info("SP0 %s raised from %d to the device minimum %d", name, typed,
                     minimum)
    for address, value in spec.register_writes({0: values}):
        await env.write_reg(address, value)


async def count_collisions(dut, streams, stop):
    """Samples in which two stream heads sit in one bank on different rows."""
    found = {"samples": 0, "collisions": 0}
    while not stop["done"]:
        await ClockCycles(dut.clk, SAMPLE_EVERY)
        heads = [stream.head() for stream in streams]
        found["samples"] += 1
        for index, (rank, bank, row) in enumerate(heads):
            if any(other[:2] == (rank, bank) and other[2] != row
                   for other in heads[index + 1:]):
                found["collisions"] += 1
                break
    return found


# -----------------------------------------------------------------------------
# Drift tracking beside the traffic
# -----------------------------------------------------------------------------
class Tracking:
    """Tracking at the default interval from results written by software,
    with the measurements and write delays of a window."""

    def __init__(self, env, sp=0):
        self.env = env
        self.sp = sp
        self.run = dqeye.RUN_DEFAULT
        self.tpc = dqeye.tpc_for_run(self.run)
        self.baseline = dqeye.osc_count(dqeye.DELAY_NOMINAL, self.run) - BASELINE_OFFSET
        self.logs = [[], []]
        self.marks = None

    async def restore(self):
        env = self.env
        for channel, device in enumerate(env.devices):
            device.osc_log = self.logs[channel]
        delays = (TRAINED_DELAY, TRAINED_DELAY)
        for channel in range(2):
            for rank in range(2):
                await env.write_dq_results(self.sp, channel, rank, delays, delays, delays,
                                           (64, 64), 64, self.baseline)
        await env.write_reg(env.drift_register(self.sp, tb.DRIFT_RUN),
                            self.run | (self.tpc & 0xFF) << 16)
        await env.write_reg(tb.REG_DQT_STATUS, 1 << self.sp)

    async def open_window(self):
        self.marks = [len(log) for log in self.logs]
        await self.env.set_dqt(enable=True, drift=True)

    def close_window(self, label):
        """Measurements per rank in the window, and each rank's write delay
        against the model's correction of its last count."""
        measured = []
        problems = []
        for channel in range(2):
            core = self.env.phys[channel].core
            for rank in range(2):
                # A stop accepted late ends the run, which is then never read
                counts = [entry[3] for entry in self.logs[channel][self.marks[channel]:]
                          if entry[1] == rank and entry[2] == self.run]
                measured.append(len(counts))
                if not counts:
                    continue
                corr = dqeye.correction(counts[-1], self.baseline, self.tpc)
                want = [dqeye.tracked_delay(TRAINED_DELAY, corr)] * 2
                have = core.lane_wr[2 * rank:2 * rank + 2]
                if have != want:
                    problems.append(f"channel {channel} rank {rank} write delays {have}, "
                                    f"{want} from count {counts[-1]}")
        assert min(measured) >= 1 and not problems, (
            f"{label}: measurements per rank in the window {measured}, every rank "
            f"must be measured; {problems}")
        return f" measurements={sum(measured)}"


async def bring_up(env, watchdog, tracking, setup=None):
    """Initialization, with the DQ results written before it when tracking
    runs and setup awaited after programming. Returns the tracking record or
    None."""
    if not tracking and setup is None:
        await env.bring_up(watchdog=watchdog)
        return None
    track = Tracking(env) if tracking else None
    await env.start(watchdog)
    await env.program()
    if track is not None:
        await track.restore()
    if setup is not None:
        await setup(env)
    await env.initialize()
    return track


async def open_window(track):
    if track is not None:
        await track.open_window()


def close_window(track, label):
    return "" if track is None else track.close_window(label)


# -----------------------------------------------------------------------------
# Measurement
# -----------------------------------------------------------------------------
async def measure(dut, streams=own_banks, window=WINDOW, label="ecc=off sp=0",
                  bank_xor=False, tracking=False, feeder=feed, warmup=WARMUP,
                  row_bits=16, setup=None):
    env = TopEnv(dut, sp=0, row_bits=row_bits, bank_xor=bank_xor, dq=tracking)
    if tracking:
        label += " tracking=on"
    track = await bring_up(env, warmup + window + 80_000, tracking, setup)
    stop = {"done": False}
    pairs = [streams(port) for port in range(4)]
    feeders = [cocotb.start_soon(feeder(env, port, stop, env.rng, *pairs[port]))
               for port in range(4)]
    await ClockCycles(dut.clk, warmup)

    sampled = None
    if all(hasattr(stream, "head") for pair in pairs for stream in pair):
        sampled = cocotb.start_soon(
            count_collisions(dut, [stream for pair in pairs for stream in pair], stop))
    await open_window(track)
    beats, phy_beats = await env.count_beats(window)
    cycles = window
    tracked = close_window(track, label)
    stop["done"] = True
    for task in feeders:
        await task
    collisions = await sampled if sampled is not None else None

    efficiency = sum(beats) / (2.0 * cycles)
    dut._log.info("beats per channel %s (PHY counters %s) over %d cycles",
                  beats, phy_beats, cycles)
    if collisions is not None:
        dut._log.info("stream heads shared a bank on different rows in %d of %d samples",
                      collisions["collisions"], collisions["samples"])
    figures.report(f"THROUGHPUT {label} cycles={cycles} efficiency={100 * efficiency:.1f}%"
                   f"{tracked}")
    await env.finish()
    for monitor, counter in zip(beats, phy_beats):
        assert abs(monitor - counter) <= 8, (
            f"beat monitor {monitor} and PHY counter {counter} disagree")
    return efficiency, collisions


def check_target(efficiency):
    assert efficiency >= TARGET, (
        f"efficiency {100 * efficiency:.1f}% below the {100 * TARGET:.0f}% target")


async def own_banks_case(dut, tracking):
    efficiency, _ = await measure(dut, tracking=tracking)
    check_target(efficiency)


@cocotb.test()
async def throughput_sp0(dut):
    await own_banks_case(dut, tracking=False)


@cocotb.test()
async def throughput_sp0_tracking(dut):
    await own_banks_case(dut, tracking=True)


@cocotb.test()
async def throughput_sp0_bank_collisions(dut):
    efficiency, collisions = await measure(
        dut, streams=shared_banks, label="ecc=off sp=0 bank_xor=on shared banks",
        bank_xor=True)
    assert collisions["collisions"] > 0, "the streams never met in a bank"
    check_target(efficiency)


@cocotb.test()
async def throughput_sp0_mixed_stream(dut):
    timing = spec.timing_registers(0)
    held = {name: timing[name] for name in SP0_MINIMUMS}
    assert held == SP0_MINIMUMS, (
        f"SP0 programs {held}, the requirement's set point is {SP0_MINIMUMS}")
    efficiency, _ = await measure(
        dut, streams=mixed_stream, label="ecc=off sp=0 mixed stream",
        feeder=feed_mixed, warmup=MIXED_WARMUP)
    check_target(efficiency)


async def in_order_case(dut, rows=IN_ORDER_ROWS, label="ecc=off sp=0 in order"):
    efficiency, _ = await measure(
        dut, streams=in_order_blocks(rows), label=label, feeder=feed_in_order,
        warmup=MIXED_WARMUP, row_bits=IN_ORDER_ROW_BITS, setup=program_in_order_sp0)
    check_target(efficiency)


@cocotb.test()
async def throughput_sp0_in_order(dut):
    await in_order_case(dut)


@cocotb.test()
async def throughput_sp0_in_order_rows1(dut):
    await in_order_case(dut, rows=1, label="ecc=off sp=0 in order rows=1")
