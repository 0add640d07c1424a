# =============================================================================
# test_refresh.py : refresh and MR4 derating under traffic
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from pdm_tb import env as tb
from pdm_tb import spec
from pdm_tb.env import TopEnv, run_random

# Device MR4 codes and the project rate that MR4_STATUS must show
STEPS = [
    ("hot",    [5, 5, 5, 5]),
    ("derate", [6, 6, 6, 6]),
    ("cool",   [3, 3, 3, 3]),
]

# One hot rank sets the rate of its channel
MIXED = [
    ("mixed",  [3, 7, 3, 3]),
    ("cool",   [3, 3, 3, 3]),
]


def expected_status(codes):
    value = 0
    for index, code in enumerate(codes):
        value |= spec.decode_ref_rate(code) << (4 * index)
    return value


def set_codes(env, codes):
    for channel, device in enumerate(env.devices):
        for rank in range(2):
            device.set_temperature(codes[2 * channel + rank], rank=rank)


async def temperature_steps(dut, steps, check_counts):
    env = TopEnv(dut)
    await env.bring_up(watchdog=400_000)
    interval = spec.timing_registers(env.sp)["MR4_INTERVAL"]
    settle = 3 * interval + 200

    await ClockCycles(dut.clk, settle)
    status = await env.read_reg(tb.REG_MR4_STATUS)
    start_codes = [spec.MR4_DEFAULT_CODE] * 4
    assert status == expected_status(start_codes), f"MR4_STATUS {status:#06x} after init"
    irq_status = await env.read_reg(tb.REG_IRQ_STATUS)
    assert not irq_status & tb.IRQ_MR4, (
        f"IRQ_STATUS {irq_status:#x}: MR4 raised with every rank still at RATE_1X")
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_MR4)
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_MR4)

    tasks = []
    for port in range(4):
        rng = random.Random(300 + port)
        base = 0x0B00_0000 + 0x0100_0000 * port
        tasks.append(cocotb.start_soon(run_random(
            env, port, rng, 100_000, base, 0x40000, limit=6, max_beats=16)))

    refreshes = {}
    for name, codes in steps:
        set_codes(env, codes)
        await ClockCycles(dut.clk, settle)
        status = await env.read_reg(tb.REG_MR4_STATUS)
        want = expected_status(codes)
        assert status == want, f"{name}: MR4_STATUS {status:#06x}, expected {want:#06x}"
        irq_status = await env.read_reg(tb.REG_IRQ_STATUS)
        assert irq_status & tb.IRQ_MR4, f"{name}: IRQ_STATUS {irq_status:#x} without MR4"
        assert int(dut.irq.value) == 1, f"{name}: irq low with MR4 pending"
        await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_MR4)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 0, f"{name}: irq high after W1C"

        before = sum(p.commands["REFPB"] + 8 * p.commands["REFAB"] for p in env.phys)
        await ClockCycles(dut.clk, 4 * interval)
        after = sum(p.commands["REFPB"] + 8 * p.commands["REFAB"] for p in env.phys)
        refreshes[name] = after - before
        env.log.info("%s: %d bank refreshes in %d cycles", name, after - before,
                     4 * interval)

    if check_counts:
        assert refreshes["hot"] > 2 * refreshes["cool"], (
            f"refresh count hot {refreshes['hot']} not above twice cool "
            f"{refreshes['cool']}")

    for task in tasks:
        task.cancel()
    await env.finish()


@cocotb.test()
async def refresh_mr4_under_traffic(dut):
    await temperature_steps(dut, STEPS, check_counts=True)


@cocotb.test()
async def refresh_one_hot_rank(dut):
    await temperature_steps(dut, MIXED, check_counts=False)
