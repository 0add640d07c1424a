# =============================================================================
# test_scrub.py : pytest entry of the scrubber unit tests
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

BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "scrub"

CASES = [
    "scrub_walk_boundaries",
    "scrub_carve_start",
    "scrub_end_wrap",
    "scrub_interval_pause",
    "scrub_en_rise_reload",
    "scrub_random",
]


@pytest.fixture(scope="session")
def runner():
    simulator = BenchVerilator(public=True)
    build_once(
        simulator,
        sources=[str(ROOT / "rtl" / "pdm_scrub.v"),
                 str(ROOT / "dv" / "checkers" / "pdm_check_arm.sv"),
                 str(ROOT / "dv" / "checkers" / "pdm_scrub_checker.sv")],
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel="pdm_scrub",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"] + COVERAGE_ARGS,
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    return simulator


@pytest.mark.parametrize("name", CASES)
def test_scrub(runner, name):
    folder = BUILD / "runs" / name
    run_case(
        runner,
        name,
        folder / "results.xml",
        test_module="scrub_cases",
        hdl_toplevel="pdm_scrub",
        test_dir=folder,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+5"],
        seed=1357,
        timescale=("1ns", "1ps"),
    )
