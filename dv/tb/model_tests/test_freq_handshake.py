# =============================================================================
# test_freq_handshake.py : pytest entry of the frequency model cases
# =============================================================================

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


@pytest.fixture(scope="module")
def runner():
    simulator = get_runner("verilator")
    simulator.build(
        sources=[str(HERE / "pdm_freq_stub.v")],
        hdl_toplevel="pdm_freq_stub",
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
        always=False,
    )
    return simulator


@pytest.mark.parametrize("name", CASES)
def test_freq(runner, name):
    folder = BUILD / "runs" / name
    run_case(
        runner,
        name,
        folder / "results.xml",
        test_module="freq_cases",
        hdl_toplevel="pdm_freq_stub",
        test_dir=folder,
        seed=1357,
        timescale=("1ns", "1ps"),
    )
