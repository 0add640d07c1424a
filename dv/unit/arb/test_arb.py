# =============================================================================
# test_arb.py : pytest entry of the line arbiter unit tests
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

BUILD = Path(os.environ.get("PDM_ARB_BUILD_DIR",
                            Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "arb"))

CASES = [
    "arb_qos_order",
    "arb_aging_bound",
    "arb_write_window",
    "arb_random",
]

# pdm_arbif_checker knows only the eight host sources and takes every scrub
# grant for a request without a grant, so the scrub cases are built without
# it. pdm_arb_checker covers the scrub grant and its request.
SCRUB_CASES = [
    "arb_scrub_idle",
    "arb_scrub_aging",
    "arb_scrub_beats",
    "arb_scrub_ready_low",
    "arb_scrub_random",
]

CHECKERS = ROOT / "dv" / "checkers"
SCRUB_BUILD = BUILD.with_name(BUILD.name + "_scrub")


def build(folder, checkers):
    simulator = BenchVerilator(public=True)
    build_once(
        simulator,
        sources=[str(ROOT / "rtl" / "pdm_arb.v")] + [str(CHECKERS / name) for name in checkers],
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel="pdm_arb",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"] + COVERAGE_ARGS,
        build_dir=folder,
        timescale=("1ns", "1ps"),
    )
    return simulator


@pytest.fixture(scope="session")
def runner():
    return build(BUILD, ["pdm_check_arm.sv", "pdm_arb_checker.sv", "pdm_arbif_checker.sv"])


@pytest.fixture(scope="session")
def scrub_runner():
    return build(SCRUB_BUILD, ["pdm_check_arm.sv", "pdm_arb_checker.sv"])


def run(runner, name, folder):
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


@pytest.mark.parametrize("name", CASES)
def test_arb(runner, name):
    run(runner, name, BUILD / "runs" / name)


@pytest.mark.parametrize("name", SCRUB_CASES)
def test_arb_scrub(scrub_runner, name):
    run(scrub_runner, name, SCRUB_BUILD / "runs" / name)


COVER_CASES = ["cover_scrub_wait_saturates"]


@pytest.mark.parametrize("name", COVER_CASES)
def test_arb_cover(scrub_runner, name):
    folder = SCRUB_BUILD / "runs" / name
    run_case(
        scrub_runner,
        name,
        folder / "results.xml",
        test_module="arb_cover_cases",
        hdl_toplevel="pdm_arb",
        test_dir=folder,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+3"],
        seed=2468,
        timescale=("1ns", "1ps"),
    )
