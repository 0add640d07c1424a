# =============================================================================
# test_reset.py : reset asserted under traffic
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, Combine, FallingEdge, Timer

from pdm_tb import env as tb
from pdm_tb.env import TopEnv, run_random


@cocotb.test()
async def reset_under_traffic(dut):
    env = TopEnv(dut)
    await env.bring_up(watchdog=400_000)

    tasks = []
    for port in range(4):
        rng = random.Random(500 + port)
        tasks.append(cocotb.start_soon(run_random(
            env, port, rng, 100_000, 0x0C00_0000, 0x2000, limit=8)))
    await ClockCycles(dut.clk, 1500)

    # Assert between edges, as an asynchronous reset would
    await Timer(env.period_ps // 3, unit="ps")
    dut.rst_n.value = 0
    for task in tasks:
        task.cancel()
    env.abandon_traffic()
    await ClockCycles(dut.clk, 2)
    for channel in range(2):
        assert int(getattr(dut, f"phy{channel}_reset_n").value) == 0, (
            f"phy{channel}_reset_n high during reset")
        assert int(getattr(dut, f"phy{channel}_cke").value) == 0, (
            f"phy{channel}_cke set during reset")
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4)

    assert await env.read_reg(tb.REG_CTRL) == 0x0706
    assert await env.read_reg(tb.REG_STATUS) & tb.STATUS_INIT_DONE == 0

    await env.program()
    await env.initialize()
    await env.preload(0x0C00_0000, 0x2000)
    tasks = []
    for port in range(4):
        rng = random.Random(600 + port)
        tasks.append(cocotb.start_soon(run_random(
            env, port, rng, 150, 0x0C00_0000, 0x2000, limit=8)))
    await Combine(*tasks)
    for port in range(4):
        address = 0x0C00_0000 + 0x40 * port
        await env.ports[port].write(address, [(port + 1, 0xFFFF)] * 4)
        read = await env.ports[(port + 1) % 4].read(address, 3)
        assert read.data == [port + 1] * 4, f"port {port}: {read.data}"
    await env.finish()
