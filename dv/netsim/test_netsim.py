# =============================================================================
# test_netsim.py : top-level cocotb case on the synthesized netlist
# =============================================================================

import os
import sys
import time
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "netsim"
TB = ROOT / "dv" / "tb"

for folder in (TB, TB / "tests", TB.parent):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import run_case  # noqa: E402

# Cases of the top-level bench run on the netlist: module and cocotb test
CASES = [
    ("test_smoke", "smoke_all_ports"),
]


def required_file(variable):
    value = os.environ.get(variable, "")
    if not value:
        pytest.fail(f"{variable} is not set")
    path = Path(value)
    if not path.is_file():
        pytest.fail(f"{variable} names {path}, which is missing")
    return path


# The checkers are bound to RTL modules, which the netlist no longer holds,
# so only the cell and macro models join it.
@pytest.fixture(scope="session")
def runner():
    netlist = required_file("PDM_NETSIM_NETLIST")
    cells = os.environ.get("PDM_NETSIM_CELLS", "").split()
    if not cells:
        pytest.fail("PDM_NETSIM_CELLS names no cell model")
    for cell in cells:
        if not Path(cell).is_file():
            pytest.fail(f"cell model {cell} is missing")
    macros = sorted((ROOT / "rtl" / "sim").glob("fakeregfile_*.v"))
    if not macros:
        pytest.fail("no macro model in rtl/sim")

    simulator = get_runner("icarus")
    start = time.monotonic()
    simulator.build(
        sources=[netlist, *cells, *macros],
        hdl_toplevel="pdm_top",
        build_args=["-Wno-timescale"],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
        always=True,
        log_file=BUILD / "build.log",
    )
    print(f"netsim: build took {time.monotonic() - start:.0f} s")
    return simulator


@pytest.mark.parametrize("case", CASES, ids=[name for _, name in CASES])
def test_netlist(runner, case):
    module, name = case
    folder = BUILD / "runs" / name
    start = time.monotonic()
    run_case(
        runner,
        name,
        folder / "results.xml",
        log=folder / "sim.log",
        test_module=module,
        hdl_toplevel="pdm_top",
        test_dir=folder,
        seed=1234,
        timescale=("1ns", "1ps"),
    )
    print(f"netsim: {name} took {time.monotonic() - start:.0f} s")
