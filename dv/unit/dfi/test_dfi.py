# =============================================================================
# test_dfi.py : pytest entry of the DFI unit tests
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

BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "dfi"

RTL = ["pdm_dfi.v", "pdm_dfi_check.v", "pdm_dfi_lane.v", "pdm_dfi_merge.v", "pdm_dfi_rdret.v",
       "pdm_dfi_wdata.v", "pdm_ecc_dec.v", "pdm_ecc_enc.v"]

CASES = [
    "dfi_encode_writes",
    "dfi_decode_reads",
    "dfi_poison_reads",
    "dfi_rmw_merge",
    "dfi_rmw_covered_errors",
    "dfi_scrub_lines",
    "dfi_scrub_clean",
    "dfi_scrub_uncorrectable_only",
    "dfi_scrub_mixed_traffic",
    "dfi_fill_beats",
    "dfi_writeback_lines",
    "dfi_mixed_ecc_traffic",
    "dfi_ecc_off_plain",
    "dfi_command_sources",
    "dfi_ca_delay",
    "dfi_ca_delay_training",
    "dfi_data_busy",
    "dfi_mpc_fifo_writes",
    "dfi_mpc_train_reads",
    "dfi_mrr_sources",
    "dfi_tracker_source",
    "dfi_lane_delays",
    "dfi_update_window",
    "dfi_update_window_longest",
    "dfi_measured_hold",
    "dfi_limit_hold",
    "dfi_drift_en_release",
]


@pytest.fixture(scope="session")
def runner():
    simulator = BenchVerilator(public=True)
    # The machine is shared, so this build keeps to two jobs
    build_once(
        simulator,
        jobs=2,
        sources=[str(ROOT / "rtl" / name) for name in RTL] +
        [str(ROOT / "rtl" / "wrap" / "pdm_fifo.v"),
         str(ROOT / "rtl" / "wrap" / "pdm_ram_1r1w.v"),
         str(ROOT / "rtl" / "sim" / "fakeregfile_128x64.v"),
         str(ROOT / "rtl" / "sim" / "fakeregfile_64x64.v"),
         str(ROOT / "dv" / "checkers" / "pdm_check_arm.sv"),
         str(ROOT / "dv" / "checkers" / "pdm_dfi_checker.sv"),
         str(ROOT / "dv" / "checkers" / "pdm_phyif_checker.sv"),
         str(ROOT / "dv" / "checkers" / "pdm_rdret_checker.sv"),
         str(ROOT / "dv" / "checkers" / "pdm_fifo_checker.sv"),
         str(ROOT / "dv" / "checkers" / "pdm_ram_checker.sv")],
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel="pdm_dfi",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"] + COVERAGE_ARGS,
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    return simulator


# Random initial state, each case on three seeds
SEEDS = [1, 2, 3]


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("name", CASES)
def test_dfi(runner, name, seed):
    folder = BUILD / "runs" / f"{name}-seed{seed}"
    run_case(
        runner,
        name,
        folder / "results.xml",
        test_module="dfi_cases",
        hdl_toplevel="pdm_dfi",
        test_dir=folder,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        seed=1357,
        timescale=("1ns", "1ps"),
    )


@pytest.mark.parametrize("seed", SEEDS)
def test_dfi_idle_bus(runner, seed):
    test_dfi(runner, "dfi_rmw_merge_idle_bus", seed)


@pytest.mark.parametrize("seed", SEEDS)
def test_dfi_column_fields(runner, seed):
    test_dfi(runner, "dfi_column_fields", seed)
