# =============================================================================
# test_arb.py : pytest entry of the line arbiter unit tests
# =============================================================================

import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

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


def failures(results):
    found = []
    for testcase in ElementTree.parse(results).getroot().iter("testcase"):
        for child in testcase:
            if child.tag in ("failure", "error"):
                found.append(f"{testcase.get('name')}: {child.get('message', '')}")
    return found


@pytest.mark.parametrize("name", CASES)
def test_arb(runner, name):
    folder = BUILD / "runs" / name
    results = folder / "results.xml"
    if results.exists():
        results.unlink()
    try:
        runner.test(
            test_module="arb_cases",
            testcase=name,
            hdl_toplevel="pdm_arb",
            test_dir=folder,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+3"],
            seed=2468,
            results_xml=str(results),
            timescale=("1ns", "1ps"),
        )
    except SystemExit as stop:
        if not results.exists():
            raise AssertionError(f"{name}: simulator exited with {stop.code} "
                                 "and wrote no results") from None
    assert results.exists(), f"{name}: no results file"
    ran = list(ElementTree.parse(results).getroot().iter("testcase"))
    assert ran, f"{name}: the test did not run"
    found = failures(results)
    assert not found, "\n".join(found)
