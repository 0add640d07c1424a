# =============================================================================
# test_sched.py : pytest runner of the scheduler unit tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

for folder in (Path(__file__).resolve().parent, Path(__file__).resolve().parents[2],
               Path(__file__).resolve().parents[2] / "tb"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from benchutil import COVERAGE_ARGS, BenchVerilator, build_once, run_case  # noqa: E402
from sched_model import ACT, PRE, RD, TIM_3200, TZQCAL_3200, WR, SpacingModel  # noqa: E402

HERE = Path(__file__).resolve().parent
ROOT = Path(os.environ.get("PDM_SCHED_ROOT", HERE.parents[2]))
BUILD = Path(os.environ.get("PDM_SCHED_BUILD",
                            Path(os.environ.get("PDM_BUILD_DIR", ROOT / "build")) / "sched"))

SOURCES = [
    "rtl/pdm_sched.v",
    "rtl/pdm_sched_adm.v",
    "rtl/pdm_sched_pick.v",
    "rtl/pdm_age_matrix.v",
    "rtl/pdm_timing.v",
    "rtl/pdm_timing_bank.v",
    "rtl/pdm_timing_cnt.v",
    "dv/checkers/pdm_check_arm.sv",
    "dv/checkers/pdm_sched_checker.sv",
    "dv/checkers/pdm_timing_checker.sv",
    "dv/unit/sched/pdm_sched_unit_top.sv",
]
TESTS = ["random_plain", "random_mixed", "random_mpc_osc", "random_urgent", "refresh_race", "hazard_pool", "page_hit_rate", "dr1_window", "dr2_pipeline",
         "starvation", "mixed_throughput",
         "register_copy", "switch_stop", "reinit_open_rows",
         "mixed_throughput_seeds", "urgent_refresh_bound", "dr19_held_head_steals", "wr_hold_ranks",
         "head_rank_pass", "wr_hold_opens_rows"]
ECC_TESTS = ["ecc_three_admission", "ecc_fill_wait", "ecc_dr13_fill_reuse", "ecc_write_back",
             "ecc_flush", "ecc_col_hold", "ecc_credits", "ecc_dr8_crossed_fills", "ecc_random",
             "ecc_switch_stop"]
SCRUB_TESTS = ["scrub_clean_frees", "scrub_fixed_writes", "scrub_host_race",
               "scrub_credit_full_pool", "scrub_random", "scrub_free_after_pick", "scrub_ecc_off"]
# Known failures: the run must fail, and with this message
SCRUB_KNOWN = {}
COVER_TESTS = ["cover_short_zq_calibration", "cover_full_pool_line_hazard"]
STARVE_TESTS = ["starve_sp1_row_misses", "starve_sp2_row_misses", "starve_sp3_row_misses",
                "starve_sp3_training_catch_up", "starve_sp0_training_catch_up", "dr19_held_head"]
# Known failures: the run must fail, and with this message
STARVE_KNOWN = {}


@pytest.fixture(scope="module")
def runner():
    sources = [ROOT / name for name in SOURCES]
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"missing sources: {missing}"
    sim = BenchVerilator(public=True)
    build_once(
        sim,
        sources=sources,
        includes=[ROOT / "rtl/include"],
        hdl_toplevel="pdm_sched_unit_top",
        build_args=["--assert", "-Wno-fatal", "-Wno-DECLFILENAME", "-Wno-UNUSED",
                    "--x-initial", "unique", "--x-assign", "unique"] + COVERAGE_ARGS,
        build_dir=BUILD,
    )
    return sim


@pytest.mark.parametrize("testcase", TESTS)
def test_sched(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        log=BUILD / testcase / "sim.log",
        hdl_toplevel="pdm_sched_unit_top",
        test_module="sched_tests",
        build_dir=BUILD,
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")},
    )


@pytest.mark.parametrize("testcase", ECC_TESTS)
def test_sched_ecc(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        hdl_toplevel="pdm_sched_unit_top",
        test_module="sched_ecc_tests",
        build_dir=BUILD,
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")},
    )


def test_spacing_model_rejects():
    """The reference spacing model flags short gaps and wrong bank states."""
    model = SpacingModel(TIM_3200, TZQCAL_3200)
    assert model.check(0, ACT, 0, 1) == []
    model.record(0, ACT, 0, 1, 7, 0)
    assert any("trcd" in text for text in model.check(TIM_3200["trcd"] - 1, RD, 0, 1))
    assert model.check(TIM_3200["trcd"], RD, 0, 1) == []
    model.record(TIM_3200["trcd"], RD, 0, 1, 0, 0)
    assert any("tccd" in text for text in model.check(TIM_3200["trcd"] + 3, RD, 0, 2))
    assert any("trtw" in text for text in model.check(TIM_3200["trcd"] + 9, WR, 0, 1))
    assert any("tras" in text for text in model.check(TIM_3200["tras"] - 1, PRE, 0, 1))
    assert any("closed bank" in text for text in model.check(100, RD, 1, 1))
    assert any("open bank" in text for text in model.check(100, ACT, 0, 1))


@pytest.mark.parametrize("testcase", SCRUB_TESTS)
def test_sched_scrub(runner, testcase):
    expect = SCRUB_KNOWN.get(testcase)
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        expect=expect,
        log=BUILD / testcase / "sim.log",
        hdl_toplevel="pdm_sched_unit_top",
        test_module="sched_scrub_tests",
        build_dir=BUILD,
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")},
    )


@pytest.mark.parametrize("testcase", COVER_TESTS)
def test_sched_cover(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        hdl_toplevel="pdm_sched_unit_top",
        test_module="sched_cover_tests",
        build_dir=BUILD,
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")},
    )


@pytest.mark.parametrize("testcase", STARVE_TESTS)
def test_sched_starve(runner, testcase):
    run_case(
        runner,
        testcase,
        BUILD / testcase / "results.xml",
        expect=STARVE_KNOWN.get(testcase),
        log=BUILD / testcase / "sim.log",
        hdl_toplevel="pdm_sched_unit_top",
        test_module="sched_starve_tests",
        build_dir=BUILD,
        test_dir=BUILD / testcase,
        test_args=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")},
    )


# Starvation bound of the test configuration from the scheduler description,
# SCHED_STARVE 1024, POSTPONE 56, URGENT 48, drift tracking at its reset
# intervals: B at RATE_1X with one and two
# ranks, B at the quarter rate with one and two ranks, and X
TABLED_BOUND = {
    0: (107712, 145440, 268096, 414368, 9039),
    1: (78528, 83872, 130144, 143264, 1884),
    2: (70560, 77376, 129824, 153760, 1502),
    3: (74880, 87680, 211904, 370752, 1325),
}


def test_starvation_figure_tabled():
    """The bench's figure of the starvation bound gives every figure of the
    table of the test configuration."""
    from pdm_tb import starve

    for sp, tabled in TABLED_BOUND.items():
        figures = []
        for quarter, two_ranks in ((False, False), (False, True), (True, False), (True, True)):
            terms = starve.set_point_terms(sp, 1024, 56, 48, quarter=quarter,
                                           two_ranks=two_ranks, tracking=True)
            assert terms is not None, f"SP{sp}: no finite figure"
            figures.append(terms["B"])
        figures.append(terms["X"])
        assert tuple(figures) == tabled, f"SP{sp}: {figures} against the table's {tabled}"


def test_starvation_figure_agrees():
    """The bench's figure of the starvation bound equals that of the bound
    helper at every set point, refresh mode and register choice of the
    starvation cases."""
    from pdm_tb import bound, spec, starve

    compared = 0
    for sp in range(4):
        regs = spec.timing_registers(sp)
        for all_bank in (False, True):
            for threshold, postpone, urgent in ((64, 56, 48), (16, 64, 8), (2, 56, 48),
                                                (1024, 56, 48), (0, 64, 8)):
                mine = starve.set_point_terms(sp, threshold, postpone, urgent,
                                              all_bank=all_bank)
                helper = bound.starvation_bound(regs, threshold, postpone, urgent,
                                                two_ranks=True, rate="quarter", derated=True,
                                                merge=14, all_bank=all_bank)
                case = (sp, all_bank, threshold, postpone, urgent)
                assert (mine is not None) == helper.finite, (case, helper.reason)
                if mine is not None:
                    assert (mine["B"], mine["X"]) == (helper.bound, helper.quiesce), \
                        (case, mine["B"], mine["X"], helper.bound, helper.quiesce)
                    compared += 1
    assert compared >= 16, f"only {compared} finite figures compared"


def test_starvation_figure_agrees_bench_sets():
    """The same at the bench's own register sets, which the bound checker of
    the other cases takes with the refresh intervals of SP0."""
    from pdm_tb import bound, starve
    from sched_env import FULL_POSTPONE, FULL_REFRESH, FULL_URGENT
    from sched_tests import slow_set

    compared = 0
    for tim in (TIM_3200, slow_set()):
        for all_bank in (False, True):
            mine = starve.starvation_terms_or_none(
                tim, 0x400, FULL_REFRESH["TREFI"], FULL_POSTPONE, FULL_URGENT,
                FULL_REFRESH["MR4_INTERVAL"], FULL_REFRESH["ZQ_INTERVAL"], all_bank=all_bank)
            helper = bound.starvation_bound(dict(tim, **FULL_REFRESH), 0x400, FULL_POSTPONE,
                                            FULL_URGENT, two_ranks=True, rate="quarter",
                                            derated=True, merge=14, all_bank=all_bank)
            assert (mine is not None) == helper.finite, (all_bank, helper.reason)
            if mine is not None:
                assert (mine["B"], mine["X"]) == (helper.bound, helper.quiesce)
                compared += 1
    assert compared == 3, f"{compared} finite figures compared"
