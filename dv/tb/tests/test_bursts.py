# =============================================================================
# test_bursts.py : burst types, sizes, lengths and strobes
# =============================================================================

import cocotb
from cocotb.triggers import Combine

from pdm_tb import refmodel
from pdm_tb.env import (
    BURST_FIXED,
    BURST_INCR,
    BURST_WRAP,
    TopEnv,
    random_beats,
)

LENGTHS = [1, 2, 3, 4, 5, 7, 8, 9, 15, 16, 17, 31, 32, 33, 64, 100, 128, 255, 256]


async def write_then_check(env, port, address, length, size, burst, beats,
                           **options):
    driver = env.ports[port]
    write = await driver.write(address, beats, burst=burst, size=size,
                               **options)
    assert write.resp == 0, f"BRESP {write.resp} at {address:#x}"
    reader = env.ports[(port + 1) % 4]
    await reader.read(address, length, burst=burst, size=size)
    lanes = refmodel.beat_lanes(address, length, size, burst)
    first = min(beat[0] for beat in lanes) & ~0x3F
    end = (max(beat[-1] for beat in lanes) + 0x40) & ~0x3F
    await reader.read(first, (end - first) // 16 - 1, size=4)


async def write_random_then_check(env, port, address, length, size, burst, sparse):
    beats = random_beats(env.rng, address, length, size, burst, sparse=sparse, empty=0.0)
    await write_then_check(env, port, address, length, size, burst, beats)


async def run_lanes(dut, watchdog, lane):
    """One lane of traffic per port, all four at once."""
    env = TopEnv(dut)
    await env.bring_up(watchdog=watchdog)
    await Combine(*[cocotb.start_soon(lane(env, port)) for port in range(4)])
    await env.finish()


@cocotb.test()
async def bursts_incr_every_size_and_length(dut):
    async def lane(env, port):
        rng = env.rng
        base = 0x0100_0000 + 0x0010_0000 * port
        for size in range(5):
            nbytes = 1 << size
            for length in LENGTHS:
                if length * nbytes > 0x1000:
                    continue
                room = 0x1000 - length * nbytes
                offset = rng.randrange(room + 1) if room else 0
                if rng.random() < 0.5:
                    offset &= ~(nbytes - 1)
                address = base + offset
                base += 0x1000
                await write_random_then_check(env, port, address, length - 1, size,
                                              BURST_INCR, 0.0)

    await run_lanes(dut, 600_000, lane)


@cocotb.test()
async def bursts_wrap_and_fixed(dut):
    async def lane(env, port):
        rng = env.rng
        base = 0x0200_0000 + 0x0010_0000 * port
        for size in range(5):
            nbytes = 1 << size
            for count in (2, 4, 8, 16):
                for start in range(count):
                    if start not in (0, 1, count // 2, count - 1):
                        continue
                    address = base + 0x40 + start * nbytes
                    base += 0x200
                    await write_random_then_check(env, port, address, count - 1, size,
                                                  BURST_WRAP, 0.2)
            for count in (1, 2, 5, 16):
                address = base + rng.randrange(0x40 - nbytes + 1)
                base += 0x200
                await write_random_then_check(env, port, address, count - 1, size,
                                              BURST_FIXED, 0.2)

    await run_lanes(dut, 400_000, lane)


@cocotb.test()
async def bursts_sparse_and_zero_strobes(dut):
    async def lane(env, port):
        rng = env.rng
        base = 0x0300_0000 + 0x0010_0000 * port
        for index in range(24):
            address = base + 0x400 * index
            full = [(rng.getrandbits(128), 0xFFFF) for _ in range(16)]
            await env.ports[port].write(address, full)
            sparse = [(rng.getrandbits(128), rng.getrandbits(16))
                      for _ in range(16)]
            line = rng.randrange(4)
            for beat in range(4 * line, 4 * line + 4):
                sparse[beat] = (sparse[beat][0], 0)
            if index % 3 == 0:
                sparse = [(value, 0) for value, _ in sparse]
            await env.ports[port].write(address, sparse)
            await env.ports[(port + 1) % 4].read(address, 15)

    await run_lanes(dut, 300_000, lane)


@cocotb.test()
async def bursts_w_before_aw(dut):
    async def lane(env, port):
        rng = env.rng
        base = 0x0400_0000 + 0x0010_0000 * port
        for lead in range(1, 25):
            address = base + 0x100 * lead + rng.randrange(16)
            length = rng.randrange(12)
            beats = random_beats(rng, address, length, 4, BURST_INCR,
                                 sparse=0.3, empty=0.0)
            env.ports[port].write_nowait(address, beats, awid=lead % 4,
                                         lead=lead)
        await env.drain()
        for lead in range(1, 25):
            await env.ports[(port + 3) % 4].read(base + 0x100 * lead, 15)

    await run_lanes(dut, 200_000, lane)


@cocotb.test()
async def bursts_exclusive_okay(dut):
    env = TopEnv(dut)
    await env.bring_up(watchdog=60_000)
    rng = env.rng

    for port in range(4):
        address = 0x0500_0000 + 0x1000 * port
        beats = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
        write = await env.ports[port].write(address, beats, lock=1, awid=5)
        assert write.resp == 0, f"exclusive write answered {write.resp}"
        read = await env.ports[port].read(address, 3, lock=1, arid=5)
        assert read.resp == [0] * 4, f"exclusive read answered {read.resp}"

    await env.finish()
