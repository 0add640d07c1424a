# =============================================================================
# test_scrub.py : background scrubber at the top level
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, Combine

from pdm_tb import env as tb
from pdm_tb import figures, refmodel, secded
from pdm_tb.env import TopEnv, run_random
from pdm_tb.refmodel import RESP_OKAY, RESP_SLVERR

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
REG_ECC_POISON      = 0x078
REG_SCRUB_CTRL      = 0x0A0
REG_SCRUB_INTERVAL  = 0x0A4
REG_SCRUB_START     = 0x0A8
REG_SCRUB_END       = 0x0AC
REG_SCRUB_POS       = (0x0B0, 0x0B4)
REG_SCRUB_PASSES    = 0x0B8
REG_SCRUB_COUNT     = (0x0BC, 0x0C0)
REG_ECC_FIRST_ADDR  = (0x0C4, 0x0CC)
REG_ECC_FIRST_INFO  = (0x0C8, 0x0D0)

SCRUB_EN            = 1 << 0
SCRUB_END_RESET     = 0x01FF_FFFF
STATUS_SCRUB_ON     = 1 << 9
INFO_SCRUB          = refmodel.INFO_SCRUB
FIRST_UE            = 1 << 14
FIRST_VALID         = 1 << 15

FULL = tb.FULL_STROBE
LAST_COLUMN = 31


# -----------------------------------------------------------------------------
# Line positions, laid out as SCRUB_POS and ECC_CE_ADDR
# -----------------------------------------------------------------------------
def position(rank, bank, row, column):
    return column | (row << 5) | (bank << 21) | (rank << 24)


def fields(pos):
    return (pos >> 24) & 1, (pos >> 21) & 7, (pos >> 5) & 0xFFFF, pos & 0x1F


def shown(pos):
    rank, bank, row, column = fields(pos)
    return f"(rank {rank} bank {bank} row {row:#x} col {column})"


def host_address(env, channel, pos):
    rank, bank, row, column = fields(pos)
    return refmodel.encode(channel, rank, bank, row, column, env.row_bits,
                           env.two_ranks, env.bank_xor)


def in_carveout(env, row):
    return row >> (env.row_bits - 3) == 0x7


class Walk:
    """Order in which one channel's scrubber visits its lines."""

    def __init__(self, start, end, row_bits, two_ranks=True):
        self.start = start
        self.end = end
        self.row_bits = row_bits
        self.two_ranks = two_ranks
        self.first = self._settle(start)

    def _unusable(self, row):
        return row >= 1 << self.row_bits or row >> (self.row_bits - 3) == 0x7

    def _next_bank(self, rank, bank):
        if bank < 7:
            return position(rank, bank + 1, 0, 0)
        if self.two_ranks and rank == 0:
            return position(1, 0, 0, 0)
        return None

    def _settle(self, pos):
        rank, bank, row, _ = fields(pos)
        if not self._unusable(row):
            return pos
        following = self._next_bank(rank, bank)
        if following is None:
            raise ValueError(f"START {shown(pos)} lies past the last usable bank")
        return following

    def step(self, pos):
        """Line after pos, and whether a pass ends there."""
        if pos == self.end:
            return self.first, True
        rank, bank, row, column = fields(pos)
        if column < LAST_COLUMN:
            return position(rank, bank, row, column + 1), False
        if not self._unusable(row + 1):
            return position(rank, bank, row + 1, 0), False
        following = self._next_bank(rank, bank)
        if following is None:
            return self.first, True
        return following, False

    def run(self, count, pos=None):
        """count lines from pos (the first line by default), the line after
        them and the passes they complete."""
        pos = self.first if pos is None else pos
        lines = []
        passes = 0
        for _ in range(count):
            lines.append(pos)
            pos, ended = self.step(pos)
            passes += ended
        return lines, pos, passes

    def span(self):
        """Every line of one pass."""
        lines = [self.first]
        pos, ended = self.step(self.first)
        while not ended:
            lines.append(pos)
            pos, ended = self.step(pos)
        return lines


# -----------------------------------------------------------------------------
# Column commands seen by the device models
# -----------------------------------------------------------------------------
class ColumnLog:
    def __init__(self, env):
        self.env = env
        for device in env.devices:
            device.column_log = []

    def mark(self):
        return [len(device.column_log) for device in self.env.devices]

    def commands(self, channel, since=None, until=None, name="RD"):
        """(time, position) of data-line commands, carve-out lines left out."""
        entries = self.env.devices[channel].column_log
        low = since[channel] if since else 0
        high = until[channel] if until else len(entries)
        out = []
        for time, kind, (rank, bank, row, column) in entries[low:high]:
            if kind == name and not in_carveout(self.env, row):
                out.append((time, position(rank, bank, row, column)))
        return out

    def reads(self, channel, since=None, until=None, lines=None):
        return [pos for _, pos in self.commands(channel, since, until)
                if lines is None or pos in lines]

    def carveout_reads(self, channel, since=None):
        entries = self.env.devices[channel].column_log
        low = since[channel] if since else 0
        return [key for _, kind, key in entries[low:]
                if kind == "RD" and in_carveout(self.env, key[2])]


# -----------------------------------------------------------------------------
# Scrubber control
# -----------------------------------------------------------------------------
async def scrub_env(dut, seed, sp=3, watchdog=600_000, **options):
    env = TopEnv(dut, sp=sp, seed=seed, **options)
    await env.bring_up(watchdog=watchdog)
    await env.set_ecc(True)
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_ECC_CE | tb.IRQ_ECC_UE)
    return env


async def configure(env, start, end, interval):
    await env.write_reg(REG_SCRUB_INTERVAL, interval)
    await env.write_reg(REG_SCRUB_START, start)
    await env.write_reg(REG_SCRUB_END, end)


async def enable(env, on=True):
    await env.write_reg(REG_SCRUB_CTRL, SCRUB_EN if on else 0)


async def stop(env):
    """Clear EN and wait until every admitted scrub has completed."""
    await enable(env, False)
    await env.quiesce()


async def read_passes(env):
    value = await env.read_reg(REG_SCRUB_PASSES)
    return [value & 0xFFFF, value >> 16]


async def read_positions(env):
    return [await env.read_reg(REG_SCRUB_POS[channel]) for channel in range(2)]


async def read_scrub_count(env, channel):
    value = await env.read_reg(REG_SCRUB_COUNT[channel])
    return value & 0xFFFF, value >> 16


async def wait_passes(env, count, limit=200_000, poll=32):
    """Wait until both channels have completed count more passes."""
    base = await read_passes(env)
    start = env.cycle()
    while True:
        now = await read_passes(env)
        if all(n - b >= count for n, b in zip(now, base)):
            return
        if env.cycle() - start > limit:
            raise AssertionError(f"SCRUB_PASSES {now} from {base}: {count} "
                                 f"passes not completed in {limit} cycles")
        await ClockCycles(env.dut.clk, poll)


async def clear_logs(env):
    for channel in range(2):
        await env.write_reg(tb.REG_ECC_COUNT[channel], 0)
        await env.write_reg(REG_SCRUB_COUNT[channel], 0)
        env.model.clear_ecc_count(channel)
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_ECC_CE | tb.IRQ_ECC_UE)
    env.model.clear_ecc_irq()


class Tally:
    """Expected SCRUB_COUNT and ECC_FIRST of one channel."""

    def __init__(self):
        self.fixed = 0
        self.uncorrectable = 0
        self.firsts = None

    def add(self, field, words):
        if not words:
            return
        kinds = {kind for kind, _ in words.values()}
        self.fixed += secded.CORRECTED in kinds
        self.uncorrectable += secded.UNCORRECTABLE in kinds
        if self.firsts is None:
            self.firsts = set()
            for word, (kind, syndrome) in words.items():
                info = syndrome | (word << refmodel.INFO_WORD_LSB)
                info |= INFO_SCRUB | FIRST_VALID
                if kind == secded.UNCORRECTABLE:
                    info |= FIRST_UE
                self.firsts.add((field, info))


def replay(env, channel, positions, tally):
    """Apply the scrubs the device saw, in command order, to the model."""
    for pos in positions:
        address = host_address(env, channel, pos)
        field = refmodel.dram_line_field(address, env.row_bits, env.two_ranks,
                                         env.bank_xor)
        tally.add(field, env.model.scrub_line(address))
    return tally


async def check_tally(env, channel, tally):
    problems = []
    count = await read_scrub_count(env, channel)
    if count != (tally.fixed, tally.uncorrectable):
        problems.append(f"channel {channel} SCRUB_COUNT (fixed, uncorrectable) "
                        f"{count}, expected {(tally.fixed, tally.uncorrectable)}")
    first = (await env.read_reg(REG_ECC_FIRST_ADDR[channel]),
             await env.read_reg(REG_ECC_FIRST_INFO[channel]))
    allowed = tally.firsts or {(0, 0)}
    if first not in allowed:
        listed = ", ".join(f"({a:#x}, {i:#x})" for a, i in sorted(allowed))
        problems.append(f"channel {channel} ECC_FIRST ADDR/INFO ({first[0]:#x}, "
                        f"{first[1]:#x}), expected {listed}")
    return problems


def full_line(rng):
    return [(rng.getrandbits(128), FULL) for _ in range(4)]


def line_bytes(beats):
    return b"".join(value.to_bytes(16, "little") for value, _ in beats)


async def write_lines(env, addresses):
    """Full writes of random data, returned as stored bytes per address."""
    written = {}
    for index, address in enumerate(addresses):
        beats = full_line(env.rng)
        env.ports[index % 4].write_nowait(address, beats, awid=index % 4)
        written[address] = line_bytes(beats)
    await env.quiesce()
    return written


def range_addresses(env, walk, channels=(0, 1)):
    return [host_address(env, channel, pos)
            for channel in channels for pos in walk.span()]


async def flush_sectors(env, addresses):
    """Check bytes of every listed line as written back to the carve-out."""
    await env.quiesce()
    await env.set_ecc(False)
    sectors = {address: env.stored_sector(address) for address in addresses}
    await env.set_ecc(True)
    return sectors


# -----------------------------------------------------------------------------
# Corrected errors are written back
# -----------------------------------------------------------------------------
@cocotb.test()
async def scrub_corrects_single_bit(dut):
    env = await scrub_env(dut, seed=41)
    log = ColumnLog(env)
    start = position(0, 1, 0x0123, 0)
    end = position(0, 1, 0x0123, LAST_COLUMN)
    walk = Walk(start, end, env.row_bits)
    addresses = range_addresses(env, walk)
    written = await write_lines(env, addresses)

    # Check bytes are flipped only while their ECC lines are not cached
    await env.evict_ecc_lines()
    errors = [(0, 5, "data", 3, 17), (0, 12, "check", 6, 4),
              (1, 9, "check", 7, 0), (1, 20, "data", 0, 63)]
    damaged = []
    for channel, column, kind, word, bit in errors:
        address = host_address(env, channel, position(0, 1, 0x0123, column))
        if kind == "data":
            env.inject_data(address, word, [bit])
        else:
            env.inject_check(address, word, [bit])
        damaged.append(address)
    await clear_logs(env)

    # One pass at a short interval
    mark = log.mark()
    await configure(env, start, end, 16)
    await enable(env)
    await wait_passes(env, 1)
    await stop(env)

    problems = []
    for channel in range(2):
        seen = log.reads(channel, mark)
        missing = [shown(p) for p in walk.span() if p not in seen]
        if missing:
            problems.append(f"channel {channel}: lines never scrubbed {missing[:4]}")
        tally = replay(env, channel, seen, Tally())
        if (tally.fixed, tally.uncorrectable) != (2, 0):
            problems.append(f"channel {channel}: the scrubs seen fix "
                            f"{tally.fixed} lines, the injection needs 2")
        problems += await check_tally(env, channel, tally)
    status = await env.read_reg(tb.REG_IRQ_STATUS)
    if status & tb.IRQ_ECC_UE:
        problems.append(f"IRQ_STATUS {status:#x} with ECC_UE")
    if not int(dut.irq.value):
        problems.append("irq low with ECC_CE raised and enabled")
    assert not problems, "; ".join(problems)
    await env.check_ecc()

    # Raw data and flushed check bytes hold the corrected line
    for address in addresses:
        stored = env.stored_line(address)
        assert stored == written[address], (
            f"line {address:#x}: stored {stored.hex()}, written "
            f"{written[address].hex()}")
    sectors = await flush_sectors(env, addresses)
    for address in addresses:
        want = secded.encode_line(written[address])
        assert sectors[address] == want, (
            f"line {address:#x}: check bytes {sectors[address].hex()}, codec "
            f"{want.hex()}")

    # Host reads find clean lines
    for index, address in enumerate(damaged):
        read = await env.ports[index % 4].read(address, 3, arid=1)
        assert read.resp == [RESP_OKAY] * 4, f"read {address:#x}: {read.resp}"
    await env.quiesce()
    await env.check_ecc()

    # A write of ECC_COUNTn clears the channel's counts and ECC_FIRST
    await env.write_reg(tb.REG_ECC_COUNT[0], 0x1234_5678)
    env.model.clear_ecc_count(0)
    assert await env.read_reg(tb.REG_ECC_COUNT[0]) == 0
    first = (await env.read_reg(REG_ECC_FIRST_ADDR[0]),
             await env.read_reg(REG_ECC_FIRST_INFO[0]))
    assert first == (0, 0), f"ECC_FIRST0 {first} after a write of ECC_COUNT0"
    assert await env.read_reg(REG_ECC_FIRST_INFO[1]) & FIRST_VALID, (
        "ECC_FIRST1 cleared by a write of ECC_COUNT0")
    await env.write_reg(REG_SCRUB_COUNT[1], 0, strobe=0x1)
    assert await read_scrub_count(env, 1) == (0, 0)
    await env.finish()


# -----------------------------------------------------------------------------
# Uncorrectable errors are logged and left alone
# -----------------------------------------------------------------------------
@cocotb.test()
async def scrub_leaves_double_bit(dut):
    env = await scrub_env(dut, seed=42)
    log = ColumnLog(env)
    row = 0x0456
    start = position(1, 6, row, 0)
    end = position(1, 6, row, LAST_COLUMN)
    walk = Walk(start, end, env.row_bits)
    addresses = range_addresses(env, walk)
    written = await write_lines(env, addresses)

    def line(channel, column):
        return host_address(env, channel, position(1, 6, row, column))

    # Column 20 of channel 0 holds a corrected and an uncorrectable word
    only_ue = [line(0, 7), line(1, 3)]
    mixed = line(0, 20)
    env.inject_data(line(0, 7), 2, [3, 40])
    env.inject_data(line(1, 3), 5, [0, 1])
    env.inject_data(mixed, 1, [9])
    env.inject_data(mixed, 4, [2, 3])
    raw = {address: env.stored_line(address) for address in only_ue + [mixed]}
    await clear_logs(env)
    poison_before = await env.read_reg(REG_ECC_POISON)

    mark = log.mark()
    await configure(env, start, end, 8)
    await enable(env)
    await wait_passes(env, 2)
    await stop(env)

    problems = []
    for channel in range(2):
        seen = log.reads(channel, mark)
        tally = replay(env, channel, seen, Tally())
        want_fixed = 1 if channel == 0 else 0
        if tally.fixed != want_fixed:
            problems.append(f"channel {channel}: the scrubs seen fix "
                            f"{tally.fixed} lines, the injection needs "
                            f"{want_fixed}")
        problems += await check_tally(env, channel, tally)
        writes = [shown(p) for _, p in log.commands(channel, mark, name="WR")]
        want = [shown(position(1, 6, row, 20))] if channel == 0 else []
        if writes != want:
            problems.append(f"channel {channel}: scrub WRs {writes}, "
                            f"expected {want}")
    poison = (await env.read_reg(REG_ECC_POISON)) - poison_before
    if poison != 1:
        problems.append(f"ECC_POISON grew by {poison:#x}, expected 1 word of "
                        "channel 0")
    assert not problems, "; ".join(problems)
    await env.check_ecc()

    # Data of the uncorrectable words is kept
    for address in only_ue:
        assert env.stored_line(address) == raw[address], (
            f"line {address:#x} changed by a scrub without a corrected word")
    fixed = bytearray(written[mixed])
    fixed[8 * 4] ^= 0x0C
    assert env.stored_line(mixed) == bytes(fixed), (
        f"line {mixed:#x}: stored {env.stored_line(mixed).hex()}, expected "
        f"{bytes(fixed).hex()}")
    sectors = await flush_sectors(env, only_ue + [mixed])
    for address in only_ue:
        want = secded.encode_line(written[address])
        assert sectors[address] == want, (
            f"line {address:#x}: check bytes {sectors[address].hex()}, "
            f"expected the original {want.hex()}")
    want = bytearray(secded.encode_line(fixed))
    want[4] ^= secded.POISON
    assert sectors[mixed] == bytes(want), (
        f"line {mixed:#x}: check bytes {sectors[mixed].hex()}, expected "
        f"{bytes(want).hex()} with word 4 poisoned")

    # Later host reads still answer SLVERR
    for index, address in enumerate(only_ue + [mixed]):
        read = await env.ports[index].read(address, 3, arid=2)
        assert read.resp == [RESP_SLVERR] * 4, f"read {address:#x}: {read.resp}"
    await env.quiesce()
    await env.check_ecc()
    await env.finish()


# -----------------------------------------------------------------------------
# Host writes against scrubs of the same lines
# -----------------------------------------------------------------------------
@cocotb.test()
async def scrub_host_write_race(dut):
    env = await scrub_env(dut, seed=43, watchdog=1_200_000)
    log = ColumnLog(env)
    start = position(0, 2, 0x0345, 0)
    end = position(0, 2, 0x0345, 7)
    base = host_address(env, 0, start)
    span = 0x400
    await env.preload(base, span)
    serial = env.model.serial
    mark = log.mark()
    passes_before = await read_passes(env)
    await configure(env, start, end, 0)
    await enable(env)

    # Each line written and read back while the scrubber circles the range,
    # the write AW delayed so that it lands on either side of a scrub. A
    # full write issues no RD, so the RDs of its line around its WR are
    # scrubs, and their side of the WR gives the order.
    rng = random.Random(4300)
    lines = list(range(base, base + span, 0x40))
    orders = {"scrub first": 0, "write first": 0}
    for round_index in range(64):
        port = round_index % 4
        address = rng.choice(lines)
        full = round_index % 2 == 0
        if full:
            beats = full_line(rng)
        else:
            beats = [(rng.getrandbits(128), rng.getrandbits(16) | 1)]
            address += 0x10 * rng.randrange(4)
        before = log.mark()
        write = env.ports[port].write_nowait(address, beats, awid=1,
                                             lead=rng.randrange(24))
        if full:
            await write.done.wait()
            await ClockCycles(dut.clk, 200)
            channel, key = env.line_key(address)
            kinds = [kind for _, kind, where in
                     env.devices[channel].column_log[before[channel]:]
                     if where == key]
            if "WR" in kinds:
                at = kinds.index("WR")
                orders["scrub first"] += "RD" in kinds[:at]
                orders["write first"] += "RD" in kinds[at + 1:]
        else:
            await ClockCycles(dut.clk, rng.randrange(40))
        env.ports[(port + 1) % 4].read_nowait(address & ~0x3F, 3, arid=2)
        await env.drain()
    dut._log.info("full writes with a scrub of their line on each side: %s",
                  orders)
    assert all(orders.values()), f"one order of scrub and write never seen {orders}"

    # Random full and partial traffic on all four ports
    tasks = []
    for port in range(4):
        tasks.append(cocotb.start_soon(run_random(
            env, port, random.Random(4310 + port), 150, base, span, limit=8,
            write_share=0.6, max_beats=8)))
    await Combine(*tasks)
    await stop(env)

    # A scrub of a clean line issues no WR, so every data WR is the host's
    line_writes = env.model.serial - serial
    data_writes = sum(len(log.commands(c, mark, name="WR")) for c in range(2))
    assert data_writes == line_writes, (
        f"{data_writes} WRs to data lines for {line_writes} host line writes")
    passes = [a - b for a, b in zip(await read_passes(env), passes_before)]
    assert min(passes) > 0, f"SCRUB_PASSES grew by {passes} during the traffic"

    for index, address in enumerate(lines):
        env.ports[index % 4].read_nowait(address, 3, arid=3)
    await env.quiesce()
    await env.check_ecc()
    for channel in range(2):
        assert await read_scrub_count(env, channel) == (0, 0)
    sectors = await flush_sectors(env, lines)
    for address in lines:
        data = env.stored_line(address)
        assert sectors[address] == secded.encode_line(data), (
            f"line {address:#x}: check bytes do not match the stored data")
    dut._log.info("%d host line writes, SCRUB_PASSES grew by %s",
                  line_writes, passes)
    await env.finish()


# -----------------------------------------------------------------------------
# Merge lines held by partial writes
# -----------------------------------------------------------------------------
@cocotb.test()
async def scrub_dr4_merge_pressure(dut):
    env = await scrub_env(dut, seed=44, watchdog=900_000)
    rng = env.rng
    await env.write_reg(tb.REG_SCHED_STARVE, 16)
    lines = [host_address(env, c, position(0, (3 * i) % 8, 0x0200 + i % 2,
                                           i % 32))
             for i in range(32) for c in range(2)]
    for address in lines:
        env.ports[0].write_nowait(address, full_line(rng), awid=0)
    await env.quiesce()

    # The scrubber walks bank 0 of those rows, where four lines per channel
    # take partial writes, so RDs of the other lines there are scrubs
    walk = Walk(position(0, 0, 0x0200, 0), position(0, 0, 0x0201, LAST_COLUMN),
                env.row_bits)
    hosted = {refmodel.dram_line_field(a, env.row_bits) for a in lines}
    quiet = set(walk.span()) - hosted
    await configure(env, walk.start, walk.end, 2)
    log = ColumnLog(env)
    await enable(env)
    for round_index in range(4):
        for index, address in enumerate(lines):
            offset = 0x10 * rng.randrange(4)
            strobe = (rng.getrandbits(16) | 1) & 0x7FFF
            env.ports[index % 4].write_nowait(address + offset,
                                              [(rng.getrandbits(128), strobe)],
                                              awid=round_index)
        await env.drain()
    scrubs = [len(log.reads(c, lines=quiet)) for c in range(2)]
    assert min(scrubs) >= 8, f"{scrubs} scrubs during the partial writes"
    for index, address in enumerate(lines):
        env.ports[index % 4].read_nowait(address, 3, arid=1)
    await stop(env)
    await env.check_ecc()
    sectors = await flush_sectors(env, lines)
    for address in lines:
        data = env.stored_line(address)
        assert sectors[address] == secded.encode_line(data), (
            f"line {address:#x}: check bytes do not match the stored data")
    await env.finish()


# -----------------------------------------------------------------------------
# Walk order and passes
# -----------------------------------------------------------------------------
# ROW_BITS 14 puts the first carve-out row at 0x3800
WALK_INTERVAL = 200
WALK_SLACK = 120
WALKS = [
    ("carve-out row ends the bank", position(0, 2, 0x37FE, 28),
     position(0, 3, 0x0000, 3)),
    ("bank 7 carries into rank 1", position(0, 7, 0x37FF, 29),
     position(1, 0, 0x0000, 1)),
    ("START in the carve-out", position(0, 4, 0x3A00, 7),
     position(0, 5, 0x0000, 5)),
    ("START above ROW_BITS", position(1, 3, 0x4100, 0),
     position(1, 4, 0x0000, 2)),
    ("last line of the device", position(1, 7, 0x37FF, 30), SCRUB_END_RESET),
]


@cocotb.test()
async def scrub_walk_and_passes(dut):
    env = await scrub_env(dut, seed=45, row_bits=14, watchdog=800_000)
    log = ColumnLog(env)
    problems = []
    for label, start, end in WALKS:
        walk = Walk(start, end, env.row_bits)
        every = set(walk.span())
        ecc_lines = {env.ecc_key(host_address(env, 0, pos))[1] for pos in every}
        mark = log.mark()
        passes_before = await read_passes(env)
        await configure(env, start, end, WALK_INTERVAL)
        await enable(env)

        # Sample SCRUB_POS until two passes are done
        samples = [[], []]
        limit = env.cycle() + 40_000 + 400 * len(every)
        while True:
            positions = await read_positions(env)
            for channel, value in enumerate(positions):
                if not samples[channel] or samples[channel][-1] != value:
                    samples[channel].append(value)
            passes = await read_passes(env)
            if all(n - b >= 2 for n, b in zip(passes, passes_before)):
                break
            if env.cycle() > limit:
                problems.append(f"{label}: SCRUB_PASSES {passes} from "
                                f"{passes_before} after the time allowed")
                break
        await stop(env)

        passes = await read_passes(env)
        positions = await read_positions(env)
        for channel in range(2):
            where = f"{label}, channel {channel}"
            seen = log.reads(channel, mark)
            want, following, want_passes = walk.run(len(seen))
            if seen != want:
                index = next(i for i, (a, b) in enumerate(zip(seen, want))
                             if a != b)
                problems.append(f"{where}: scrub RD {index} at {shown(seen[index])}, "
                                f"walk gives {shown(want[index])}")
                continue
            # Each request waits the interval after the previous completion.
            # The upper bound allows a scrub and an ECC fill, far less than a
            # second interval.
            times = [time for time, pos in log.commands(channel, mark)]
            period = env.clock_period_ns()
            gaps = [(later - earlier) / period
                    for earlier, later in zip(times, times[1:])]
            if gaps:
                env.log.info("%s: scrub RDs %.0f to %.0f cycles apart", where,
                             min(gaps), max(gaps))
            if gaps and not WALK_INTERVAL <= min(gaps) <= max(gaps) <= \
                    WALK_INTERVAL + WALK_SLACK:
                problems.append(f"{where}: scrub RDs {min(gaps):.0f} to "
                                f"{max(gaps):.0f} cycles apart at interval "
                                f"{WALK_INTERVAL}")
            got_passes = passes[channel] - passes_before[channel]
            if got_passes != want_passes:
                problems.append(f"{where}: {len(seen)} scrubs completed "
                                f"{want_passes} passes, SCRUB_PASSES grew by "
                                f"{got_passes}")
            if positions[channel] != following:
                problems.append(f"{where}: SCRUB_POS {shown(positions[channel])} "
                                f"after {len(seen)} scrubs, expected "
                                f"{shown(following)}")
            # The first reads after the EN write may still show the old
            # position, and START itself may show until it has been skipped
            order = samples[channel]
            while order and order[0] not in every:
                order = order[1:]
            for earlier, later in zip(order, order[1:]):
                if walk.step(earlier)[0] != later:
                    problems.append(f"{where}: SCRUB_POS went from "
                                    f"{shown(earlier)} to {shown(later)}")
                    break
            strays = [key for key in log.carveout_reads(channel, mark)
                      if key not in ecc_lines]
            if strays:
                problems.append(f"{where}: carve-out RDs {strays[:3]} that are "
                                "no ECC line of the range")
            writes = log.commands(channel, mark, name="WR")
            if writes:
                problems.append(f"{where}: {len(writes)} WRs to clean lines")
    assert not problems, "; ".join(problems)
    await env.finish()


# -----------------------------------------------------------------------------
# Pause for a switch and a training
# -----------------------------------------------------------------------------
async def watch_pause(env, begin, busy_bits, limit=400_000):
    """Start a switch or training and sample STATUS until it is over.

    Returns the samples as (time in ns, FSW_BUSY, busy, SCRUB_ON, positions),
    busy also counting the CAT_STATUS bits given."""
    samples = []
    await begin()
    start = env.cycle()
    seen = False
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        switching = bool(status & tb.STATUS_FSW_BUSY)
        busy = switching
        if busy_bits is not None:
            busy |= bool(await env.read_reg(tb.REG_CAT_STATUS) & busy_bits)
        positions = await read_positions(env)
        samples.append((env.clock.now_ps() / 1000, switching, busy,
                        bool(status & STATUS_SCRUB_ON), positions))
        seen = seen or busy
        if seen and not busy:
            return samples
        if env.cycle() - start > limit:
            raise AssertionError(f"STATUS {status:#x}: pause not over after "
                                 f"{limit} cycles")
        if not seen and env.cycle() - start > 2000:
            raise AssertionError("no busy bit seen after the request")


def pause_problems(log, samples, mark, lines, label):
    problems = []
    busy = [s for s in samples if s[2]]
    low, high = busy[0][0], busy[-1][0]
    if not any(s[1] for s in busy):
        problems.append(f"{label}: STATUS.FSW_BUSY never seen high")
    # SCRUB_ON follows the pause one cycle late, so the STATUS read in the
    # cycle FSW_BUSY rises may still show it
    for index, (time, switching, _, scrub_on, _) in enumerate(samples):
        edge = index == 0 or not samples[index - 1][1]
        if switching and scrub_on and not edge:
            problems.append(f"{label}: STATUS with FSW_BUSY and SCRUB_ON at "
                            f"{time:.1f} ns")
            break

    # A scrub admitted before the pause may still complete inside it
    for channel in range(2):
        inside = [pos for time, pos in log.commands(channel, mark)
                  if low <= time <= high and pos in lines]
        if len(inside) > 1:
            problems.append(f"{label}: channel {channel} issued {len(inside)} "
                            f"scrub RDs during the pause")
        moved = {s[4][channel] for s in busy}
        if len(moved) > 2:
            problems.append(f"{label}: channel {channel} SCRUB_POS moved during "
                            f"the pause {[hex(p) for p in sorted(moved)]}")
    return problems


@cocotb.test()
async def scrub_pauses_for_switch(dut):
    env = await scrub_env(dut, seed=46, watchdog=3_000_000)
    log = ColumnLog(env)
    start = position(0, 3, 0x0777, 0)
    end = position(0, 3, 0x0778, LAST_COLUMN)
    walk = Walk(start, end, env.row_bits)
    lines = set(walk.span())
    base, span = 0x0A00_0000, 0x2000
    await env.preload(base, span)

    mark = log.mark()
    await configure(env, start, end, 8)
    await enable(env)
    traffic = [cocotb.start_soon(run_random(
        env, port, random.Random(4600 + port), 1_000_000, base, span, limit=4))
        for port in range(4)]
    await ClockCycles(dut.clk, 3000)

    problems = []
    # SP2 is trained but never switched to, because its trained VREF(CA) is
    # not known to the device model
    steps = [("switch to SP1", lambda: env.request_switch(1), None),
             ("training of SP2", lambda: env.start_training(2), tb.CAT_BUSY),
             ("switch to SP3", lambda: env.request_switch(3), None)]
    for label, begin, busy_bits in steps:
        samples = await watch_pause(env, begin, busy_bits)
        problems += pause_problems(log, samples, mark, lines, label)
        await ClockCycles(dut.clk, 3000)
        status = await env.read_reg(tb.REG_STATUS)
        if not status & STATUS_SCRUB_ON:
            problems.append(f"after the {label}: STATUS {status:#x} without "
                            "SCRUB_ON")
    fsw = tb.fsw_status_fields(await env.read_reg(tb.REG_FSW_STATUS))
    if fsw["aborted"] or fsw["fatal"]:
        problems.append(f"FSW_STATUS {fsw}")
    for task in traffic:
        task.cancel()
    await env.drain(400_000)
    await stop(env)

    # The walk carried on from where each pause stopped it
    for channel in range(2):
        seen = log.reads(channel, mark, lines=lines)
        want, _, _ = walk.run(len(seen))
        if seen != want:
            index = next(i for i, (a, b) in enumerate(zip(seen, want)) if a != b)
            problems.append(f"channel {channel}: scrub {index} at "
                            f"{shown(seen[index])}, walk gives "
                            f"{shown(want[index])}")
    assert not problems, "; ".join(problems)
    await env.quiesce()
    await env.check_ecc()
    await env.finish()


# -----------------------------------------------------------------------------
# EN and ECC turned off
# -----------------------------------------------------------------------------
async def no_scrubs(env, log, lines, cycles, label):
    mark = log.mark()
    await ClockCycles(env.dut.clk, cycles)
    status = await env.read_reg(tb.REG_STATUS)
    assert not status & STATUS_SCRUB_ON, f"{label}: STATUS {status:#x}"
    for channel in range(2):
        found = log.reads(channel, mark, lines=lines)
        assert not found, (f"{label}: channel {channel} scrubbed "
                           f"{[shown(p) for p in found[:3]]}")


@cocotb.test()
async def scrub_off_and_ecc_off(dut):
    env = await scrub_env(dut, seed=47)
    log = ColumnLog(env)
    start = position(0, 5, 0x0222, 0)
    end = position(0, 5, 0x0222, 15)
    walk = Walk(start, end, env.row_bits)
    lines = set(walk.span())
    addresses = range_addresses(env, walk)
    await configure(env, start, end, 4)

    # EN cleared stops requests
    mark = log.mark()
    await enable(env)
    await ClockCycles(dut.clk, 2000)
    status = await env.read_reg(tb.REG_STATUS)
    assert status & STATUS_SCRUB_ON, f"STATUS {status:#x} with EN set"
    await stop(env)
    for channel in range(2):
        seen = log.reads(channel, mark, lines=lines)
        assert len(seen) >= 8, (
            f"channel {channel}: {len(seen)} scrubs in 2000 cycles at interval 4")
        assert seen == walk.run(len(seen))[0], (
            f"channel {channel}: scrubs {[shown(p) for p in seen[:4]]} out of "
            "walk order")
    await no_scrubs(env, log, lines, 3000, "EN cleared")

    # EN set again starts from SCRUB_START
    mark = log.mark()
    await enable(env)
    await ClockCycles(dut.clk, 1000)

    # ECC off stops the scrubber and the mode change completes
    await env.set_ecc(False)
    kept = [None, None]
    for channel in range(2):
        seen = log.reads(channel, mark, lines=lines)
        want, kept[channel], _ = walk.run(len(seen))
        assert seen and seen == want, (
            f"channel {channel}: scrubs after EN rose "
            f"{[shown(p) for p in seen[:4]]}, walk gives "
            f"{[shown(p) for p in want[:4]]}")
    await no_scrubs(env, log, lines, 3000, "ECC off with EN set")

    # Zeroed lines and check bytes let ECC come back on
    await env.zero_with_check_bytes(addresses[0] & ~0xFFF, 0x1000)
    mark = log.mark()
    await env.set_ecc(True)
    await ClockCycles(dut.clk, 1000)
    status = await env.read_reg(tb.REG_STATUS)
    assert status & STATUS_SCRUB_ON, f"STATUS {status:#x} after ECC on"
    await stop(env)
    for channel in range(2):
        seen = log.reads(channel, mark, lines=lines)
        want, _, _ = walk.run(len(seen), kept[channel])
        assert seen and seen == want, (
            f"channel {channel}: scrubs after ECC on "
            f"{[shown(p) for p in seen[:4]]}, expected the walk on from "
            f"{shown(kept[channel])}")
    await env.check_ecc()
    for channel in range(2):
        assert await read_scrub_count(env, channel) == (0, 0)
    await env.finish()


# -----------------------------------------------------------------------------
# Random traffic with scrubbing at interval 0
# -----------------------------------------------------------------------------
WINDOW = 20_000
WARMUP = 2_000


@cocotb.test()
async def scrub_under_traffic(dut):
    from test_ecc import ECC_TARGET
    from test_throughput import feed, own_banks

    env = await scrub_env(dut, seed=48, sp=0, watchdog=1_500_000)
    log = ColumnLog(env)
    rng = env.rng

    # Rows 0x900 to 0x903 carry traffic, row 0x904 the injected errors
    start = position(0, 0, 0x0900, 0)
    end = position(0, 0, 0x0904, LAST_COLUMN)
    regions = [(host_address(env, 0, position(0, 0, 0x0900 + port, 0)), 0x1000)
               for port in range(4)]
    for port, (base, span) in enumerate(regions):
        await env.preload(base, span, port)
    await configure(env, start, end, 0)
    await clear_logs(env)
    await enable(env)
    tasks = [cocotb.start_soon(run_random(
        env, port, random.Random(4800 + port), 200, base, span, limit=8,
        write_share=0.5, max_beats=16)) for port, (base, span) in enumerate(regions)]
    await ClockCycles(dut.clk, 4000)

    # Errors in distinct untouched lines, all in one step
    targets = {}
    for channel in range(2):
        for index, column in enumerate((2, 11, 19, 30)):
            pos = position(0, 0, 0x0904, column)
            address = host_address(env, channel, pos)
            env.inject_data(address, (index + channel) % 8, [rng.randrange(64)])
            targets[channel, pos] = address
    mark = log.mark()
    await Combine(*tasks)
    await wait_passes(env, 1)
    await stop(env)

    problems = []
    for channel in range(2):
        mine = {pos for c, pos in targets if c == channel}
        seen = log.reads(channel, mark, lines=mine)
        tally = replay(env, channel, seen, Tally())
        if tally.fixed != len(mine):
            problems.append(f"channel {channel}: scrubs of the damaged lines "
                            f"fix {tally.fixed}, {len(mine)} injected")
        count = await read_scrub_count(env, channel)
        if count != (tally.fixed, 0):
            problems.append(f"channel {channel}: SCRUB_COUNT {count}, expected "
                            f"{(tally.fixed, 0)}")
    for address in targets.values():
        if any(env.stored_line(address)):
            problems.append(f"line {address:#x} not corrected in DRAM")
    assert not problems, "; ".join(problems)
    await env.check_ecc()

    # Streams of the throughput case with the scrubber at interval 0 on a
    # rank the streams never use, so its RDs can be told apart
    scrub_start = position(1, 2, 0x0010, 0)
    await configure(env, scrub_start, position(1, 2, 0x0017, LAST_COLUMN), 0)
    await enable(env)
    stop_feed = {"done": False}
    feeders = [cocotb.start_soon(feed(env, port, stop_feed, env.rng,
                                      *own_banks(port))) for port in range(4)]
    await ClockCycles(dut.clk, WARMUP)
    mark = log.mark()
    beats, _ = await env.count_beats(WINDOW)
    until = log.mark()
    stop_feed["done"] = True
    for task in feeders:
        await task
    await stop(env)

    scrub_lines = set(Walk(scrub_start, position(1, 2, 0x0017, LAST_COLUMN),
                           env.row_bits).span())
    scrubs = sum(len(log.reads(c, mark, until, scrub_lines)) for c in range(2))
    ecc_beats = 0
    for channel in range(2):
        entries = env.devices[channel].column_log[mark[channel]:until[channel]]
        ecc_beats += 4 * sum(1 for _, _, key in entries
                             if in_carveout(env, key[2]))
    host_beats = sum(beats) - 4 * scrubs - ecc_beats
    efficiency = host_beats / (2.0 * WINDOW)
    figures.report(f"THROUGHPUT ecc=on scrub=interval0 sp=0 cycles={WINDOW} "
                   f"efficiency={100 * efficiency:.1f}% scrubs={scrubs}")
    await env.check_ecc()
    await env.finish()
    assert scrubs > 0, "no scrub was granted under the streams"
    assert efficiency >= ECC_TARGET, (
        f"host efficiency {100 * efficiency:.1f}% with the scrubber at "
        f"interval 0, below the {100 * ECC_TARGET:.0f}% ECC target")
