# =============================================================================
# arb_cover_cases.py : directed arbiter cases for coverage gaps
# =============================================================================

import cocotb

from arb_cases import ArbEnv, ScrubLine

# The scrub wait count saturates here, 16 bits
WAIT_MAX = (1 << 16) - 1


@cocotb.test()
async def cover_scrub_wait_saturates(dut):
    """A scrub held off for longer than the wait count can hold stays aged
    and is granted in the cycle its ready rises."""
    env = ArbEnv(dut, 38)
    await env.start(age=4)
    env.scrub_queue = [ScrubLine(env.rng) for _ in range(20)]
    env.scrub_ready = 0
    held = WAIT_MAX + 100
    await env.run(held)
    assert not env.scrub_grants, "scrub granted while its ready was low"
    assert env.aged_cycles >= held - 4, f"scrub aged in {env.aged_cycles} cycles"
    env.scrub_ready = 1
    await env.step()
    assert len(env.scrub_grants) == 1 and env.scrub_grants[0][1] == held, env.scrub_grants
    for _ in range(200):
        await env.step()
    assert len(env.scrub_grants) > 10, f"{len(env.scrub_grants)} scrub grants"
