# =============================================================================
# test_regs.py : pytest entry of the register block unit tests
# =============================================================================

import os
import re
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("PDM_REGS_BUILD_DIR",
                            Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "regs"))

for folder in (HERE, HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import COVERAGE_ARGS, BenchVerilator, build_once, run_case  # noqa: E402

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
    "regs_init_clocked_sp",
    "regs_dq_views",
    "regs_dq_commit",
    "regs_dq_events",
    "regs_dq_retrain",
    "regs_dq_limit_stale",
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
# C header against the register tables of the interface specification
# -----------------------------------------------------------------------------
TYPES = ("RW", "RO", "W1C", "W1S", "WC")
FIELD = re.compile(r"(?<![A-Za-z0-9_])\[(\d+)(?::(\d+))?\]")


def doc_table(text, title):
    """Rows of one simple table as dicts of column name to joined text."""
    lines = text[text.index(f".. table:: {title}"):].splitlines()[2:]
    rule = lines[0]
    spans = [(m.start(), m.end()) for m in re.finditer(r"=+", rule)]
    names = [lines[1][a:b].strip() for a, b in spans]
    rows = []
    for line in lines[3:]:
        if line.startswith("   ==="):
            break
        cells = [line[a:b if i < len(spans) - 1 else None].strip()
                 for i, (a, b) in enumerate(spans)]
        if cells[0]:
            rows.append({name: cell for name, cell in zip(names, cells)})
        else:
            for name, cell in zip(names, cells):
                if cell:
                    joiner = "" if name == "Reset" else " "
                    rows[-1][name] = (rows[-1][name] + joiner + cell).strip()
    return rows


def doc_bits(rows):
    """Bits and W1S bits of every row, following "as NAME" references."""
    bits, starts = {}, {}
    for row in rows:
        text = row["Fields"]
        mask = start = 0
        reference = re.match(r"(?:same bits as|as) (\w+)", text)
        if reference:
            mask, start = bits[reference.group(1)], starts[reference.group(1)]
        for part in text.split(", "):
            for match in FIELD.finditer(part):
                msb = int(match.group(1))
                lsb = int(match.group(2)) if match.group(2) else msb
                field = ((1 << (msb - lsb + 1)) - 1) << lsb
                mask |= field
                if re.search(r"\(W1S\b", part):
                    start |= field
        bits[row["Name"]], starts[row["Name"]] = mask, start
    return bits, starts


def header_values():
    header = {}
    for line in (ROOT / "sw" / "pdm_regs.h").read_text().splitlines():
        match = H_LINE.match(line)
        if match:
            header[match.group(1)] = int(match.group(2), 0)
    return header


def check_rows(header, rows, prefix, resets):
    bits, starts = doc_bits(rows)
    problems = []
    for row in rows:
        name, kind = row["Name"], row["Type"]
        macro = f"{prefix}{name}"
        want = {"": int(row["Offset"], 16), "_RESET": resets(row, bits[name])}
        for kind_name in TYPES:
            want[f"_{kind_name}"] = 0
        want["_W1S"] = starts[name]
        want[f"_{kind}"] = bits[name] & ~starts[name]
        for suffix, value in want.items():
            got = header.get(macro + suffix)
            if got != value:
                problems.append(f"{macro}{suffix} is {got if got is None else hex(got)}, "
                                f"the specification gives {value:#x}")
    return problems


def test_header_matches_specification():
    text = (ROOT / "doc" / "interface.rst").read_text()
    header = header_values()
    global_rows = doc_table(text, "Global registers")
    sp_rows = doc_table(text, "Set-point registers")
    cat_rows = doc_table(text, "Training result registers")
    assert len(global_rows) == 57 and len(sp_rows) == 16 and len(cat_rows) == 3

    # Set-point timing fields reset to all ones, the rest to zero, and every
    # training result to zero
    ALL_BANK = 1 << 16
    timing = {"TIM0", "TIM1", "TIM2", "TIM3", "TIM4", "TIM5", "TZQCAL", "TREFI",
              "MR4_INTERVAL", "ZQ_INTERVAL", "PERIOD", "TFC"}
    problems = check_rows(header, global_rows, "PDM_REG_",
                          lambda row, bits: int(row["Reset"], 16))
    # TREFI.ALL_BANK is not a timing field and resets to zero
    problems += check_rows(header, sp_rows, "PDM_SP_",
                           lambda row, bits: (bits & ~ALL_BANK if row["Name"] == "TREFI" else bits)
                           if row["Name"] in timing else 0)
    problems += check_rows(header, cat_rows, "PDM_", lambda row, bits: 0)

    # DQ training registers: fixed words, the drift block of each set point,
    # the drift status of each rank and the result block of each rank
    dq_rows = doc_table(text, "DQ training and tracking registers")
    assert len(dq_rows) == 15
    fixed, drift, results = [], [], []
    for row in dq_rows:
        row = dict(row, Offset=row["Offset"].split()[0], Name=row["Name"].split()[0])
        offset = int(row["Offset"], 16)
        if row["Name"] == "DRIFT_STATUS":
            fixed += [dict(row, Name=f"DRIFT_STATUS{index}", Offset=hex(offset + 4 * index))
                      for index in range(4)]
        elif row["Name"].startswith("DRIFT_"):
            drift.append(dict(row, Offset=hex(offset - 0x260)))
        elif row["Name"].startswith("DQ_"):
            results.append(dict(row, Offset=hex(offset - 0x400)))
        else:
            fixed.append(row)
    resets = lambda row, bits: int(row["Reset"], 16)  # noqa: E731
    problems += check_rows(header, fixed, "PDM_REG_", resets)
    problems += check_rows(header, drift, "PDM_", resets)
    problems += check_rows(header, results, "PDM_", resets)
    for name, value in (("PDM_SP_BASE", 0x100), ("PDM_SP_STRIDE", 0x40),
                        ("PDM_CAT_RES_BASE", 0x200), ("PDM_CAT_RES_STRIDE", 0x10),
                        ("PDM_REG_DRIFT_BASE", 0x260), ("PDM_REG_DRIFT_STRIDE", 0x10),
                        ("PDM_REG_DQ_BASE", 0x400), ("PDM_REG_DQ_STRIDE", 0x10)):
        if header.get(name) != value:
            problems.append(f"{name} is {header.get(name)}, the specification gives {value:#x}")
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
@pytest.fixture(scope="session")
def runner():
    simulator = BenchVerilator(public=True)
    build_once(
        simulator,
        sources=[str(ROOT / "rtl" / name) for name in
                 ("pdm_regs.v", "pdm_regs_dq.v", "pdm_regs_global.v", "pdm_regs_irq.v", "pdm_regs_log.v",
                  "pdm_regs_sp.v")]
        + [str(ROOT / "dv" / "checkers" / name) for name in ("pdm_check_arm.sv", "pdm_apb_checker.sv")],
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel="pdm_regs",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"] + COVERAGE_ARGS,
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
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
