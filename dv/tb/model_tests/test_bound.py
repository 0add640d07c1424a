# =============================================================================
# test_bound.py : the two starvation bound calculators with drift tracking
# =============================================================================

import os
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from pdm_tb import bound, spec, starve  # noqa: E402

# Register choices of the scheduler bench's starvation cases
CHOICES = ((64, 56, 48), (16, 64, 8), (2, 56, 48), (1024, 56, 48), (0, 64, 8))


def _both(sp, threshold, postpone, urgent, all_bank, tracking, **options):
    mine = starve.set_point_terms(sp, threshold, postpone, urgent, all_bank=all_bank,
                                  tracking=tracking, **options)
    helper = bound.set_point_bound(sp, threshold, postpone, urgent, all_bank=all_bank,
                                   tracking=tracking, **options)
    return mine, helper


# -----------------------------------------------------------------------------
# Agreement
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("tracking", (False, True))
def test_calculators_agree(tracking):
    """starve.py and bound.py give the same B, X and drift terms at every set
    point, refresh mode, rate, rank count and register choice."""
    compared = 0
    for sp in range(4):
        for all_bank in (False, True):
            for threshold, postpone, urgent in CHOICES:
                for rate, quarter in (("quarter", True), ("1x", False)):
                    for two_ranks in (False, True):
                        mine = starve.set_point_terms(sp, threshold, postpone, urgent,
                                                      all_bank=all_bank, tracking=tracking,
                                                      quarter=quarter, two_ranks=two_ranks)
                        helper = bound.set_point_bound(sp, threshold, postpone, urgent,
                                                       two_ranks=two_ranks, rate=rate,
                                                       all_bank=all_bank, tracking=tracking)
                        case = (sp, all_bank, threshold, postpone, urgent, rate, two_ranks)
                        assert (mine is not None) == helper.finite, (case, helper.reason)
                        if mine is None:
                            continue
                        assert (mine["B"], mine["X"]) == (helper.bound, helper.quiesce), case
                        assert mine["W_u"] == helper.terms["W_u"], case
                        assert mine["X_d"] == helper.terms["X_d"], case
                        assert mine["V"] == helper.terms["V"], case
                        compared += 1
    assert compared >= 100, f"only {compared} finite figures compared"


# -----------------------------------------------------------------------------
# Drift terms
# -----------------------------------------------------------------------------
def test_drift_terms_by_hand():
    """W_u, X_d and V at SP0 with two ranks, from the register values and the
    definitions of the terms tables."""
    fields = spec.timing_registers(0)
    terms = starve.set_point_terms(0, 1024, 56, 48, tracking=True)
    e_m = max(fields["tMRR"], fields["tMRD"], fields["tZQLAT"], fields["tCCD"],
              fields["tRTRS"]) + 4
    window = fields["WL"] + 6 + 4
    assert terms["W_u"] == window
    assert terms["X_d"] == 2 * (256 + 4 * e_m + 14 + window)
    polls = 1 / fields["MR4_INTERVAL"] + 2 / fields["ZQ_INTERVAL"] + 4 / 32768
    assert abs(float(terms["V"]) - polls) < 1e-12


def test_drift_adds_and_stays_finite():
    """Tracking raises B and X at every set point of the table and leaves every
    figure of the test configuration finite."""
    for sp in range(4):
        for quarter in (False, True):
            for two_ranks in (False, True):
                off = starve.set_point_terms(sp, 1024, 56, 48, quarter=quarter,
                                             two_ranks=two_ranks)
                on = starve.set_point_terms(sp, 1024, 56, 48, quarter=quarter,
                                            two_ranks=two_ranks, tracking=True)
                assert off is not None and on is not None, (sp, quarter, two_ranks)
                assert on["B"] > off["B"] and on["X"] > off["X"], (sp, quarter, two_ranks)
                assert on["rho"] < 1


def test_late_stops_agree():
    """Both calculators charge every run of a measurement with late stops
    (OSC_START and OSC_STOP again, and RUN more cycles after a switch)."""
    for sp in range(4):
        for runs in (2, 3):
            mine = starve.set_point_terms(sp, 1024, 56, 48, tracking=True, runs=runs)
            helper = bound.set_point_bound(sp, 1024, 56, 48, tracking=True, drift_runs=runs)
            assert (mine is not None) == helper.finite, (sp, runs)
            if mine is not None:
                assert (mine["B"], mine["X"]) == (helper.bound, helper.quiesce), (sp, runs)
                once = starve.set_point_terms(sp, 1024, 56, 48, tracking=True)
                assert mine["X_d"] - once["X_d"] == 2 * (runs - 1) * (256 + 2 * once["E_m"])


def test_late_stop_limit_agrees():
    """Both calculators find the same largest number of runs per measurement
    that leaves the bound finite at each set point."""
    for sp in range(4):
        limits = []
        for finite in (
                lambda runs: starve.set_point_terms(sp, 1024, 56, 48, tracking=True,
                                                    runs=runs) is not None,
                lambda runs: bound.set_point_bound(sp, 1024, 56, 48, tracking=True,
                                                   drift_runs=runs).finite):
            runs = 1
            while runs < 200 and finite(runs + 1):
                runs += 1
            assert finite(1), sp
            limits.append(runs)
        assert limits[0] == limits[1], (sp, limits)


def test_tracking_off_keeps_terms():
    """With DRIFT_EN clear no drift term is charged."""
    mine, helper = _both(0, 1024, 56, 48, False, False)
    assert mine["W_u"] == 0 and mine["X_d"] == 0
    assert helper.terms["W_u"] == 0 and helper.terms["X_d"] == 0
