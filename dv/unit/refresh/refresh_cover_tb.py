# =============================================================================
# refresh_cover_tb.py : directed refresh cases for coverage gaps
# =============================================================================

import cocotb

from refresh_tb import RATE_1X, RATE_2X, RATE_4X, RATE_DERATE, Config, start


@cocotb.test()
async def cover_slow_rates(dut):
    """Both ranks report the slow MR4 rates together, so the worse rate of the
    channel is 4X and then 2X and the interval stretches to four and two
    TREFI."""
    script = {rank: [RATE_1X, RATE_4X, RATE_4X, RATE_2X, RATE_2X, RATE_1X] for rank in (0, 1)}
    cfg = Config(mr4_en=1, mr4_interval=500, p_refpb_ready=0.5, p_sched=0.4,
                 rate_script=script, postpone=40, urgent=30)
    env = await start(dut, cfg, 41)
    seen = set()

    def note_worse(env):
        seen.add(env.model.worse)

    await env.run(9000, note_worse)
    env.check_service(400)
    assert {RATE_4X, RATE_2X} <= seen, f"worse rates seen {sorted(seen)}"
    assert env.stats["rate_changes"] >= 4, env.stats
    env.finish()


@cocotb.test()
async def cover_zero_mr4_interval(dut):
    """An MR4 interval of zero is taken as one cycle, so each poll is due as
    soon as the one before it has been sent."""
    cfg = Config(mr4_en=1, zq_en=1, mr4_interval=0, zq_interval=500, p_zql_ready=0.1,
                 p_mrr_ready=0.8, p_refpb_ready=0.5, p_sched=0.3, postpone=40, urgent=30)
    env = await start(dut, cfg, 42)
    await env.run(3000)
    env.check_service(400)
    env.finish()
    assert min(env.stats["mrr"]) >= 8, env.stats
    assert min(env.stats["zqstart"]) >= 2, env.stats


@cocotb.test()
async def cover_zero_zq_interval(dut):
    """A ZQ interval of zero is taken as one cycle, so each rank is due again
    as soon as its calibration has been taken."""
    cfg = Config(mr4_en=1, zq_en=1, mr4_interval=300, zq_interval=0, p_zql_ready=0.1,
                 p_mrr_ready=0.8, p_refpb_ready=0.5, p_sched=0.3, postpone=40, urgent=30)
    env = await start(dut, cfg, 44)
    await env.run(3000)
    env.check_service(400)
    env.finish()
    assert min(env.stats["zqstart"]) >= 8, env.stats
    assert min(env.stats["mrr"]) >= 2, env.stats


@cocotb.test()
async def cover_derate_in_paydown(dut):
    """MR4 reads go on while a switch's paydown pulls refresh in, so a rate
    that derates can arrive in the paydown and must derate at once."""
    script = {rank: [RATE_1X, RATE_1X, RATE_DERATE, RATE_DERATE, RATE_1X, RATE_1X, RATE_DERATE]
              for rank in (0, 1)}
    cfg = Config(mr4_en=1, mr4_interval=80, p_mrr_ready=0.9, p_refpb_ready=0.9,
                 p_refab_ready=0.5, p_sched=0.6, rate_script=script, postpone=40, urgent=30)
    env = await start(dut, cfg, 43)
    derated_in_paydown = 0
    for _ in range(6):
        env.pullin = 1
        for _ in range(300):
            before = env.model.derate
            await env.run(1)
            if env.model.derate and not before:
                derated_in_paydown += 1
        env.pullin = 0
        await env.run(300)
    env.check_service(400)
    env.finish()
    assert derated_in_paydown > 0, "no derating rate arrived in a paydown"
