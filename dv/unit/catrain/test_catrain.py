# =============================================================================
# test_catrain.py : pytest runner of the CA training engine testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "catrain"
RTL_ROOT = Path(os.environ.get("PDM_CATRAIN_ROOT", ROOT))
FILE_LIST = RTL_ROOT / "rtl" / "pdm_catrain.f"
CHECKERS = [
    ROOT / "dv" / "checkers" / "pdm_check_arm.sv",
    ROOT / "dv" / "checkers" / "pdm_catrain_checker.sv",
    ROOT / "dv" / "checkers" / "pdm_ram_checker.sv",
]

# The simulator's Python path is taken from this process.
for folder in (HERE, HERE.parents[1], ROOT / "dv" / "tb"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import COVERAGE_ARGS, BenchVerilator, build_once, read_file_list, run_case  # noqa: E402

TESTS = [
    "test_exact_random_eyes",
    "test_tie_rules",
    "test_random_tables",
    "test_accuracy",
    "test_margin_stops",
    "test_stalled_sessions",
    "test_restart_clears_place",
    "test_start_after_abort",
    "test_closed_and_narrow",
    "test_attempt_fail_pulse",
    "test_settle_and_rate",
    "test_reset_mid_sweep",
    "test_sweep_corners",
    "test_delay_released_between_sessions",
]
COVER_TESTS = [
    "cover_full_width",
    "cover_zero_patterns",
]
# Known failures: the run must fail, and with this message
COVER_KNOWN = {}


@pytest.fixture(scope="module")
def runner():
    sources, includes = read_file_list(FILE_LIST, RTL_ROOT)
    missing = [str(path) for path in CHECKERS if not path.is_file()]
    assert not missing, f"missing checkers: {missing}"
    sim = BenchVerilator(public=True)

    build_once(
        sim,
        sources=sources + CHECKERS + [HERE / "pdm_catrain_unit_top.sv"],
        includes=includes or [RTL_ROOT / "rtl" / "include"],
        hdl_toplevel="pdm_catrain_unit_top",
        build_dir=BUILD,
        build_args=["--assert", "-Wno-fatal", "-Wno-DECLFILENAME", "--x-assign", "unique",
                    "--x-initial", "unique"] + COVERAGE_ARGS,
    )
    return sim


@pytest.mark.parametrize("testcase", TESTS)
def test_catrain(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        test_module="catrain_tb",
        hdl_toplevel="pdm_catrain_unit_top",
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
        log=BUILD / testcase / "sim.log",
    )


def test_catrain_full_code_table(runner):
    test_catrain(runner, "test_full_code_table")


@pytest.mark.parametrize("testcase", COVER_TESTS)
def test_catrain_cover(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        expect=COVER_KNOWN.get(testcase),
        test_module="catrain_cover_tb",
        hdl_toplevel="pdm_catrain_unit_top",
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
        log=BUILD / testcase / "sim.log",
    )
