# =============================================================================
# test_regs.py : pytest entry of the register block unit tests
# =============================================================================

import os
import re
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("PDM_REGS_BUILD_DIR",
                            Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "regs"))

for folder in (HERE, HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import run_case  # noqa: E402

CASES = [
    "regs_reset_values",
    "regs_read_write_masks",
    "regs_strobes",
    "regs_unmapped_pslverr",
    "regs_init_start",
    "regs_irq_w1c",
    "regs_decerr_log",
    "regs_status_and_mr4",
    "regs_set_point_views",
    "regs_ecc_reports",
    "regs_ecc_irq",
    "regs_ecc_ctrl",
    "regs_fsw_req",
    "regs_fsw_status",
    "regs_fsw_irq",
    "regs_ca_delay_trefi_views",
    "regs_cat_start",
    "regs_cat_status",
    "regs_cat_commit",
    "regs_cat_commit_wins",
    "regs_cat_irq",
    "regs_ecc_first_and_clear",
    "regs_ecc_limit",
    "regs_scrub_logs",
    "regs_training_fail_log",
    "regs_fsw_logs",
    "regs_ref_debt",
    "regs_init_refused",
]

# -----------------------------------------------------------------------------
# C header against the Verilog include
# -----------------------------------------------------------------------------
VH_LINE = re.compile(r"^\s*localparam\s+(?:integer|\[\d+:\d+\])\s+(\w+)\s*=\s*([^;]+);")
H_LINE = re.compile(r"^\s*#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")


def verilog_value(text):
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"\d+'([hdb])([0-9A-Fa-f]+)", text)
    if sized:
        return int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
    return int(text, 0)


def test_header_matches_include():
    include = {}
    for line in (ROOT / "rtl" / "include" / "pdm_regs.vh").read_text().splitlines():
        match = VH_LINE.match(line)
        if match:
            include[match.group(1)] = verilog_value(match.group(2))
    header = {}
    for line in (ROOT / "sw" / "pdm_regs.h").read_text().splitlines():
        match = H_LINE.match(line)
        if match:
            header[match.group(1)] = int(match.group(2), 0)
    assert len(include) > 60, f"only {len(include)} constants parsed from pdm_regs.vh"
    missing = sorted(set(include) - set(header))
    assert not missing, f"not in pdm_regs.h: {missing}"
    differ = {k: (include[k], header[k]) for k in include if include[k] != header[k]}
    assert not differ, f"values differ between pdm_regs.vh and pdm_regs.h: {differ}"


# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
@pytest.fixture(scope="session")
def runner():
    simulator = get_runner("verilator")
    simulator.build(
        sources=[str(ROOT / "rtl" / name) for name in
                 ("pdm_regs.v", "pdm_regs_irq.v", "pdm_regs_log.v", "pdm_regs_sp.v")]
        + [str(ROOT / "dv" / "checkers" / "pdm_apb_checker.sv")],
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel="pdm_regs",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
        always=True,
    )
    return simulator


@pytest.mark.parametrize("name", CASES)
def test_regs(runner, name):
    folder = BUILD / "runs" / name
    run_case(
        runner,
        name,
        folder / "results.xml",
        test_module="regs_cases",
        hdl_toplevel="pdm_regs",
        test_dir=folder,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+5"],
        seed=4321,
        timescale=("1ns", "1ps"),
    )
