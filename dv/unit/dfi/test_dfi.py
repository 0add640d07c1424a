# =============================================================================
# test_dfi.py : pytest entry of the DFI unit ECC datapath tests
# =============================================================================

import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

# The machine is shared, so the model build keeps to two jobs.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "dfi"

RTL = ["pdm_dfi.v", "pdm_dfi_check.v", "pdm_dfi_merge.v", "pdm_dfi_rdret.v", "pdm_dfi_wdata.v",
       "pdm_ecc_dec.v", "pdm_ecc_enc.v"]

CASES = [
    "dfi_encode_writes",
    "dfi_decode_reads",
    "dfi_poison_reads",
    "dfi_rmw_merge",
    "dfi_rmw_covered_errors",
    "dfi_fill_beats",
    "dfi_writeback_lines",
    "dfi_mixed_ecc_traffic",
    "dfi_ecc_off_plain",
]


@pytest.fixture(scope="session")
def runner():
    simulator = get_runner("verilator")
    simulator.build(
        sources=[str(ROOT / "rtl" / name) for name in RTL] +
        [str(ROOT / "rtl" / "wrap" / "pdm_fifo.v"),
         str(ROOT / "rtl" / "wrap" / "pdm_ram_1r1w.v"),
         str(ROOT / "rtl" / "sim" / "fakeregfile_128x64.v"),
         str(ROOT / "rtl" / "sim" / "fakeregfile_64x64.v"),
         str(ROOT / "dv" / "checkers" / "pdm_dfi_checker.sv"),
         str(ROOT / "dv" / "checkers" / "pdm_phyif_checker.sv"),
         str(ROOT / "dv" / "checkers" / "pdm_fifo_checker.sv"),
         str(ROOT / "dv" / "checkers" / "pdm_ram_checker.sv")],
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel="pdm_dfi",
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
def test_dfi(runner, name):
    folder = BUILD / "runs" / name
    results = folder / "results.xml"
    if results.exists():
        results.unlink()
    try:
        runner.test(
            test_module="dfi_cases",
            testcase=name,
            hdl_toplevel="pdm_dfi",
            test_dir=folder,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+3"],
            seed=1357,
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
