# =============================================================================
# catrain_cover_tb.py : directed training cases for coverage gaps
# =============================================================================

import dataclasses

import cocotb

from catrain_env import CatEnv
from catrain_tb import FAST, Table, compare, finish, set_phy
from pdm_tb.catref import WIDTH_MAX, SweepConfig


@cocotb.test()
async def cover_full_width(dut):
    """A window over all 64 taps, whose width is reported as 63."""
    cfg = SweepConfig(**FAST)
    env = CatEnv(dut, 10)
    await env.begin(cfg)
    set_phy(env, 2)
    oracle = Table([(tap, code) for tap in range(64) for code in range(60, 69)])
    for index, min_width in enumerate((cfg.min_width, 63)):
        case_cfg = dataclasses.replace(cfg, vref_min=60, vref_max=68, min_width=min_width)
        env.configure(case_cfg)
        observed = await env.train(index % 2, oracle.passes)
        expected = compare(env, f"width 64 at MIN_WIDTH {min_width}", case_cfg, oracle,
                           observed)
        assert (expected.failed, expected.width) == (False, WIDTH_MAX), expected
    finish(env)


@cocotb.test()
async def cover_zero_patterns(dut):
    """A PATTERNS of zero sends no pattern, so every point passes and the
    result is that of an eye open everywhere, whatever the PHY would return.
    Without patterns the points are not seen on the port, so only the result
    is compared."""
    cfg = SweepConfig(vref_min=40, vref_max=72, vref_step=8, tap_step=8, patterns=0, **FAST)
    env = CatEnv(dut, 11)
    await env.begin(cfg)
    set_phy(env, 2)
    closed = Table([])
    for rank in (0, 1):
        observed = await env.train(rank, closed.passes)
        expected = compare(env, f"PATTERNS 0, rank {rank}", cfg, closed, observed, sent=False)
        assert not expected.failed and expected.width == WIDTH_MAX, expected
    finish(env)
