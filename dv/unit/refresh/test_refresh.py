# =============================================================================
# test_refresh.py : pytest runner of the refresh engine testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "refresh"

# The simulator's Python path is taken from this process.
for folder in (HERE, HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import COVERAGE_ARGS, BenchVerilator, build_once, run_case  # noqa: E402

TESTS = [
    "test_debt_and_rounds",
    "test_urgent_escalation",
    "test_urgent_write",
    "test_pullin",
    "test_mr4_rate",
    "test_zq_order",
    "test_load_and_quiesce",
    "test_second_init",
    "test_init_cuts_zq",
    "test_stop_after_init_fail",
    "test_single_rank",
    "test_quarter_rate_sp3",
    "test_quarter_rate_sp3_seeds",
    "test_quarter_rate_sp0",
    "test_quarter_rate_sp1",
    "test_quarter_rate_sp2",
    "test_all_bank_sp3",
    "test_urgent_drop_all_bank",
    "test_hold_off_all_bank",
    "test_postpone_below_debt",
    "test_head_yield",
    "test_refab_rank_ready",
    "test_every_rate",
    "test_hold_and_quiet",
    "test_port_commands",
    "test_port_prea_device",
    "test_freq_window",
    "test_switch_sequence",
    "test_margin_flag",
    "test_pullin_hot_traffic",
    "test_pullin_escalation",
    "test_pullin_held_at_limit",
    "test_clock_change_time",
    "test_leveling_hold",
    "test_pending_in_points",
    "test_pullin_all_bank_4x",
    "test_burst_short_session",
]
COVER_TESTS = [
    "cover_slow_rates",
    "cover_zero_mr4_interval",
    "cover_zero_zq_interval",
    "cover_derate_in_paydown",
]
# Known failures: the run must fail, and with this message
COVER_KNOWN = {}


@pytest.fixture(scope="module")
def runner():
    sim = BenchVerilator(public=True)
    build_once(
        sim,
        sources=[
            ROOT / "rtl" / "pdm_refresh_maint.v",
            ROOT / "rtl" / "pdm_refresh_rank.v",
            ROOT / "rtl" / "pdm_refresh.v",
            ROOT / "dv" / "checkers" / "pdm_check_arm.sv",
            ROOT / "dv" / "checkers" / "pdm_refresh_checker.sv",
        ],
        includes=[ROOT / "rtl" / "include"],
        hdl_toplevel="pdm_refresh",
        build_dir=BUILD,
        build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"] + COVERAGE_ARGS,
    )
    return sim


@pytest.mark.parametrize("testcase", TESTS)
def test_refresh(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        test_module="refresh_tb",
        hdl_toplevel="pdm_refresh",
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
    )


@pytest.mark.parametrize("testcase", COVER_TESTS)
def test_refresh_cover(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        expect=COVER_KNOWN.get(testcase),
        log=BUILD / testcase / "sim.log",
        test_module="refresh_cover_tb",
        hdl_toplevel="pdm_refresh",
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
    )
