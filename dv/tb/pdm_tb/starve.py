# =============================================================================
# starve.py : starvation bound of the scheduler datasheet
# =============================================================================

from fractions import Fraction
from math import ceil, floor

from pdm_tb import spec

LOOP = 4
QUEUE = 32
PULL_IN = 16
VICTIM_LINES = 16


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
# Starvation bound of the scheduler datasheet
# -----------------------------------------------------------------------------
class Unbounded(Exception):
    pass


def urgent_refresh_bound(tim, others=0):
    """Delay from the start of an urgent refresh wait to the rank's refresh
    command, by the Refresh section of the interface specification."""
    d = tim["derate"]
    close = max(tim["tras"] + d, tim["trtp"] + 2, tim["twrpre"] + 2) + tim["trppb"] + d + 16
    running = max(tim["trfcpb"], tim["tpbr2pbr"], tim["trfcab"]) + 6
    return max(close, running) + tim["tmrr"] + tim["tzqlat"] + 12 + others


def refresh_rounds(postpone, urgent, hold, interval):
    """K of the bound: the forced refreshes of a rank from a debt at POSTPONE,
    plus one for each interval that ends while they are issued, each within
    hold cycles."""
    if hold >= interval:
        raise Unbounded(f"urgent refresh delay {hold} is not below the interval {interval}")
    base = postpone - urgent + 1
    count = base
    while True:
        nxt = base + floor(Fraction(count * hold) / interval)
        if nxt == count:
            return count
        count = nxt


def starvation_terms(tim, starve, trefi, postpone, urgent, merge=14, fill=0, copy=0,
                     ecc=False, derated=True, entries=QUEUE, loop=LOOP):
    """Every term of the starvation bound, in cycles, at the quarter rate.
    Raises Unbounded where the bound has no finite value."""
    d = tim["derate"] if derated else 0
    t = {}
    t["T_pre"] = max(tim["tras"] + d, tim["trtp"], tim["twrpre"])
    t["T_act"] = max(tim["trppb"] + d, tim["trpab"] + d, tim["trc"] + d, tim["trrd"] + d,
                     tim["tfaw"], tim["trfcpb"])
    t["T_col"] = max(tim["trcd"] + d, tim["tccd"], tim["trtrs"], tim["trtw"], tim["twtr"],
                     tim["twtrr"])
    t["T_ref"] = tim["trppb"] + d + tim["tpbr2pbr"] + tim["trfcpb"] + tim["trfcab"]
    t["I"] = Fraction(trefi, 4)
    t["R"] = urgent_refresh_bound(tim)
    t["K"] = refresh_rounds(postpone, urgent, t["R"], t["I"])
    t["U"] = t["K"] * t["R"]
    t["E"] = tim["trrd"] + d + loop
    t["J"] = postpone + PULL_IN + 1
    t["P"] = VICTIM_LINES + entries if ecc else 0
    t["H_0"] = (4 * (2 * t["T_pre"] + 2 * t["T_act"] + 2 * t["T_col"] + 6 * loop) +
                max(merge, fill) + copy + t["T_ref"] + t["U"])
    share = 1 - Fraction(4 * t["E"]) / t["I"]
    if share <= 0:
        raise Unbounded(f"4 E = {4 * t['E']} is not below I = {t['I']}")
    t["H"] = ceil((t["H_0"] + 4 * t["E"] * t["J"] + 2 * (entries - 1) * t["E"] +
                   t["P"] * (4 + loop)) / share)
    t["B"] = starve + entries * t["H"]
    return t


def starvation_figure(tim, starve, trefi, postpone, urgent, **options):
    """B of the datasheet, or None where it has no finite value."""
    try:
        return starvation_terms(tim, starve, trefi, postpone, urgent, **options)["B"]
    except Unbounded:
        return None


def merge_latency(sp, ecc=False):
    """M at the top level: the command path, the PHY read latency of the
    set point, the four beats and the merge report after the last one."""
    return spec.COMMAND_PATH_CYCLES + spec.SET_POINTS[sp]["rd_latency"] + 3 + (3 if ecc else 2)
