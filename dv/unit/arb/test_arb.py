# =============================================================================
# test_arb.py : pytest entry of the line arbiter unit tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
for folder in (HERE, HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import run_case  # noqa: E402

BUILD = Path(os.environ.get("PDM_ARB_BUILD_DIR",
                            Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "arb"))

CASES = [
    "arb_qos_order",
    "arb_aging_bound",
    "arb_write_window",
    "arb_random",
]


@pytest.fixture(scope="session")
def runner():
    simulator = get_runner("verilator")
    simulator.build(
        sources=[str(ROOT / "rtl" / "pdm_arb.v"),
                 str(ROOT / "dv" / "checkers" / "pdm_arb_checker.sv"),
                 str(ROOT / "dv" / "checkers" / "pdm_arbif_checker.sv")],
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel="pdm_arb",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
        always=True,
    )
    return simulator


@pytest.mark.parametrize("name", CASES)
def test_arb(runner, name):
    folder = BUILD / "runs" / name
    run_case(
        runner,
        name,
        folder / "results.xml",
        test_module="arb_cases",
        hdl_toplevel="pdm_arb",
        test_dir=folder,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+3"],
        seed=2468,
        timescale=("1ns", "1ps"),
    )
