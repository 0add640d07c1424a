# =============================================================================
# test_random.py : random traffic with and without backpressure
# =============================================================================

import cocotb

from pdm_tb.env import TopEnv, random_ports, set_pauses

REGIONS = [(0x0900_0000, 0x4000), (0x0900_0000, 0x800),
           (0x1234_0000, 0x2000), (0xFFFF_0000, 0x10000)]


async def random_run(dut, seed, pause=0.0, count=250):
    env = TopEnv(dut, seed=seed)
    await env.bring_up(watchdog=600_000)
    if pause:
        set_pauses(env, seed, pause)
    for port, (base, span) in enumerate(REGIONS):
        await env.preload(base, span, port)
    await random_ports(env, seed, REGIONS, count)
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
