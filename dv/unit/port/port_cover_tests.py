# =============================================================================
# port_cover_tests.py : directed port cases for coverage gaps
# =============================================================================

import cocotb

from port_model import ModelError
from port_tests import SEED, report, run_raw


@cocotb.test()
async def cover_decerr_one_rank_rows15(dut):
    """One rank and 15 row bits: bursts above 1 GB answer DECERR."""
    env = await run_raw(dut, SEED + 20, 250, (0, 1, 0),
                        dict(ids=8, above=0.3, far=0.2, max_len=24))
    if not env.decerr_seen:
        raise ModelError("no DECERR line was produced")
    report(env, "cover_decerr_one_rank_rows15", ["b_resp3", "r_resp3", "b_resp0", "r_resp0"])
