# =============================================================================
# test_fsw.py : pytest runner of the set-point sequencer testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "fsw"

# The simulator's Python path is taken from this process.
for folder in (HERE, HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import (  # noqa: E402
    COVERAGE_ARGS,
    BenchVerilator,
    build_once,
    run_case,
)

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
    "test_init_sequence",
    "test_init_second_start",
    "test_switch_every_pair",
    "test_switch_one_rank",
    "test_switch_long_handshake",
    "test_switch_idle_and_sparse",
    "test_switch_random",
    "test_blackout_share",
    "test_request_after_ack_low",
    "test_requests_refused_and_same",
    "test_abort_before_fspop",
    "test_timeout_window",
    "test_abort_after_fspop",
    "test_abort_drain_after_first_fspop",
    "test_fatal",
]

TRAIN_TESTS = [
    "test_train_start",
    "test_train_session_length",
    "test_train_then_switch",
    "test_train_fail",
    "test_train_fail_one_channel",
    "test_train_fail_log",
    "test_train_margin_one_channel",
    "test_train_first_attempt_log",
    "test_train_margin_done_channel",
    "test_train_fail_after_margin_end",
    "test_train_stalled_sessions",
    "test_train_refused",
    "test_train_abort",
    "test_train_fatal",
]


DQ_TESTS = [
    "test_dq_switch",
    "test_dq_switch_after_abort",
    "test_dq_switch_fail",
    "test_dq_init",
    "test_dq_retrain",
    "test_dq_retrain_zq_latch",
    "test_dq_drift_retrain",
    "test_dq_slot_vref",
    "test_dq_init_vref",
    "test_dq_train_slot_vref",
    "test_dq_end_paydown",
    "test_dq_switch_waits_for_measurement",
]


# Retraining refusals and drift limits inside sequences
DQ_RULE_TESTS = [
    ("test_dq_retrain_dqt_en_clear", None),
    ("test_dq_drift_limit_dqt_en_clear", None),
    ("test_dq_retrain_dqt_en_cleared", None),
    ("test_dq_init_dqt_en_cleared", None),
    ("test_dq_switch_refused_in_retrain", None),
    ("test_dq_drift_limit_in_sequences", None),
    ("test_dq_drift_limit_request_same_cycle", None),
    ("test_dq_drift_en_clear_releases_wait", None),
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
        build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"] + COVERAGE_ARGS,
        timescale=("1ps", "1ps"),
    )
    return sim


@pytest.mark.parametrize("testcase", TESTS)
def test_fsw(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        test_module="fsw_tb",
        hdl_toplevel="pdm_fsw",
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
    )


@pytest.mark.parametrize("testcase", TRAIN_TESTS)
def test_fsw_train(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        test_module="fsw_train_tb",
        hdl_toplevel="pdm_fsw",
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
    )


def test_fsw_recovery_window(runner):
    test_fsw(runner, "test_abort_recovery_window")


@pytest.mark.parametrize("testcase", DQ_TESTS)
def test_fsw_dq(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        test_module="fsw_dq_tb",
        hdl_toplevel="pdm_fsw",
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
    )


@pytest.mark.parametrize("testcase,known", DQ_RULE_TESTS, ids=[name for name, _ in DQ_RULE_TESTS])
def test_fsw_dq_rules(runner, testcase, known):
    folder = BUILD / testcase
    run_case(
        runner,
        testcase,
        folder / "results.xml",
        expect=known.pattern if known else None,
        log=folder / "sim.log" if known else None,
        test_module="fsw_dq_rules_tb",
        hdl_toplevel="pdm_fsw",
        test_dir=folder,
        test_args=["+verilator+rand+reset+2"],
        build_dir=BUILD,
    )
    if known:
        pytest.xfail(f"{known.reason} (failed as pinned by {known.pattern!r})")
