# =============================================================================
# test_port.py : pytest runner of the port unit tests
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

BUILD = Path(os.environ.get("PDM_PORT_BUILD")
             or Path(os.environ.get("PDM_BUILD_DIR") or ROOT / "build") / "port")

RTL = [
    "rtl/pdm_port.v",
    "rtl/pdm_port_wr.v",
    "rtl/pdm_port_rd.v",
    "rtl/pdm_port_rob.v",
    "rtl/pdm_port_beat.v",
    "rtl/pdm_port_decode.v",
    "rtl/pdm_port_wrap.v",
    "rtl/wrap/pdm_fifo.v",
    "rtl/wrap/pdm_ram_1r1w.v",
    "rtl/sim/fakeregfile_64x64.v",
    "rtl/sim/fakeregfile_128x64.v",
]
CHECKERS = [
    "dv/checkers/pdm_check_arm.sv",
    "dv/checkers/pdm_axi_checker.sv",
    "dv/checkers/pdm_port_checker.sv",
    "dv/checkers/pdm_fifo_checker.sv",
    "dv/checkers/pdm_ram_checker.sv",
]
TESTS = ["raw_mixed", "raw_decerr", "raw_ordering", "carve_ecc_on", "carve_ecc_on_rows16",
         "carve_ecc_off", "slverr_lines", "master_incr", "throughput", "w_ahead_of_held_aw",
         "wrap_lines", "wrap_throughput", "wrap_park_after_other_start"]
COVER_TESTS = ["cover_decerr_one_rank_rows15"]


@pytest.fixture(scope="module")
def runner():
    sources = [ROOT / name for name in RTL + CHECKERS]
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"missing sources: {missing}"
    sim = BenchVerilator(public=True)
    build_once(
        sim,
        sources=sources,
        includes=[ROOT / "rtl/include"],
        hdl_toplevel="pdm_port",
        parameters={"AXI_ID_WIDTH": 6, "PORT_INDEX": 2},
        build_args=["--assert", "-Wno-fatal",
                    "--x-initial", "unique", "--x-assign", "unique"] + COVERAGE_ARGS,
        build_dir=BUILD,
    )
    return sim


@pytest.mark.parametrize("testcase", TESTS)
def test_port(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        hdl_toplevel="pdm_port",
        test_module="port_tests",
        build_dir=BUILD,
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", ""),
                   "PORT_TRACE": os.environ.get("PORT_TRACE", "")},
    )


@pytest.mark.parametrize("testcase", COVER_TESTS)
def test_port_cover(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        hdl_toplevel="pdm_port",
        test_module="port_cover_tests",
        build_dir=BUILD,
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")},
    )
