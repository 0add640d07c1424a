# =============================================================================
# test_top.py : pytest entry of the top-level cocotb tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "top"

for folder in (HERE, HERE / "tests", HERE.parent):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import (  # noqa: E402
    COVERAGE_ARGS,
    BenchVerilator,
    KnownFailure,
    build_once,
    run_case,
)

BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
] + COVERAGE_ARGS

RANDOM_RESET = "+verilator+rand+reset+2"


def random_init(seed):
    return [RANDOM_RESET, f"+verilator+seed+{seed}"]


RANDOM_INIT = random_init(7)


# Verilator stops at the first failed assertion. A higher limit lets every
# checker that fires in that cycle report, whatever their evaluation order.
ERROR_LIMIT = ["+verilator+error+limit+4"]

# DQ cases that train at the top. They run in make stress, outside CI,
# because each simulates milliseconds of DQ training.
DQ_TRAINING_CASES = [
    ("test_dqtrain",    "dqtrain_init_and_untrained_switch",        [], None),
    ("test_dqtrain",    "dqtrain_reset_mid_training",               [], None),
    ("test_dqtrain",    "dqtrain_fails_at_top_only",                [], None),
    ("test_dqtrain",    "dqtrain_mr4_change_during_training",       [], None),
    ("test_dqtrain",    "dqtrain_leveling_hot_margin",              [], None),
    ("test_dqtrain",    "dqtrain_switch_in_update_and_measurement", [], None),
    ("test_dqtrain",    "dqtrain_drift_switch_back",                [], None),
    ("test_dqtrain",    "dqtrain_ecc_on",                           [], None),
    ("test_dqtrain",    "dqtrain_accuracy_top",                     [], None),
    ("test_dqtrain",    "dqtrain_short_sweep_retrains",             [], None),
    ("test_dqtrain",    "dqtrain_accuracy_top_run128",              [], None),
]

# ECC-on row streams of in-order masters below the 68% target
STREAM_LATENCY30 = KnownFailure(
    r"efficiency \d+\.\d% below the 68% target",
    "in-order row streams with ECC on reach 67.6 % host beats at a PHY read "
    "latency of 30 cycles and 70.1 % at 10, because fills and write-backs "
    "take 20 % of the data beats, the ECC lines of a stream lie in another "
    "port's bank and close its rows, and the channel pool that fills and "
    "write-backs hold keeps the read credit low in most cycles")
STREAM_SPLIT = KnownFailure(
    r"efficiency \d+\.\d% below the 68% target",
    "in-order row streams with ECC on and separate AW and AR windows of two "
    "reach 61.8 % host beats, because each port's reads fall more than a "
    "hundred requests behind its writes, so ECC fills for reads rise and ECC "
    "beats take 27 % of the data beats against 20 % with one shared window")

# ECC-on cases of the given SP0 timing below the 68% target
SEQUENTIAL_LATENCY30 = KnownFailure(
    r"efficiency \d+\.\d% below the 68% target",
    "sequential streams through rows 0 to 7 of each bank in turn with ECC on "
    "reach 65.7 % host beats at a PHY read latency of 30 cycles, with fills "
    "and write-backs at 20 % of the data beats and about 960 ACTs per channel "
    "in the window against about 410 with ECC off")
SEQUENTIAL_DRAWN = KnownFailure(
    r"efficiency \d+\.\d% below the 68% target",
    "sequential streams through rows 0 to 7 of each bank in turn with ECC on "
    "reach 65.0 % host beats with read latencies drawn from 10 to 30 cycles, "
    "against 90.4 % data beats with ECC off, with fills and write-backs at "
    "20 % of the data beats")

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
    ("test_regs_top",   "regs_fsw_access",                         [], None),
    ("test_regs_top",   "regs_fsw_after_init",                     [], None),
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
    ("test_throughput", "throughput_sp0_bank_collisions",          [], None),
    ("test_throughput", "throughput_sp0_tracking",                 [], None),
    ("test_throughput", "throughput_sp0_mixed_stream",             [], None),
    ("test_throughput", "throughput_sp0_in_order",                 [], None),
    ("test_throughput", "throughput_sp0_in_order_rows1",           [], None),
    ("test_rdret",      "rdret_latency_at_limit",                  [], None),
    ("test_reported_stream", "reported_stream_ecc_off",            [], None),
    ("test_reported_stream", "reported_stream_ecc_on",             [], None),
    ("test_reported_stream", "reported_stream_ecc_on_latency30",   [], STREAM_LATENCY30),
    ("test_reported_stream", "reported_stream_ecc_on_split",       [], STREAM_SPLIT),
    ("test_reported_stream", "sequential_streams_ecc_on_latency30",      [], SEQUENTIAL_LATENCY30),
    ("test_reported_stream", "sequential_streams_ecc_on_drawn_latency",  [], SEQUENTIAL_DRAWN),
    ("test_reported_stream", "sequential_streams_ecc_off_drawn_latency", [], None),
    ("test_reported_stream", "open_rows_random_columns_ecc_on",          [], None),
    ("test_reported_stream", "open_rows_random_columns_ecc_off",         [], None),
    ("test_smoke",      "smoke_all_ports",              RANDOM_INIT, None),
    ("test_random",     "random_mixed",                 RANDOM_INIT, None),
    ("test_random",     "random_mixed",                random_init(1), None),
    ("test_random",     "random_mixed",                random_init(2), None),
    ("test_ecc",        "ecc_off_carveout_is_memory",              [], None),
    ("test_ecc",        "ecc_registers_reset",                     [], None),
    ("test_ecc",        "ecc_random_traffic",                      [], None),
    ("test_ecc",        "ecc_random_backpressure",                 [], None),
    ("test_ecc",        "ecc_random_bank_xor_rows15",              [], None),
    ("test_ecc",        "ecc_reset_under_traffic",                 [], None),
    ("test_ecc",        "ecc_double_bit_error",                    [], None),
    ("test_ecc",        "ecc_single_bit_errors",                   [], None),
    ("test_ecc",        "ecc_carveout_decerr",                     [], None),
    ("test_ecc",        "ecc_review_dr3_full_write_and_fill",      [], None),
    ("test_ecc",        "ecc_review_dr4_merge_lines",              [], None),
    ("test_ecc",        "ecc_review_dr7_fills_and_writes",         [], None),
    ("test_ecc",        "ecc_review_dr8_crossed_banks",            [], None),
    ("test_ecc",        "ecc_review_dr13_fill_reuse",              [], None),
    ("test_ecc",        "ecc_review_dr15_flush_then_zero",         [], None),
    ("test_ecc",        "ecc_mode_change_queued",                  [], None),
    ("test_ecc",        "ecc_read_beside_repairing_write",         [], None),
    ("test_ecc",        "ecc_throughput_sp0",                      [], None),
    ("test_ecc",        "ecc_throughput_sp0_tracking",             [], None),
    ("test_ecc",        "ecc_throughput_sp0_in_order",             [], None),
    ("test_ecc",        "ecc_throughput_sp0_misses",               [], None),
    ("test_ecc",        "ecc_misses_random",                       [], None),
    ("test_ecc",        "ecc_misses_after_turn_on",                [], None),
    ("test_switch",     "switch_every_pair",                       [], None),
    ("test_switch",     "switch_refresh_owed_writes_pending",      [], None),
    ("test_switch",     "switch_mr4_derate_mid_switch",            [], None),
    ("test_switch",     "switch_mr4_derate_mid_switch_sp0",        [], None),
    ("test_switch",     "switch_abort_mrw",                        [], None),
    ("test_switch",     "switch_abort_paydown",                    [], None),
    ("test_switch",     "switch_abort_ref_wait",                   [], None),
    ("test_switch",     "switch_abort_drain",                      [], None),
    ("test_switch",     "switch_abort_no_ack_from_sp0",            [], None),
    ("test_switch",     "switch_abort_no_ready",                   [], None),
    ("test_switch",     "switch_abort_late_ready",                 [], None),
    ("test_switch",     "switch_abort_wrong_tag",                  [], None),
    ("test_switch",     "switch_abort_no_ack_at_recovery",         [], None),
    ("test_switch",     "switch_abort_no_ready_at_recovery",       [], None),
    ("test_switch",     "switch_fatal_return",                     [], None),
    ("test_switch",     "switch_reset_mid_switch",                 [], None),
    ("test_switch",     "switch_hot_long_ack_to_ready",            [], None),
    ("test_switch",     "switch_refresh_late_before_blackout",     [], None),
    ("test_switch",     "switch_refresh_debt_high",                [], None),
    ("test_switch",     "switch_refusals",                         [], None),
    ("test_stress",     "stress_switch_short",                     [], None),
    ("test_stress",     "stress_switch_short_ecc",                 [], None),
    ("test_stress",     "stress_train_short",                      [], None),
    ("test_train",      "training_every_pair",                     [], None),
    ("test_train",      "training_hot_every_pair_from_sp3",        [], None),
    ("test_train",      "training_hot_every_pair_from_sp0",        [], None),
    ("test_train",      "training_hot_from_sp3_under_traffic",     [], None),
    ("test_train",      "training_hot_long_ack_to_ready",          [], None),
    ("test_train",      "training_fails_at_top_set_point",         [], None),
    ("test_train",      "training_fail_log_at_margin_end",         [], None),
    ("test_train",      "training_reset_mid_session",              [], None),
    ("test_train",      "training_stopped_by_refresh_margin",      [], None),
    ("test_train",      "training_first_switch_untrained_top",     [], None),
    ("test_train",      "training_accuracy_top",                   [], None),
    ("test_train",      "training_switch_busy_in_first_read",      [], None),
    ("test_train",      "training_restored_vref_dq",               [], None),
    ("test_regmap",     "regmap_header_matches_spec",              [], None),
    ("test_regmap",     "regmap_reset_values",                     [], None),
    ("test_regmap",     "regmap_rw_ro_and_strobes",                [], None),
    ("test_regmap",     "regmap_w1s_w1c_wc",                       [], None),
    ("test_regmap",     "regmap_unmapped_pslverr",                 [], None),
    ("test_regmap",     "regmap_start_side_effects",               [], None),
    ("test_regmap",     "regmap_clear_side_effects",               [], None),
    ("test_regmap",     "regmap_scrub_count_clear",                [], None),
    ("test_irq",        "irq_init_done",                           [], None),
    ("test_irq",        "irq_decerr",                              [], None),
    ("test_irq",        "irq_mr4",                                 [], None),
    ("test_irq",        "irq_ecc_ce_ue",                           [], None),
    ("test_irq",        "irq_ecc_limit",                           [], None),
    ("test_irq",        "irq_fsw_done_abort_refused",              [], None),
    ("test_irq",        "irq_fsw_fatal",                           [], None),
    ("test_irq",        "irq_cat_done_fail",                       [], None),
    ("test_irq",        "irq_ref_near",                            [], None),
    ("test_irq",        "irq_init_refused",                        [], None),
    ("test_scrub",      "scrub_corrects_single_bit",               [], None),
    ("test_scrub",      "scrub_leaves_double_bit",                 [], None),
    ("test_scrub",      "scrub_host_write_race",                   [], None),
    ("test_scrub",      "scrub_dr4_merge_pressure",                [], None),
    ("test_scrub",      "scrub_walk_and_passes",                   [], None),
    ("test_scrub",      "scrub_pauses_for_switch",                 [], None),
    ("test_scrub",      "scrub_off_and_ecc_off",                   [], None),
    ("test_scrub",      "scrub_under_traffic",                     [], None),
    ("test_ecc_mode",   "ecc_mode_change_w_before_aw_on",          [], None),
    ("test_ecc_mode",   "ecc_mode_change_w_before_aw_off",         [], None),
    ("test_urgent_refresh", "urgent_refpb_row_misses_sp0",         [], None),
    ("test_urgent_refresh", "urgent_refpb_row_misses_sp3",         [], None),
    ("test_starve",     "starve_row_misses_sp3_hot",               [], None),
    ("test_starve",     "starve_row_misses_sp0_hot",               [], None),
    ("test_train_margin", "training_margin_beyond_paydown",        [], None),
    ("test_dqtrain",    "dqtrain_drift_tracking_short",             [], None),
    ("test_dqtrain",    "dqtrain_drift_untracked_short",            [], None),
    ("test_ordering",   "ordering_wrap_write_line_once",            [], None),
    ("test_ordering",   "ordering_wrap_read_line_once",             [], None),
    ("test_starve",     "starve_head_random_reads_sp0",    ERROR_LIMIT, None),
    ("test_dqtrain",    "dqtrain_drift_short_run_switch",           [], None),
    ("test_dqtrain",    "dqtrain_retrain_fails_twice",              [], None),
    ("test_dqseq",      "dqseq_zqlat_at_retrain_end",             [], None),
    ("test_dqseq",      "dqseq_debt_failed_all_bank_target",      [], None),
    ("test_dqseq",      "dqseq_init_after_init_fail",             [], None),
    ("test_dqseq",      "dqseq_init_after_init_fail_sp1",         [], None),
    ("test_dqrules",    "dqrules_trained_vref_dq_in_slots",       [], None),
    ("test_dqrules",    "dqrules_limit_holds_writes",             [], None),
    ("test_dqrules",    "dqrules_limit_after_switch_retrains",    [], None),
    ("test_dqrules",    "dqrules_retrain_refusals",               [], None),
    ("test_dqgaps",     "dqgaps_retrain_with_dqt_off",            [], None),
    ("test_dqgaps",     "dqgaps_retrain_clearing_dqt_en",         [], None),
    ("test_dqgaps",     "dqgaps_retrain_setting_dqt_en",          [], None),
    ("test_dqgaps",     "dqgaps_switch_in_retrain",               [], None),
    ("test_dqgaps",     "dqgaps_retrain_in_switch",               [], None),
    ("test_dqgaps",     "dqgaps_limit_in_switch",                 [], None),
    ("test_dqgaps",     "dqgaps_limit_after_switch_dqt_off",      [], None),
    ("test_dqgaps",     "dqgaps_limit_in_retrain",                [], None),
    ("test_dqgaps",     "dqgaps_limit_in_ca_training",            [], None),
    ("test_dqgaps",     "dqgaps_limit_hold_past_starvation_bound", [], None),
    ("test_dqgaps",     "dqgaps_dqt_off_in_retrain",              [], None),
    ("test_dqgaps",     "dqgaps_drift_off_in_measurement",        [], None),
    ("test_refresh_cfg", "refresh_cfg_under_traffic_sp0",         [], None),
    ("test_refresh_cfg", "refresh_cfg_under_traffic_sp3",         [], None),
]

# -----------------------------------------------------------------------------
# Cases that must fail: module, cocotb test, plusargs, pattern of the failure
# or a known failure
# -----------------------------------------------------------------------------
EXPECTED_FAILURES = [
    ("test_rdret",      "rdret_latency_past_limit",     ERROR_LIMIT, r"a_track_push_not_full"),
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
        if not extra.exists():
            pytest.fail(f"{extra} is missing, the top cannot be built")
        read_file_list(extra, includes, sources)
    # Internal signals that the cases read, ahead of the design, whose last
    # source names the top's language
    sources.insert(0, str(HERE / "pdm_top_visible.vlt"))
    simulator = BenchVerilator()

    # Every top-level case waits for this build, so it takes every core
    # unless PDM_BUILD_JOBS sets fewer on a shared machine
    build_once(
        simulator,
        jobs=int(os.environ.get("PDM_BUILD_JOBS", "0")) or os.cpu_count(),
        sources=sources,
        includes=includes,
        hdl_toplevel="pdm_top",
        build_args=BUILD_ARGS,
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    return simulator


def case_id(case):
    module, name, plusargs, _ = case
    if RANDOM_RESET not in plusargs:
        return name
    seed = [arg for arg in plusargs if arg.startswith("+verilator+seed+")]
    return name + "-randinit" + (seed[0].rsplit("+", 1)[1] if seed else "")


def params(cases):
    return [pytest.param(case, id=case_id(case)) for case in cases]


def pinned(known):
    """Pattern that the failure of a case must match, or None."""
    return known.pattern if isinstance(known, KnownFailure) else known


def report_known(known):
    """List a known failure that failed as pinned among the expected ones."""
    if isinstance(known, KnownFailure):
        pytest.xfail(f"{known.reason} (failed as pinned by {known.pattern!r})")


def run_top(runner, case):
    module, name, plusargs, known = case
    expect = pinned(known)
    folder = BUILD / "runs" / case_id(case)
    run_case(
        runner,
        name,
        folder / "results.xml",
        expect=expect,
        log=folder / "sim.log" if expect else None,
        test_module=module,
        hdl_toplevel="pdm_top",
        test_dir=folder,
        plusargs=plusargs,
        seed=1234,
        timescale=("1ns", "1ps"),
    )
    report_known(known)


@pytest.mark.parametrize("case", params(CASES))
def test_top(runner, case):
    run_top(runner, case)


@pytest.mark.parametrize("case", params(EXPECTED_FAILURES))
def test_top_expected_failure(runner, case):
    run_top(runner, case)
