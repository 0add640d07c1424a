# =============================================================================
# catrain_cover_tb.py : directed training cases for coverage gaps
# =============================================================================

import dataclasses

import cocotb

from catrain_env import CatEnv
from catrain_tb import FAST, Table, compare, finish, set_phy
from pdm_tb.catref import SweepConfig


@cocotb.test()
async def cover_full_width(dut):
    """A window over all 64 taps. The reference gives a width of 64, which the
    six-bit result field cannot hold."""
    cfg = SweepConfig(**FAST)
    env = CatEnv(dut, 10)
    await env.begin(cfg)
    set_phy(env, 2)
    case_cfg = dataclasses.replace(cfg, vref_min=60, vref_max=68)
    oracle = Table([(tap, code) for tap in range(64) for code in range(60, 69)])
    env.configure(case_cfg)
    observed = await env.train(0, oracle.passes)
    compare(env, "width 64", case_cfg, oracle, observed)
    finish(env)
