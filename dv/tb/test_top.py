# =============================================================================
# test_top.py : pytest entry of the top-level cocotb tests
# =============================================================================

import fcntl
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "top"

for folder in (HERE, HERE / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
]

RANDOM_INIT = ["+verilator+rand+reset+2", "+verilator+seed+7"]

# -----------------------------------------------------------------------------
# Cases: module, cocotb test, plusargs, known failure or None
# -----------------------------------------------------------------------------
CASES = [
    ("test_smoke",      "smoke_all_ports",                         [], None),
    ("test_smoke",      "smoke_axi_master",                        [], None),
    ("test_regs_top",   "regs_reset_values",                       [], None),
    ("test_regs_top",   "regs_pslverr_unmapped",                   [], None),
    ("test_regs_top",   "regs_read_write_and_strobes",             [], None),
    ("test_regs_top",   "regs_init_interrupt",                     [], None),
    ("test_bursts",     "bursts_incr_every_size_and_length",       [], None),
    ("test_bursts",     "bursts_wrap_and_fixed",                   [], None),
    ("test_bursts",     "bursts_sparse_and_zero_strobes",          [], None),
    ("test_bursts",     "bursts_w_before_aw",                      [], None),
    ("test_bursts",     "bursts_exclusive_okay",                   [], None),
    ("test_ordering",   "ordering_ids_across_channels",            [], None),
    ("test_ordering",   "ordering_same_lines_all_ports",           [], None),
    ("test_ordering",   "ordering_rmw_against_full_writes",        [], None),
    ("test_random",     "random_mixed",                            [], None),
    ("test_random",     "random_backpressure",                     [], None),
    ("test_random",     "random_heavy_backpressure",               [], None),
    ("test_decerr",     "decerr_above_size",                       [], None),
    ("test_refresh",    "refresh_mr4_under_traffic",               [], None),
    ("test_refresh",    "refresh_one_hot_rank",                    [], None),
    ("test_reset",      "reset_under_traffic",                     [], None),
    ("test_review",     "review_dr1_read_and_write_after_wr_issue", [], None),
    ("test_review",     "review_dr2_back_to_back_same_line",       [], None),
    ("test_review",     "review_dr5_timing_under_refresh_and_mr4", [], None),
    ("test_review",     "review_dr6_page_hit_reads",               [], None),
    ("test_throughput", "throughput_sp0",                          [], None),
    ("test_smoke",      "smoke_all_ports",              RANDOM_INIT, None),
    ("test_random",     "random_mixed",                 RANDOM_INIT, None),
]


def read_file_list(path, includes, sources):
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            for folder in line[len("+incdir+"):].split("+"):
                if folder:
                    includes.append(str(ROOT / folder))
        elif line.startswith(("-f ", "-F ")):
            read_file_list(ROOT / line[3:].strip(), includes, sources)
        elif line.startswith(("-", "+")):
            raise ValueError(f"{path}: option {line!r} is not handled")
        else:
            sources.append(str(ROOT / line))


@pytest.fixture(scope="session")
def runner():
    includes = []
    sources = []
    top_list = ROOT / "rtl" / "pdm_top.f"
    if not top_list.exists():
        pytest.fail(f"{top_list} is missing, the top cannot be built")
    read_file_list(top_list, includes, sources)
    # Simulation models of the RAM macros and the bound checkers
    for extra in (ROOT / "rtl" / "sim" / "macros.f",
                  ROOT / "dv" / "checkers" / "checkers.f"):
        if extra.exists():
            read_file_list(extra, includes, sources)
    simulator = get_runner("verilator")

    # Sessions running side by side share one build folder, so the build
    # is serialized with a lock to keep them from compiling over each other.
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        simulator.build(
            sources=sources,
            includes=includes,
            hdl_toplevel="pdm_top",
            build_args=BUILD_ARGS,
            build_dir=BUILD,
            timescale=("1ns", "1ps"),
            always=False,
        )
        fcntl.flock(lock, fcntl.LOCK_UN)
    return simulator


def case_id(case):
    module, name, plusargs, _ = case
    return name + ("-randinit" if plusargs else "")


def failures(results):
    found = []
    for testcase in ElementTree.parse(results).getroot().iter("testcase"):
        for child in testcase:
            if child.tag in ("failure", "error"):
                found.append(f"{testcase.get('name')}: {child.get('message', '')}")
    return found


def params():
    out = []
    for case in CASES:
        marks = []
        if case[3]:
            marks.append(pytest.mark.xfail(strict=True, reason=case[3]))
        out.append(pytest.param(case, id=case_id(case), marks=marks))
    return out


@pytest.mark.parametrize("case", params())
def test_top(runner, case):
    module, name, plusargs, _ = case
    folder = BUILD / "runs" / case_id(case)
    results = folder / "results.xml"
    try:
        runner.test(
            test_module=module,
            testcase=name,
            hdl_toplevel="pdm_top",
            test_dir=folder,
            plusargs=plusargs,
            seed=1234,
            results_xml=str(results),
            timescale=("1ns", "1ps"),
        )
    except SystemExit as stop:
        if not results.exists():
            raise AssertionError(f"{name}: simulator exited with {stop.code} "
                                 "and wrote no results") from None
    if not results.exists():
        raise AssertionError(f"{name}: no results file")
    found = failures(results)
    ran = list(ElementTree.parse(results).getroot().iter("testcase"))
    assert ran, f"{name}: the test did not run"
    assert not found, "\n".join(found)
