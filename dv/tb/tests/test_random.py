# =============================================================================
# test_random.py : random traffic with and without backpressure
# =============================================================================

import random

import cocotb
from cocotb.triggers import Combine

from pdm_tb.env import TopEnv, run_random

REGIONS = [(0x0900_0000, 0x4000), (0x0900_0000, 0x800),
           (0x1234_0000, 0x2000), (0xFFFF_0000, 0x10000)]


async def random_run(dut, seed, pause=0.0, count=250):
    env = TopEnv(dut, seed=seed)
    await env.bring_up(watchdog=600_000)
    for port in range(4):
        rng = random.Random(seed * 10 + port)
        if pause:
            env.ports[port].set_backpressure(rng, aw=pause, w=pause, b=pause,
                                             ar=pause, r=pause)
    for port, (base, span) in enumerate(REGIONS):
        await env.preload(base, span, port)
    tasks = []
    for port in range(4):
        rng = random.Random(seed * 100 + port)
        base, span = REGIONS[port]
        tasks.append(cocotb.start_soon(run_random(
            env, port, rng, count, base, span, limit=10, ids=4,
            write_share=0.5, max_beats=32)))
    await Combine(*tasks)
    await env.finish()


@cocotb.test()
async def random_mixed(dut):
    await random_run(dut, seed=11)


@cocotb.test()
async def random_backpressure(dut):
    await random_run(dut, seed=12, pause=0.4)


@cocotb.test()
async def random_heavy_backpressure(dut):
    await random_run(dut, seed=13, pause=0.8, count=120)
