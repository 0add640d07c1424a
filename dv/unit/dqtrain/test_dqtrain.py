# =============================================================================
# test_dqtrain.py : pytest runner of the DQ training engine testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "dqtrain"
RTL_ROOT = Path(os.environ.get("PDM_DQTRAIN_ROOT", ROOT))
FILE_LIST = RTL_ROOT / "rtl" / "pdm_dqtrain.f"
CHECKERS = [
    ROOT / "dv" / "checkers" / "pdm_check_arm.sv",
    ROOT / "dv" / "checkers" / "pdm_dqtrain_checker.sv",
    ROOT / "dv" / "checkers" / "pdm_ram_checker.sv",
]

# The simulator's Python path is taken from this process.
for folder in (HERE, HERE.parents[1], ROOT / "dv" / "tb"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import COVERAGE_ARGS, BenchVerilator, build_once, read_file_list, run_case  # noqa: E402

TESTS = [
    "test_accuracy",
    "test_random_settings",
    "test_permit_lead",
    "test_refresh_in_point",
    "test_refresh_at_leveling_exit",
    "test_closed_lanes",
    "test_retry_passes",
    "test_leveling_sessions",
    "test_leveling_long_settle",
    "test_baseline_pullin",
    "test_run_drops",
    "test_reset_mid_training",
    "test_restart_mid_training",
    "test_baseline_given_up",
    "test_empty_code_range",
    "test_no_patterns",
    "test_write_no_common_code",
]


@pytest.fixture(scope="module")
def runner():
    sources, includes = read_file_list(FILE_LIST, RTL_ROOT)
    missing = [str(path) for path in CHECKERS if not path.is_file()]
    assert not missing, f"missing checkers: {missing}"
    sim = BenchVerilator(public=True)

    build_once(
        sim,
        sources=sources + CHECKERS + [HERE / "pdm_dqtrain_unit_top.sv"],
        includes=includes or [RTL_ROOT / "rtl" / "include"],
        hdl_toplevel="pdm_dqtrain_unit_top",
        build_dir=BUILD,
        build_args=["--assert", "-Wno-fatal", "-Wno-DECLFILENAME", "--x-assign", "unique",
                    "--x-initial", "unique"] + COVERAGE_ARGS,
    )
    return sim


@pytest.mark.parametrize("testcase", TESTS)
def test_dqtrain(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        test_module="dqtrain_tb",
        hdl_toplevel="pdm_dqtrain_unit_top",
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
        log=BUILD / testcase / "sim.log",
    )
