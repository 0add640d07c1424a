# =============================================================================
# bound.py : starvation bound of the scheduler from register values
# =============================================================================

from dataclasses import dataclass, field
from fractions import Fraction
from math import ceil

# -----------------------------------------------------------------------------
# Fixed figures of the design
# -----------------------------------------------------------------------------
LOOP = 4            # L, accept of a command to the next dependent one
QUEUE = 32          # N, scheduler entries
ECC_LINES = 64      # lines of the ECC line cache
BANKS = 8
PULLIN_LIMIT = 16   # deepest pull-in below zero
SEQ_MRW = 8         # sequencer MRWs per rank beside traffic in one quiesce
RUN_COMMANDS = 2    # OSC_START and OSC_STOP of one run
READ_COMMANDS = 2   # MRRs of OSC_LO and OSC_HI
UPDATE_TAIL = 6     # update request to the first WR it lets through, beyond WL

# DRIFT_INTERVAL and DRIFT_RUN at reset, the test configuration's tracking
DRIFT_INTERVAL_RESET = 0x8000
DRIFT_RUN_RESET = 0x100

RATE_SHIFT = {"1x": 0, "quarter": 2}

_NAMES = (
    "tRCD", "tRPpb", "tRPab", "tRAS", "tRC", "tRRD", "tFAW", "tRTP", "tWRPRE",
    "tCCD", "tRTRS", "tRTW", "tWTR", "tWTRR", "tMRW", "tMRD", "tRFCpb",
    "tRFCab", "tPBR2PBR", "tMRR", "tZQLAT", "DERATE", "TREFI",
    "MR4_INTERVAL", "ZQ_INTERVAL",
)


def _registers(regs):
    """Register values by their datasheet names, from either spelling."""
    lower = {name.lower(): value for name, value in regs.items()}
    return {name: lower[name.lower()] for name in _NAMES}


def _up(value):
    return int(ceil(Fraction(value)))


@dataclass
class Bound:
    """Terms and result of the bound at one set point and refresh rate."""
    all_bank: bool
    finite: bool
    terms: dict = field(default_factory=dict)
    head: int = 0         # H, cycles per head time
    bound: int = 0        # B = S + N H, without a quiesce
    quiesce: int = 0      # X, added for each quiesce within the wait
    reason: str = ""


def per_bank_condition(t, interval, two_ranks):
    """Room left per interval for the head's ACT, and whether forced per-bank
    refresh keeps the bound finite."""
    d = t["DERATE"]
    close = max(t["tRAS"] + d, t["tRTP"] + 2, t["tWRPRE"] + 2, 5)
    wait = (close + 2 + max(t["tRPpb"] + d, LOOP) +
            max(0, t["tRFCpb"] - interval, t["tPBR2PBR"] - interval))
    window = wait + max(t["tRRD"] + d, LOOP)
    others = 2 if two_ranks else 0
    catch = max(t["tPBR2PBR"], close + max(t["tRPpb"] + d, LOOP)) + LOOP
    room = interval - window - others
    return room, window, wait, catch


def starvation_bound(regs, starve, postpone, urgent, two_ranks=True, rate="quarter",
                     derated=True, merge=14, fill=0, copy=0, all_bank=None, drift_interval=0,
                     drift_run=0, drift_runs=1):
    """Bound of the scheduler description (section Urgency and starvation
    bound) from the registers of the running set point.

    regs holds the timing fields, TREFI, MR4_INTERVAL and ZQ_INTERVAL, in
    either spelling, and WL where drift tracking runs; all_bank overrides its
    ALL_BANK field. merge, fill and copy are M, F and Q of the bench in
    cycles. drift_interval and drift_run are DRIFT_INTERVAL and RUN, and a
    drift_interval of 0 means DRIFT_EN clear. drift_runs is the number of runs
    of one measurement, one more than its late stops."""
    t = _registers(regs)
    wl = {name.lower(): value for name, value in regs.items()}.get("wl", 0)
    if all_bank is None:
        all_bank = bool(regs.get("ALL_BANK", regs.get("all_bank", 0)))
    d = t["DERATE"] if derated else 0
    t["DERATE"] = d
    interval = t["TREFI"] >> RATE_SHIFT[rate]
    ranks = 2 if two_ranks else 1
    others = 2 if two_ranks else 0

    # Step times with the three commands already in the loop
    t_pre = max(t["tRAS"] + d, t["tRTP"], t["tWRPRE"])
    t_act = max(t["tRPpb"] + d, t["tRPab"] + d, t["tRC"] + d, t["tRRD"] + d, t["tFAW"],
                t["tRFCpb"])
    t_col = max(t["tRCD"] + d, t["tCCD"], t["tRTRS"], t["tRTW"], t["tWTR"], t["tWTRR"])
    u_act = t["tRRD"] + d
    u_col = max(t["tCCD"], t["tRTRS"], t["tRTW"], t["tWTR"], t["tWTRR"])
    s_pre = t_pre + LOOP + 3 * LOOP
    s_act = t_act + LOOP + 3 * (u_act + LOOP)
    s_col = t_col + LOOP + 3 * (u_col + LOOP)
    maint = max(t["tMRR"], t["tMRD"], t["tZQLAT"], t["tCCD"], t["tRTRS"]) + LOOP
    copies = ECC_LINES + QUEUE
    older = 2 * (QUEUE - 1) * (u_act + LOOP)
    ahead = postpone + PULLIN_LIMIT + 1
    polls = Fraction(1, max(t["MR4_INTERVAL"], 1)) + Fraction(2, max(t["ZQ_INTERVAL"], 1))

    # Drift tracking: its commands count with the polls, and a WR head waits
    # out one update window of its rank per interval
    tracking = drift_interval > 0
    update = (wl + UPDATE_TAIL + LOOP) if tracking else 0
    update_rate = Fraction(update, drift_interval) if tracking else 0
    commands = RUN_COMMANDS * drift_runs + READ_COMMANDS
    due = commands * ranks * maint + update if tracking else 0
    first_measure = (ranks * (drift_runs * drift_run + commands * maint + merge + update)
                     if tracking else 0)
    if tracking:
        polls += Fraction(commands, drift_interval)
    close = max(t["tRAS"] + d, t["tRTP"] + 2, t["tWRPRE"] + 2, 5)
    ready = max(t["tRPpb"] + d, LOOP)
    terms = {
        "L": LOOP, "N": QUEUE, "D": d, "I": interval, "S": starve, "M": merge, "F": fill,
        "Q": copy, "T_pre": t_pre, "T_act": t_act, "T_col": t_col, "S_pre": s_pre,
        "S_act": s_act, "S_col": s_col, "E_m": maint, "P": copies, "O": older,
        "J": ahead, "T_close": close, "V": polls, "W_u": update, "X_d": first_measure,
    }
    result = Bound(all_bank=all_bank, finite=False, terms=terms)
    base = (2 * s_pre + 2 * s_col + max(merge, fill) + copy + copies * (4 + LOOP) + older +
            3 * ranks * maint + due)

    if not all_bank:
        room, window, wait, catch = per_bank_condition(t, interval, two_ranks)
        hit = t["tRPpb"] + d + t["tRFCpb"] + window + others + s_act + s_col
        terms.update({"W": window, "R_f": wait, "R_c": catch, "room": room, "Y": hit})
        if room < 1 or catch >= interval:
            result.reason = (f"per-bank refresh leaves {room} cycles per interval of {interval}"
                             if room < 1 else f"catch-up spacing {catch} not below {interval}")
            return result
        act = s_act + window + others
        rate_cost = (Fraction(others, interval) + Fraction(hit, BANKS * interval) +
                     ranks * (maint + interval) * polls + update_rate)
        fixed = base + 2 * act + 2 * hit + others * ahead
        # Catch-up after a quiesce: pairs until the debt is below URGENT, with
        # the ticks that fall due while they run
        first = postpone - urgent + 1
        pairs = _up((first + 1 + Fraction(wait - catch, interval)) /
                    (1 - Fraction(catch, interval)))
        hold = wait + (pairs - 1) * catch
        pull = postpone + PULLIN_LIMIT
        pull_cost = (pull * (u_act + LOOP + others) + _up(Fraction(pull, BANKS)) * hit +
                     close + BANKS + ready + t["tRFCab"] + LOOP)
        quiesce = (hold + t["tRFCpb"] + s_act + s_col + others * pairs +
                   _up(Fraction(pairs, BANKS)) * hit + SEQ_MRW * ranks * maint + pull_cost +
                   first_measure)
        terms.update({"K": pairs, "U": hold, "Z": pull_cost})
    else:
        # REFAB bursts from URGENT until the debt is below eight
        spacing = t["tRFCab"] + LOOP
        if spacing >= BANKS * interval:
            result.reason = f"REFAB spacing {spacing} not below {BANKS * interval}"
            return result
        start = close + 2 + BANKS + ready

        def burst(debt):
            net = BANKS - Fraction(spacing, interval)
            count = int((debt - BANKS + 1 + Fraction(start - spacing, interval)) / net) + 1
            return max(count, 1)

        refabs = burst(urgent)
        episode = start + (refabs - 1) * spacing + t["tRFCab"] + LOOP
        period = episode + max(urgent - BANKS, 1) * interval
        chain = s_pre + s_act + s_col
        slots = (BANKS + refabs) if two_ranks else 0
        rate_cost = (Fraction(episode + slots + chain, period) + ranks * 2 * maint * polls +
                     update_rate)
        fixed = base + 2 * s_act + episode + slots + chain
        after = burst(postpone)
        pull_cost = 2 * (start + spacing) + chain
        quiesce = (start + after * spacing + t["tRFCab"] + LOOP + chain +
                   ((BANKS + after) if two_ranks else 0) + SEQ_MRW * ranks * maint + pull_cost +
                   first_measure)
        terms.update({"n_b": refabs, "W_ab": episode, "P_ab": period, "K": after,
                      "Z": pull_cost})
        if rate_cost >= 1:
            result.reason = f"REFAB bursts take {float(rate_cost):.2f} of the time"
            return result

    if rate_cost >= 1:
        result.reason = f"refresh and maintenance take {float(rate_cost):.2f} of the time"
        return result
    head = _up(fixed / (1 - rate_cost))
    terms.update({"rho": rate_cost, "X_0": fixed})
    result.finite = True
    result.head = head
    result.bound = starve + QUEUE * head
    result.quiesce = quiesce
    return result


def set_point_bound(sp, starve, postpone, urgent, two_ranks=True, rate="quarter",
                    derated=True, merge=14, fill=0, copy=0, all_bank=None, tracking=False,
                    drift_runs=1):
    """The bound at a set point of the test configuration, with drift
    tracking at its reset intervals where tracking is true."""
    from .spec import timing_registers, ALL_BANK_SP
    regs = timing_registers(sp)
    if all_bank is None:
        all_bank = ALL_BANK_SP[sp]
    return starvation_bound(regs, starve, postpone, urgent, two_ranks, rate, derated, merge,
                            fill, copy, all_bank,
                            DRIFT_INTERVAL_RESET if tracking else 0, DRIFT_RUN_RESET, drift_runs)
