# =============================================================================
# sched_starve.py : starvation bound and refresh stand-in of the bench
# =============================================================================

from pdm_tb.starve import bench_timing, starvation_figure
from sched_env import SchedEnv
from sched_model import PRE, REFAB, REFPB

BANKS = 8
REFAB_MARGIN = 4
PULL_DEPTH = 8


# -----------------------------------------------------------------------------
# Refresh engine stand-in
# -----------------------------------------------------------------------------
class RankRefresh:
    __slots__ = ("debt", "done", "held", "order", "phase", "issued", "forced")

    def __init__(self, debt, phase):
        self.debt = debt
        self.done = set()
        self.held = []
        self.order = list(range(BANKS))
        self.phase = phase
        self.issued = 0
        self.forced = 0


class RefreshStandIn:
    """Per-bank refresh of both ranks as the interface specification gives
    it, placed against the head. The debt ticks once per interval, banks are
    refreshed once per round, one bank is held in ref_block from a debt of
    one and a second above URGENT, ref_urgent is raised at URGENT, and a
    rank within four of POSTPONE holds every bank for its REFAB. Each round
    is ordered so that the bank of the oldest urgent line comes second."""

    def __init__(self, env, trefi, postpone, urgent, debt=(0, 0), yield_below=True):
        self.env = env
        self.interval = max(trefi // 4, 1)
        self.postpone = postpone
        self.urgent = urgent
        self.yield_below = yield_below
        self.ranks = [RankRefresh(debt[r], r * (self.interval // 2)) for r in range(2)]
        self.quiet = False
        self.pull_in = False
        self.peak = max(debt)
        self.ticks = 0
        self.head_hits = 0
        self.catch_up = []

    # Urgent head from the bench's own bookkeeping
    def head(self):
        env = self.env
        urgent = [line for line in env.entries.values()
                  if line.state in ("RD", "WR") and env.enabled - line.adm_enabled >= env.starve]
        return min(urgent, key=lambda line: line.seq, default=None)

    def _order(self, rank, head):
        order = list(range(BANKS))
        self.env.rng.shuffle(order)
        if head is not None and head.rank == rank:
            order.remove(head.bank)
            order.insert(1, head.bank)
        return order

    def _fallback(self, state):
        # A pull-in escalates to REFAB at once
        if self.pull_in:
            return state.debt > -PULL_DEPTH
        return state.debt >= 0 and state.debt >= self.postpone - REFAB_MARGIN

    def accepted(self, acc):
        if acc is None:
            return
        cmd, rank, bank = acc
        state = self.ranks[rank]
        if cmd in (REFPB, REFAB) and state.debt >= self.urgent:
            state.forced += 1
        if cmd == REFPB:
            state.debt -= 1
            state.done.add(bank)
            state.issued += 1
            head = self.head()
            if head is not None and (head.rank, head.bank) == (rank, bank):
                self.head_hits += 1
            if len(state.done) == BANKS:
                state.done = set()
                state.order = self._order(rank, self.head())
        elif cmd == REFAB:
            state.debt -= 8
            state.done = set()
            state.issued += 1
            state.order = self._order(rank, self.head())

    def cycle(self, cyc):
        for state in self.ranks:
            if cyc % self.interval == state.phase:
                state.debt += 1
                self.ticks += 1
            self.peak = max(self.peak, state.debt)
            if self._fallback(state):
                state.held = list(range(BANKS))
            else:
                waiting = [bank for bank in state.order if bank not in state.done]
                count = 0 if state.debt <= 0 else (2 if state.debt > self.urgent else 1)
                state.held = waiting[:count]

    def block(self):
        bits = 0
        for rank, state in enumerate(self.ranks):
            for bank in state.held:
                bits |= 1 << (8 * rank + bank)
        return bits

    def urgent_bits(self):
        return sum(1 << rank for rank, state in enumerate(self.ranks)
                   if state.debt >= self.urgent and state.debt > 0)

    def candidate(self, tobs, presented):
        """The refresh command the engine offers in this cycle, if any."""
        if self.quiet:
            return None
        refpb_ready = tobs & 0xFFFF
        refab_ready = (tobs >> 16) & 3
        model = self.env.model
        for rank in self._rank_order():
            state = self.ranks[rank]
            if not state.held:
                continue
            if self._fallback(state):
                banks = range(8 * rank, 8 * rank + 8)
                if refab_ready >> rank & 1 and all(model.open[b] is None for b in banks):
                    return (REFAB, rank, 0)
                continue
            if state.debt < self.urgent and self.yield_below and presented:
                continue
            for bank in state.held:
                bid = 8 * rank + bank
                if refpb_ready >> bid & 1 and model.open[bid] is None:
                    return (REFPB, rank, bank)
        return None

    def _rank_order(self):
        return sorted(range(2), key=lambda rank: -self.ranks[rank].debt)


class StarveEnv(SchedEnv):
    """The scheduler bench with the refresh stand-in in place of the random
    refresh of one bank, and the full starvation figure as its bound."""

    def __init__(self, dut, sp, postpone, urgent, debt=(0, 0), yield_below=True, **kwargs):
        tim, tzqcal, wl, trefi = bench_timing(sp)
        super().__init__(dut, tim=tim, tzqcal=tzqcal, wl=wl, **kwargs)
        self.sp = sp
        self.trefi = trefi
        self.postpone = postpone
        self.urgent = urgent
        self.refresh = RefreshStandIn(self, trefi, postpone, urgent, debt, yield_below)
        self.figure = starvation_figure(self.tim, self.starve, trefi, postpone, urgent,
                                        merge=self.merge_latency)
        self.bound = self.figure if self.figure is not None else 10 ** 9
        self.derate = 1
        self.p_refresh = 0.0
        self.presented = 0
        self.recent_block = [0, 0, 0]

    def _process(self, obs, tobs, done, merge_line):
        self.presented = obs & 1
        super()._process(obs, tobs, done, merge_line)

    def _sched_accept(self, cyc, cmd, rank, bank, row, entry, merge):
        # A second bank is let go when the debt falls to URGENT, so a refresh
        # PRE picked for it can still be accepted two cycles later
        bid = rank * 8 + bank
        if cmd == PRE and any(block >> bid & 1 for block in self.recent_block):
            return
        super()._sched_accept(cyc, cmd, rank, bank, row, entry, merge)

    def _competitor(self, cyc, acc, tobs, race_bank=None):
        self.refresh.accepted(acc)
        super()._competitor(cyc, acc, tobs, race_bank)
        self.ref_state = None
        self.refresh.cycle(cyc)
        if self.st_drive is None and self.st1 is None and self.traffic_en:
            cand = self.refresh.candidate(tobs, self.presented)
            if cand is not None and not self._conflict(cand, acc) and \
                    not self._conflict(cand, self.acc_prev):
                self.st1 = cand
        self.recent_block = [self.ref_block] + self.recent_block[:-1]
        self.ref_block = self.refresh.block()
        self.ref_urgent = self.refresh.urgent_bits()
        self.derate = 1
