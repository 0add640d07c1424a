# =============================================================================
# starve.py : starvation bound of the scheduler description
# =============================================================================

from fractions import Fraction
from math import ceil, floor

from pdm_tb import spec

LOOP = 4
QUEUE = 32
PULL_IN = 16
VICTIM_LINES = 64

# Drift tracking of the test configuration, DRIFT_INTERVAL and DRIFT_RUN at
# their reset values
DRIFT_INTERVAL = 32768
DRIFT_RUN = 256


# -----------------------------------------------------------------------------
# Set points of the test configuration in the bench's register names
# -----------------------------------------------------------------------------
def bench_timing(sp):
    """Timing registers, tZQCAL, WL and TREFI of a set point of the test
    configuration, in the scheduler bench's register names."""
    fields = spec.timing_registers(sp)
    tim = {name.lower(): fields[name] for name in (
        "tRCD", "tRPpb", "tRPab", "tRAS", "tRC", "tRRD", "tFAW", "tRTP", "tWRPRE", "tCCD",
        "tRTRS", "tRTW", "tWTR", "tWTRR", "tMRW", "tMRD", "tRFCpb", "tRFCab", "tPBR2PBR",
        "tMRR", "tZQLAT")}
    tim["derate"] = fields["DERATE"]
    return tim, fields["TZQCAL"], fields["WL"], fields["TREFI"]


# -----------------------------------------------------------------------------
# Starvation bound of the scheduler description
# -----------------------------------------------------------------------------
class Unbounded(Exception):
    pass


def _up(value):
    return int(ceil(Fraction(value)))


def _common(tim, starve, interval, mr4_interval, zq_interval, merge, fill, copy, derated,
            two_ranks, drift):
    """Terms shared by both refresh modes. drift is None with DRIFT_EN clear,
    or DRIFT_INTERVAL, RUN, WL and the runs of one measurement."""
    d = tim["derate"] if derated else 0
    t = {"S": starve, "N": QUEUE, "L": LOOP, "D": d, "I": interval}
    t["R"] = 2 if two_ranks else 1
    t["G"] = 2 if two_ranks else 0
    t["M"], t["F"], t["Q"] = merge, fill, copy
    t["T_pre"] = max(tim["tras"] + d, tim["trtp"], tim["twrpre"])
    t["T_act"] = max(tim["trppb"] + d, tim["trpab"] + d, tim["trc"] + d, tim["trrd"] + d,
                     tim["tfaw"], tim["trfcpb"])
    t["T_col"] = max(tim["trcd"] + d, tim["tccd"], tim["trtrs"], tim["trtw"], tim["twtr"],
                     tim["twtrr"])
    t["U_act"] = tim["trrd"] + d
    t["U_col"] = max(tim["tccd"], tim["trtrs"], tim["trtw"], tim["twtr"], tim["twtrr"])
    loop = LOOP
    t["S_pre"] = t["T_pre"] + 4 * loop
    t["S_act"] = t["T_act"] + loop + 3 * (t["U_act"] + loop)
    t["S_col"] = t["T_col"] + loop + 3 * (t["U_col"] + loop)
    t["E_m"] = max(tim["tmrr"], tim["tmrd"], tim["tzqlat"], tim["tccd"], tim["trtrs"]) + loop
    t["V"] = Fraction(1, max(mr4_interval, 1)) + Fraction(2, max(zq_interval, 1))
    t["W_u"], t["X_d"], t["drift_rate"], t["drift_due"] = 0, 0, 0, 0
    if drift is not None:
        every, run, wl, runs = drift
        # OSC_START and OSC_STOP of each run, two MRRs, then an update window
        # of WL + 6
        sent = 2 * runs + 2
        t["V"] += Fraction(sent, every)
        t["W_u"] = wl + 6 + loop
        t["drift_rate"] = Fraction(t["W_u"], every)
        t["drift_due"] = sent * t["R"] * t["E_m"] + t["W_u"]
        t["X_d"] = t["R"] * (runs * run + sent * t["E_m"] + merge + t["W_u"])
    t["P"] = VICTIM_LINES + QUEUE
    t["O"] = 2 * (QUEUE - 1) * (t["U_act"] + loop)
    t["T_close"] = max(tim["tras"] + d, tim["trtp"] + 2, tim["twrpre"] + 2, 5)
    t["precharge"] = max(tim["trppb"] + d, loop)
    t["fixed"] = (2 * t["S_pre"] + 2 * t["S_col"] + max(merge, fill) + copy +
                  t["P"] * (4 + loop) + t["O"] + 3 * t["R"] * t["E_m"] + t["drift_due"])
    return t


def _per_bank(t, tim, postpone, urgent):
    i, g, loop = t["I"], t["G"], LOOP
    t["J"] = postpone + PULL_IN + 1
    t["R_f"] = (t["T_close"] + 2 + t["precharge"] +
                max(0, tim["trfcpb"] - i, tim["tpbr2pbr"] - i))
    t["W"] = t["R_f"] + max(t["U_act"], loop)
    t["R_c"] = max(tim["tpbr2pbr"], t["T_close"] + t["precharge"]) + loop
    t["Y"] = tim["trppb"] + t["D"] + tim["trfcpb"] + t["W"] + g + t["S_act"] + t["S_col"]
    if i - t["W"] - g < 1:
        raise Unbounded(f"per-bank refresh leaves {i - t['W'] - g} cycles of an interval of {i}")
    if t["R_c"] >= i:
        raise Unbounded(f"catch-up spacing {t['R_c']} not below the interval {i}")
    t["X_0"] = (t["fixed"] + 2 * (t["S_act"] + t["W"] + g) + 2 * t["Y"] + g * t["J"])
    t["rho"] = (Fraction(g, i) + Fraction(t["Y"], 8 * i) + t["R"] * (t["E_m"] + i) * t["V"] +
                t["drift_rate"])
    t["K"] = _up((postpone - urgent + 2 + Fraction(t["R_f"] - t["R_c"], i)) /
                 (1 - Fraction(t["R_c"], i)))
    t["U"] = t["R_f"] + (t["K"] - 1) * t["R_c"]
    t["Z"] = ((postpone + PULL_IN) * (t["U_act"] + loop + g) + _up(Fraction(postpone + PULL_IN, 8))
              * t["Y"] + t["T_close"] + 8 + t["precharge"] + tim["trfcab"] + loop)
    t["X"] = (t["U"] + tim["trfcpb"] + t["S_act"] + t["S_col"] + g * t["K"] +
              _up(Fraction(t["K"], 8)) * t["Y"] + 8 * t["R"] * t["E_m"] + t["Z"] + t["X_d"])


def _burst(t, debt):
    """REFABs of an all-bank burst that starts at a debt of debt."""
    i = t["I"]
    return floor((debt - 7 + Fraction(t["A_0"] - t["R_ab"], i)) /
                 (8 - Fraction(t["R_ab"], i))) + 1


def _all_bank(t, tim, postpone, urgent):
    i, loop = t["I"], LOOP
    two = t["G"] > 0
    t["A_0"] = t["T_close"] + 10 + t["precharge"]
    t["R_ab"] = tim["trfcab"] + loop
    if t["R_ab"] >= 8 * i:
        raise Unbounded(f"REFAB spacing {t['R_ab']} not below {8 * i}")
    t["n_b"] = _burst(t, urgent)
    t["W_ab"] = t["A_0"] + (t["n_b"] - 1) * t["R_ab"] + tim["trfcab"] + loop
    t["P_ab"] = t["W_ab"] + max(urgent - 8, 1) * i
    t["C"] = t["S_pre"] + t["S_act"] + t["S_col"]
    t["G_ab"] = 8 + t["n_b"] if two else 0
    t["X_0"] = t["fixed"] + 2 * t["S_act"] + t["W_ab"] + t["G_ab"] + t["C"]
    t["rho"] = (Fraction(t["W_ab"] + t["G_ab"] + t["C"], t["P_ab"]) +
                2 * t["R"] * t["E_m"] * t["V"] + t["drift_rate"])
    t["K"] = _burst(t, postpone)
    t["Z"] = 2 * (t["A_0"] + t["R_ab"]) + t["C"]
    after = 8 + t["K"] if two else 0
    t["X"] = (t["A_0"] + t["K"] * t["R_ab"] + tim["trfcab"] + loop + t["C"] + after +
              8 * t["R"] * t["E_m"] + t["Z"] + t["X_d"])


def starvation_terms(tim, starve, trefi, postpone, urgent, mr4_interval, zq_interval,
                     merge=14, fill=0, copy=0, all_bank=False, two_ranks=True, quarter=True,
                     derated=True, drift=None):
    """Every term of the starvation bound at the registers of the running set
    point. Raises Unbounded where the bound has no finite value."""
    interval = trefi // 4 if quarter else trefi
    t = _common(tim, starve, interval, mr4_interval, zq_interval, merge, fill, copy, derated,
                two_ranks, drift)
    if all_bank:
        _all_bank(t, tim, postpone, urgent)
    else:
        _per_bank(t, tim, postpone, urgent)
    if t["rho"] >= 1:
        raise Unbounded(f"refresh and maintenance take {float(t['rho']):.2f} of the time")
    t["H"] = _up(t["X_0"] / (1 - t["rho"]))
    t["B"] = starve + QUEUE * t["H"]
    return t


def starvation_terms_or_none(tim, starve, trefi, postpone, urgent, mr4_interval, zq_interval,
                             **options):
    try:
        return starvation_terms(tim, starve, trefi, postpone, urgent, mr4_interval,
                                zq_interval, **options)
    except Unbounded:
        return None


def set_point_terms(sp, starve, postpone, urgent, all_bank=None, tracking=False, runs=1,
                    **options):
    """Terms at a set point of the test configuration, in its refresh mode
    unless all_bank is given, and with drift tracking at its reset intervals
    where tracking is true."""
    fields = spec.timing_registers(sp)
    tim, _, wl, trefi = bench_timing(sp)
    if all_bank is None:
        all_bank = bool(fields["ALL_BANK"])
    drift = (DRIFT_INTERVAL, DRIFT_RUN, wl, runs) if tracking else None
    return starvation_terms_or_none(tim, starve, trefi, postpone, urgent,
                                    fields["MR4_INTERVAL"], fields["ZQ_INTERVAL"],
                                    all_bank=all_bank, drift=drift, **options)


def merge_latency(sp, ecc=False):
    """M at the top level: the command path, the PHY read latency of the
    set point, the four beats and the merge report after the last one."""
    return spec.COMMAND_PATH_CYCLES + spec.SET_POINTS[sp]["rd_latency"] + 3 + (3 if ecc else 2)
