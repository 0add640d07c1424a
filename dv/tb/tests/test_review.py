# =============================================================================
# test_review.py : directed cases of the design review findings
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, Combine, RisingEdge

from pdm_tb import env as tb
from pdm_tb import figures, spec
from pdm_tb.env import TopEnv, run_random

WR = 3


def full_line(rng):
    return [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]


async def accepted(request, clock):
    while request.aw_cycle is None and not request.aborted:
        await RisingEdge(clock)
    return request.aw_cycle


def column_commands(env, name, start, channel, bank, col):
    return [c[0] for c in env.commands
            if c[0] >= start and c[1] == channel and c[2] == name
            and c[4] == bank and c[5] == col]


@cocotb.test()
async def review_dr1_read_and_write_after_wr_issue(dut):
    env = TopEnv(dut)
    await env.bring_up(watchdog=300_000)
    env.watch_commands()
    rng = env.rng
    line = 0x0D00_0000
    bank = (line >> 12) & 7
    col = (line >> 7) & 0x1F
    offsets = set()

    for delay in range(0, 48):
        start = env.cycle()
        first = env.ports[0].write_nowait(line, full_line(rng), awid=1)
        await accepted(first, dut.clk)
        await ClockCycles(dut.clk, delay)
        read = env.ports[1].read_nowait(line, 3, arid=2)
        second = env.ports[2].write_nowait(line, full_line(rng), awid=3)
        await Combine(first.done.wait(), read.done.wait(), second.done.wait())
        await env.ports[3].read(line, 3)
        issued = column_commands(env, WR, start, 0, bank, col)
        assert issued, f"delay {delay}: no WR seen on the PHY"
        offsets.add(read.ar_cycle - issued[0])

    covered = sorted(offsets)
    env.log.info("read AR accepted %d to %d cycles from the first WR issue",
                 covered[0], covered[-1])
    assert covered[0] <= -4 and covered[-1] >= 16, (
        f"sweep covers {covered[0]}..{covered[-1]} cycles around the WR issue")
    await env.finish()


@cocotb.test()
async def review_dr2_back_to_back_same_line(dut):
    env = TopEnv(dut)
    await env.bring_up(watchdog=300_000)
    rng = env.rng
    line = 0x0D10_0040

    for blocker_is_write in (True, False):
        for delay in range(0, 32):
            if blocker_is_write:
                blocker = env.ports[0].write_nowait(line, full_line(rng), awid=0)
                await accepted(blocker, dut.clk)
            else:
                blocker = env.ports[0].read_nowait(line, 3, arid=0)
                while blocker.ar_cycle is None:
                    await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, delay)
            for step in range(3):
                env.ports[1].read_nowait(line, 3, arid=step)
                env.ports[2].write_nowait(line, full_line(rng), awid=step)
                env.ports[3].read_nowait(line + 0x10 * step, 0, arid=step)
                offset = 0x8 * rng.randrange(8)
                value = rng.getrandbits(64) << (8 * (offset % 16))
                env.ports[0].write_nowait(line + offset, [(value, 0xFF << (offset % 16))],
                                          size=3, awid=1)
                await RisingEdge(dut.clk)
            await env.drain()
            await env.ports[1].read(line, 3)
    await env.finish()


@cocotb.test()
async def review_dr5_timing_under_refresh_and_mr4(dut):
    env = TopEnv(dut, sp=0)
    await env.start(watchdog=400_000)
    await env.program()
    block = tb.REG_SP_BASE + tb.REG_SP_STRIDE * env.sp
    await env.write_reg(block + 0x20, 400)
    await env.initialize()

    tasks = []
    for port in range(4):
        rng = random.Random(700 + port)
        tasks.append(cocotb.start_soon(run_random(
            env, port, rng, 400, 0x0E00_0000 + 0x0004_0000 * port, 0x80000,
            limit=12, max_beats=8)))
    await ClockCycles(dut.clk, 3000)
    for device in env.devices:
        device.set_temperature(6)
    await ClockCycles(dut.clk, 3000)
    for device in env.devices:
        device.set_temperature(spec.MR4_DEFAULT_CODE)
    await Combine(*tasks)
    total = sum(sum(p.commands.values()) for p in env.phys)
    env.log.info("PHY commands %s", [dict(p.commands) for p in env.phys])
    assert all(p.commands["ACT"] > 50 and p.commands["REFPB"] > 10
               for p in env.phys), "too few ACT or REFPB commands to exercise DR-5"
    assert total > 0
    await env.finish()


@cocotb.test()
async def review_dr6_page_hit_reads(dut):
    env = TopEnv(dut, sp=0)
    await env.bring_up(watchdog=60_000)
    stop = {"done": False}

    async def reader(port):
        driver = env.ports[port]
        line = 0
        while not stop["done"]:
            if driver.outstanding()[1] < 12:
                column, channel = divmod(line % 64, 2)
                address = (channel << 6) | (column << 7) | (port << 12)
                address |= (line // 64) << 16
                driver.read_nowait(address, 3, arid=port)
                line += 1
            else:
                await RisingEdge(dut.clk)

    tasks = [cocotb.start_soon(reader(port)) for port in range(4)]
    await ClockCycles(dut.clk, 1000)
    cycles = 5000
    beats, _ = await env.count_beats(cycles)
    stop["done"] = True
    for task in tasks:
        await task
    efficiency = sum(beats) / (2.0 * cycles)
    figures.report(f"THROUGHPUT reads sp=0 cycles={cycles} efficiency={100 * efficiency:.1f}%")
    await env.finish()
    assert efficiency >= 0.80, f"page-hit read efficiency {100 * efficiency:.1f}%"
