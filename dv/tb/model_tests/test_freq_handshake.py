# =============================================================================
# test_freq_handshake.py : pytest entry of the stand-in bench cases
# =============================================================================

import fcntl
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
for folder in (HERE, HERE.parent, HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import run_case  # noqa: E402

BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "freq_stub"

CASES = [
    "freq_normal_switch",
    "freq_cycle_count_across_changes",
    "freq_missing_ack",
    "freq_missing_ready",
    "freq_late_ready",
    "freq_wrong_tag",
    "freq_no_change",
    "freq_reset_mid_change",
    "freq_sequencer_rules",
]

SWITCH_CASES = [
    "switch_up_and_down",
    "switch_abort_through_recovery",
    "switch_write_back_at_old_clock_fails",
    "switch_command_inside_the_handshake_fails",
    "switch_resume_inside_tfc_fails",
    "switch_long_handshake_cool",
    "switch_long_handshake_hot_owes_refresh",
]

CBT_CASES = [
    "cbt_session_through_the_phy",
    "cbt_pattern_inside_the_handshake_fails",
    "cbt_pattern_without_cbt_is_not_answered",
]


# Workers share one build folder, so the build is serialized with a lock
@pytest.fixture(scope="module")
def runner():
    simulator = get_runner("verilator")
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        simulator.build(
            sources=[str(HERE / "pdm_freq_stub.v")],
            hdl_toplevel="pdm_freq_stub",
            build_dir=BUILD,
            timescale=("1ns", "1ps"),
            always=False,
        )
        fcntl.flock(lock, fcntl.LOCK_UN)
    return simulator


def run_stub(runner, module, name):
    folder = BUILD / "runs" / name
    run_case(
        runner,
        name,
        folder / "results.xml",
        test_module=module,
        hdl_toplevel="pdm_freq_stub",
        test_dir=folder,
        seed=1357,
        timescale=("1ns", "1ps"),
    )


@pytest.mark.parametrize("name", CASES)
def test_freq(runner, name):
    run_stub(runner, "freq_cases", name)


@pytest.mark.parametrize("name", SWITCH_CASES)
def test_switch(runner, name):
    run_stub(runner, "switch_cases", name)


@pytest.mark.parametrize("name", CBT_CASES)
def test_cbt(runner, name):
    run_stub(runner, "cbt_cases", name)
