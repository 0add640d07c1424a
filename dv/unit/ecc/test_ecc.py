# =============================================================================
# test_ecc.py : pytest runner of the ECC cache and mode unit tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = Path(os.environ.get("PDM_ECC_ROOT", HERE.parents[2]))
for folder in (HERE, HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import COVERAGE_ARGS, BenchVerilator, build_once, run_case as run_checked  # noqa: E402

BUILD = Path(os.environ.get("PDM_ECC_BUILD_DIR",
                            Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "ecc"))

CACHE_SOURCES = ["rtl/wrap/pdm_ram_1r1w.v", "rtl/sim/fakeregfile_64x64.v",
                 "rtl/sim/fakeregfile_128x64.v", "rtl/pdm_ecc.v", "rtl/pdm_ecc_tags.v",
                 "rtl/pdm_ecc_data.v", "dv/checkers/pdm_ecc_checker.sv",
                 "dv/checkers/pdm_ram_checker.sv", "dv/checkers/pdm_check_arm.sv"]
MODE_SOURCES = ["rtl/pdm_ecc_mode.v", "dv/checkers/pdm_check_arm.sv",
                "dv/checkers/pdm_ecc_mode_checker.sv"]

CACHE_CASES = ["hit_miss_fill_wait", "dr3_full_write", "pins_and_room", "dr7_fill_collision",
               "copy_dirty_victim", "flush_and_invalidate", "ecc_off_quiet", "random_rows16",
               "random_rows14", "ecc_address_table", "scrub_lookup", "random_scrubs",
               "forward_younger_queued_write", "fill_burst_writes", "wr_hold_longest"]
MODE_CASES = ["mode_on", "mode_off_flush", "mode_idle_lag", "mode_reset", "mode_bound"]


def build(top, sources, folder):
    paths = [ROOT / name for name in sources]
    missing = [str(path) for path in paths if not path.exists()]
    assert not missing, f"missing sources: {missing}"
    simulator = BenchVerilator(public=True)
    build_once(
        simulator,
        sources=[str(path) for path in paths],
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel=top,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"] + COVERAGE_ARGS,
        build_dir=folder,
        timescale=("1ns", "1ps"),
    )
    return simulator


@pytest.fixture(scope="module")
def cache_runner():
    return build("pdm_ecc", CACHE_SOURCES, BUILD / "cache")


@pytest.fixture(scope="module")
def mode_runner():
    return build("pdm_ecc_mode", MODE_SOURCES, BUILD / "mode")


def run_case(simulator, top, module, name, folder):
    run_checked(
        simulator,
        name,
        folder / "results.xml",
        test_module=module,
        hdl_toplevel=top,
        test_dir=folder,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+5"],
        seed=1357,
        timescale=("1ns", "1ps"),
    )


@pytest.mark.parametrize("name", CACHE_CASES)
def test_ecc_cache(cache_runner, name):
    run_case(cache_runner, "pdm_ecc", "ecc_cases", name, BUILD / "cache" / "runs" / name)


@pytest.mark.parametrize("name", MODE_CASES)
def test_ecc_mode(mode_runner, name):
    run_case(mode_runner, "pdm_ecc_mode", "mode_cases", name, BUILD / "mode" / "runs" / name)
