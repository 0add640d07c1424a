# =============================================================================
# fsw_dq_cases.py : sequencer cases of DQ training after an abort
# =============================================================================

import cocotb

from fsw_dq_tb import check_training, dq_boot, dq_switch
from fsw_env import BenchError
from fsw_tb import INIT_LIMIT, quick

DQ_LIMIT = 20000


@cocotb.test()
async def test_dq_switch_after_abort(dut):
    """A switch that follows the abort of a failed DQ training trains its own
    untrained target."""
    env = await dq_boot(dut, seed=91, fails=((0, 0, 1), (0, 0, 2)), recovery=0)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    env.dqt_en = 1
    old = env.out["run_sp"]

    # Both attempts of rank 0 fail on channel 0 at SP2
    start = await dq_switch(env, 2, quick(), quick(), quick())
    for _ in range(DQ_LIMIT):
        await env.step()
        if env.out["traffic_en"] and env.out["run_sp"] == old:
            break
    else:
        raise BenchError("no return to the old set point")
    await env.run(8)
    if not env.find("irq_abort", start) or env.find("dqt_commit", start):
        env.error("failed training of SP2 did not abort, or committed")

    # The next target has no valid results either
    env.trainer[0].fails.clear()
    target = 1 if old != 1 else 0
    start = await dq_switch(env, target, quick())
    if not env.find("irq_done", start) or env.out["run_sp"] != target:
        env.error(f"switch to SP{target} did not end at its target")
    if not env.find("dqt_start", start):
        env.error(f"switch to the untrained SP{target} after the abort trained no DQ")
    else:
        check_training(env, start, target)
    env.finish()
