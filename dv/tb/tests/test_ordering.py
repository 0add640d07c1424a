# =============================================================================
# test_ordering.py : per-ID order and same-address traffic
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, Combine

from pdm_tb.env import BURST_FIXED, BURST_INCR, TopEnv, run_random


@cocotb.test()
async def ordering_ids_across_channels(dut):
    env = TopEnv(dut)
    await env.bring_up(watchdog=200_000)
    rng = env.rng

    # Preload so that reads return known data
    for port in range(4):
        base = 0x0600_0000 + 0x0004_0000 * port
        for row in range(4):
            address = base + 0x10000 * row
            beats = [(rng.getrandbits(128), 0xFFFF) for _ in range(64)]
            env.ports[port].write_nowait(address, beats, awid=row)
    await env.drain()

    # Row hits and misses on both channels give the scheduler room to reorder
    for port in range(4):
        base = 0x0600_0000 + 0x0004_0000 * port
        for index in range(48):
            row = rng.randrange(4)
            line = rng.randrange(16)
            address = base + 0x10000 * row + 0x40 * line
            length = rng.choice((0, 3, 3, 7))
            env.ports[port].read_nowait(address, length, arid=index % 3)
    await env.drain()
    await env.finish()


@cocotb.test()
async def ordering_same_lines_all_ports(dut):
    env = TopEnv(dut)
    await env.bring_up(watchdog=300_000)
    await env.preload(0x0700_0000, 0x100)

    tasks = []
    for port in range(4):
        rng = random.Random(100 + port)
        tasks.append(cocotb.start_soon(run_random(
            env, port, rng, 150, 0x0700_0000, 0x100, limit=6, ids=3,
            write_share=0.6, max_beats=8, bursts=(BURST_INCR, BURST_FIXED))))
    await Combine(*tasks)

    # Once quiet, the first full read settles each line and the others must agree
    await env.drain()
    for line in range(0x0700_0000, 0x0700_0100, 0x40):
        for port in range(4):
            await env.ports[port].read(line, 3)
    await env.finish()


@cocotb.test()
async def ordering_rmw_against_full_writes(dut):
    env = TopEnv(dut)
    await env.bring_up(watchdog=300_000)
    rng = env.rng
    lines = [0x0800_0000 + 0x40 * index for index in (0, 1, 32, 33)]
    await env.preload(0x0800_0000, 0x880)

    async def hammer(port):
        driver = env.ports[port]
        for step in range(60):
            line = rng.choice(lines)
            kind = rng.randrange(3)
            if kind == 0:
                beats = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
                driver.write_nowait(line, beats, awid=step % 2)
            elif kind == 1:
                offset = rng.randrange(64)
                value = rng.getrandbits(8) << (8 * (offset % 16))
                beat = [(value, 1 << (offset % 16))]
                driver.write_nowait(line + offset, beat, size=0, awid=2)
            else:
                driver.read_nowait(line, 3, arid=step % 4)
            if rng.random() < 0.5:
                await ClockCycles(dut.clk, rng.randint(1, 6))

    await Combine(*[cocotb.start_soon(hammer(port)) for port in range(4)])
    await env.drain()
    for port in range(4):
        for line in lines:
            await env.ports[port].read(line, 3)
    await env.finish()
