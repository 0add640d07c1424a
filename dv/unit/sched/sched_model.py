# =============================================================================
# sched_model.py : reference command spacing and bank state model
# =============================================================================

from collections import deque

ACT, RD, WR, PRE, PREA, REFPB, REFAB, MRW, MRR, ZQSTART, ZQLATCH = range(1, 12)
MPC = 14
# MPC oscillator operations, which the testbench carries in the bank field
MPC_OSC = (3, 4)
CMD_NAME = {
    ACT: "ACT", RD: "RD", WR: "WR", PRE: "PRE", PREA: "PREA", REFPB: "REFPB",
    REFAB: "REFAB", MRW: "MRW", MRR: "MRR", ZQSTART: "ZQSTART", ZQLATCH: "ZQLATCH",
    MPC: "MPC",
}
BANK_CMDS = (ACT, RD, WR, PRE, REFPB)

READ, WRITE, RMW = 0, 1, 2

# Register order of the testbench's packed timing bus
TIM_ORDER = [
    "trcd", "trppb", "trpab", "tras", "trc", "trrd", "tfaw", "trtp", "twrpre", "tccd",
    "trtrs", "trtw", "twtr", "twtrr", "tmrw", "tmrd", "trfcpb", "trfcab", "tpbr2pbr",
    "tmrr", "tzqlat", "derate",
]

# LPDDR4X 3200 MT/s figures rounded up to 2.5 ns controller cycles
TIM_3200 = dict(
    trcd=8, trppb=8, trpab=9, tras=17, trc=25, trrd=4, tfaw=16, trtp=3, twrpre=15,
    tccd=4, trtrs=6, trtw=10, twtr=12, twtrr=8, tmrw=4, tmrd=6, trfcpb=36, trfcab=72,
    tpbr2pbr=36, tmrr=2, tzqlat=12, derate=1,
)
TZQCAL_3200 = 400
WL_3200 = 4

NEVER = -(10 ** 9)


class SpacingModel:
    """Checks every rule of the command spacing table on each accepted command."""

    def __init__(self, tim, tzqcal):
        self.t = dict(tim)
        self.tzqcal = tzqcal
        self.last = {}
        self.faw = [deque([NEVER] * 4, maxlen=4) for _ in range(2)]
        self.open = [None] * 16
        self.checked = 0

    def restart(self, tim, tzqcal):
        """A register load: later commands are timed by the new values and only
        against commands after the load. Bank state is kept."""
        self.t = dict(tim)
        self.tzqcal = tzqcal
        self.last = {}
        self.faw = [deque([NEVER] * 4, maxlen=4) for _ in range(2)]

    def _get(self, key):
        return self.last.get(key, (NEVER, False))

    def _need(self, errors, cyc, key, name, derated=False):
        when, der = self._get(key)
        value = self.t[name] + (self.t["derate"] if derated and der else 0)
        if cyc - when < value:
            errors.append(f"{name} {key} gap {cyc - when} < {value}")

    def check(self, cyc, cmd, rank, bank):
        errors = []
        bid = rank * 8 + bank
        other = 1 - rank
        need = self._need
        osc = cmd == MPC and bank in MPC_OSC
        if cmd != MRW and not osc:
            need(errors, cyc, ("mrw", rank), "tmrd")
        need(errors, cyc, ("refab", rank), "trfcab")
        need(errors, cyc, ("mrr", rank), "tmrr")
        need(errors, cyc, ("zqlatch", rank), "tzqlat")
        if cmd in (ACT, REFPB):
            need(errors, cyc, ("pre", bid), "trppb", True)
            need(errors, cyc, ("prea", rank), "trpab", True)
            need(errors, cyc, ("refpb", bid), "trfcpb")
            for b in range(rank * 8, rank * 8 + 8):
                if b != bid:
                    need(errors, cyc, ("actref", b), "trrd", True)
                    if cmd == REFPB:
                        need(errors, cyc, ("refpb", b), "tpbr2pbr")
            if self.open[bid] is not None:
                errors.append(f"{CMD_NAME[cmd]} to open bank {bid}")
        if cmd == ACT:
            need(errors, cyc, ("act", bid), "trc", True)
            if cyc - self.faw[rank][0] < self.t["tfaw"]:
                errors.append(f"tfaw rank {rank}")
        if cmd == REFAB:
            need(errors, cyc, ("prea", rank), "trpab", True)
            if any(self.open[b] is not None for b in range(rank * 8, rank * 8 + 8)):
                errors.append("REFAB with open bank")
        if cmd in (RD, MRR):
            need(errors, cyc, ("rdbus", rank), "tccd")
            need(errors, cyc, ("rdbus", other), "trtrs")
            need(errors, cyc, ("wrbus", rank), "twtr")
            need(errors, cyc, ("wrbus", other), "twtrr")
        if cmd == WR:
            need(errors, cyc, ("wrbus", rank), "tccd")
            need(errors, cyc, ("wrbus", other), "trtrs")
            need(errors, cyc, ("rdbus", 0), "trtw")
            need(errors, cyc, ("rdbus", 1), "trtw")
        if cmd in (RD, WR):
            need(errors, cyc, ("act", bid), "trcd", True)
            if self.open[bid] is None:
                errors.append(f"{CMD_NAME[cmd]} to closed bank {bid}")
        if cmd in (PRE, PREA):
            banks = [bid] if cmd == PRE else list(range(rank * 8, rank * 8 + 8))
            for b in banks:
                need(errors, cyc, ("act", b), "tras", True)
                need(errors, cyc, ("rd", b), "trtp")
                need(errors, cyc, ("wr", b), "twrpre")
            if cmd == PRE and self.open[bid] is None:
                errors.append(f"PRE to closed bank {bid}")
        if cmd == MRW or osc:
            need(errors, cyc, ("mrw", rank), "tmrw")
        if cmd == ZQLATCH:
            when, _ = self._get(("zqstart", rank))
            if cyc - when < self.tzqcal:
                errors.append("tzqcal")
        self.checked += 1
        return errors

    def running(self, cyc):
        """Whether a rule of the history would still stop some command in
        cycle cyc. Bank state is not a spacing rule and is left out."""
        checked = self.checked
        found = False
        for rank in (0, 1):
            for cmd in (ACT, REFPB, RD, WR, PRE, PREA, REFAB, MRW, MRR, ZQLATCH):
                for bank in range(8):
                    errors = self.check(cyc, cmd, rank, bank)
                    if any("open bank" not in e and "closed bank" not in e for e in errors):
                        found = True
        self.checked = checked
        return found

    def record(self, cyc, cmd, rank, bank, row, derate):
        bid = rank * 8 + bank
        stamp = (cyc, bool(derate))
        if cmd == ACT:
            self.last[("act", bid)] = stamp
            self.last[("actref", bid)] = stamp
            self.faw[rank].append(cyc)
            self.open[bid] = row
        elif cmd == REFPB:
            self.last[("refpb", bid)] = stamp
            self.last[("actref", bid)] = stamp
        elif cmd == RD:
            self.last[("rd", bid)] = stamp
            self.last[("rdbus", rank)] = stamp
        elif cmd == MRR:
            self.last[("mrr", rank)] = stamp
            self.last[("rdbus", rank)] = stamp
        elif cmd == WR:
            self.last[("wr", bid)] = stamp
            self.last[("wrbus", rank)] = stamp
        elif cmd == PRE:
            self.last[("pre", bid)] = stamp
            self.open[bid] = None
        elif cmd == PREA:
            self.last[("prea", rank)] = stamp
            for b in range(rank * 8, rank * 8 + 8):
                self.open[b] = None
        elif cmd == REFAB:
            self.last[("refab", rank)] = stamp
        elif cmd == MRW or (cmd == MPC and bank in MPC_OSC):
            self.last[("mrw", rank)] = stamp
        elif cmd == ZQSTART:
            self.last[("zqstart", rank)] = stamp
        elif cmd == ZQLATCH:
            self.last[("zqlatch", rank)] = stamp


def starvation_bound(tim, starve, entries, merge_latency, loop=4):
    """Issue bound of the scheduler datasheet, derating assumed on throughout."""
    d = tim["derate"]
    t_pre = max(tim["tras"] + d, tim["trtp"], tim["twrpre"])
    t_act = max(tim["trppb"] + d, tim["trpab"] + d, tim["trc"] + d, tim["trrd"] + d,
                tim["tfaw"], tim["trfcpb"])
    t_col = max(tim["trcd"] + d, tim["tccd"], tim["trtrs"], tim["trtw"], tim["twtr"],
                tim["twtrr"])
    t_ref = tim["trppb"] + d + tim["trfcpb"] + tim["trfcab"]
    service = 4 * (t_pre + t_act + 2 * t_col + 4 * loop) + merge_latency + t_ref
    return starve + entries * service


def scrub_grant_bound(tim, starve, entries, chan_entries, merge_latency, fill_max, wl):
    """Aged-flag-to-grant bound of an aged scrub while the host credits are held.

    No channel work arrives two cycles after the flag rises, so every line left
    in the pool issues its final command within the starvation bound and frees
    within the longest of its completions. Each completion can slip one cycle
    per channel entry sharing its return cycle. Four cycles cover the line
    still arriving, the registered credit and the cycle after a credit shown.
    """
    completion = max(fill_max, merge_latency, 4 + wl) + chan_entries
    return starvation_bound(tim, starve, entries, merge_latency) + completion + 4


def urgent_delay_bound(tim):
    """Longest delay from the start of an urgent refresh wait of a rank to its
    refresh command at the PHY command port, by the formula of the refresh
    section of the interface specification, derating counted throughout."""
    d = tim["derate"]
    close = max(tim["tras"] + d, tim["trtp"] + 2, tim["twrpre"] + 2) + tim["trppb"] + d + 16
    spacing = max(tim["trfcpb"], tim["tpbr2pbr"], tim["trfcab"]) + 6
    return max(close, spacing) + tim["tmrr"] + tim["tzqlat"] + 12
