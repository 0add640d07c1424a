# =============================================================================
# test_ordering.py : per-ID order and same-address traffic
# =============================================================================

import random

from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, Combine, RisingEdge

from pdm_tb import refmodel
from pdm_tb.env import BURST_FIXED, BURST_INCR, BURST_WRAP, FULL_STROBE, TopEnv, run_random

RD = 2
WR = 3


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


# -----------------------------------------------------------------------------
# WRAP bursts that enter their first line twice
# -----------------------------------------------------------------------------
# Each 256-byte window starts a 16-beat WRAP burst 16 to 48 bytes into its
# first line, so the burst leaves that line and comes back to it at its end.
# The windows lie on rank 0 with distinct banks and columns, so the command
# monitor tells their lines apart without the row.
WRAP_BASE = 0x0A00_0000
WRAP_WINDOWS = 24
WRAP_OFFSETS = (16, 32, 48)
RACE_DEPTH = 4
RACE_LEAD = 8


def wrap_windows():
    for index in range(WRAP_WINDOWS):
        bank = index % 8
        column = 2 * (index // 8)
        window = WRAP_BASE | (bank << 12) | (column << 7)
        yield window, WRAP_OFFSETS[index % len(WRAP_OFFSETS)]


def window_lines(window):
    return [window + 0x40 * index for index in range(4)]


async def racer(env, port, line, stop, write):
    """Full-line INCR reads or writes of one line, RACE_DEPTH in flight."""
    driver = env.ports[port]
    rng = env.rng
    step = 0
    while not stop["done"]:
        writes, reads = driver.outstanding()
        if write and writes < RACE_DEPTH:
            beats = [(rng.getrandbits(128), FULL_STROBE) for _ in range(4)]
            driver.write_nowait(line, beats, awid=step % 4)
            step += 1
        elif not write and reads < RACE_DEPTH:
            driver.read_nowait(line, 3, arid=step % 4)
            step += 1
        else:
            await RisingEdge(env.dut.clk)


def column_commands(env, code):
    """Column commands of one kind per (channel, rank, bank, column)."""
    counts = Counter()
    for _, channel, name, rank, bank, column in env.commands:
        if name == code:
            counts[channel, rank, bank, column] += 1
    return counts


async def wrap_race(dut, wrap_write):
    """Port 0 sends a WRAP burst into every window while port 1 reads or
    writes the window's first line, and every line of the burst must take
    exactly one column command of the burst's kind."""
    env = TopEnv(dut)
    await env.bring_up(watchdog=300_000)
    rng = env.rng
    windows = list(wrap_windows())
    for window, _ in windows:
        beats = [(rng.getrandbits(128), FULL_STROBE) for _ in range(16)]
        env.ports[2].write_nowait(window, beats, awid=2)
    await env.drain()

    env.watch_commands()
    for window, offset in windows:
        stop = {"done": False}
        task = cocotb.start_soon(racer(env, 1, window, stop, write=not wrap_write))
        await ClockCycles(dut.clk, RACE_LEAD)
        if wrap_write:
            beats = [(rng.getrandbits(128), FULL_STROBE) for _ in range(16)]
            await env.ports[0].write(window + offset, beats, burst=BURST_WRAP)
        else:
            await env.ports[0].read(window + offset, 15, burst=BURST_WRAP)
        await ClockCycles(dut.clk, RACE_LEAD)
        stop["done"] = True
        await task
        await env.drain()
    await ClockCycles(dut.clk, 16)
    env.command_task.cancel()

    code, kind = (WR, "write") if wrap_write else (RD, "read")
    counts = column_commands(env, code)
    wrong = []
    for window, offset in windows:
        for line in window_lines(window):
            channel, rank, bank, _, column = refmodel.decode(line)
            taken = counts[channel, rank, bank, column]
            if taken != 1:
                wrong.append(f"line {line:#x} of a WRAP {kind} burst from "
                             f"{window + offset:#x} took {taken} "
                             f"{'WR' if wrap_write else 'RD'} commands")
    assert not wrong, f"{len(wrong)} lines not moved by one access: " + \
        "; ".join(wrong[:6])
    await env.finish()


@cocotb.test()
async def ordering_wrap_write_line_once(dut):
    await wrap_race(dut, wrap_write=True)


@cocotb.test()
async def ordering_wrap_read_line_once(dut):
    await wrap_race(dut, wrap_write=False)
