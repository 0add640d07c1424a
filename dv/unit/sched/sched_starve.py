# =============================================================================
# sched_starve.py : starvation bound and refresh stand-in of the bench
# =============================================================================

from pdm_tb import spec
from pdm_tb.starve import bench_timing, set_point_terms
from sched_env import SchedEnv
from sched_model import MRR, PRE, REFAB, REFPB, ZQLATCH, ZQSTART

BANKS = 8
REFAB_MARGIN = 4
PULL_DEPTH = 8


# -----------------------------------------------------------------------------
# Refresh engine stand-in
# -----------------------------------------------------------------------------
class RankRefresh:
    __slots__ = ("debt", "done", "held", "order", "phase", "issued", "forced", "refab_mode")

    def __init__(self, debt, phase):
        self.debt = debt
        self.done = set()
        self.held = []
        self.order = list(range(BANKS))
        self.phase = phase
        self.issued = 0
        self.forced = 0
        self.refab_mode = False


class RefreshStandIn:
    """Refresh of both ranks as the interface specification gives it, placed
    against the head. The debt ticks once per interval. Per-bank refresh
    takes each bank once per round, holds one bank in ref_block from a debt
    of one and a second above URGENT, and falls back to REFAB within four of
    POSTPONE. All-bank refresh holds every bank from URGENT and issues REFAB
    until the debt is below eight. ref_urgent is raised at URGENT. Refresh
    that the debt does not force yields to traffic and leaves the rank of an
    urgent head alone. Each round is ordered so that the bank of the oldest
    urgent line comes second."""

    def __init__(self, env, trefi, postpone, urgent, debt=(0, 0), all_bank=False):
        self.env = env
        self.interval = max(trefi // 4, 1)
        self.postpone = postpone
        self.urgent = urgent
        self.all_bank = all_bank
        self.ranks = [RankRefresh(debt[r], r * (self.interval // 2)) for r in range(2)]
        self.quiet = False
        self.pull_in = False
        self.peak = max(debt)
        self.ticks = 0
        self.head_hits = 0
        self.now_head = None

    # Urgent head from the bench's own bookkeeping
    def head(self):
        env = self.env
        urgent = [line for line in env.entries.values()
                  if line.state in ("RD", "WR") and env.enabled - line.adm_enabled >= env.starve]
        return min(urgent, key=lambda line: line.seq, default=None)

    def _order(self, rank):
        order = list(range(BANKS))
        self.env.rng.shuffle(order)
        head = self.now_head
        if head is not None and head.rank == rank:
            order.remove(head.bank)
            order.insert(1, head.bank)
        return order

    def _enter_refab(self, state):
        if self.pull_in:
            return state.debt > -PULL_DEPTH
        if self.all_bank and state.debt >= self.urgent:
            return True
        return state.debt >= 0 and state.debt >= self.postpone - REFAB_MARGIN

    def forced(self, state):
        return state.refab_mode or self.pull_in or state.debt >= self.urgent

    def accepted(self, acc):
        if acc is None:
            return
        cmd, rank, bank = acc
        if cmd not in (REFPB, REFAB):
            return
        state = self.ranks[rank]
        if self.forced(state):
            state.forced += BANKS if cmd == REFAB else 1
        state.issued += 1
        head = self.now_head
        if head is not None and head.rank == rank and (cmd == REFAB or head.bank == bank):
            self.head_hits += 1
        if cmd == REFPB:
            state.debt -= 1
            state.done.add(bank)
            if len(state.done) == BANKS:
                state.done = set()
                state.order = self._order(rank)
        else:
            state.debt -= 8
            state.done = set()
            state.order = self._order(rank)
            # An all-bank burst goes on while the debt is eight or more
            if not (self.all_bank and state.debt >= BANKS):
                state.refab_mode = False

    def cycle(self, cyc):
        self.now_head = self.head()
        for rank, state in enumerate(self.ranks):
            if cyc % self.interval == state.phase:
                state.debt += 1
                self.ticks += 1
            self.peak = max(self.peak, state.debt)
            if not state.refab_mode and self._enter_refab(state):
                state.refab_mode = True
            yielding = (self.now_head is not None and self.now_head.rank == rank and
                        not self.forced(state))
            if self.quiet and not self.pull_in:
                state.held = []
            elif state.refab_mode:
                state.held = list(range(BANKS))
            elif yielding or self.all_bank:
                state.held = []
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
        if self.quiet and not self.pull_in:
            return None
        refpb_ready = tobs & 0xFFFF
        refab_ready = (tobs >> 16) & 3
        model = self.env.model
        for rank in sorted(range(2), key=lambda r: -self.ranks[r].debt):
            state = self.ranks[rank]
            if not state.held:
                continue
            if state.refab_mode:
                banks = range(8 * rank, 8 * rank + 8)
                if refab_ready >> rank & 1 and all(model.open[b] is None for b in banks):
                    return (REFAB, rank, 0)
                continue
            if presented and not self.forced(state):
                continue
            for bank in state.held:
                bid = 8 * rank + bank
                if refpb_ready >> bid & 1 and model.open[bid] is None:
                    return (REFPB, rank, bank)
        return None


class Maintenance:
    """MR4 reads and ZQ calibrations of both ranks as often as their intervals
    allow, each in a slot without a command of the scheduler."""

    def __init__(self, env, mr4_interval, zq_interval):
        self.env = env
        self.mr4_interval = mr4_interval
        self.zq_interval = zq_interval
        self.mrr_due = [0, mr4_interval // 2]
        self.zq_due = [zq_interval // 3, 2 * zq_interval // 3]
        self.latch = [False, False]
        self.hold = False
        self.issued = {MRR: 0, ZQSTART: 0, ZQLATCH: 0}

    def accepted(self, cyc, acc):
        if acc is None or acc[0] not in self.issued:
            return
        cmd, rank, _ = acc
        self.issued[cmd] += 1
        if cmd == MRR:
            self.mrr_due[rank] = cyc + self.mr4_interval
        elif cmd == ZQSTART:
            self.zq_due[rank] = cyc + self.zq_interval
            self.latch[rank] = True
        else:
            self.latch[rank] = False

    def candidate(self, cyc, tobs):
        mr_ready = (tobs >> 20) & 3
        mrr_ready = (tobs >> 22) & 3
        zql_ready = (tobs >> 24) & 3
        for rank in range(2):
            if self.latch[rank] and zql_ready >> rank & 1:
                return (ZQLATCH, rank, 0)
            if self.hold:
                continue
            if not any(self.latch) and cyc >= self.zq_due[rank] and mr_ready >> rank & 1:
                return (ZQSTART, rank, 0)
            if cyc >= self.mrr_due[rank] and mrr_ready >> rank & 1:
                return (MRR, rank, 0)
        return None


class StarveEnv(SchedEnv):
    """The scheduler bench with the refresh stand-in in place of the random
    refresh of one bank, and the full starvation figure as its bound."""

    def __init__(self, dut, sp, postpone, urgent, debt=(0, 0), all_bank=None, **kwargs):
        tim, tzqcal, wl, trefi = bench_timing(sp)
        if all_bank is None:
            all_bank = bool(spec.ALL_BANK_SP[sp])
        super().__init__(dut, tim=tim, tzqcal=tzqcal, wl=wl, **kwargs)
        self.sp = sp
        self.trefi = trefi
        self.postpone = postpone
        self.urgent = urgent
        self.all_bank = all_bank
        self.refresh = RefreshStandIn(self, trefi, postpone, urgent, debt, all_bank)
        terms = set_point_terms(sp, self.starve, postpone, urgent, all_bank=all_bank,
                                merge=self.merge_latency)
        fields = spec.timing_registers(sp)
        self.maintenance = Maintenance(self, fields["MR4_INTERVAL"], fields["ZQ_INTERVAL"])
        self.figure = None if terms is None else terms["B"]
        self.quiesce_term = 0 if terms is None else terms.get("X", 0)
        self.bound = self.figure if self.figure is not None else 10 ** 9
        self.quiesces = 0
        self.adm_quiesces = {}
        self.derate = 1
        self.p_refresh = 0.0
        self.presented = 0
        self.recent_block = [0, 0, 0]
        self.soft_cand = None
        self.maintain = True

    def _set_full_bound(self):
        # The bound checker takes the bench's own figure, with the quiesce term
        # of every quiesce so far, or its smaller per-entry form where the
        # figure has no finite value
        figure = 0 if self.figure is None else self.figure + self.quiesces * self.quiesce_term
        self.dut.u_sched.u_pdm_sched_checker.starve_full.value = figure

    def quiesced(self):
        """A quiesce begins: lines admitted before it may wait one more
        quiesce term."""
        self.quiesces += 1
        self._set_full_bound()

    def _process(self, obs, tobs, done, merge_line):
        self.presented = obs & 1
        super()._process(obs, tobs, done, merge_line)
        for line in self.entries.values():
            self.adm_quiesces.setdefault(line.seq, self.quiesces)

    def _final(self, cyc, line):
        if self.figure is not None:
            crossed = self.quiesces - self.adm_quiesces.get(line.seq, self.quiesces)
            self.bound = self.figure + crossed * self.quiesce_term
        super()._final(cyc, line)

    def _sched_accept(self, cyc, cmd, rank, bank, row, entry, merge):
        # A second bank is let go when the debt falls to URGENT, so a refresh
        # PRE picked for it can still be accepted two cycles later
        bid = rank * 8 + bank
        if cmd == PRE and any(block >> bid & 1 for block in self.recent_block):
            return
        super()._sched_accept(cyc, cmd, rank, bank, row, entry, merge)

    def _competitor(self, cyc, acc, tobs, race_bank=None):
        self.refresh.accepted(acc)
        self.maintenance.accepted(cyc, acc)
        # A command of the bench's own sources that the scheduler would win is
        # dropped before it is driven
        if self.st1 is not None and self.st1 is self.soft_cand and self.presented:
            self.st1 = None
        self.soft_cand = None
        super()._competitor(cyc, acc, tobs, race_bank)
        self.ref_state = None
        self.refresh.cycle(cyc)
        if self.st_drive is None and self.st1 is None and self.traffic_en:
            cand = self.refresh.candidate(tobs, self.presented)
            forced = cand is not None and self.refresh.forced(self.refresh.ranks[cand[1]])
            if cand is None and not self.presented and self.maintain:
                cand = self.maintenance.candidate(cyc, tobs)
            if cand is not None and not self._conflict(cand, acc) and \
                    not self._conflict(cand, self.acc_prev):
                self.st1 = cand
                self.soft_cand = None if forced else cand
        self.recent_block = [self.ref_block] + self.recent_block[:-1]
        self.ref_block = self.refresh.block()
        self.ref_urgent = self.refresh.urgent_bits()
        self.derate = 1
