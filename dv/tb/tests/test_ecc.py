# =============================================================================
# test_ecc.py : inline ECC at the top level
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, Combine, FallingEdge, RisingEdge, Timer

from pdm_tb import env as tb
from pdm_tb import figures, refmodel, secded
from pdm_tb.env import TopEnv, random_ports, run_random, set_pauses
from pdm_tb.refmodel import (
    RESP_DECERR,
    RESP_OKAY,
    RESP_SLVERR,
    encode,
    ecc_covered,
)

FULL = 0xFFFF
ECC_TARGET = 0.68

REGIONS = [(0x0900_0000, 0x4000), (0x0900_0000, 0x800),
           (0x1234_0000, 0x2000), (0x0900_3C00, 0x800)]


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def full_line(rng):
    return [(rng.getrandbits(128), FULL) for _ in range(4)]


def line_at(channel, rank, bank, row, column):
    return encode(channel, rank, bank, row, column)


def same_ecc_line(address):
    """The eight host lines that share the ECC line of address, by sector."""
    return ecc_covered(refmodel.ecc_host_address(address))


async def ecc_env(dut, seed=1, sp=3, watchdog=400_000, **options):
    env = TopEnv(dut, sp=sp, seed=seed, **options)
    await env.bring_up(watchdog=watchdog)
    await env.set_ecc(True)
    return env


async def read_line(env, address, port=0, arid=0):
    return await env.ports[port].read(address, 3, arid=arid)


async def verify_check_bytes(env, addresses):
    """Compare the flushed carve-out with the codec over the stored data.

    ECC must be off, so that every dirty ECC line has been written back.
    Words the model knows to be damaged are left out."""
    mismatches = []
    for address in sorted(set(a & ~0x3F for a in addresses)):
        data = env.stored_line(address)
        sector = env.stored_sector(address)
        want = secded.encode_line(data)
        for word in range(8):
            if env.model.word_kind(address, word) != secded.CLEAN:
                continue
            if want[word] != sector[word]:
                mismatches.append(f"{address:#x} word {word}: stored "
                                  f"{sector[word]:#04x}, codec {want[word]:#04x}")
    assert not mismatches, (f"{len(mismatches)} check bytes differ: "
                            + "; ".join(mismatches[:6]))


async def flush_and_verify(env, addresses):
    await env.quiesce()
    await env.set_ecc(False)
    await verify_check_bytes(env, addresses)
    await env.set_ecc(True)


async def write_lines(env, addresses):
    """Full lines of fresh data from port 0, all queued before the wait."""
    for address in addresses:
        env.ports[0].write_nowait(address, full_line(env.rng), awid=0)
    await env.quiesce()


async def check_and_finish(env, addresses=None):
    """Model check of the ECC state, then of the flushed check bytes of
    addresses when given."""
    await env.quiesce()
    await env.check_ecc()
    if addresses is not None:
        await flush_and_verify(env, addresses)
    await env.finish()


async def read_back_and_finish(env, addresses, arid):
    for index, address in enumerate(addresses):
        env.ports[index % 4].read_nowait(address, 3, arid=arid)
    await check_and_finish(env, addresses)


async def clear_irq(env):
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_ECC_CE | tb.IRQ_ECC_UE)
    env.model.clear_ecc_irq()


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------
async def ecc_random_run(env, seed, pause=0.0, count=200):
    if pause:
        set_pauses(env, seed, pause)
    for port, (base, span) in enumerate(REGIONS):
        await env.preload(base, span, port)
    await random_ports(env, seed, REGIONS, count)
    await env.quiesce()
    await env.check_ecc()


def region_lines():
    lines = set()
    for base, span in REGIONS:
        lines.update(range(base, base + span, 0x40))
    return lines


@cocotb.test()
async def ecc_random_traffic(dut):
    env = await ecc_env(dut, seed=21, watchdog=800_000)
    await ecc_random_run(env, seed=21)
    await flush_and_verify(env, region_lines())
    await env.finish()


@cocotb.test()
async def ecc_random_backpressure(dut):
    env = await ecc_env(dut, seed=22, watchdog=1_200_000)
    await ecc_random_run(env, seed=22, pause=0.5, count=150)
    await flush_and_verify(env, region_lines())
    await env.finish()


@cocotb.test()
async def ecc_random_bank_xor_rows15(dut):
    # BANK_XOR moves the ECC line with the data line's bank after the XOR
    env = await ecc_env(dut, seed=29, watchdog=800_000, row_bits=15,
                        bank_xor=True)
    await ecc_random_run(env, seed=29, count=120)
    await flush_and_verify(env, region_lines())
    await env.finish()


@cocotb.test()
async def ecc_reset_under_traffic(dut):
    env = await ecc_env(dut, seed=23, watchdog=800_000)
    base, span = 0x0C00_0000, 0x2000
    tasks = []
    for port in range(4):
        rng = random.Random(2300 + port)
        tasks.append(cocotb.start_soon(run_random(
            env, port, rng, 100_000, base, span, limit=8)))
    await ClockCycles(dut.clk, 2000)

    # Asynchronous reset between edges drops the cached check bytes
    await Timer(env.period_ps // 3, unit="ps")
    dut.rst_n.value = 0
    for task in tasks:
        task.cancel()
    env.abandon_traffic()
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4)
    assert await env.read_reg(tb.REG_ECC_CTRL) == 0
    status = await env.read_reg(tb.REG_STATUS)
    assert not status & (tb.STATUS_ECC_ON | tb.STATUS_ECC_BUSY), (
        f"STATUS {status:#x} after reset")

    # Software zeroes data and check bytes before ECC comes back
    await env.program()
    await env.initialize()
    await env.zero_with_check_bytes(base, span)
    await env.set_ecc(True)
    await env.preload(base, span)
    tasks = []
    for port in range(4):
        rng = random.Random(2400 + port)
        tasks.append(cocotb.start_soon(run_random(
            env, port, rng, 150, base, span, limit=8)))
    await Combine(*tasks)
    await check_and_finish(env, range(base, base + span, 0x40))


# -----------------------------------------------------------------------------
# Uncorrectable errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def ecc_double_bit_error(dut):
    env = await ecc_env(dut, seed=24)
    rng = env.rng
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_ECC_CE | tb.IRQ_ECC_UE)
    target = line_at(1, 0, 3, 0x0456, 9)
    other = target + 0x80
    data = full_line(rng)
    await env.ports[0].write(target, data)
    await env.ports[0].write(other, full_line(rng))
    await env.quiesce()

    # Read of the word answers SLVERR on every beat
    env.inject_data(target, 5, [3, 50])
    read = await read_line(env, target)
    assert read.resp == [RESP_SLVERR] * 4, f"RRESP {read.resp}"
    await env.quiesce()
    await env.check_ecc()
    assert int(dut.irq.value) == 1, "irq low with ECC_UE raised and enabled"
    await clear_irq(env)

    # A burst over both lines answers SLVERR only on the damaged line
    read = await env.ports[1].read(target, 11, arid=3)
    assert read.resp == [RESP_SLVERR] * 4 + [RESP_OKAY] * 8, f"RRESP {read.resp}"
    await env.quiesce()
    await env.check_ecc()

    # Partial write to word 0 only leaves word 5 poisoned
    beat = rng.getrandbits(64)
    write = await env.ports[2].write(target, [(beat, 0x00FF)])
    assert write.resp == RESP_OKAY
    await env.quiesce()
    await env.check_ecc()
    read = await read_line(env, target, port=3)
    assert read.resp == [RESP_SLVERR] * 4, f"RRESP after RMW {read.resp}"
    await env.quiesce()
    await env.check_ecc()

    # Partial write covering bytes 40 to 47 repairs word 5
    value = rng.getrandbits(64) << 64
    await env.ports[2].write(target + 0x20, [(value, 0xFF00)])
    await env.quiesce()
    read = await read_line(env, target, port=1)
    assert read.resp == [RESP_OKAY] * 4, f"RRESP after repair {read.resp}"
    await env.quiesce()
    await env.check_ecc()

    # A full write repairs every word
    env.inject_data(other, 1, [0, 1])
    env.inject_data(other, 6, [62, 63])
    await env.ports[0].write(other, full_line(rng))
    await env.quiesce()
    read = await read_line(env, other, port=2)
    assert read.resp == [RESP_OKAY] * 4, f"RRESP after full write {read.resp}"
    await check_and_finish(env, [target, other])


# -----------------------------------------------------------------------------
# Corrected errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def ecc_single_bit_errors(dut):
    env = await ecc_env(dut, seed=25)
    rng = env.rng
    lines = [line_at(c, r, b, 0x0100 + 3 * b, 5 + b)
             for c in range(2) for r in range(2) for b in (0, 5)]
    for address in lines:
        await env.ports[0].write(address, full_line(rng))
    await env.quiesce()

    # Data bits at the byte and column-group edges
    cases = [(0, 0), (1, 7), (2, 8), (3, 31), (4, 55), (5, 56), (6, 60),
             (7, 63)]
    for index, (word, bit) in enumerate(cases):
        address = lines[index % len(lines)]
        env.inject_data(address, word, [bit])
        for port in (1, 2):
            read = await read_line(env, address, port=port)
            assert read.resp == [RESP_OKAY] * 4, (
                f"word {word} bit {bit}: RRESP {read.resp}")
        await env.quiesce()
        await env.check_ecc()

    # Two words of one line in one beat, the higher one is logged
    address = lines[-1]
    env.inject_data(address, 2, [11])
    env.inject_data(address, 3, [12])
    await read_line(env, address)
    await env.quiesce()
    await env.check_ecc()

    # Check-byte bits, with the ECC lines written back and not cached
    await env.evict_ecc_lines()
    for index, bit in enumerate((0, 3, 7)):
        address = lines[index]
        env.inject_check(address, 4, [bit])
        read = await read_line(env, address, port=3)
        assert read.resp == [RESP_OKAY] * 4, f"check bit {bit}: {read.resp}"
        await env.quiesce()
        await env.check_ecc()
    await env.finish()


# -----------------------------------------------------------------------------
# Carve-out
# -----------------------------------------------------------------------------
def carveout_lines():
    return [line_at(c, r, b, 0xE000 + 0x21 * b, 3 * b)
            for c in range(2) for r in range(2) for b in (1, 6)]


@cocotb.test()
async def ecc_carveout_decerr(dut):
    env = await ecc_env(dut, seed=26)
    rng = env.rng
    for index, address in enumerate(carveout_lines()):
        port = index % 4
        before = env.stored_line(address)
        write = await env.ports[port].write(address, full_line(rng))
        assert write.resp == RESP_DECERR, f"write {address:#x}: {write.resp}"
        await env.quiesce()
        assert env.stored_line(address) == before, (
            f"DECERR write reached DRAM at {address:#x}")
        assert await env.read_reg(tb.REG_DECERR_ADDR) == address
        read = await env.ports[port].read(address, 3)
        assert read.resp == [RESP_DECERR] * 4, f"read {address:#x}: {read.resp}"
        assert await env.read_reg(tb.REG_DECERR_ADDR) == address
        status = await env.read_reg(tb.REG_IRQ_STATUS)
        assert status & tb.IRQ_DECERR, f"IRQ_STATUS {status:#x}"

    # The carve-out is ordinary memory once ECC is off
    await env.quiesce()
    await env.set_ecc(False)
    for index, address in enumerate(carveout_lines()):
        data = full_line(rng)
        write = await env.ports[index % 4].write(address, data)
        assert write.resp == RESP_OKAY
        read = await env.ports[(index + 1) % 4].read(address, 3)
        assert read.resp == [RESP_OKAY] * 4
        assert read.data == [value for value, _ in data]
    await env.finish()


@cocotb.test()
async def ecc_off_carveout_is_memory(dut):
    env = TopEnv(dut, seed=27)
    await env.bring_up(watchdog=300_000)
    rng = env.rng
    addresses = carveout_lines() + [0xFFFF_FFC0, 0xE000_0000]
    for index, address in enumerate(addresses):
        data = full_line(rng)
        write = await env.ports[index % 4].write(address, data)
        assert write.resp == RESP_OKAY, f"write {address:#x}: {write.resp}"
        read = await env.ports[(index + 2) % 4].read(address, 3)
        assert read.resp == [RESP_OKAY] * 4, f"read {address:#x}: {read.resp}"
        assert read.data == [value for value, _ in data]

    # Partial writes in the carve-out merge as anywhere else
    for address in addresses[:4]:
        await env.ports[1].write(address + 0x10, [(rng.getrandbits(128),
                                                   0x0F0F)])
        await env.ports[3].read(address, 3)
    info = await env.read_reg(tb.REG_DECERR_INFO)
    assert info >> 16 == 0, f"DECERR_INFO {info:#x} after carve-out traffic"
    await env.finish()


@cocotb.test()
async def ecc_registers_reset(dut):
    env = TopEnv(dut, seed=28)
    await env.bring_up(watchdog=100_000)
    offsets = [tb.REG_ECC_CTRL] + list(tb.REG_ECC_COUNT)
    for group in (tb.REG_ECC_CE_ADDR, tb.REG_ECC_CE_INFO, tb.REG_ECC_UE_ADDR,
                  tb.REG_ECC_UE_INFO):
        offsets += list(group)
    for offset in offsets:
        value = await env.read_reg(offset)
        assert value == 0, f"register {offset:#05x} reads {value:#x}"
    status = await env.read_reg(tb.REG_STATUS)
    assert not status & (tb.STATUS_ECC_ON | tb.STATUS_ECC_BUSY), (
        f"STATUS {status:#x}")
    # ECC_CE_LIMIT
    assert await env.read_reg(0x04C) == 0

    # Only EN is writable, and a write of a count clears it
    await env.write_reg(tb.REG_ECC_CTRL, 0xFFFF_FFFE)
    assert await env.read_reg(tb.REG_ECC_CTRL) == 0
    await env.write_reg(tb.REG_ECC_COUNT[0], 0xFFFF_FFFF)
    assert await env.read_reg(tb.REG_ECC_COUNT[0]) == 0

    # The interrupt enable holds every interrupt bit, the two ECC bits among them
    await env.write_reg(tb.REG_IRQ_ENABLE, 0xFFFF_FFFF)
    value = await env.read_reg(tb.REG_IRQ_ENABLE)
    assert value == 0xFFFF, f"IRQ_ENABLE reads {value:#x}"
    await env.finish()


# -----------------------------------------------------------------------------
# Review findings
# -----------------------------------------------------------------------------
@cocotb.test()
async def ecc_review_dr3_full_write_and_fill(dut):
    env = await ecc_env(dut, seed=30, watchdog=800_000)
    rng = env.rng
    base = line_at(0, 1, 2, 0x0321, 8)
    group = same_ecc_line(base)
    for address in group:
        await env.ports[0].write(address, full_line(rng))
    await env.quiesce()

    # A full write allocates the line without a fill, the read must fill
    for delay in range(0, 12):
        await env.evict_ecc_lines()
        written = group[delay % 8]
        reader = group[(delay + 3) % 8]
        env.ports[0].write_nowait(written, full_line(rng), awid=1)
        await ClockCycles(dut.clk, delay)
        read = await env.ports[1].read(reader, 3, arid=2)
        assert read.resp == [RESP_OKAY] * 4, f"delay {delay}: {read.resp}"
        await env.drain()

    # A fill racing a write of another sector keeps the later sector
    for delay in range(0, 16):
        await env.evict_ecc_lines()
        reader = group[delay % 8]
        writer = group[(delay + 5) % 8]
        env.ports[2].read_nowait(reader, 3, arid=1)
        await ClockCycles(dut.clk, delay)
        env.ports[3].write_nowait(writer, full_line(rng), awid=2)
        await env.drain()
        read = await env.ports[1].read(writer, 3, arid=3)
        assert read.resp == [RESP_OKAY] * 4, f"delay {delay}: {read.resp}"
    await check_and_finish(env, group)


@cocotb.test()
async def ecc_review_dr4_merge_lines(dut):
    # Scrubs stay off here, so only partial writes and write-backs compete
    # for the eight merge lines. scrub_dr4_merge_pressure adds the scrubber.
    env = await ecc_env(dut, seed=31, watchdog=600_000)
    rng = env.rng
    lines = [line_at(c, 0, (3 * i) % 8, 0x0200 + i, i % 32)
             for i in range(40) for c in range(2)]
    await write_lines(env, lines)

    for round_index in range(3):
        for index, address in enumerate(lines):
            port = index % 4
            offset = 0x10 * rng.randrange(4)
            strobe = rng.getrandbits(16) | 1
            strobe &= 0x7FFF
            env.ports[port].write_nowait(address + offset,
                                         [(rng.getrandbits(128), strobe)],
                                         awid=round_index)
        await env.drain()
    await read_back_and_finish(env, lines, arid=1)


@cocotb.test()
async def ecc_review_dr7_fills_and_writes(dut):
    env = await ecc_env(dut, seed=32, watchdog=800_000)
    rng = env.rng
    groups = [same_ecc_line(line_at(c, 0, b, 0x0400 + b, 0))
              for c in range(2) for b in (1, 2, 3)]
    every = [a for group in groups for a in group]
    await write_lines(env, every)

    for round_index in range(4):
        await env.evict_ecc_lines()
        for group in groups:
            for sector in range(4):
                env.ports[sector % 2].read_nowait(group[sector], 3,
                                                  arid=sector)
            for sector in range(4, 8):
                if (sector + round_index) % 2:
                    beats = full_line(rng)
                else:
                    beats = [(rng.getrandbits(128), rng.getrandbits(16))
                             for _ in range(4)]
                env.ports[2 + sector % 2].write_nowait(group[sector], beats,
                                                       awid=sector)
        await env.drain()
    await read_back_and_finish(env, every, arid=2)


@cocotb.test()
async def ecc_review_dr8_crossed_banks(dut):
    env = await ecc_env(dut, seed=33, watchdog=600_000)
    rng = env.rng
    await env.write_reg(tb.REG_SCHED_STARVE, 8)

    # R1 in bank 0 has its ECC line in bank 4, R2 in bank 4 in bank 0
    pairs = []
    for index in range(16):
        channel = index % 2
        row = 0x0800 + 8 * index
        first = line_at(channel, 0, 0, row, index % 32)
        second = line_at(channel, 0, 4, row + 0x10, (index + 7) % 32)
        assert env.ecc_key(first)[1][1] == 4 and env.ecc_key(second)[1][1] == 0
        pairs.append((first, second))
    every = [a for pair in pairs for a in pair]
    await write_lines(env, every)

    for round_index in range(3):
        await env.evict_ecc_lines()
        for index, (first, second) in enumerate(pairs):
            env.ports[index % 2].read_nowait(first, 3, arid=index % 4)
            env.ports[2 + index % 2].read_nowait(second, 3, arid=index % 4)
            if round_index:
                env.ports[(index + 1) % 4].write_nowait(
                    first + 0x10, [(rng.getrandbits(128), 0x00F0)], awid=1)
        await env.drain()
    await check_and_finish(env)


@cocotb.test()
async def ecc_review_dr13_fill_reuse(dut):
    env = await ecc_env(dut, seed=34, watchdog=800_000)
    groups = [same_ecc_line(line_at(c, r, b, 0x0600 + 2 * b + r, 8 * (b % 4)))
              for c in range(2) for r in range(2) for b in range(8)]
    every = [a for group in groups for a in group[:3]]
    await write_lines(env, every)
    await env.evict_ecc_lines()

    # One read per ECC line, then reads of two other sectors of each line
    reads = []
    for index, group in enumerate(groups):
        port = index % 4
        reads.append(env.ports[port].read_nowait(group[0], 3, arid=0))
        reads.append(env.ports[port].read_nowait(group[1], 3, arid=1))
        reads.append(env.ports[(port + 1) % 4].read_nowait(group[2], 3,
                                                           arid=2))
    await env.drain()
    for request in reads:
        assert request.resp == [RESP_OKAY] * 4, (
            f"read {request.address:#x}: {request.resp}")
    await check_and_finish(env)


@cocotb.test()
async def ecc_review_dr15_flush_then_zero(dut):
    env = await ecc_env(dut, seed=35, watchdog=800_000)
    base, span = 0x0A00_0000, 0x1000
    await env.preload(base, span)
    for port in range(4):
        await env.ports[port].write(base + 0x40 * port + 0x8,
                                    [(env.rng.getrandbits(128), 0x0FF0)])

    # ECC off writes every dirty line back before ECC_ON clears
    await env.quiesce()
    await env.set_ecc(False)
    lines = list(range(base, base + span, 0x40))
    await verify_check_bytes(env, lines)

    await env.zero_with_check_bytes(base, span)
    await env.set_ecc(True)
    for index, address in enumerate(lines):
        env.ports[index % 4].read_nowait(address, 3, arid=index % 4)
    await env.drain()
    for address in lines:
        assert env.model.known_line(address) == [0] * 64
    await check_and_finish(env)


# -----------------------------------------------------------------------------
# Mode change with traffic queued
# -----------------------------------------------------------------------------
async def switch_under_traffic(env, on, base, span, seed):
    """Change the mode while four ports keep requests queued."""
    rng = random.Random(seed)
    requests = []
    stop = {"done": False}

    async def source(port):
        driver = env.ports[port]
        while not stop["done"]:
            if sum(driver.outstanding()) < 8:
                address = base + 0x40 * rng.randrange(span // 0x40)
                if rng.random() < 0.5:
                    requests.append(driver.write_nowait(address, full_line(rng),
                                                        awid=port))
                else:
                    requests.append(driver.read_nowait(address, 3, arid=port))
            else:
                await RisingEdge(env.dut.clk)

    tasks = [cocotb.start_soon(source(port)) for port in range(4)]
    await ClockCycles(env.dut.clk, 400)

    # Sample STATUS while the change is pending. Requests accepted before
    # ECC_BUSY rises still run in the old mode, so the model switches at the
    # first sample that shows the change pending or done.
    await env.write_reg(tb.REG_ECC_CTRL, int(on))
    busy = []
    start = env.cycle()
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        pending = bool(status & tb.STATUS_ECC_BUSY)
        done = not pending and bool(status & tb.STATUS_ECC_ON) == on
        if (pending or done) and env.model.ecc_on != on:
            env.model.set_ecc(on, env.cycle())
        if pending:
            busy.append(env.cycle())
        if done:
            break
        assert env.cycle() - start < 50_000, f"STATUS {status:#x} stuck"
    await ClockCycles(env.dut.clk, 400)
    stop["done"] = True
    await Combine(*tasks)
    await env.quiesce()

    # No AR or AW may be accepted while STATUS shows the change pending
    assert busy, "ECC_BUSY never seen while traffic was queued"
    inside = []
    for request in requests:
        cycle = getattr(request, "aw_cycle", None)
        if cycle is None:
            cycle = getattr(request, "ar_cycle", None)
        if cycle is not None and busy[0] + 4 < cycle < busy[-1] - 4:
            inside.append(request)
    assert not inside, (f"{len(inside)} requests accepted while busy, first "
                        f"at {inside[0].address:#x}")
    assert all(r.done.is_set() for r in requests), "requests lost"
    return len(busy)


@cocotb.test()
async def ecc_mode_change_queued(dut):
    env = await ecc_env(dut, seed=36, watchdog=800_000)
    base, span = 0x0B00_0000, 0x2000
    await env.preload(base, span)
    await switch_under_traffic(env, False, base, span, seed=3600)

    # Lines written with ECC off may read back SLVERR once ECC is on
    await switch_under_traffic(env, True, base, span, seed=3601)
    await env.finish()


@cocotb.test()
async def ecc_read_beside_repairing_write(dut):
    env = await ecc_env(dut, seed=37)
    base, span = 0x0B00_0000, 0x800
    lines = list(range(base, base + span, 0x40))

    # Lines written with ECC off keep stale check bytes
    await env.set_ecc(False)
    for index, address in enumerate(lines):
        env.ports[index % 4].write_nowait(address, full_line(env.rng),
                                          awid=index % 4)
    await env.quiesce()
    await env.set_ecc(True)

    # Port 1 repairs each line with a full write whose W beats trickle in,
    # while port 3 reads the line once the AW has been accepted. The read
    # is not ordered behind the write, so it may still find the stale line.
    env.ports[1].set_backpressure(env.rng, w=0.8)
    races = []
    for address in lines:
        write = env.ports[1].write_nowait(address, full_line(env.rng), awid=1)
        while write.aw_cycle is None:
            await RisingEdge(dut.clk)
        races.append(env.ports[3].read_nowait(address, 3, arid=3))
        await env.drain()
    env.ports[1].set_backpressure(env.rng)
    early = sum(RESP_SLVERR in request.resp for request in races)
    dut._log.info("%d of %d reads found the stale line", early, len(races))
    assert early, "no read reached DRAM ahead of its repairing write"

    # After B every line is consistent
    reads = [env.ports[index % 4].read_nowait(address, 3, arid=index % 4)
             for index, address in enumerate(lines)]
    await env.drain()
    for request in reads:
        assert request.resp == [RESP_OKAY] * 4, (
            f"read {request.address:#x}: {request.resp}")
    await env.finish()


# -----------------------------------------------------------------------------
# Throughput with ECC on
# -----------------------------------------------------------------------------
ACT = 1
RD = 2
WR = 3


class ColumnCounter:
    """Beats of RD and WR commands, split into host lines and ECC lines.

    Open rows are followed from the start, so a column command is placed by
    the row its bank opened, and ECC fills and write-backs fall in the
    carve-out."""

    def __init__(self, env):
        self.env = env
        self.open_rows = {}
        self.counting = False
        self.counts = {"host": 0, "ecc": 0}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        ports = [(getattr(dut, f"phy{c}_cmd_valid"), getattr(dut, f"phy{c}_cmd"),
                  getattr(dut, f"phy{c}_cmd_rank"),
                  getattr(dut, f"phy{c}_cmd_bank"),
                  getattr(dut, f"phy{c}_cmd_row")) for c in range(2)]
        shift = self.env.row_bits - 3
        edge = FallingEdge(dut.clk)
        while True:
            await edge
            for channel, (valid, name, rank, bank, row) in enumerate(ports):
                if not int(valid.value):
                    continue
                code = int(name.value)
                where = (channel, int(rank.value), int(bank.value))
                if code == ACT:
                    self.open_rows[where] = int(row.value)
                elif code in (RD, WR) and self.counting:
                    if where not in self.open_rows:
                        raise AssertionError(f"column command to {where} "
                                             "with no ACT seen")
                    ecc = self.open_rows[where] >> shift == 0x7
                    self.counts["ecc" if ecc else "host"] += 4

    async def window(self, cycles):
        await FallingEdge(self.env.dut.clk)
        self.counts = {"host": 0, "ecc": 0}
        self.counting = True
        await ClockCycles(self.env.dut.clk, cycles)
        self.counting = False
        return dict(self.counts)


async def ecc_throughput(dut, tracking, streams=None, label="ecc=on sp=0",
                         feeder=None, warmup=None, row_bits=16, setup=None):
    # The traffic of the ECC-off throughput case, reused without copying
    from test_throughput import (WARMUP, WINDOW, bring_up, close_window, feed,
                                 open_window, own_banks)

    streams = streams or own_banks
    feeder = feeder or feed
    warmup = WARMUP if warmup is None else warmup
    window = WINDOW
    label += " tracking=on" if tracking else ""
    env = TopEnv(dut, sp=0, row_bits=row_bits, dq=tracking)
    track = await bring_up(env, warmup + window + 100_000, tracking, setup)
    await env.set_ecc(True)
    counter = ColumnCounter(env)
    stop = {"done": False}
    feeders = [cocotb.start_soon(feeder(env, port, stop, env.rng, *streams(port)))
               for port in range(4)]
    await ClockCycles(dut.clk, warmup)
    await open_window(track)
    beat_task = cocotb.start_soon(env.count_beats(window))
    counts = await counter.window(window)
    beats, _ = await beat_task
    tracked = close_window(track, label)
    stop["done"] = True
    for task in feeders:
        await task
    efficiency = counts["host"] / (2.0 * window)
    every_beat = sum(beats) / (2.0 * window)
    ecc_share = counts["ecc"] / max(1, counts["host"] + counts["ecc"])
    dut._log.info("host beats %d, ECC beats %d, all beats %s over %d cycles",
                  counts["host"], counts["ecc"], beats, window)
    figures.report(f"THROUGHPUT {label} cycles={window} "
                   f"efficiency={100 * efficiency:.1f}%{tracked}")
    figures.report(f"THROUGHPUT {label} all beats cycles={window} "
                   f"efficiency={100 * every_beat:.1f}% "
                   f"fills and write-backs={100 * ecc_share:.1f}% of beats")
    await env.quiesce()
    await env.check_ecc()
    counter.task.cancel()
    await env.finish()
    assert abs(counts["host"] + counts["ecc"] - sum(beats)) <= 64, (
        f"command count {counts} and beat count {beats} disagree")
    assert efficiency >= ECC_TARGET, (
        f"efficiency {100 * efficiency:.1f}% below the "
        f"{100 * ECC_TARGET:.0f}% target")


@cocotb.test()
async def ecc_throughput_sp0(dut):
    await ecc_throughput(dut, tracking=False)


@cocotb.test()
async def ecc_throughput_sp0_tracking(dut):
    await ecc_throughput(dut, tracking=True)


@cocotb.test()
async def ecc_throughput_sp0_misses(dut):
    from test_throughput import scattered_banks

    await ecc_throughput(dut, tracking=False, streams=scattered_banks,
                         label="ecc=on sp=0 ecc_line_misses")


@cocotb.test()
async def ecc_throughput_sp0_in_order(dut):
    from test_throughput import (IN_ORDER_ROW_BITS, IN_ORDER_ROWS, MIXED_WARMUP,
                                 feed_in_order, in_order_blocks,
                                 program_in_order_sp0)

    await ecc_throughput(dut, tracking=False, streams=in_order_blocks(IN_ORDER_ROWS),
                         label="ecc=on sp=0 in order", feeder=feed_in_order,
                         warmup=MIXED_WARMUP, row_bits=IN_ORDER_ROW_BITS,
                         setup=program_in_order_sp0)


# -----------------------------------------------------------------------------
# Several ECC line misses at once
# -----------------------------------------------------------------------------
# Four 256 KB regions, one per port, each over four rows of every bank of
# both ranks, so almost every partial line and read needs its own fill
MISS_REGIONS = [(0x0C00_0000 + 0x0010_0000 * port, 0x0004_0000) for port in range(4)]

# Line bursts of one to four lines, whole or with sparse strobes
MISS_LINES = 4
MISS_DEPTH = 16


async def line_bursts(env, port, rng, count, base, span):
    driver = env.ports[port]
    pending = []
    for index in range(count):
        while len(pending) >= MISS_DEPTH:
            await pending.pop(0).done.wait()
        address = base + 0x40 * rng.randrange(span // 0x40)
        room = (0x1000 - (address & 0xFFF)) // 0x40
        length = 4 * min(rng.randint(1, MISS_LINES), room) - 1
        if rng.random() < 0.5:
            pending.append(driver.read_nowait(address, length, arid=index % 4))
        else:
            beats = tb.random_beats(rng, address, length, 4, refmodel.BURST_INCR,
                                    sparse=0.5, empty=0.0)
            pending.append(driver.write_nowait(address, beats, awid=index % 4))
    for request in pending:
        await request.done.wait()


@cocotb.test()
async def ecc_misses_random(dut):
    env = await ecc_env(dut, seed=91, sp=0, watchdog=600_000)
    await Combine(*[cocotb.start_soon(line_bursts(env, port, random.Random(91 + port), 300,
                                                  *MISS_REGIONS[port]))
                    for port in range(4)])
    await check_and_finish(env)


# One ECC line per data line of column 8k in eight rows of banks 0 to 3 on
# rank 0, 128 ECC lines per channel in one carve-out row of each of banks 4
# to 7, so the fills of the reads are row hits and follow one another. Full
# writes of column 8k + 4 share those ECC lines and put their check bytes
# into the lines being filled.
TURN_ON_ROW = 0x0600
TURN_ON_ROUNDS = 2


def turn_on_lines(offset):
    return [line_at(channel, 0, bank, TURN_ON_ROW + row, 8 * group + offset)
            for row in range(8) for group in range(4) for bank in range(4)
            for channel in range(2)]


@cocotb.test()
async def ecc_misses_after_turn_on(dut):
    env = await ecc_env(dut, seed=92, sp=0, watchdog=600_000)
    rng = env.rng
    reads = turn_on_lines(0)
    writes = turn_on_lines(4)
    for index, address in enumerate(reads + writes):
        env.ports[index % 4].write_nowait(address, full_line(rng), awid=0)
    await env.quiesce()

    for _ in range(TURN_ON_ROUNDS):
        await env.evict_ecc_lines()
        for index, address in enumerate(reads):
            env.ports[index % 2].read_nowait(address, 3, arid=index % 4)
        for index, address in enumerate(writes):
            env.ports[2 + index % 2].write_nowait(address, full_line(rng), awid=index % 4)
        await env.drain()
    await check_and_finish(env, reads + writes)
