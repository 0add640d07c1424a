# =============================================================================
# test_dqdrift.py : pytest entry of the drift tracker unit tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
for folder in (HERE, HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import COVERAGE_ARGS, BenchVerilator, build_once, run_case  # noqa: E402

BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "dqdrift"

CASES = [
    "dqdrift_interval_order",
    "dqdrift_correction_random",
    "dqdrift_clamp_and_limit",
    "dqdrift_quiesce_drop",
    "dqdrift_trainer_requests",
    "dqdrift_contention",
    "dqdrift_one_rank",
    "dqdrift_reset_mid_measurement",
    "dqdrift_late_stop",
    "dqdrift_overlap_rows",
    "dqdrift_run_spacing",
    "dqdrift_late_bound",
    "dqdrift_run_write_mid_measurement",
    "dqdrift_baseline_late",
    "dqdrift_tmrw_write_mid_set_point",
    "dqdrift_enable_clear_mid_measurement",
]

# Random initial state, each case on two seeds
SEEDS = [1, 2]


@pytest.fixture(scope="session")
def runner():
    simulator = BenchVerilator(public=True)
    build_once(
        simulator,
        sources=[str(ROOT / "rtl" / "pdm_dqdrift.v"),
                 str(ROOT / "dv" / "checkers" / "pdm_check_arm.sv"),
                 str(ROOT / "dv" / "checkers" / "pdm_dqdrift_checker.sv")],
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel="pdm_dqdrift",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"] + COVERAGE_ARGS,
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    return simulator


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("name", CASES)
def test_dqdrift(runner, name, seed):
    folder = BUILD / "runs" / f"{name}-seed{seed}"
    run_case(
        runner,
        name,
        folder / "results.xml",
        test_module="dqdrift_cases",
        hdl_toplevel="pdm_dqdrift",
        test_dir=folder,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        seed=1357 + seed,
        timescale=("1ns", "1ps"),
    )
