# =============================================================================
# test_fsw_dq.py : pytest runner of the sequencer's DQ training cases
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "dqtrain_fsw"

# The cases reuse the sequencer testbench, and the simulator's Python path is
# taken from this process.
for folder in (HERE, HERE.parent / "fsw", HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import COVERAGE_ARGS, BenchVerilator, build_once, run_case  # noqa: E402

SOURCES = [
    "rtl/pdm_fsw_dq.v",
    "rtl/pdm_fsw_init.v",
    "rtl/pdm_fsw_slot.v",
    "rtl/pdm_fsw_time.v",
    "rtl/pdm_fsw_status.v",
    "rtl/pdm_fsw_step.v",
    "rtl/pdm_fsw_train.v",
    "rtl/pdm_fsw_seq.v",
    "rtl/pdm_fsw.v",
    "dv/checkers/pdm_check_arm.sv",
    "dv/checkers/pdm_fsw_checker.sv",
]

TESTS = [
    "test_dq_switch_after_abort",
]


@pytest.fixture(scope="module")
def runner():
    sim = BenchVerilator(public=True)

    build_once(
        sim,
        sources=[ROOT / path for path in SOURCES],
        includes=[ROOT / "rtl" / "include"],
        hdl_toplevel="pdm_fsw",
        build_dir=BUILD,
        build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial",
                    "unique"] + COVERAGE_ARGS,
        timescale=("1ps", "1ps"),
    )
    return sim


@pytest.mark.parametrize("testcase", TESTS)
def test_fsw_dq(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        test_module="fsw_dq_cases",
        hdl_toplevel="pdm_fsw",
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
        log=BUILD / testcase / "sim.log",
    )
