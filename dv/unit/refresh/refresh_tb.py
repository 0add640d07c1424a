# =============================================================================
# refresh_tb.py : cocotb tests of the refresh engine
# =============================================================================

import random
from collections import deque
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

# -----------------------------------------------------------------------------
# Project encodings
# -----------------------------------------------------------------------------
NOP, ACT, RD, WR, PRE, PREA = 0, 1, 2, 3, 4, 5
REFPB, REFAB, MRW, MRR, ZQSTART, ZQLATCH = 6, 7, 8, 9, 10, 11
CBTENTER, CBTEXIT, MPC = 12, 13, 14
MRF_REF_RATE = 8
RATE_4X, RATE_2X, RATE_1X, RATE_HALF, RATE_QUARTER, RATE_DERATE, RATE_HOT = range(7)
BUS_CMDS = (RD, WR, MRR)
# Commands that place no rule on refresh or maintenance to another bank
RANK_FREE_CMDS = (RD, WR, PRE)
# Commands masked by every command of their rank
WHOLE_RANK_CMDS = (REFAB, PREA)
# Commands of the sequencer port
PORT_CMDS = (MRW, PREA)
# Rank-wide commands of the direct sequencer path in these tests
DIRECT_CMDS = (MRW, CBTENTER, CBTEXIT)

# Refresh interval as a multiple of TREFI, from the REF_RATE table
RATE_FACTOR = {
    RATE_4X: (4, 1),
    RATE_2X: (2, 1),
    RATE_1X: (1, 1),
    RATE_HALF: (1, 2),
    RATE_QUARTER: (1, 4),
    RATE_DERATE: (1, 4),
    RATE_HOT: (1, 4),
}

PULLIN_LIMIT = -8
BANKS = 8

# A REFAB at the pull-in limit lands here, the lowest debt the engine holds
DEBT_FLOOR = 2 * PULLIN_LIMIT

# Ticks of a pull-in that leave the debt above the pull-in limit and at most
# zero before it goes over to REFAB, and the ticks below the limit from which
# an escalated pull-in holds every bank
PATIENCE = 48
CLOSE_LEAD = 3

# ref_debt shows at most this debt
SHOWN_MAX = 127

# Banks of a rank blocked at once for REFPB: the next bank and one closed
# ahead of it. For REFAB every bank is blocked.
BLOCK_LIMIT = 2
ALL_BANKS = 0xFF

# A rank falls back to REFAB once its debt is this close to POSTPONE
REFAB_MARGIN = 4

# Cycles a port command may wait on the random stand-ins before it counts as
# starved
PORT_BOUND = 200

# Cycles from an MRR response to the tick timer using the new rate: the rate
# register, the channel's worse-rate register and the interval register.
RATE_DELAY = 3

# Cycles from the ready bits that a command was decided on to its accept
DECIDE_DELAY = 2


def interval_cycles(trefi, rate):
    mul, div = RATE_FACTOR[rate]
    return max((trefi * mul) // div, 1)


def stored_rate(value):
    return RATE_HOT if value > RATE_HOT else value


def value_of(signal):
    return int(signal.value)


# -----------------------------------------------------------------------------
# Configuration of one run
# -----------------------------------------------------------------------------
class Config:
    def __init__(self, **kwargs):
        self.two_ranks = 1
        self.ref_en = 1
        self.mr4_en = 0
        self.zq_en = 0
        self.trefi = 64
        # TREFI.ALL_BANK of the set point
        self.all_bank = 0
        self.mr4_interval = 900
        self.zq_interval = 1300
        self.postpone = 24
        self.urgent = 14
        # CAT_CFG1.MARGIN of the training engine's refresh flag
        self.cat_margin = 16
        # Environment behaviour
        self.p_sched = 0.5
        self.p_refpb_ready = 0.4
        self.p_mr_ready = 0.5
        self.p_mrr_ready = 0.5
        self.p_zql_ready = 0.1
        self.p_refab_ready = 0.0
        self.p_prea_ready = 0.5
        self.p_busy = 0.5
        self.p_open = 0.5
        self.rate_script = {0: [RATE_1X], 1: [RATE_1X]}
        # Bank-state stand-in in place of random readiness and traffic
        self.device = None
        self.p_close = 0.9
        # Share of the stand-in's cycles with a bank left to close that also
        # offer traffic
        self.p_traffic = 1.0
        # The stand-in's REFAB ready covers closed banks and rank timers only,
        # as the timing engine computes it
        self.refab_rank_only = False
        # Sequencer: TREFI of the requested set point, port commands and the
        # direct command path
        self.tgt_trefi = 64
        self.p_port = 0.0
        self.port_cmds = PORT_CMDS
        self.p_direct = 0.0
        self.port_bound = PORT_BOUND
        # Scheduler head stand-in: chance per cycle that a head wait starts,
        # and its length range in cycles
        self.p_head = 0.0
        self.head_cycles = (5, 60)
        for key, item in kwargs.items():
            if not hasattr(self, key):
                raise ValueError(f"unknown setting {key}")
            setattr(self, key, item)


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------
class RefreshModel:
    """Cycle model of the refresh engine's observable state.

    The debt of a rank rises by one every per-bank interval and falls by one
    for every accepted REFPB (eight for REFAB). The interval is TREFI scaled
    by the worse rate of the ranks in use. Ticks come one interval after the
    first cycle with traffic enabled and after every timing load, and a load
    while running adds one tick of debt. When the interval shrinks below the
    time left, the wait is cut to the new interval. Between the PHY's
    acknowledge and ready the interval is the shorter of those of the running
    and the requested TREFI.

    Between acknowledge and ready the interval is that of the smallest TREFI
    of the loaded copy and of every requested TREFI seen since the window
    opened. When that interval is below the one in use, the count restarts
    with a tick in that cycle, which counts as the first edge of the new
    interval. From the end of the window to the next
    timing load the requested TREFI is used. A load while the rank runs keeps
    its count and adds no tick.

    A rank whose debt is at least zero and within REFAB_MARGIN of POSTPONE, or
    at least zero during a pull-in, holds every bank from the next cycle until
    its REFAB is accepted or the debt falls below zero. A pull-in that has
    seen PATIENCE ticks that leave the debt above the pull-in limit and at
    most zero escalates, and in all-bank mode every pull-in escalates at once.
    An escalated rank holds every bank from CLOSE_LEAD below
    the pull-in limit, and its REFAB may go from the limit.
    The refresh hold-off ends that state.

    MR4 polls and ZQ calibrations are served one at a time. When both ranks
    are due, the rank not served last goes first, starting with rank 0.

    While an initialization runs the DRAM is in reset. Counting stops until
    traffic is enabled again, and the debt, the round and every MR4 poll and
    ZQ calibration owed or in progress are dropped. A calibration taken but
    not yet started gives its rank the next turn.
    """

    def __init__(self, cfg):
        self.cfg = cfg
        self.started = False
        self.loaded = {"trefi": 0, "mr4": 0, "zq": 0, "all_bank": 0}
        # Ranks that yield to a waiting scheduler head, registered
        self.yielding = [False, False]
        self.rate = [RATE_1X, RATE_1X]
        self.worse = RATE_1X
        self.interval_m1 = 0
        self.derate = False
        self.rate_change = False
        self.debt = [0, 0]
        self.count = [0, 0]
        self.round = [set(), set()]
        self.refab_mode = [False, False]
        self.patience = [0, 0]
        self.patience_tick = [False, False]
        self.window_q = False
        self.window_trefi = 0
        self.clock_new = False
        self.mr4_count = 0
        self.mr4_pending = [False, False]
        self.mr4_pending_since = [None, None]
        self.mrr_wait = False
        self.mrr_rank = 0
        self.mr4_next = 0
        self.zq_count = [0, 0]
        self.zq_pending = [False, False]
        self.zq_pending_since = [None, None]
        self.zq_active = False
        self.zq_rank = 0
        self.zq_latch = False
        self.zq_next = 0
        self.pullin_done = False

    def used(self, rank):
        return rank == 0 or self.cfg.two_ranks == 1

    def running(self, rank):
        return self.started and self.cfg.ref_en == 1 and self.used(rank)

    def worse_of(self, rates):
        if self.cfg.two_ranks and rates[1] > rates[0]:
            return rates[1]
        return rates[0]

    def settled(self):
        return all((not self.running(r)) or self.debt[r] <= PULLIN_LIMIT for r in range(2))

    def escalated(self, rank):
        return self.patience[rank] == PATIENCE or bool(self.loaded["all_bank"])

    def refab_keep(self, rank, pullin):
        debt = self.debt[rank]
        return debt >= 0 or (pullin and self.escalated(rank)
                             and debt >= PULLIN_LIMIT - CLOSE_LEAD)

    def refab_allowed(self, rank, pullin):
        debt = self.debt[rank]
        return debt >= 0 or (pullin and self.escalated(rank) and debt >= PULLIN_LIMIT)

    def window_base(self):
        return self.window_trefi if self.window_q else self.loaded["trefi"]

    def forced(self, rank, pullin):
        debt = self.debt[rank]
        return (self.refab_mode[rank] or bool(pullin) or debt >= self.cfg.urgent
                or debt >= self.cfg.postpone)

    def need(self, rank, pullin):
        if not self.running(rank) or self.loaded["all_bank"]:
            return False
        limit = PULLIN_LIMIT if pullin else 0
        return self.debt[rank] > limit

    def shown(self, rank):
        return min(self.debt[rank], SHOWN_MAX)

    def turn(self, pending, next_rank):
        """Rank served next among the pending ranks in use."""
        waiting = [pending[r] and self.used(r) for r in range(2)]
        if waiting[0] and waiting[1]:
            return next_rank
        return 1 if waiting[1] else 0

    def step(self, cycle, inp, accepted):
        """Advance over one cycle. inp holds this cycle's inputs, accepted the
        command accepted from any source, as (cmd, rank, bank, from_refresh)
        or None."""
        cfg = self.cfg
        load = inp["load"]
        settled = self.settled()
        response = inp["mrr_valid"] and self.mrr_wait
        response_rank = self.mrr_rank

        # Restart at a window interval below the one in use, which counts
        # this cycle as its first edge
        window_trefi = min(cfg.tgt_trefi, self.window_base())
        window_m1 = interval_cycles(window_trefi, self.worse) - 1
        restart = bool(inp["window"]) and not load and window_m1 < self.interval_m1

        # Yield to the scheduler's head, on the state of this cycle
        yielding = [bool(inp["head_valid"]) and inp["head_rank"] == rank
                    and not self.forced(rank, inp["pullin"]) for rank in range(2)]

        # Ticks of this cycle
        ticks = [False, False]
        next_count = list(self.count)
        for rank in range(2):
            if load and not self.running(rank):
                next_count[rank] = interval_cycles(cfg.trefi, self.worse) - 1
            elif self.running(rank):
                if restart:
                    ticks[rank] = True
                    next_count[rank] = max(window_m1 - 1, 0)
                elif self.count[rank] == 0:
                    ticks[rank] = True
                    next_count[rank] = self.interval_m1
                elif self.count[rank] > self.interval_m1:
                    next_count[rank] = self.interval_m1
                else:
                    next_count[rank] = self.count[rank] - 1

        # All-bank fallback, decided on the debt of this cycle
        for rank in range(2):
            refab_accepted = (accepted is not None and accepted[0] == REFAB
                              and accepted[1] == rank)
            keep = self.refab_keep(rank, inp["pullin"])
            # An all-bank burst goes on while a REFAB leaves the debt at eight
            # or more
            burst = (refab_accepted and self.loaded["all_bank"]
                     and self.debt[rank] + int(ticks[rank]) - BANKS >= BANKS)
            if (not self.running(rank) or inp["hold"] or (refab_accepted and not burst)
                    or not keep):
                self.refab_mode[rank] = False
            elif (self.debt[rank] >= cfg.postpone - REFAB_MARGIN or inp["pullin"]
                  or (self.loaded["all_bank"] and self.debt[rank] >= cfg.urgent)):
                self.refab_mode[rank] = True

        # Pull-in escalation, counted one cycle after the tick on the debt
        # that the tick left
        for rank in range(2):
            if not inp["pullin"] or not self.running(rank):
                self.patience[rank] = 0
            elif (self.patience_tick[rank] and not self.escalated(rank)
                  and PULLIN_LIMIT < self.debt[rank] <= 0):
                self.patience[rank] += 1
            self.patience_tick[rank] = bool(ticks[rank] and inp["pullin"]
                                            and self.running(rank))

        # Debt and round
        for rank in range(2):
            if ticks[rank]:
                self.debt[rank] += 1
        if accepted is not None:
            cmd, rank, bank, _ = accepted
            if cmd == REFPB:
                self.debt[rank] -= 1
                self.round[rank].add(bank)
                if len(self.round[rank]) == BANKS:
                    self.round[rank] = set()
            elif cmd == REFAB:
                self.debt[rank] -= BANKS
                self.round[rank] = set()
        self.count = next_count
        if inp["init_busy"]:
            self.debt = [0, 0]
            self.round = [set(), set()]

        # MR4 polling
        mr4_running = self.started and cfg.mr4_en == 1
        mr4_due = False
        if load:
            self.mr4_count = max(cfg.mr4_interval, 1) - 1
        elif mr4_running:
            if self.mr4_count == 0:
                mr4_due = True
                self.mr4_count = self.loaded["mr4"]
            else:
                self.mr4_count -= 1
        if accepted is not None and accepted[3] and accepted[0] == MRR:
            self.mr4_pending[accepted[1]] = False
            self.mr4_pending_since[accepted[1]] = None
            self.mrr_wait = True
            self.mrr_rank = accepted[1]
            self.mr4_next = 1 - accepted[1]
        elif inp["mrr_valid"]:
            self.mrr_wait = False
        if mr4_due:
            for rank in range(2):
                if self.used(rank):
                    if not self.mr4_pending[rank]:
                        self.mr4_pending_since[rank] = cycle
                    self.mr4_pending[rank] = True
        if inp["init_busy"]:
            self.mr4_pending = [False, False]
            self.mr4_pending_since = [None, None]
            self.mrr_wait = False

        # Rate update from an MRR response
        new_rate = list(self.rate)
        self.rate_change = False
        if response:
            value = stored_rate(inp["mrr_value"])
            self.rate_change = value != self.rate[response_rank]
            new_rate[response_rank] = value

        # ZQ
        zq_due = [False, False]
        for rank in range(2):
            zq_running = self.started and cfg.zq_en == 1 and self.used(rank)
            if load:
                self.zq_count[rank] = max(cfg.zq_interval, 1) - 1
            elif zq_running:
                if self.zq_count[rank] == 0:
                    zq_due[rank] = True
                    self.zq_count[rank] = self.loaded["zq"]
                else:
                    self.zq_count[rank] -= 1
        take = (not self.zq_active) and any(
            self.zq_pending[r] and self.used(r) for r in range(2))
        take_rank = self.turn(self.zq_pending, self.zq_next)
        if inp["init_busy"]:
            if self.zq_active and not self.zq_latch:
                self.zq_next = self.zq_rank
            self.zq_pending = [False, False]
            self.zq_pending_since = [None, None]
            self.zq_active = False
            self.zq_latch = False
            zq_due = [False, False]
        elif take:
            self.zq_pending[take_rank] = False
            self.zq_pending_since[take_rank] = None
            self.zq_active = True
            self.zq_rank = take_rank
            self.zq_latch = False
            self.zq_next = 1 - take_rank
        elif accepted is not None and accepted[3] and accepted[0] == ZQSTART:
            self.zq_latch = True
        elif accepted is not None and accepted[3] and accepted[0] == ZQLATCH:
            self.zq_active = False
            self.zq_latch = False
        for rank in range(2):
            if zq_due[rank]:
                if not self.zq_pending[rank]:
                    self.zq_pending_since[rank] = cycle
                self.zq_pending[rank] = True

        # Registered rate pipeline and the interval across a clock change
        worse_next = self.worse_of(self.rate)
        self.derate = worse_next >= RATE_DERATE
        if load:
            interval_m1 = interval_cycles(cfg.trefi, self.worse) - 1
        elif inp["window"]:
            interval_m1 = window_m1
        elif self.clock_new:
            interval_m1 = interval_cycles(cfg.tgt_trefi, self.worse) - 1
        else:
            interval_m1 = interval_cycles(self.loaded["trefi"], self.worse) - 1
        self.interval_m1 = interval_m1
        self.clock_new = (not load and not inp["window"]
                          and (self.clock_new or self.window_q))
        self.window_trefi = window_trefi
        self.window_q = bool(inp["window"])
        self.worse = worse_next
        self.rate = new_rate

        # Pull-in status is registered
        self.pullin_done = bool(inp["pullin"]) and settled

        # Set-point copies and start
        self.yielding = yielding
        if load:
            self.loaded["trefi"] = cfg.trefi
            self.loaded["all_bank"] = cfg.all_bank
            self.loaded["mr4"] = max(cfg.mr4_interval, 1) - 1
            self.loaded["zq"] = max(cfg.zq_interval, 1) - 1
        if inp["init_busy"] or not (inp["traffic_en"] or inp["hold"]):
            self.started = False
        elif inp["traffic_en"]:
            self.started = True


# -----------------------------------------------------------------------------
# Bank-state stand-in
# -----------------------------------------------------------------------------
NEVER = -1000

# Spacing rules and TREFI of the test set points in cycles. Derating is not
# modelled.
SP_TIMING = [
    {"tRFCpb": 56, "tPBR2PBR": 36, "tRPpb": 8, "tRPab": 9, "tRFCab": 112, "tRRD": 4,
     "tRAS": 17, "tRCD": 8, "tRTP": 5, "tWRPRE": 16, "TREFI": 195},
    {"tRFCpb": 28, "tPBR2PBR": 18, "tRPpb": 4, "tRPab": 5, "tRFCab": 56, "tRRD": 2,
     "tRAS": 9, "tRCD": 4, "tRTP": 4, "tWRPRE": 10, "TREFI": 97},
    {"tRFCpb": 14, "tPBR2PBR": 9, "tRPpb": 2, "tRPab": 3, "tRFCab": 28, "tRRD": 1,
     "tRAS": 5, "tRCD": 2, "tRTP": 4, "tWRPRE": 8, "TREFI": 48},
    {"tRFCpb": 7, "tPBR2PBR": 5, "tRPpb": 1, "tRPab": 2, "tRFCab": 14, "tRRD": 1,
     "tRAS": 3, "tRCD": 1, "tRTP": 4, "tWRPRE": 8, "TREFI": 24},
]


class Device:
    """Open banks and the cycles of the last ACT, PRE, REFPB, RD and WR of
    every bank and of the last REFAB and PREA of every rank, with the refresh,
    ACT, PRE, PREA and column rules of the command table."""

    def __init__(self, timing):
        self.t = timing
        self.open = [False] * 16
        self.last_act = [NEVER] * 16
        self.last_pre = [NEVER] * 16
        self.last_refpb = [NEVER] * 16
        self.last_rd = [NEVER] * 16
        self.last_wr = [NEVER] * 16
        self.last_refab = [NEVER] * 2
        self.last_prea = [NEVER] * 2
        self.prev_state = None

    def state(self):
        return (list(self.open), list(self.last_act), list(self.last_pre),
                list(self.last_refpb), list(self.last_rd), list(self.last_wr),
                list(self.last_refab), list(self.last_prea))

    def rank_free(self, state, cycle, rank):
        t = self.t
        return (cycle - state[6][rank] >= t["tRFCab"]
                and cycle - state[7][rank] >= t["tRPab"])

    def refpb_legal(self, state, cycle, rank, bank):
        opened, act, pre, refpb = state[:4]
        t = self.t
        i = 8 * rank + bank
        if opened[i] or cycle - pre[i] < t["tRPpb"] or cycle - refpb[i] < t["tRFCpb"]:
            return False
        if not self.rank_free(state, cycle, rank):
            return False
        for other in range(BANKS):
            j = 8 * rank + other
            if other == bank:
                continue
            if cycle - refpb[j] < max(t["tPBR2PBR"], t["tRRD"]) or cycle - act[j] < t["tRRD"]:
                return False
        return True

    def refab_legal(self, state, cycle, rank, rank_only=False):
        opened, _, pre, refpb = state[:4]
        t = self.t
        if not self.rank_free(state, cycle, rank):
            return False
        for bank in range(BANKS):
            i = 8 * rank + bank
            if opened[i]:
                return False
            if not rank_only and (cycle - pre[i] < t["tRPpb"] or cycle - refpb[i] < t["tRFCpb"]):
                return False
        return True

    def act_legal(self, state, cycle, rank, bank):
        opened, act, pre, refpb = state[:4]
        t = self.t
        i = 8 * rank + bank
        if opened[i] or cycle - pre[i] < t["tRPpb"] or cycle - refpb[i] < t["tRFCpb"]:
            return False
        if not self.rank_free(state, cycle, rank):
            return False
        for other in range(BANKS):
            j = 8 * rank + other
            if other != bank and min(cycle - act[j], cycle - refpb[j]) < t["tRRD"]:
                return False
        return True

    def closing_legal(self, state, cycle, index):
        t = self.t
        return (cycle - state[1][index] >= t["tRAS"]
                and cycle - state[4][index] >= t.get("tRTP", 0)
                and cycle - state[5][index] >= t.get("tWRPRE", 0))

    def pre_legal(self, state, cycle, index):
        return state[0][index] and self.closing_legal(state, cycle, index)

    def prea_legal(self, state, cycle, rank):
        return (cycle - state[6][rank] >= self.t["tRFCab"]
                and all(self.closing_legal(state, cycle, 8 * rank + bank)
                        for bank in range(BANKS)))

    def column_legal(self, state, cycle, index):
        return state[0][index] and cycle - state[1][index] >= self.t["tRCD"]

    def apply(self, cycle, cmd, rank, bank):
        i = 8 * rank + bank
        if cmd == ACT:
            self.open[i] = True
            self.last_act[i] = cycle
        elif cmd == PRE:
            self.open[i] = False
            self.last_pre[i] = cycle
        elif cmd == REFPB:
            self.last_refpb[i] = cycle
        elif cmd == REFAB:
            self.last_refab[rank] = cycle
        elif cmd == PREA:
            for other in range(BANKS):
                self.open[8 * rank + other] = False
            self.last_prea[rank] = cycle
        elif cmd == RD:
            self.last_rd[i] = cycle
        elif cmd == WR:
            self.last_wr[i] = cycle


# -----------------------------------------------------------------------------
# Environment: timing engine, scheduler and DFI stand-ins plus checks
# -----------------------------------------------------------------------------
class RefreshEnv:
    def __init__(self, dut, cfg, seed):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.model = RefreshModel(cfg)
        self.device = Device(cfg.device) if cfg.device is not None else None
        self.cycle = 0
        self.errors = []
        self.history = deque(maxlen=8)
        self.traffic_en = 0
        self.init_busy = 0
        self.pullin = 0
        self.hold = 0
        self.hold_age = 0
        self.window = 0
        self.load_request = False
        self.mrr_queue = deque()
        self.rate_script = {r: deque(cfg.rate_script[r]) for r in (0, 1)}
        self.stats = {"refpb": [0, 0], "refab": [0, 0], "mrr": [0, 0], "zqstart": [0, 0],
                      "zqlatch": [0, 0], "urgent": 0, "max_debt": [-99, -99],
                      "rate_changes": 0, "pullin_done": 0, "ready_misses": 0, "sched": 0,
                      "second": 0, "port": {MRW: 0, PREA: 0}, "port_stopped": 0,
                      "port_wait": 0, "quiet": 0, "hold_cycles": 0, "hold_zqlatch": 0,
                      "port_held": 0, "refab_wait": 0,
                      "margin": {"ok": 0, "low": 0, "rank0_only": 0, "rank1_only": 0},
                      "direct": {cmd: 0 for cmd in DIRECT_CMDS}}
        self.urgent_only = False
        self.urgent_driven = cfg.urgent
        # POSTPONE last driven, and per rank the POSTPONE before a write that
        # took it below the rank's debt, until the debt is back within it
        self.postpone_driven = cfg.postpone
        self.over_limit = [None, None]
        self.prev_block = 0
        self.zq_starts = []
        # Sequencer stand-in: the pending port command, and cycles until the
        # next one may be raised
        self.port = None
        self.port_gap = 0
        self.quiet = 0
        self.refab_since = [None, None]
        # Training margin flag expected in the next cycle, None before the
        # first check after reset
        self.margin_expect = None
        # Head stand-in: cycles left of the current wait and its rank
        self.head_left = 0
        self.head_rank = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    def drive_config(self):
        dut, cfg = self.dut, self.cfg
        dut.cfg_two_ranks.value = cfg.two_ranks
        dut.cfg_ref_en.value = cfg.ref_en
        dut.cfg_mr4_en.value = cfg.mr4_en
        dut.cfg_zq_en.value = cfg.zq_en
        dut.cfg_trefi.value = cfg.trefi
        dut.cfg_ref_all_bank.value = cfg.all_bank
        dut.cfg_tgt_trefi.value = cfg.tgt_trefi
        dut.cfg_mr4_interval.value = cfg.mr4_interval
        dut.cfg_zq_interval.value = cfg.zq_interval
        dut.cfg_postpone.value = cfg.postpone
        dut.cfg_urgent.value = cfg.urgent
        dut.cfg_cat_margin.value = cfg.cat_margin
        self.urgent_driven = cfg.urgent
        for rank in range(2):
            if (self.over_limit[rank] is None and cfg.postpone < self.postpone_driven
                    and self.model.debt[rank] >= cfg.postpone):
                self.over_limit[rank] = self.postpone_driven
        self.postpone_driven = cfg.postpone

    async def reset(self, clock=True):
        dut = self.dut
        if clock:
            Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        self.drive_config()
        for name in ("fsw_traffic_en", "fsw_dqt_busy", "dqt_lev_hold", "fsw_init_busy",
                     "fsw_tim_load",
                     "fsw_pullin_req", "fsw_ref_hold",
                     "fsw_freq_window", "fsw_seq_valid", "fsw_seq_cmd", "fsw_seq_rank",
                     "fsw_seq_mrf", "fsw_seq_mrv", "tim_refpb_ready", "tim_refab_ready",
                     "tim_prea_ready", "tim_mr_ready", "tim_mrr_ready", "tim_zql_ready",
                     "tim_bank_open", "sched_bank_busy", "sched_head_valid",
                     "sched_head_rank", "dfi_acc_valid", "dfi_acc_cmd",
                     "dfi_acc_rank", "dfi_acc_bank", "dfi_ref_accept", "dfi_mrr_valid",
                     "dfi_mrr_value"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def random_bits(self, width, prob):
        bits = 0
        for i in range(width):
            if self.rng.random() < prob:
                bits |= 1 << i
        return bits

    async def run(self, cycles, on_cycle=None):
        for _ in range(cycles):
            if on_cycle is not None:
                on_cycle(self)
            await self.one_cycle()

    def next_port(self):
        """Raise a new port command once the last has been taken and dropped."""
        cfg, rng = self.cfg, self.rng
        if self.port is not None and self.port["accepted"] is not None:
            self.port = None
            self.port_gap = rng.randint(1, 6)
        if self.port is None:
            if self.port_gap > 0:
                self.port_gap -= 1
            elif rng.random() < cfg.p_port:
                self.port = {"cmd": rng.choice(cfg.port_cmds),
                             "rank": rng.randrange(1 + cfg.two_ranks),
                             "mrf": rng.randrange(16), "mrv": rng.randrange(256),
                             "since": self.cycle, "accepted": None}

    async def one_cycle(self):
        dut, cfg, model = self.dut, self.cfg, self.model
        rng = self.rng
        cycle = self.cycle

        # Inputs that do not depend on this cycle's command
        load = 1 if self.load_request else 0
        self.load_request = False
        self.hold_age = self.hold_age + 1 if self.hold else 0
        self.next_port()
        port = self.port
        if self.head_left > 0:
            self.head_left -= 1
        elif cfg.p_head > 0.0 and rng.random() < cfg.p_head:
            self.head_left = rng.randint(*cfg.head_cycles)
            self.head_rank = rng.randrange(1 + cfg.two_ranks)
        inp = {
            "traffic_en": self.traffic_en,
            "init_busy": self.init_busy,
            "load": load,
            "pullin": self.pullin,
            "hold": self.hold,
            "window": self.window,
            "refpb_ready": self.random_bits(16, cfg.p_refpb_ready),
            "refab_ready": self.random_bits(2, cfg.p_refab_ready),
            "prea_ready": self.random_bits(2, cfg.p_prea_ready),
            "mr_ready": self.random_bits(2, cfg.p_mr_ready),
            "mrr_ready": self.random_bits(2, cfg.p_mrr_ready),
            "zql_ready": self.random_bits(2, cfg.p_zql_ready),
            "busy": self.random_bits(16, cfg.p_busy),
            "open": self.random_bits(16, cfg.p_open),
            "mrr_valid": 0,
            "mrr_value": 0,
            "port": None if port is None else (port["cmd"], port["rank"]),
            "head_valid": int(self.head_left > 0),
            "head_rank": self.head_rank,
            "urgent": self.urgent_driven,
            "postpone": self.postpone_driven,
        }
        # The ready bits of cycle c account for accepts up to c-2 and hold for
        # an accept in c+2.
        current = None
        if self.device is not None:
            dev = self.device
            current = dev.state()
            past = dev.prev_state or current
            dev.prev_state = current
            inp["refpb_ready"] = sum(1 << (8 * r + b) for r in range(2) for b in range(BANKS)
                                     if dev.refpb_legal(past, cycle + 2, r, b))
            inp["refab_ready"] = sum(1 << r for r in range(2)
                                     if dev.refab_legal(past, cycle + 2, r, cfg.refab_rank_only))
            inp["prea_ready"] = sum(1 << r for r in range(2)
                                    if dev.prea_legal(past, cycle + 2, r))
            inp["open"] = sum(1 << i for i in range(16) if current[0][i])
        if self.mrr_queue and self.mrr_queue[0][0] <= cycle:
            _, value = self.mrr_queue.popleft()
            inp["mrr_valid"] = 1
            inp["mrr_value"] = value
        dut.fsw_traffic_en.value = inp["traffic_en"]
        dut.fsw_init_busy.value = inp["init_busy"]
        dut.fsw_tim_load.value = load
        dut.fsw_pullin_req.value = inp["pullin"]
        dut.fsw_ref_hold.value = inp["hold"]
        dut.fsw_freq_window.value = inp["window"]
        dut.fsw_seq_valid.value = 0 if port is None else 1
        if port is not None:
            dut.fsw_seq_cmd.value = port["cmd"]
            dut.fsw_seq_rank.value = port["rank"]
            dut.fsw_seq_mrf.value = port["mrf"]
            dut.fsw_seq_mrv.value = port["mrv"]
        dut.tim_refpb_ready.value = inp["refpb_ready"]
        dut.tim_refab_ready.value = inp["refab_ready"]
        dut.tim_prea_ready.value = inp["prea_ready"]
        dut.tim_mr_ready.value = inp["mr_ready"]
        dut.tim_mrr_ready.value = inp["mrr_ready"]
        dut.tim_zql_ready.value = inp["zql_ready"]
        dut.sched_bank_busy.value = inp["busy"]
        dut.sched_head_valid.value = inp["head_valid"]
        dut.sched_head_rank.value = inp["head_rank"]
        dut.tim_bank_open.value = inp["open"]
        dut.dfi_mrr_valid.value = inp["mrr_valid"]
        dut.dfi_mrr_value.value = inp["mrr_value"]
        await Timer(1, unit="ns")

        # Outputs of this cycle
        out = {
            "valid": value_of(dut.ref_cmd_valid),
            "urgent": value_of(dut.ref_cmd_urgent),
            "cmd": value_of(dut.ref_cmd),
            "rank": value_of(dut.ref_cmd_rank),
            "bank": value_of(dut.ref_cmd_bank),
            "mrf": value_of(dut.ref_cmd_mrf),
            "mrv": value_of(dut.ref_cmd_mrv),
            "block": value_of(dut.ref_block),
            "debt": value_of(dut.ref_debt_stored),
            "shown": value_of(dut.ref_debt),
            "rank_rate": value_of(dut.ref_rank_rate),
            "derate": value_of(dut.ref_derate),
            "rate_change": value_of(dut.ref_rate_change),
            "pullin_done": value_of(dut.ref_pullin_done),
            "quiet": value_of(dut.ref_quiet),
            "margin_ok": value_of(dut.ref_margin_ok),
            "act_hold": value_of(dut.ref_urgent),
        }

        # Scheduler, sequencer direct path and DFI stand-in. The direct path
        # is always accepted and carries a rank-wide command.
        direct = None
        if self.device is None and rng.random() < cfg.p_direct:
            direct = (rng.choice(DIRECT_CMDS), rng.randrange(1 + cfg.two_ranks), 0)
            self.stats["direct"][direct[0]] += 1
        sched_valid = (rng.random() < cfg.p_sched) or self.urgent_only
        sched_cmd = (rng.choice((ACT, RD, WR, PRE)), rng.randrange(1 + cfg.two_ranks),
                     rng.randrange(BANKS))
        # The scheduler sends nothing to a rank whose every bank is held,
        # other than the precharges of those banks.
        if (self.device is None and sched_cmd[0] != PRE
                and ((out["block"] >> (8 * sched_cmd[1])) & 0xFF) == 0xFF):
            sched_valid = False
        if self.device is not None:
            sched_cmd = self.device_command(current, out["block"])
            sched_valid = sched_cmd is not None and rng.random() < cfg.p_sched
        accepted = None
        ref_accept = 0
        if direct is not None:
            accepted = (direct[0], direct[1], direct[2], False)
        elif out["valid"] and (out["urgent"] or not sched_valid):
            accepted = (out["cmd"], out["rank"], out["bank"], True)
            ref_accept = 1
        elif sched_valid and inp["traffic_en"]:
            accepted = (sched_cmd[0], sched_cmd[1], sched_cmd[2], False)
        if accepted is None:
            dut.dfi_acc_valid.value = 0
            dut.dfi_acc_cmd.value = NOP
            dut.dfi_acc_rank.value = 0
            dut.dfi_acc_bank.value = 0
        else:
            dut.dfi_acc_valid.value = 1
            dut.dfi_acc_cmd.value = accepted[0]
            dut.dfi_acc_rank.value = accepted[1]
            dut.dfi_acc_bank.value = accepted[2]
        dut.dfi_ref_accept.value = ref_accept
        await Timer(1, unit="ns")
        out["seq_accept"] = value_of(dut.ref_seq_accept)

        # Checks against the model state of this cycle
        self.check_cycle(inp, accepted, out)

        # MRR answers come back a few cycles later with the next scripted rate
        if accepted is not None and accepted[3] and accepted[0] == MRR:
            script = self.rate_script[accepted[1]]
            value = script[0]
            if len(script) > 1:
                script.popleft()
            self.mrr_queue.append((cycle + rng.randint(3, 12), value))

        if self.device is not None and accepted is not None:
            if accepted[3] and accepted[0] == REFPB and not self.device.refpb_legal(
                    current, cycle, accepted[1], accepted[2]):
                self.error(f"REFPB rank {accepted[1]} bank {accepted[2]} breaks a "
                           "spacing rule or hits an open bank")
            if accepted[3] and accepted[0] == REFAB and not self.device.refab_legal(
                    current, cycle, accepted[1]):
                self.error(f"REFAB rank {accepted[1]} breaks a spacing rule or finds an "
                           "open bank")
            if accepted[3] and accepted[0] == PREA and not self.device.prea_legal(
                    current, cycle, accepted[1]):
                self.error(f"PREA rank {accepted[1]} breaks a spacing rule")
            if not accepted[3]:
                self.stats["sched"] += 1
            self.device.apply(cycle, *accepted[:3])

        if port is not None and port["accepted"] is None and cycle - port["since"] > cfg.port_bound:
            self.error(f"port command {port['cmd']} rank {port['rank']} waits since "
                       f"{port['since']}")
            port["since"] = cycle

        self.history.append({
            "inp": inp,
            "accepted": accepted,
            "debt": list(model.debt),
            "shown": [model.shown(0), model.shown(1)],
            "round": [set(model.round[0]), set(model.round[1])],
            "mr4_pending": list(model.mr4_pending),
            "mr4_next": model.mr4_next,
            "refab": list(model.refab_mode),
            "refab_allowed": [model.refab_allowed(r, inp["pullin"]) for r in range(2)],
        })
        model.step(cycle, inp, accepted)
        self.quiet = out["quiet"]
        for rank in range(2):
            if not model.refab_mode[rank]:
                self.refab_since[rank] = None
            elif self.refab_since[rank] is None:
                self.refab_since[rank] = self.cycle + 1
        self.cycle += 1
        await FallingEdge(dut.clk)

    def device_command(self, state, block):
        """A legal command of the scheduler stand-in, or None. Open blocked banks
        are precharged first, and no blocked bank is activated."""
        dev, rng, cycle = self.device, self.rng, self.cycle
        ranks = 1 + self.cfg.two_ranks
        closing = [i for i in range(8 * ranks)
                   if (block >> i) & 1 and dev.pre_legal(state, cycle, i)]
        if closing and rng.random() < self.cfg.p_close:
            i = rng.choice(closing)
            return (PRE, i // 8, i % 8)
        if self.cfg.p_traffic < 1.0 and rng.random() >= self.cfg.p_traffic:
            return None
        rank = rng.randrange(ranks)
        bank = rng.randrange(BANKS)
        i = 8 * rank + bank
        # A rank with every bank held takes only the precharges above, as the
        # scheduler stops its column commands too.
        if ((block >> (8 * rank)) & 0xFF) == ALL_BANKS:
            return None
        if not state[0][i]:
            if (block >> i) & 1 or not dev.act_legal(state, cycle, rank, bank):
                return None
            return (ACT, rank, bank)
        if rng.random() < 0.75:
            if dev.column_legal(state, cycle, i):
                return (rng.choice((RD, WR)), rank, bank)
            return None
        if dev.pre_legal(state, cycle, i):
            return (PRE, rank, bank)
        return None

    def past(self, age):
        if len(self.history) < age:
            return None
        return self.history[-age]

    def check_cycle(self, inp, accepted, out):
        cfg, model = self.cfg, self.model
        block = out["block"]

        # Debt against the model. ref_debt shows the debt of the cycle before
        # as an 8-bit two's complement count.
        previous = self.past(1)
        for rank in range(2):
            dut_debt = ((out["debt"] >> (8 * rank)) & 0xFF) + DEBT_FLOOR
            if dut_debt != model.debt[rank]:
                self.error(f"rank {rank} debt {dut_debt}, model {model.debt[rank]}")
            shown = (out["shown"] >> (8 * rank)) & 0xFF
            shown -= 256 if shown & 0x80 else 0
            if previous is not None and shown != previous["shown"][rank]:
                self.error(f"rank {rank} ref_debt {shown}, model {previous['shown'][rank]}")
            # A POSTPONE write below the debt leaves the debt within the
            # POSTPONE before the write until it is paid down to the new one.
            if self.over_limit[rank] is not None and model.debt[rank] <= cfg.postpone:
                self.over_limit[rank] = None
            limit = cfg.postpone if self.over_limit[rank] is None else self.over_limit[rank]
            if model.debt[rank] > limit:
                self.error(f"rank {rank} debt {model.debt[rank]} above POSTPONE")
            if model.debt[rank] < DEBT_FLOOR:
                self.error(f"rank {rank} debt {model.debt[rank]} below the REFAB floor")
            self.stats["max_debt"][rank] = max(self.stats["max_debt"][rank], model.debt[rank])

        # Ranks on which the scheduler holds its ACTs: running, not held off,
        # and with a debt above zero and at or above the URGENT of the cycle
        # before
        urgent_before = inp["urgent"] if previous is None else previous["inp"]["urgent"]
        for rank in range(2):
            debt = model.debt[rank]
            held = model.running(rank) and not inp["hold"] and debt > 0
            expect = int(held and debt >= urgent_before)
            if (out["act_hold"] >> rank) & 1 != expect:
                self.error(f"rank {rank} ref_urgent {(out['act_hold'] >> rank) & 1} at debt "
                           f"{debt}, URGENT {urgent_before} before and {inp['urgent']} now, "
                           f"expected {expect}")
            self.stats["act_hold"] = self.stats.get("act_hold", 0) + expect
            if expect != int(held and debt >= inp["urgent"]):
                self.stats["hold_lag"] = self.stats.get("hold_lag", 0) + 1

        # Rate outputs
        expect_rate = model.rate[0] | (model.rate[1] << 3)
        if out["rank_rate"] != expect_rate:
            self.error(f"ref_rank_rate {out['rank_rate']:#x}, model {expect_rate:#x}")
        if out["rate_change"] != int(model.rate_change):
            self.error(f"ref_rate_change {out['rate_change']}, model {int(model.rate_change)}")
        self.stats["rate_changes"] += out["rate_change"]
        if out["derate"] != int(model.derate):
            self.error(f"ref_derate {out['derate']}, model {int(model.derate)}")

        # Pull-in status
        if out["pullin_done"] != int(model.pullin_done):
            self.error(f"ref_pullin_done {out['pullin_done']}, model {int(model.pullin_done)}")
        self.stats["pullin_done"] += out["pullin_done"]

        # Quiet: from the cycle after the hold-off starts the pick pipeline
        # holds no refresh command, so only an MRR awaiting its response or a
        # started calibration keeps refresh busy.
        could_be_quiet = bool(inp["hold"]) and not model.mrr_wait and not model.zq_latch
        if out["quiet"] and not could_be_quiet:
            self.error("ref_quiet while refresh is busy or not held off")
        if self.hold_age >= 2 and out["quiet"] != int(could_be_quiet):
            self.error(f"ref_quiet {out['quiet']}, expected {int(could_be_quiet)}")
        self.stats["quiet"] += out["quiet"]
        self.stats["hold_cycles"] += inp["hold"]

        # Banks held for refresh
        for rank in range(2):
            now = (block >> (8 * rank)) & 0xFF
            before = (self.prev_block >> (8 * rank)) & 0xFF
            if model.refab_mode[rank]:
                if now != ALL_BANKS:
                    self.error(f"rank {rank} waits for REFAB but blocks only {now:#x}")
                continue
            if bin(now).count("1") > BLOCK_LIMIT:
                self.error(f"rank {rank} blocks too many banks {now:#x}")
            if self.hold_age >= 2 and now:
                self.error(f"rank {rank} blocks {now:#x} during the hold-off")
            if model.yielding[rank] and now:
                self.error(f"rank {rank} blocks {now:#x} while it yields to the head")
            self.stats["yield"] = self.stats.get("yield", 0) + int(model.yielding[rank])
            added = now & ~before
            if bin(added).count("1") > 1:
                self.error(f"rank {rank} blocks several banks at once {added:#x}")
            elif added:
                self.check_choice(rank, added.bit_length() - 1, before)
                if before:
                    self.check_second(rank)
        self.prev_block = block

        self.check_margin(out)
        self.check_port(inp, accepted, out)

        if not out["valid"]:
            return

        # Presented command
        ref_cmd, ref_rank, ref_urgent = out["cmd"], out["rank"], out["urgent"]
        decided = self.past(DECIDE_DELAY)
        if ref_cmd not in PORT_CMDS:
            if not inp["traffic_en"]:
                self.error("command presented while traffic is stopped")
            if inp["hold"] and ref_cmd != ZQLATCH:
                self.error(f"command {ref_cmd} presented during the hold-off")
            if ref_rank == 1 and not cfg.two_ranks:
                self.error("command to rank 1 with one rank")
            if ref_cmd != MRW and out["mrv"] != 0:
                self.error(f"command {ref_cmd} carries MRW value {out['mrv']:#x}")
            self.check_own_over_port(ref_cmd, ref_urgent)
        if ref_cmd == REFPB:
            if not cfg.ref_en:
                self.error("REFPB with refresh disabled")
            if model.yielding[ref_rank]:
                self.error(f"REFPB to rank {ref_rank} while it yields to the head")
            if model.loaded["all_bank"]:
                self.error(f"REFPB to rank {ref_rank} in all-bank mode")
            if not (block >> (8 * ref_rank + out["bank"])) & 1:
                self.error("REFPB to a bank that is not blocked")
            if decided is not None:
                debt = decided["debt"][ref_rank]
                expect = int(decided["inp"]["pullin"] or debt >= decided["inp"]["urgent"]
                             or debt >= decided["inp"]["postpone"])
                if ref_urgent != expect:
                    self.error(f"REFPB urgent {ref_urgent} at debt {debt}, expected {expect}")
                if decided["refab"][ref_rank]:
                    self.error(f"REFPB to rank {ref_rank} decided while it waits for REFAB")
        elif ref_cmd == REFAB:
            if not cfg.ref_en:
                self.error("REFAB with refresh disabled")
            if ((block >> (8 * ref_rank)) & 0xFF) != ALL_BANKS:
                self.error("REFAB while some bank of the rank is not blocked")
            if not ref_urgent:
                self.error("REFAB not marked urgent")
            if decided is not None and not decided["refab"][ref_rank]:
                self.error(f"REFAB to rank {ref_rank} decided below the fallback level")
        elif ref_cmd == MRR:
            if not cfg.mr4_en or out["mrf"] != MRF_REF_RATE:
                self.error(f"MRR with MR4 disabled or field {out['mrf']}")
            if ref_urgent:
                self.error("MRR marked urgent")
        elif ref_cmd in (ZQSTART, ZQLATCH):
            if not cfg.zq_en:
                self.error("ZQ with ZQ disabled")
            if ref_urgent:
                self.error("ZQ marked urgent")
        elif ref_cmd not in PORT_CMDS:
            self.error(f"unexpected command {ref_cmd}")

        if accepted is None or not accepted[3]:
            return
        self.check_accept(accepted, ref_urgent)

    def check_margin(self, out):
        """ref_margin_ok is high in the cycle after every rank in use had a
        debt of at most POSTPONE less MARGIN."""
        cfg, model = self.cfg, self.model
        if self.margin_expect is not None and out["margin_ok"] != int(self.margin_expect):
            self.error(f"ref_margin_ok {out['margin_ok']}, expected {int(self.margin_expect)} "
                       f"from debt {self.margin_debt} and margin {self.margin_value}")
        over = [rank for rank in range(2)
                if model.used(rank) and model.debt[rank] > cfg.postpone - cfg.cat_margin]
        self.margin_expect = not over
        self.margin_debt = list(model.debt)
        self.margin_value = cfg.cat_margin
        stats = self.stats["margin"]
        stats["ok" if not over else "low"] += 1
        if len(over) == 1:
            stats[f"rank{over[0]}_only"] += 1

    def port_masked(self, cmd, rank, entry):
        """Whether the accept of a history entry masks a port command."""
        other = entry["accepted"] if entry is not None else None
        if other is None or other[1] != rank:
            return False
        return cmd == PREA or other[0] not in RANK_FREE_CMDS

    def check_port(self, inp, accepted, out):
        port = self.port
        shown = out["valid"] and out["cmd"] in PORT_CMDS
        took = accepted is not None and accepted[3] and accepted[0] in PORT_CMDS
        if out["seq_accept"] != int(took):
            self.error(f"ref_seq_accept {out['seq_accept']} with accept {accepted}")
        if not shown:
            return
        if port is None:
            self.error(f"port command {out['cmd']} presented with no command pending")
            return
        if port["accepted"] is not None:
            self.error("port command presented again after its accept")
        if (out["cmd"], out["rank"]) != (port["cmd"], port["rank"]):
            self.error(f"port command {out['cmd']} rank {out['rank']}, pending "
                       f"{port['cmd']} rank {port['rank']}")
        if port["cmd"] == MRW and (out["mrf"], out["mrv"]) != (port["mrf"], port["mrv"]):
            self.error(f"MRW field {out['mrf']} value {out['mrv']:#x}, pending "
                       f"{port['mrf']} {port['mrv']:#x}")
        if not out["urgent"]:
            self.error("port command not marked urgent")
        if not took:
            return

        # Accepted: readiness two cycles back and masks since
        cmd, rank = port["cmd"], port["rank"]
        decided = self.past(DECIDE_DELAY)
        ready = "mr_ready" if cmd == MRW else "prea_ready"
        if decided is None or not (decided["inp"][ready] >> rank) & 1:
            self.error(f"port command {cmd} rank {rank} accepted without its ready bit")
        for age in range(1, 4):
            if self.port_masked(cmd, rank, self.past(age)):
                self.error(f"port command {cmd} rank {rank} within three cycles of accept "
                           f"{self.past(age)['accepted']}")
        port["accepted"] = self.cycle
        self.stats["port"][cmd] += 1
        self.stats["port_wait"] = max(self.stats["port_wait"], self.cycle - port["since"])
        if not inp["traffic_en"]:
            self.stats["port_stopped"] += 1
        if inp["hold"]:
            self.stats["port_held"] += 1

    def check_own_over_port(self, ref_cmd, ref_urgent):
        # The own command now presented was picked two cycles ago, which is
        # wrong if the pending port command could have been picked then: valid
        # and ready, and unmasked by the accepts of that cycle and the one
        # before. Only an urgent refresh goes ahead of a port command.
        if ref_urgent and ref_cmd in (REFPB, REFAB):
            return
        decided = self.past(DECIDE_DELAY)
        before = self.past(DECIDE_DELAY + 1)
        if decided is None or before is None:
            return
        pending = decided["inp"]["port"]
        if pending is None:
            return
        cmd, rank = pending
        ready = "mr_ready" if cmd == MRW else "prea_ready"
        if not (decided["inp"][ready] >> rank) & 1:
            return
        if self.port_masked(cmd, rank, before) or self.port_masked(cmd, rank, decided):
            return
        self.error(f"own command picked over port command {cmd} rank {rank}")

    def check_choice(self, rank, bank, before):
        # The choice is made from the inputs of the previous cycle, among the
        # banks of the round that were not blocked yet. When every bank left
        # in the round is blocked, the choice is the first of the next round.
        previous = self.past(1)
        if previous is None:
            return
        done = previous["round"][rank]
        busy = (previous["inp"]["busy"] >> (8 * rank)) & 0xFF
        opened = (previous["inp"]["open"] >> (8 * rank)) & 0xFF
        free = [b for b in range(BANKS) if b not in done and not (before >> b) & 1]
        next_round = not free
        if next_round:
            free = [b for b in range(BANKS) if not (before >> b) & 1]
        idle = [b for b in free if not (busy >> b) & 1]
        closed = [b for b in idle if not (opened >> b) & 1]
        if bank in done and not next_round:
            self.error(f"rank {rank} bank {bank} chosen twice in a round")
        elif bank not in free:
            self.error(f"rank {rank} bank {bank} chosen while already blocked")
        elif closed and bank not in closed:
            self.error(f"rank {rank} bank {bank} chosen over idle closed banks {closed}")
        elif idle and bank not in idle:
            self.error(f"rank {rank} bank {bank} chosen over idle banks {idle}")

    def check_second(self, rank):
        # A second bank is blocked only from a debt above URGENT in the cycle
        # before.
        self.stats["second"] += 1
        previous = self.past(1)
        if previous is not None and previous["debt"][rank] <= previous["inp"]["urgent"]:
            self.error(f"rank {rank} blocks a second bank at debt "
                       f"{previous['debt'][rank]}, URGENT {previous['inp']['urgent']}")

    def check_accept(self, accepted, ref_urgent):
        cmd, rank, bank, _ = accepted
        model = self.model
        decided = self.past(DECIDE_DELAY)
        if decided is None:
            self.error("accept too soon after reset")
            return
        if cmd in PORT_CMDS:
            return

        # Ready bits two cycles back
        ready = decided["inp"]
        if cmd == REFPB:
            ok = (ready["refpb_ready"] >> (8 * rank + bank)) & 1
        elif cmd == REFAB:
            ok = ((ready["refab_ready"] >> rank) & 1
                  and ((ready["refpb_ready"] >> (8 * rank)) & 0xFF) == ALL_BANKS)
        elif cmd == MRR:
            ok = (ready["mrr_ready"] >> rank) & 1
        elif cmd == ZQSTART:
            ok = (ready["mr_ready"] >> rank) & 1
        else:
            ok = (ready["zql_ready"] >> rank) & 1
        if not ok:
            self.error(f"command {cmd} rank {rank} accepted without its ready bit")

        # Masks over the three cycles before
        for age in range(1, 4):
            entry = self.past(age)
            if entry is None or entry["accepted"] is None:
                continue
            other = entry["accepted"]
            same_bank = cmd == REFPB and other[2] == bank
            if other[1] == rank and (other[0] not in RANK_FREE_CMDS or same_bank
                                     or cmd in WHOLE_RANK_CMDS):
                self.error(f"command {cmd} rank {rank} within three cycles of accept {other}")
            if cmd == MRR and other[0] in BUS_CMDS:
                self.error("MRR within three cycles of a data-bus accept")

        if cmd == REFPB:
            self.stats["refpb"][rank] += 1
            self.stats["urgent"] += ref_urgent
            if self.urgent_only and not ref_urgent:
                self.error("non-urgent REFPB accepted against a busy scheduler")
            if bank in model.round[rank]:
                self.error(f"rank {rank} bank {bank} refreshed twice in a round")
            limit = PULLIN_LIMIT if decided["inp"]["pullin"] else 0
            if decided["debt"][rank] <= limit:
                self.error(f"REFPB decided at debt {decided['debt'][rank]}, limit {limit}")
        elif cmd == REFAB:
            self.stats["refab"][rank] += 1
            if self.refab_since[rank] is not None:
                self.stats["refab_wait"] = max(self.stats["refab_wait"],
                                               self.cycle - self.refab_since[rank])
            if not decided["refab_allowed"][rank]:
                self.error(f"REFAB at debt {decided['debt'][rank]} decided below its floor")
            if model.debt[rank] - BANKS < DEBT_FLOOR:
                self.error(f"REFAB at debt {model.debt[rank]} passes the REFAB floor")
        elif cmd == MRR:
            self.stats["mrr"][rank] += 1
            if not model.mr4_pending[rank] or model.mrr_wait:
                self.error(f"MRR to rank {rank} that was not due")
            # The rank is chosen at the pick, so a poll of the other rank that
            # falls due after it does not count.
            other = 1 - rank
            if (model.mr4_pending[other] and decided["mr4_pending"][other]
                    and model.used(other) and decided["mr4_next"] != rank):
                self.error(f"MRR to rank {rank} out of turn")
        elif cmd == ZQSTART:
            self.stats["zqstart"][rank] += 1
            if not model.zq_active or model.zq_latch or model.zq_rank != rank:
                self.error(f"ZQSTART to rank {rank} out of order")
            self.zq_starts.append((self.cycle, rank))
        elif cmd == ZQLATCH:
            self.stats["zqlatch"][rank] += 1
            self.stats["hold_zqlatch"] += self.hold
            if not model.zq_active or not model.zq_latch or model.zq_rank != rank:
                self.error(f"ZQLATCH to rank {rank} without its ZQSTART")

    def check_service(self, bound):
        """Every MR4 poll and ZQ calibration due more than bound cycles ago
        has been issued."""
        model = self.model
        for rank in range(2):
            for name, since in (("MR4", model.mr4_pending_since[rank]),
                                ("ZQ", model.zq_pending_since[rank])):
                if since is not None and self.cycle - since > bound:
                    self.error(f"{name} of rank {rank} due at {since} still waits")

    def finish(self):
        self.dut._log.info("stats %s", self.stats)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def start(dut, cfg, seed, clock=True):
    env = RefreshEnv(dut, cfg, seed)
    await env.reset(clock)
    env.load_request = True
    await env.run(20)
    env.traffic_en = 1
    return env


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_debt_and_rounds(dut):
    """Random readiness and traffic on two ranks: debt, rounds, bank choice."""
    cfg = Config(p_refpb_ready=0.3, p_sched=0.5)
    env = await start(dut, cfg, 1)
    await env.run(8000)
    assert sum(env.stats["refpb"]) > 200, env.stats
    assert env.stats["refpb"][1] > 100, env.stats
    env.finish()


@cocotb.test()
async def test_urgent_escalation(dut):
    """A scheduler that never yields: only urgent refresh gets through."""
    cfg = Config(p_refpb_ready=1.0, p_sched=1.0, urgent=10, postpone=16)
    env = await start(dut, cfg, 2)
    env.urgent_only = True
    await env.run(3000)
    for rank in range(2):
        assert env.stats["max_debt"][rank] == cfg.urgent, env.stats
    assert env.stats["urgent"] == sum(env.stats["refpb"]) > 20, env.stats

    # Once the scheduler goes quiet the debt is paid down to zero.
    env.urgent_only = False
    cfg.p_sched = 0.0
    await env.run(200)
    assert env.model.debt[0] in (0, 1) and env.model.debt[1] in (0, 1), env.model.debt
    env.finish()


@cocotb.test()
async def test_urgent_write(dut):
    """REF_CFG.URGENT rewritten every one to six cycles around the debt of a
    rank whose scheduler never yields. The ACT hold must follow the URGENT of
    the cycle before, so it lags every write that moves the level across the
    debt by one cycle."""
    cfg = Config(trefi=24, p_refpb_ready=1.0, p_sched=1.0, urgent=10, postpone=24)
    env = await start(dut, cfg, 41)
    env.urgent_only = True
    await env.run(600)
    rng = env.rng
    for _ in range(800):
        rank = rng.randrange(2)
        level = env.model.debt[rank] + rng.randint(-1, 2)
        cfg.urgent = min(max(level, 0), cfg.postpone - 8)
        env.drive_config()
        await env.run(rng.randint(1, 6))
    assert env.stats["hold_lag"] > 50, env.stats
    assert 500 < env.stats["act_hold"] < 4000, env.stats
    env.finish()


@cocotb.test()
async def test_pullin(dut):
    """Pull-in requests drive every rank to eight refreshes ahead."""
    cfg = Config(p_refpb_ready=0.9, p_refab_ready=0.5, p_sched=0.6)
    env = await start(dut, cfg, 3)
    await env.run(500)
    for _ in range(3):
        env.pullin = 1
        waited = 0
        while not env.model.pullin_done and waited < 600:
            await env.run(1)
            waited += 1
        assert env.model.pullin_done, "pull-in did not settle"
        await env.run(env.rng.randint(5, 40))
        env.pullin = 0
        await env.run(400)
    assert env.stats["pullin_done"] > 0
    env.finish()


@cocotb.test()
async def test_mr4_rate(dut):
    """MR4 polling, rate shift, derating and the worse-rank rule."""
    script = {
        0: [RATE_1X, RATE_HALF, RATE_QUARTER, RATE_DERATE, 7, RATE_2X, RATE_4X, RATE_1X],
        1: [RATE_1X, RATE_1X, RATE_2X, RATE_HOT, RATE_HOT, RATE_HALF, RATE_QUARTER, RATE_1X],
    }
    cfg = Config(mr4_en=1, mr4_interval=700, p_refpb_ready=0.5, p_sched=0.4,
                 rate_script=script, postpone=40, urgent=30)
    env = await start(dut, cfg, 4)
    await env.run(7000)
    env.check_service(400)
    assert min(env.stats["mrr"]) >= 8, env.stats
    assert env.stats["rate_changes"] >= 8, env.stats
    env.finish()


@cocotb.test()
async def test_zq_order(dut):
    """Periodic ZQ, START before LATCH, one rank at a time, with MR4 polling."""
    cfg = Config(zq_en=1, mr4_en=1, zq_interval=500, mr4_interval=333, p_zql_ready=0.05,
                 p_mr_ready=0.4, p_refpb_ready=0.4)
    env = await start(dut, cfg, 5)
    await env.run(6000)
    env.check_service(400)
    for rank in range(2):
        assert env.stats["zqstart"][rank] >= 8, env.stats
        assert abs(env.stats["zqstart"][rank] - env.stats["zqlatch"][rank]) <= 1, env.stats
    env.finish()


@cocotb.test()
async def test_load_and_quiesce(dut):
    """Traffic stops, a new set point is loaded, traffic resumes."""
    cfg = Config(mr4_en=1, zq_en=1, mr4_interval=400, zq_interval=700, p_refpb_ready=0.5)
    env = await start(dut, cfg, 6)
    await env.run(1500)
    for trefi in (40, 100, 24):
        # A busy scheduler leaves a refresh presented when traffic stops.
        cfg.p_sched = 1.0
        await env.run(150)
        cfg.p_sched = 0.5
        env.traffic_en = 0
        await env.run(env.rng.randint(50, 250))
        cfg.trefi = trefi
        cfg.mr4_interval = env.rng.randint(200, 600)
        cfg.zq_interval = env.rng.randint(500, 900)
        env.drive_config()
        env.load_request = True
        await env.run(env.rng.randint(20, 120))
        env.traffic_en = 1
        await env.run(1500)
    env.check_service(600)
    env.finish()


@cocotb.test()
async def test_second_init(dut):
    """A second initialization: refresh, MR4 polls and ZQ calibration stop at
    its start with the debt back at zero, and start again only when traffic
    is enabled after it."""
    cfg = Config(mr4_en=1, zq_en=1, mr4_interval=300, zq_interval=450, p_refpb_ready=0.15,
                 p_zql_ready=0.02)
    env = await start(dut, cfg, 12)
    owed = 0
    for _ in range(4):
        await env.run(env.rng.randint(600, 1500))
        owed = max(owed, max(shown_debts(dut)))

        # The sequencer raises the busy flag and drops traffic together
        env.traffic_en = 0
        env.init_busy = 1
        await env.run(env.rng.randint(4, 12))
        env.load_request = True
        busy = env.rng.randint(1500, 4000)
        for cycle in range(busy):
            await env.one_cycle()
            if cycle >= 2 and shown_debts(dut) != [0, 0]:
                env.error(f"debt {shown_debts(dut)} during initialization")
            if value_of(dut.ref_cmd_valid):
                env.error("command presented during initialization")

        # INIT_DONE, then traffic a few cycles later
        env.init_busy = 0
        for _ in range(env.rng.randint(1, 40)):
            await env.one_cycle()
            if shown_debts(dut) != [0, 0]:
                env.error(f"debt {shown_debts(dut)} before traffic is enabled")
        env.traffic_en = 1
        start_cycle = env.cycle
        while shown_debts(dut) == [0, 0] and env.cycle - start_cycle < 4 * cfg.trefi:
            await env.one_cycle()
        if env.cycle - start_cycle < cfg.trefi:
            env.error(f"debt counted {env.cycle - start_cycle} cycles after traffic enable")
        env.check_service(600)
    assert owed > 0, "no refresh owed at any initialization start"
    assert env.stats["zqstart"][0] > 0 and env.stats["mrr"][0] > 0, env.stats
    env.finish()


@cocotb.test()
async def test_stop_after_init_fail(dut):
    """A failed initialization leaves traffic off without the hold-off for
    longer than POSTPONE intervals. Refresh then stops, the debt reached
    stays as it was and no command is presented, and the next
    initialization clears it and starts counting again with traffic."""
    cfg = Config(mr4_en=1, zq_en=1, mr4_interval=300, zq_interval=450, trefi=24,
                 postpone=24, urgent=14, p_refpb_ready=0.9, p_refab_ready=0.5)
    env = await start(dut, cfg, 61)
    for turn in range(3):
        await env.run(env.rng.randint(800, 2000))

        # One stop from a pulled-in debt, whose clear at the next start is a rise
        if turn == 1:
            env.pullin = 1
            await env.run(40 * cfg.trefi)
            env.pullin = 0
            if max(shown_debts(dut)) > 0:
                env.error(f"debt {shown_debts(dut)} after the pull-in")

        # INIT_FAIL: traffic stays off, the hold-off is not raised
        env.traffic_en = 0
        await env.run(4)
        stopped = shown_debts(dut)
        for _ in range(4 * cfg.postpone * cfg.trefi):
            await env.one_cycle()
            if shown_debts(dut) != stopped:
                env.error(f"debt {shown_debts(dut)} after the stop at {stopped}")
                break
            if value_of(dut.ref_cmd_valid):
                env.error("command presented after the stop")
                break

        # INIT_START again, then INIT_DONE with traffic
        env.init_busy = 1
        await env.run(env.rng.randint(20, 200))
        if shown_debts(dut) != [0, 0]:
            env.error(f"debt {shown_debts(dut)} during the next initialization")
        env.init_busy = 0
        env.load_request = True
        await env.run(5)
        env.traffic_en = 1
        begin = env.cycle
        while shown_debts(dut) == [0, 0] and env.cycle - begin < 4 * cfg.trefi:
            await env.one_cycle()
        if shown_debts(dut) == [0, 0]:
            env.error(f"no debt counted after the restart of turn {turn}")
    await env.run(1000)
    env.check_service(600)
    env.finish()


@cocotb.test()
async def test_init_cuts_zq(dut):
    """An initialization that starts while a taken calibration waits for its
    ZQSTART: the cut-off rank has the first ZQSTART after the restart and the
    ranks then alternate."""
    cfg = Config(zq_en=1, zq_interval=200, p_zql_ready=0.1, p_mr_ready=0.5)
    env = await start(dut, cfg, 21)
    await env.run(700)
    assert min(env.stats["zqstart"]) > 0, env.stats

    # Hold every ZQSTART back until a calibration is taken and left waiting
    cfg.p_mr_ready = 0.0
    await env.run(DECIDE_DELAY + 1)
    waited = 0
    while not (env.model.zq_active and not env.model.zq_latch):
        assert waited < 2 * cfg.zq_interval, "no calibration taken with ZQSTART held"
        await env.run(1)
        waited += 1
    await env.run(10)
    assert env.model.zq_active and not env.model.zq_latch, "calibration moved on"
    cut_rank = env.model.zq_rank

    # Busy rises on the cut-off calibration
    assert value_of(dut.u_maint.zq_active_q) == 1 and value_of(dut.u_maint.zq_latch_q) == 0, \
        "design not in the taken-but-not-started state at the initialization start"
    env.traffic_en = 0
    env.init_busy = 1
    for cycle in range(600):
        env.load_request = cycle == 8
        await env.one_cycle()
        if env.history[-1]["accepted"] is not None:
            env.error(f"accept {env.history[-1]['accepted']} during initialization")
        if value_of(dut.ref_cmd_valid):
            env.error("command presented during initialization")

    # Restart with ZQSTART free again
    env.init_busy = 0
    cfg.p_mr_ready = 0.5
    await env.run(20)
    restart = env.cycle
    env.traffic_en = 1
    await env.run(1500)
    env.check_service(400)

    ranks = [rank for cycle, rank in env.zq_starts if cycle >= restart]
    assert len(ranks) >= 8, ranks
    assert ranks[0] == cut_rank, f"first ZQSTART to rank {ranks[0]}, cut-off rank {cut_rank}"
    for before, after in zip(ranks, ranks[1:]):
        assert before != after, f"ZQSTART ranks do not alternate: {ranks}"
    env.finish()


@cocotb.test()
async def test_single_rank(dut):
    """One rank in use: nothing goes to rank 1 and its rate is ignored."""
    script = {0: [RATE_1X, RATE_HALF], 1: [RATE_HOT]}
    cfg = Config(two_ranks=0, mr4_en=1, zq_en=1, mr4_interval=300, zq_interval=450,
                 rate_script=script)
    env = await start(dut, cfg, 7)
    await env.run(4000)
    assert env.stats["refpb"][1] == 0 and env.stats["mrr"][1] == 0
    assert env.stats["refpb"][0] > 50
    env.finish()


async def quarter_rate(dut, sp, cycles, seed, clock=True, refab_rank_only=False, **settings):
    """Registers of one set point at the quarter and derate rates against the
    bank-state stand-in: the debt stays within POSTPONE under traffic."""
    timing = SP_TIMING[sp]
    script = {r: [RATE_QUARTER, RATE_QUARTER, RATE_QUARTER, RATE_DERATE] for r in (0, 1)}
    cfg = Config(trefi=timing["TREFI"], postpone=56, urgent=48, mr4_en=1,
                 mr4_interval=400, rate_script=script, p_sched=0.9, device=timing,
                 refab_rank_only=refab_rank_only, **settings)
    env = await start(dut, cfg, seed, clock)
    fast = [RATE_QUARTER, RATE_DERATE]

    def note_rate(env):
        if "quarter_from" not in env.stats and all(r in fast for r in env.model.rate):
            env.stats["quarter_from"] = env.cycle

    await env.run(cycles, note_rate)
    assert env.model.rate == [RATE_DERATE, RATE_DERATE], env.model.rate

    # Every tick after both ranks run fast is refreshed, less POSTPONE
    interval = interval_cycles(cfg.trefi, RATE_QUARTER)
    ticks = (env.cycle - env.stats["quarter_from"]) // interval - 1
    assert ticks > 800, env.stats
    for rank in range(2):
        refreshed = env.stats["refpb"][rank] + BANKS * env.stats["refab"][rank]
        assert refreshed >= ticks - cfg.postpone, env.stats
    assert env.stats["sched"] > cycles // 3, env.stats
    env.finish()
    return env


@cocotb.test()
async def test_quarter_rate_sp3(dut):
    """SP3 at the quarter rate: one REFPB per rank every six cycles."""
    env = await quarter_rate(dut, 3, 6000, 8)
    assert env.stats["second"] > 0, env.stats


@cocotb.test()
async def test_quarter_rate_sp3_seeds(dut):
    """SP3 at the quarter rate from six further seeds, each from reset."""
    failed = []
    for seed in range(21, 27):
        try:
            await quarter_rate(dut, 3, 6000, seed, clock=seed == 21)
        except AssertionError as error:
            failed.append(f"seed {seed}: {error}")
    assert not failed, failed


@cocotb.test()
async def test_quarter_rate_sp0(dut):
    """SP0 at the quarter rate, over about 900 intervals."""
    await quarter_rate(dut, 0, 45000, 9)


@cocotb.test()
async def test_quarter_rate_sp1(dut):
    """SP1 at the quarter rate, over about 900 intervals."""
    await quarter_rate(dut, 1, 23000, 10)


@cocotb.test()
async def test_quarter_rate_sp2(dut):
    """SP2 at the quarter rate, over about 900 intervals."""
    await quarter_rate(dut, 2, 12000, 11)


@cocotb.test()
async def test_all_bank_sp3(dut):
    """SP3 at the quarter rate in all-bank mode: one REFAB per rank per eight
    per-bank intervals and no REFPB, with the debt within POSTPONE."""
    env = await quarter_rate(dut, 3, 6000, 31, all_bank=1)
    assert env.stats["refpb"] == [0, 0], env.stats
    assert min(env.stats["refab"]) > 50, env.stats


def credit_note(dut):
    """A per-cycle note of the held cycles in which the burst credit keeps
    the refresh back, and of the most steps that one such wait has spanned."""
    steps = [dut.u_pdm_refresh_checker.g_hold_step[rank] for rank in range(2)]
    waits = [dut.u_pdm_refresh_checker.g_credit_wait[rank] for rank in range(2)]

    def note(env):
        for rank in range(2):
            if (value_of(dut.ref_urgent) >> rank) & 1 and value_of(steps[rank].withheld):
                env.stats["credit_held"] = env.stats.get("credit_held", 0) + 1
                if value_of(waits[rank].wait_q):
                    env.stats["credit_steps"] = max(env.stats.get("credit_steps", 0),
                                                    value_of(waits[rank].steps_q))

    return note


@cocotb.test()
async def test_urgent_drop_all_bank(dut):
    """SP3 at RATE_HOT in all-bank mode under heavy traffic. URGENT is
    lowered from 40 to 16 whenever both ranks owe 24 or more, so both are
    held at once in the middle of their REFAB bursts, and raised again once
    both have paid down. The bursts spend the burst credit, so many held
    REFABs wait for the next step, and the ACT hold step check allows that
    wait."""
    timing = SP_TIMING[3]
    cfg = Config(trefi=timing["TREFI"], postpone=56, urgent=40, mr4_en=1, mr4_interval=400,
                 rate_script={r: [RATE_HOT] for r in (0, 1)}, p_sched=0.9, all_bank=1,
                 device=timing)
    env = await start(dut, cfg, 71)
    note_credit = credit_note(dut)

    while env.model.rate != [RATE_HOT, RATE_HOT]:
        await env.run(1)
    drops = 0
    for _ in range(40):
        while min(env.model.debt) < 24:
            await env.run(1, note_credit)
        cfg.urgent = 16
        env.drive_config()
        drops += 1
        while max(env.model.debt) >= cfg.urgent:
            await env.run(1, note_credit)
        await env.run(env.rng.randint(1, 30), note_credit)
        cfg.urgent = 40
        env.drive_config()
    dut._log.info("REFABs %s, held cycles withheld by the credit %d, longest wait %d steps",
                  env.stats["refab"], env.stats.get("credit_held", 0),
                  env.stats.get("credit_steps", 0))
    assert drops == 40 and min(env.stats["refab"]) > 80, env.stats
    assert env.stats.get("credit_held", 0) > 100, env.stats
    assert env.stats.get("credit_steps", 0) >= 1, env.stats
    env.finish()


@cocotb.test()
async def test_hold_off_all_bank(dut):
    """SP3 at RATE_HOT in all-bank mode under heavy traffic, with URGENT 16
    left unchanged. Refresh is held off until both ranks owe 20 or more, so
    both are held at once when it ends. The REFABs that follow spend the
    burst credit, and a held REFAB then waits for the next step."""
    timing = SP_TIMING[3]
    cfg = Config(trefi=timing["TREFI"], postpone=56, urgent=16, mr4_en=1, mr4_interval=400,
                 rate_script={r: [RATE_HOT] for r in (0, 1)}, p_sched=1.0, all_bank=1,
                 device=timing)
    env = await start(dut, cfg, 5)
    note_credit = credit_note(dut)

    for _ in range(30):
        await env.run(env.rng.randint(100, 400), note_credit)
        env.hold = 1
        while min(env.model.debt) < cfg.urgent + 4:
            await env.run(1)
        env.hold = 0
        await env.run(1000, note_credit)
    dut._log.info("REFABs %s, held cycles withheld by the credit %d, longest wait %d steps",
                  env.stats["refab"], env.stats.get("credit_held", 0),
                  env.stats.get("credit_steps", 0))
    assert min(env.stats["refab"]) > 300, env.stats
    assert env.stats.get("credit_held", 0) > 0, env.stats
    assert env.stats.get("credit_steps", 0) >= 1, env.stats
    env.finish()


@cocotb.test()
async def test_postpone_below_debt(dut):
    """REF_CFG.POSTPONE written below the debt of both ranks under traffic,
    with URGENT eight below it, after a hold-off has raised the debts. The
    debt is kept, the rank takes REFABs only and is under the ACT hold until
    its debt is below the new POSTPONE less four, and meanwhile the debt stays
    within the POSTPONE before the write. The model's debt check follows the
    same rule."""
    cfg = Config(trefi=24, postpone=40, urgent=30, p_refpb_ready=0.9, p_refab_ready=0.5,
                 p_sched=0.6)
    env = await start(dut, cfg, 23)
    rng = env.rng
    await env.run(400)
    for _ in range(16):
        cfg.postpone, cfg.urgent = 40, 30
        env.drive_config()
        await env.run(rng.randint(50, 200))
        env.hold = 1
        level = rng.randint(22, 34)
        while min(env.model.debt) < level:
            await env.run(1)
        env.hold = 0
        await env.run(rng.randint(3, 6))

        debts = list(env.model.debt)
        new = rng.randint(12, min(debts) - 1)
        cfg.postpone, cfg.urgent = new, new - 8
        env.drive_config()
        fallback = [debt >= new - REFAB_MARGIN for debt in debts]
        refabs = [0, 0]
        refpbs = [0, 0]
        since = 0
        while since < 3000 and max(env.model.debt) >= new - REFAB_MARGIN:
            await env.run(1)
            since += 1
            last = env.history[-1]
            accepted = last["accepted"]
            for rank in range(2):
                if not fallback[rank]:
                    continue
                if last["debt"][rank] < new - REFAB_MARGIN:
                    fallback[rank] = False
                    continue
                # A REFPB already in the pick at the write may still follow
                if accepted is not None and accepted[1] == rank and accepted[3]:
                    if accepted[0] == REFAB:
                        refabs[rank] += 1
                    elif accepted[0] == REFPB:
                        refpbs[rank] += 1
                        if since > 3:
                            env.error(f"REFPB to rank {rank} at debt {last['debt'][rank]} "
                                      f"after POSTPONE {new}")
                # The hold of the next cycle, which follows the new URGENT
                hold = (value_of(dut.ref_urgent) >> rank) & 1
                if env.model.debt[rank] >= new - REFAB_MARGIN and not hold:
                    env.error(f"rank {rank} at debt {env.model.debt[rank]} not under the "
                              f"ACT hold after POSTPONE {new}")
        assert since < 3000, (debts, new, env.model.debt)
        # Each REFAB pays eight and each REFPB one, and ticks only add to the
        # debt.
        for rank in range(2):
            owed = debts[rank] - (new - REFAB_MARGIN) + 1 - refpbs[rank]
            assert refabs[rank] >= -(-owed // BANKS), (rank, debts, new, refabs, refpbs)
        env.stats["postpone_writes"] = env.stats.get("postpone_writes", 0) + 1
        env.stats["paydown_cycles"] = max(env.stats.get("paydown_cycles", 0), since)
    dut._log.info("POSTPONE writes %d, longest paydown %d cycles, largest debt %s",
                  env.stats["postpone_writes"], env.stats["paydown_cycles"],
                  env.stats["max_debt"])
    env.finish()


@cocotb.test()
async def test_head_yield(dut):
    """Random head waits on both ranks at SP0 and SP2 at the quarter rate.
    A rank that yields holds no bank and takes no REFPB, and forced refresh
    keeps the debt within POSTPONE."""
    env = await quarter_rate(dut, 0, 45000, 33, p_head=0.05, head_cycles=(20, 400))
    assert env.stats["yield"] > 5000, env.stats
    env = await quarter_rate(dut, 2, 12000, 34, clock=False, p_head=0.05,
                             head_cycles=(20, 400))
    assert env.stats["yield"] > 1000, env.stats


@cocotb.test()
async def test_refab_rank_ready(dut):
    """SP0 at the quarter rate with a REFAB ready that leaves out each bank's
    tRPpb and tRFCpb. The hold-off drives the debt past the fallback level
    under traffic, and every REFAB still meets both rules."""
    timing = SP_TIMING[0]
    cfg = Config(trefi=timing["TREFI"], postpone=40, urgent=30, mr4_en=1, mr4_interval=400,
                 rate_script={r: [RATE_QUARTER] for r in (0, 1)}, p_sched=0.9, device=timing,
                 refab_rank_only=True)
    env = await start(dut, cfg, 13)
    await env.run(1500)
    level = cfg.postpone - REFAB_MARGIN
    for _ in range(6):
        env.hold = 1
        while max(env.model.debt) < level:
            await env.run(1)
        env.hold = 0
        await env.run(env.rng.randint(1200, 2000))
    assert min(env.stats["refab"]) >= 3, env.stats
    env.finish()


@cocotb.test()
async def test_every_rate(dut):
    """Every set point through every MR4 rate under the heaviest stand-in
    traffic, each from reset."""
    codes = [RATE_4X, RATE_2X, RATE_1X, RATE_HALF, RATE_QUARTER, RATE_DERATE, RATE_HOT, 7]
    for sp, timing in enumerate(SP_TIMING):
        script = {0: list(codes), 1: list(reversed(codes))}
        cfg = Config(trefi=timing["TREFI"], postpone=56, urgent=48, mr4_en=1,
                     mr4_interval=600, rate_script=script, p_sched=0.9, device=timing)
        env = await start(dut, cfg, 30 + sp, clock=sp == 0)
        seen = [set(), set()]

        def note_rate(env):
            for rank in range(2):
                seen[rank].add(env.model.rate[rank])

        await env.run(5400, note_rate)
        assert seen[0] == seen[1] == set(range(RATE_HOT + 1)), (sp, seen)
        env.finish()


# -----------------------------------------------------------------------------
# Frequency switch support
# -----------------------------------------------------------------------------
async def wait_quiet(env, limit):
    waited = 0
    while not env.quiet:
        assert waited < limit, f"refresh not quiet after {limit} cycles"
        await env.run(1)
        waited += 1
    return waited


@cocotb.test()
async def test_hold_and_quiet(dut):
    """The hold-off stops every refresh and maintenance command but a started
    calibration's latch, releases the held banks and keeps counting debt."""
    cfg = Config(mr4_en=1, zq_en=1, mr4_interval=300, zq_interval=350, p_zql_ready=0.05,
                 postpone=40, urgent=30)
    env = await start(dut, cfg, 12)
    await env.run(800)
    for turn in range(12):
        # Start some holds in the middle of a calibration or an MRR
        if turn % 3 == 1:
            while not env.model.zq_latch:
                await env.run(1)
        elif turn % 3 == 2:
            while not env.model.mrr_wait:
                await env.run(1)
        env.hold = 1
        await wait_quiet(env, 1000)
        debt = list(env.model.debt)
        await env.run(env.rng.randint(100, 300))
        for rank in range(2):
            assert env.model.debt[rank] > debt[rank], (debt, env.model.debt)
        env.hold = 0
        await env.run(env.rng.randint(150, 400))
    env.check_service(1200)
    assert env.stats["hold_zqlatch"] >= 4, env.stats
    assert min(env.stats["refpb"]) > 100, env.stats
    env.finish()


@cocotb.test()
async def test_port_commands(dut):
    """Sequencer MRW and PREA through the port: priority, masks, one accept
    each, with and without traffic and during the hold-off. Direct MRW,
    CBTENTER and CBTEXIT mask their rank like any rank-wide command."""
    cfg = Config(p_port=0.3, p_direct=0.05, mr4_en=1, zq_en=1, mr4_interval=300,
                 zq_interval=500, p_sched=0.6, p_mr_ready=0.4, p_prea_ready=0.4, urgent=2)
    env = await start(dut, cfg, 14)
    await env.run(3000)
    env.hold = 1
    await env.run(500)
    env.traffic_en = 0
    await env.run(400)
    env.traffic_en = 1
    await env.run(20)
    env.hold = 0
    await env.run(2000)
    env.check_service(600)
    for cmd in PORT_CMDS:
        assert env.stats["port"][cmd] > 100, env.stats
    for cmd in DIRECT_CMDS:
        assert env.stats["direct"][cmd] > 50, env.stats
    assert env.stats["port_stopped"] > 20 and env.stats["port_held"] > 40, env.stats
    assert min(env.stats["refpb"]) > 50, env.stats
    env.finish()


@cocotb.test()
async def test_port_prea_device(dut):
    """Port PREA against the bank-state stand-in at SP2, with refresh and
    scheduler traffic on both ranks."""
    timing = SP_TIMING[2]
    cfg = Config(trefi=timing["TREFI"], postpone=56, urgent=48, p_sched=0.8, device=timing,
                 p_port=0.02, port_cmds=(PREA,), port_bound=400)
    env = await start(dut, cfg, 15)
    await env.run(6000)
    assert env.stats["port"][PREA] > 40, env.stats
    env.finish()


async def end_change(env):
    """The ready of the running set point and the timing load after it, which
    close every window at the top."""
    env.cfg.tgt_trefi = env.cfg.trefi
    env.drive_config()
    await env.run(env.rng.randint(2, 20))
    env.load_request = True
    await env.run(1)


@cocotb.test()
async def test_freq_window(dut):
    """Between acknowledge and ready the tick uses the shorter of the two
    scaled intervals."""
    script = {0: [RATE_1X, RATE_QUARTER, RATE_HALF, RATE_QUARTER],
              1: [RATE_2X, RATE_1X, RATE_QUARTER, RATE_HOT]}
    cfg = Config(trefi=97, tgt_trefi=24, mr4_en=1, mr4_interval=500, rate_script=script,
                 postpone=56, urgent=48)
    env = await start(dut, cfg, 16)
    await env.run(400)

    # Windows under traffic, with the requested TREFI both shorter and longer
    for target in (24, 195, 48, 97, 400, 8):
        cfg.tgt_trefi = target
        env.drive_config()
        await env.run(env.rng.randint(20, 80))
        # At most 16 ticks of the window interval, which random readiness can
        # still pay down
        worse = env.model.worse
        interval = min(interval_cycles(cfg.trefi, worse), interval_cycles(target, worse))
        env.window = 1
        await env.run(min(env.rng.randint(30, 300), 16 * interval))
        env.window = 0
        await end_change(env)
        await env.run(env.rng.randint(100, 300))

    # With refresh held off the debt rises by the ticks of the shorter interval
    for target in (24, 195):
        cfg.tgt_trefi = target
        env.drive_config()
        env.hold = 1
        await wait_quiet(env, 1000)
        worse = env.model.worse
        interval = min(interval_cycles(cfg.trefi, worse), interval_cycles(target, worse))
        debt = list(env.model.debt)
        length = 12 * interval
        env.window = 1
        await env.run(length)
        env.window = 0
        for rank in range(2):
            rise = env.model.debt[rank] - debt[rank]
            assert length // interval - 1 <= rise <= length // interval + 1, (
                target, interval, debt, env.model.debt)
        await end_change(env)
        env.hold = 0
        await env.run(600)
    env.finish()


@cocotb.test()
async def test_margin_flag(dut):
    """The training margin flag against the debt of both ranks, over refresh
    hold-offs that take the debt from the pull-in limit to near POSTPONE and
    margins from zero to above POSTPONE plus the pull-in limit."""
    cfg = Config(trefi=24, postpone=40, urgent=30, p_refpb_ready=0.9, p_refab_ready=0.5,
                 p_sched=0.5)
    env = await start(dut, cfg, 18)
    rng = env.rng
    margins = [0, 1, 4, 20, 39, 40, 41, 48, 49, 127]
    await env.run(300)
    for turn in range(16):
        # Refresh pulled in, then held off as in a training session
        if turn % 2 == 0:
            env.pullin = 1
            await env.run(rng.randint(100, 300))
            env.pullin = 0
        env.hold = 1
        held = 0
        # The hold ends eight intervals short of POSTPONE, which per-bank
        # refresh on the random stand-ins can still catch up.
        level = cfg.postpone - 8 - rng.randint(0, 6)
        while held < 1200 and max(env.model.debt) < level:
            if held % 25 == 0:
                cfg.cat_margin = rng.choice(margins + [rng.randint(0, 60)])
                env.drive_config()
            await env.run(1)
            held += 1
        env.hold = 0
        for _ in range(rng.randint(4, 12)):
            cfg.cat_margin = rng.choice(margins + [rng.randint(0, 60)])
            env.drive_config()
            await env.run(rng.randint(10, 60))
    margin = env.stats["margin"]
    assert margin["ok"] > 1000 and margin["low"] > 1000, margin
    assert margin["rank0_only"] > 50 and margin["rank1_only"] > 50, margin
    assert max(env.stats["max_debt"]) >= cfg.postpone - 14, env.stats
    env.finish()


async def switch(env, target, window):
    """Step 2 to 5 of a switch as the sequencer runs them, with the PREA of
    the drain left out."""
    cfg = env.cfg
    cfg.tgt_trefi = target
    env.drive_config()
    env.pullin = 1
    waited = 0
    while not env.model.pullin_done:
        assert waited < 3000, "pull-in did not settle"
        await env.run(1)
        waited += 1
    env.hold = 1
    env.pullin = 0
    await wait_quiet(env, 2000)
    env.traffic_en = 0
    await env.run(30)
    env.window = 1
    await env.run(window)
    env.window = 0
    await env.run(3)
    cfg.trefi = target
    env.drive_config()
    env.load_request = True
    await env.run(1)
    env.traffic_en = 1
    await env.run(1)
    env.hold = 0


@cocotb.test()
async def test_switch_sequence(dut):
    """Switches at the hottest rate with a long acknowledge-to-ready gap: the
    debt follows the model and stays within POSTPONE."""
    script = {r: [RATE_HOT] for r in (0, 1)}
    cfg = Config(trefi=195, mr4_en=1, mr4_interval=300, rate_script=script, postpone=56,
                 urgent=48, p_sched=0.7, zq_en=1, zq_interval=900, p_refpb_ready=0.9,
                 p_refab_ready=0.5)
    env = await start(dut, cfg, 17)
    await env.run(1500)
    for target, window in ((24, 250), (195, 250), (97, 400), (48, 100), (195, 300)):
        await switch(env, target, window)
        await env.run(1500)
    env.check_service(2000)
    assert max(env.stats["max_debt"]) > 30, env.stats
    env.finish()


# -----------------------------------------------------------------------------
# Pull-in bound and refresh time across a clock change
# -----------------------------------------------------------------------------
def pullin_bound(timing, interval, debt):
    """Cycles within which a pull-in from debt settles every rank: PATIENCE
    ticks, CLOSE_LEAD ticks to close the banks, then one REFAB period for
    every four of debt above the pull-in limit and two more, each period
    long enough to close every bank and wait out tRFCab."""
    period = timing["tRFCab"] + timing["tRAS"] + timing["tWRPRE"] + timing["tRPpb"] + 8
    return (PATIENCE + CLOSE_LEAD + 2) * interval + ((debt - PULLIN_LIMIT) // 4 + 2) * period


@cocotb.test()
async def test_pullin_hot_traffic(dut):
    """Pull-in at RATE_HOT under the heaviest stand-in traffic at every set
    point settles every rank within pullin_bound."""
    for sp, timing in enumerate(SP_TIMING):
        cfg = Config(trefi=timing["TREFI"], postpone=56, urgent=48, mr4_en=1, mr4_interval=400,
                     rate_script={r: [RATE_HOT] for r in (0, 1)}, p_sched=0.95, p_close=0.6,
                     device=timing)
        env = await start(dut, cfg, 40 + sp, clock=sp == 0)
        interval = interval_cycles(cfg.trefi, RATE_HOT)
        while env.model.rate != [RATE_HOT, RATE_HOT]:
            await env.run(1)
        for turn in range(6):
            await env.run(env.rng.randint(20, 60) * interval)
            if turn % 2:
                # A hold-off first drives the debt up, as a session's does
                env.hold = 1
                while max(env.model.debt) < cfg.urgent:
                    await env.run(1)
                env.hold = 0
            debt = max(env.model.debt)
            bound = pullin_bound(timing, interval, debt)
            env.pullin = 1
            waited = 0
            while not env.model.pullin_done:
                assert waited < bound, (
                    f"SP{sp}: pull-in from debt {debt} not settled after {bound} cycles, "
                    f"debt {env.model.debt}")
                await env.run(1)
                waited += 1
            env.stats.setdefault("pullin_wait", []).append((sp, debt, waited, bound))
            await env.run(env.rng.randint(0, 3 * interval))
            env.pullin = 0
        env.finish()


@cocotb.test()
async def test_pullin_escalation(dut):
    """SP3 at RATE_HOT with a scheduler stand-in that offers a command in
    every cycle, so per-bank refresh rarely gets ahead: pull-ins escalate,
    settle through REFAB within pullin_bound, and a rank that has escalated
    stays pulled in from its next REFAB on while the request is held."""
    timing = SP_TIMING[3]
    cfg = Config(trefi=timing["TREFI"], postpone=56, urgent=48, mr4_en=1, mr4_interval=400,
                 rate_script={r: [RATE_HOT] for r in (0, 1)}, p_sched=1.0, p_close=0.9,
                 device=timing)
    env = await start(dut, cfg, 45)
    interval = interval_cycles(cfg.trefi, RATE_HOT)
    while env.model.rate != [RATE_HOT, RATE_HOT]:
        await env.run(1)
    escalations = 0
    for _ in range(8):
        await env.run(env.rng.randint(20, 60) * interval)
        debt = max(env.model.debt)
        bound = pullin_bound(timing, interval, debt)
        env.pullin = 1
        waited = 0
        while not env.model.pullin_done:
            assert waited < bound, (
                f"pull-in from debt {debt} not settled after {bound} cycles, "
                f"debt {env.model.debt}")
            await env.run(1)
            waited += 1
        if all(env.model.escalated(rank) for rank in range(2)):
            escalations += 1
            refabs = list(env.stats["refab"])
            waited = 0
            while any(env.stats["refab"][r] == refabs[r] for r in range(2)):
                assert waited < 12 * interval, "no REFAB after the escalation"
                await env.run(1)
                waited += 1
            for _ in range(12 * interval):
                await env.run(1)
                assert env.model.settled(), f"a rank left the pull-in, debt {env.model.debt}"
        env.pullin = 0
    assert escalations >= 3, escalations
    env.finish()


# Clock period of each set point in ns, and the largest PAYDOWN time-out
SP_PERIOD_NS = [2.5, 5.0, 10.0, 20.0]
PAYDOWN_NS = 256 * 255


def all_bank_pullin_periods(timing, interval, debt):
    """REFAB periods within which an all-bank pull-in from debt settles a
    rank, each refreshing eight and adding at most ticks_per ticks, and the
    length of a period."""
    period = timing["tRFCab"] + timing["tRAS"] + timing["tWRPRE"] + timing["tRPpb"] + 8
    ticks_per = period // interval + 1
    assert ticks_per < BANKS, (period, interval)
    return -(-(debt - PULLIN_LIMIT) // (BANKS - ticks_per)), period


@cocotb.test()
async def test_pullin_all_bank_4x(dut):
    """Pull-ins at RATE_4X in all-bank mode under heavy stand-in traffic at
    SP1 to SP3 settle every rank within the all-bank bound, which fits the
    largest PAYDOWN time-out, and the ranks stay pulled in while the request
    is held."""
    for sp in (1, 2, 3):
        timing = SP_TIMING[sp]
        cfg = Config(trefi=timing["TREFI"], all_bank=1, postpone=56, urgent=24, mr4_en=1,
                     mr4_interval=400, rate_script={r: [RATE_4X] for r in (0, 1)},
                     p_sched=0.95, p_close=0.6, device=timing)
        env = await start(dut, cfg, 50 + sp, clock=sp == 1)
        interval = interval_cycles(cfg.trefi, RATE_4X)
        while env.model.rate != [RATE_4X, RATE_4X]:
            await env.run(1)
        for turn in range(6):
            await env.run(env.rng.randint(2, 30) * interval)
            if turn % 2:
                env.hold = 1
                while max(env.model.debt) < cfg.urgent:
                    await env.run(1)
                env.hold = 0
            debt = max(env.model.debt)
            periods, period = all_bank_pullin_periods(timing, interval, debt)
            bound = periods * period + 4
            assert bound * SP_PERIOD_NS[sp] < PAYDOWN_NS, (sp, debt, bound)
            env.pullin = 1
            waited = 0
            while not env.model.pullin_done:
                assert waited < bound, (
                    f"SP{sp}: all-bank pull-in from debt {debt} not settled after {bound} "
                    f"cycles, debt {env.model.debt}")
                await env.run(1)
                waited += 1
            env.stats.setdefault("pullin_wait", []).append((sp, debt, waited, bound))
            for _ in range(2 * interval):
                await env.run(1)
                assert env.model.settled(), f"SP{sp}: a rank left the pull-in, {env.model.debt}"
            env.pullin = 0
        assert env.stats["refpb"] == [0, 0], env.stats
        env.finish()


def shown_debts(dut):
    word = value_of(dut.ref_debt)
    debts = []
    for rank in range(2):
        byte = (word >> (8 * rank)) & 0xFF
        debts.append(byte - 256 if byte & 0x80 else byte)
    return debts


@cocotb.test()
async def test_pullin_held_at_limit(dut):
    """SP3 at RATE_HOT under light traffic, so REFPB brings each rank back to
    the pull-in limit soon after every tick. A pull-in held from its first
    settled cycle still escalates every rank within pullin_bound, and both
    ranks then stay pulled in at every cycle, as seen on ref_debt and
    ref_pullin_done."""
    timing = SP_TIMING[3]
    cfg = Config(trefi=timing["TREFI"], postpone=56, urgent=48, mr4_en=1, mr4_interval=400,
                 rate_script={r: [RATE_HOT] for r in (0, 1)}, p_sched=1.0, p_close=0.9,
                 p_traffic=0.0, device=timing)
    env = await start(dut, cfg, 47)
    interval = interval_cycles(cfg.trefi, RATE_HOT)
    while env.model.rate != [RATE_HOT, RATE_HOT]:
        await env.run(1)
    for turn in range(3):
        await env.run(env.rng.randint(20, 60) * interval)
        env.pullin = 1
        waited = 0
        while not value_of(dut.ref_pullin_done):
            assert waited < 4000, f"turn {turn}: pull-in never settled, debt {shown_debts(dut)}"
            await env.run(1)
            waited += 1

        # From the first settled cycle every tick lifts a rank off the limit
        bound = pullin_bound(timing, interval, PULLIN_LIMIT)
        refabs = list(env.stats["refab"])
        waited = 0
        while any(env.stats["refab"][r] == refabs[r] for r in range(2)):
            assert waited < bound, (
                f"turn {turn}: no REFAB to rank(s) "
                f"{[r for r in range(2) if env.stats['refab'][r] == refabs[r]]} "
                f"{bound} cycles into a held pull-in, debt {shown_debts(dut)}")
            await env.run(1)
            waited += 1
        await env.run(4)
        for _ in range(12 * interval):
            await env.run(1)
            debts = shown_debts(dut)
            assert max(debts) <= PULLIN_LIMIT, f"turn {turn}: a rank left the pull-in, {debts}"
            assert value_of(dut.ref_pullin_done), f"turn {turn}: ref_pullin_done low, {debts}"
        env.pullin = 0
    env.finish()


class ClockTrace:
    """Refresh time of the device across clock changes, in units of the
    fast clock's period, from the cycle of a tick on. Both set points keep
    the per-bank interval at the same length in time."""

    def __init__(self, env, length):
        self.env = env
        self.length = length
        self.time = 0
        self.excess = 0
        self.changes = 0
        self.base = list(env.model.debt)
        self.worst = [0, 0]

    async def cycle(self, period, long_period=None):
        await self.env.run(1)
        self.time += period
        if long_period is not None:
            self.excess += long_period - period
        due = self.time // self.length
        limit = (self.time + self.excess + self.changes * self.length) // self.length
        for rank in range(2):
            ticks = self.env.model.debt[rank] - self.base[rank]
            assert ticks >= due, (
                f"rank {rank} counted {ticks} ticks, {due} due at time {self.time}")
            assert ticks <= limit, (
                f"rank {rank} counted {ticks} ticks, at most {limit} allowed at time "
                f"{self.time} with excess {self.excess}")
            self.worst[rank] = max(self.worst[rank], ticks - due)


@cocotb.test()
async def test_clock_change_time(dut):
    """Refresh held off across clock changes between a clock with TREFI 48
    and one eight times slower with TREFI 6. The debt never falls behind the
    device's time, and runs ahead by less than one interval per change plus
    the window's excess of the longer period over the running one."""
    fast, slow = {"trefi": 48, "period": 1}, {"trefi": 6, "period": 8}
    cfg = Config(trefi=fast["trefi"], tgt_trefi=slow["trefi"], postpone=120, urgent=100)
    env = await start(dut, cfg, 19)
    rng = env.rng
    await env.run(200)
    env.hold = 1
    await wait_quiet(env, 1000)

    # Start at a tick
    debt = list(env.model.debt)
    while env.model.debt == debt:
        await env.run(1)
    trace = ClockTrace(env, fast["trefi"] * fast["period"])
    old, new = fast, slow
    for turn in range(16):
        cfg.tgt_trefi = new["trefi"]
        env.drive_config()
        for _ in range(rng.randint(1, 60)):
            await trace.cycle(old["period"])

        # Window. The clock may change from its first cycle on, and ready
        # follows the change.
        longer = max(old["period"], new["period"])
        trace.changes += 1
        env.window = 1
        for _ in range(rng.choice((0, 0, 1, 3, 20))):
            await trace.cycle(old["period"], longer)
        for _ in range(rng.choice((1, 2, 8, 40))):
            await trace.cycle(new["period"], longer)
        env.window = 0

        # Ready to load, then the load of the new set point
        for _ in range(rng.randint(2, 30)):
            await trace.cycle(new["period"])
        cfg.trefi = new["trefi"]
        env.drive_config()
        env.load_request = True
        for _ in range(rng.randint(10, 40)):
            await trace.cycle(new["period"])
        old, new = new, old
        if max(env.model.debt) > 90:
            break
    env.stats["ahead"] = trace.worst
    env.stats["changes"] = trace.changes
    assert trace.changes >= 8, trace.changes
    env.finish()


# -----------------------------------------------------------------------------
# Refresh burst limit
# -----------------------------------------------------------------------------
BURST_LIMIT = 128
BURST_STEPS = 16


class BurstCount:
    """Per-bank refreshes of each rank, a REFAB counting eight, in a sliding
    window of BURST_STEPS steps. A step is TREFI + 1 cycles of the set point
    whose clock runs, the requested one from the end of the window to the
    timing load, and window time stands still from acknowledge to ready."""

    def __init__(self, env):
        self.env = env
        self.time = Fraction(0)
        self.clock_new = False
        self.window_q = False
        self.entries = [deque(), deque()]
        self.totals = [0, 0]
        self.peak = [0, 0]

    async def cycle(self):
        env = self.env
        trefi = env.cfg.tgt_trefi if self.clock_new or self.window_q else env.model.loaded["trefi"]
        await env.run(1)
        entry = env.history[-1]
        window, load, accepted = entry["inp"]["window"], entry["inp"]["load"], entry["accepted"]
        if accepted is not None and accepted[3] and accepted[0] in (REFPB, REFAB):
            rank = accepted[1]
            weight = BANKS if accepted[0] == REFAB else 1
            self.entries[rank].append((self.time, weight))
            self.totals[rank] += weight
        for rank in range(2):
            queue = self.entries[rank]
            while queue and queue[0][0] <= self.time - BURST_STEPS:
                self.totals[rank] -= queue.popleft()[1]
            self.peak[rank] = max(self.peak[rank], self.totals[rank])
            assert self.totals[rank] <= BURST_LIMIT, (
                f"rank {rank} took {self.totals[rank]} per-bank refreshes in "
                f"{BURST_STEPS} steps, limit {BURST_LIMIT}, debt {env.model.debt}")
        if not window:
            self.time += Fraction(1, trefi + 1)
        if load:
            self.clock_new = False
        elif self.window_q and not window:
            self.clock_new = True
        self.window_q = bool(window)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def pullin(self, limit):
        env = self.env
        env.pullin = 1
        waited = 0
        while not env.model.pullin_done:
            assert waited < limit, f"pull-in not settled after {limit} cycles, debt {env.model.debt}"
            await self.cycle()
            waited += 1
        return waited


@cocotb.test()
async def test_burst_short_session(dut):
    """SP3 at RATE_HOT in all-bank mode under heavy traffic, where every
    pull-in pays down by REFAB. A paydown from URGENT, a short session whose
    clock change into a set point with TREFI 195 counts about 33 ticks, and
    the paydown of the next session fall in one window of 16 steps. The
    refreshes of every such window stay within the burst limit, and both
    paydowns still settle within four windows."""
    timing = SP_TIMING[3]
    cfg = Config(trefi=timing["TREFI"], tgt_trefi=timing["TREFI"], postpone=56, urgent=48,
                 mr4_en=1, mr4_interval=400, rate_script={r: [RATE_HOT] for r in (0, 1)},
                 p_sched=1.0, p_close=0.9, all_bank=1, device=timing)
    env = await start(dut, cfg, 61)
    count = BurstCount(env)
    interval = interval_cycles(cfg.trefi, RATE_HOT)
    while env.model.rate != [RATE_HOT, RATE_HOT]:
        await count.cycle()
    window = BURST_STEPS * (cfg.trefi + 1)
    waits = []
    for turn in range(3):
        await count.run(env.rng.randint(20, 60) * interval)

        # The debt of a session's end, then its paydown
        env.hold = 1
        while max(env.model.debt) < cfg.urgent:
            await count.cycle()
        env.hold = 0
        waits.append(await count.pullin(4 * window))

        # A short session: 200 cycles of the fast clock counted at the slow
        # clock's interval, 264 cycles at the fast clock, then 25 cycles of
        # the slow clock for the return
        env.hold = 1
        env.pullin = 0
        while not env.quiet:
            await count.cycle()
        env.traffic_en = 0
        await count.run(10)
        for target, length, after in ((195, 200, 264), (timing["TREFI"], 25, 4)):
            cfg.tgt_trefi = target
            env.drive_config()
            await count.run(3)
            env.window = 1
            await count.run(length)
            env.window = 0
            await count.run(after)
        env.load_request = True
        await count.run(1)
        env.traffic_en = 1
        await count.run(1)
        env.hold = 0

        # The next session's paydown
        waits.append(await count.pullin(4 * window))
        env.pullin = 0
    env.stats["burst_peak"] = count.peak
    env.stats["paydown_cycles"] = waits
    env.finish()


# -----------------------------------------------------------------------------
# Write leveling
# -----------------------------------------------------------------------------
class LevelingBench:
    """DQ training stand-in: traffic stopped, refresh beside it, and a trainer
    that levels each rank in sessions under the refresh margin. The trainer
    follows the rules of pdm_dqtrain. It enters leveling one cycle after a
    decision taken with the command slot free, the rank's MRW ready of the
    cycle before, the margin high and nothing pending, and raises the rank's
    hold with the entry MRW. The DFI stand-in takes the trainer's MRW first
    and otherwise every refresh command presented. The device's leveling
    state is kept from the MRWs accepted, apart from the hold."""

    TAP_CYCLES = 11

    def __init__(self, dut, cfg, seed):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.accepts = deque([None, None, None], maxlen=3)
        self.mr_ready_q = 0
        self.hold = 0
        self.leveling = [False, False]
        self.zq_open = [False, False]
        # Calibration time in cycles, or None for a random ZQLATCH permit
        self.zqcal = None
        self.zq_started = [0, 0]
        self.pullin = 0
        self.present = None
        self.debt = [0, 0]
        self.max_debt = [-99, -99]
        self.stats = {"refpb": [0, 0], "refab": [0, 0], "zqstart": [0, 0], "zqlatch": [0, 0],
                      "sessions": [0, 0], "cuts": [0, 0], "other_refs": 0,
                      "rise_short": 0, "pending_waits": 0, "zq_open_waits": 0,
                      "points": 0, "point_waits": 0, "pending_longest": 0}
        # Longest run of ref_pending allowed, None where it is not checked
        self.pending_bound = None
        self.pending_run = 0
        self.pending_prev = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    async def start(self, clock=True):
        dut, cfg = self.dut, self.cfg
        env = RefreshEnv(dut, cfg, 0)
        await env.reset(clock)
        dut.fsw_tim_load.value = 1
        await FallingEdge(dut.clk)
        dut.fsw_tim_load.value = 0
        dut.fsw_dqt_busy.value = 1

    def slot_free(self):
        return all(entry is None for entry in self.accepts)

    async def one_cycle(self):
        dut, cfg, rng = self.dut, self.cfg, self.rng
        mr_ready = sum(1 << r for r in range(2) if rng.random() < cfg.p_mr_ready)
        # Every bank is closed in training, so a rank is either wholly ready or
        # waits out some spacing.
        refpb_ready = 0
        for rank in range(2):
            bits = ALL_BANKS if rng.random() < cfg.p_refpb_ready else self.random_bits(8, 0.5)
            refpb_ready |= bits << (8 * rank)
        dut.tim_refpb_ready.value = refpb_ready
        dut.tim_refab_ready.value = self.random_bits(2, cfg.p_refab_ready)
        dut.tim_prea_ready.value = self.random_bits(2, cfg.p_prea_ready)
        dut.tim_mr_ready.value = mr_ready
        dut.tim_mrr_ready.value = self.random_bits(2, cfg.p_mrr_ready)
        if self.zqcal is None:
            dut.tim_zql_ready.value = self.random_bits(2, cfg.p_zql_ready)
        else:
            dut.tim_zql_ready.value = sum(1 << r for r in range(2)
                                          if self.cycle - self.zq_started[r] >= self.zqcal)
        dut.fsw_pullin_req.value = self.pullin
        dut.dqt_lev_hold.value = self.hold
        await Timer(1, unit="ns")

        out = {name: value_of(getattr(dut, name)) for name in (
            "ref_cmd_valid", "ref_cmd", "ref_cmd_rank", "ref_cmd_bank", "ref_debt",
            "ref_pending", "ref_margin_ok", "ref_pullin_done")}
        for rank in range(2):
            shown = (out["ref_debt"] >> (8 * rank)) & 0xFF
            self.debt[rank] = shown - 256 if shown & 0x80 else shown
            self.max_debt[rank] = max(self.max_debt[rank], self.debt[rank])
            if self.debt[rank] > cfg.postpone:
                self.error(f"rank {rank} debt {self.debt[rank]} above POSTPONE")

        # A cycle with nothing pending is followed by one with no refresh
        # command presented, so the trainer's command never meets one.
        if not self.pending_prev and out["ref_cmd_valid"]:
            self.error(f"command {out['ref_cmd']} presented a cycle after ref_pending was low")
        if out["ref_pending"]:
            self.pending_run += 1
            self.stats["pending_longest"] = max(self.stats["pending_longest"], self.pending_run)
            if self.pending_bound is not None and self.pending_run == self.pending_bound + 1:
                self.error(f"ref_pending high for more than {self.pending_bound} cycles")
        else:
            self.pending_run = 0
        self.pending_prev = out["ref_pending"]

        # DFI stand-in
        accepted = None
        if self.present is not None:
            cmd = MPC if self.present[0] == "point" else MRW
            accepted = (cmd, self.present[1], 0, False)
        elif out["ref_cmd_valid"]:
            accepted = (out["ref_cmd"], out["ref_cmd_rank"], out["ref_cmd_bank"], True)
        dut.dfi_acc_valid.value = int(accepted is not None)
        dut.dfi_acc_cmd.value = NOP if accepted is None else accepted[0]
        dut.dfi_acc_rank.value = 0 if accepted is None else accepted[1]
        dut.dfi_acc_bank.value = 0 if accepted is None else accepted[2]
        dut.dfi_ref_accept.value = int(accepted is not None and accepted[3])
        await Timer(1, unit="ns")

        if accepted is not None and accepted[3]:
            cmd, rank = accepted[0], accepted[1]
            if self.leveling[rank]:
                self.error(f"command {cmd} of the refresh engine to rank {rank} in leveling")
            if cmd in (REFPB, REFAB):
                self.stats["refpb" if cmd == REFPB else "refab"][rank] += 1
                if self.leveling[1 - rank]:
                    self.stats["other_refs"] += 1
            elif cmd == ZQSTART:
                self.zq_open[rank] = True
                self.zq_started[rank] = self.cycle
                self.stats["zqstart"][rank] += 1
            elif cmd == ZQLATCH:
                self.zq_open[rank] = False
                self.stats["zqlatch"][rank] += 1
        if self.present is not None:
            kind, rank = self.present
            if kind == "enter":
                if self.zq_open[rank]:
                    self.error(f"rank {rank} enters leveling with a calibration open")
                self.leveling[rank] = True
            elif kind == "exit":
                self.leveling[rank] = False
        self.accepts.appendleft(accepted)
        self.present = None
        self.out = out
        self.mr_ready_now = mr_ready
        self.cycle += 1
        await FallingEdge(dut.clk)
        self.mr_ready_q = self.mr_ready_now

    def random_bits(self, width, prob):
        return sum(1 << i for i in range(width) if self.rng.random() < prob)

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.one_cycle()
        self.error(f"{what} not within {limit} cycles")
        raise AssertionError(self.errors[-1])

    async def send_mrw(self, kind, rank, need_quiet):
        """Decide the MRW in a cycle that allows it and send it in the next."""
        while True:
            ready = self.slot_free() and (self.mr_ready_q >> rank) & 1
            if need_quiet:
                quiet = self.out["ref_margin_ok"] and not self.out["ref_pending"]
                if ready and not quiet:
                    self.stats["pending_waits"] += 1
                    if self.zq_open[rank]:
                        self.stats["zq_open_waits"] += 1
                ready = ready and quiet
            if ready:
                break
            await self.one_cycle()
        self.present = (kind, rank)
        if kind == "enter":
            self.hold |= 1 << rank
        await self.one_cycle()
        if kind == "exit":
            self.hold &= ~(1 << rank)

    async def level(self, rank, taps):
        interval = interval_cycles(self.cfg.trefi, RATE_HOT)
        self.pullin = 1
        await self.one_cycle()
        await self.wait_until(lambda: self.out["ref_pullin_done"], 3000, "pull-in")
        self.pullin = 0
        done = 0
        while done < taps:
            await self.send_mrw("enter", rank, need_quiet=True)
            self.stats["sessions"][rank] += 1
            entered, debt = self.cycle, self.debt[rank]
            while done < taps:
                if not self.out["ref_margin_ok"]:
                    self.stats["cuts"][rank] += 1
                    break
                for _ in range(self.TAP_CYCLES):
                    await self.one_cycle()
                done += 1
            await self.send_mrw("exit", rank, need_quiet=False)

            # The rank's ticks run on while it levels.
            ticks = (self.cycle - entered) // interval
            if self.debt[rank] - debt < ticks - 1:
                self.stats["rise_short"] += 1
                self.error(f"rank {rank} debt rose from {debt} to {self.debt[rank]} over "
                           f"{self.cycle - entered} cycles of leveling, {ticks} ticks")
            if done < taps:
                await self.wait_until(lambda: self.out["ref_margin_ok"], 40 * interval,
                                      "margin after a session")

    async def points(self, rank, count, p_ready, budget, bound):
        """Eye points: each MPC is decided with the slot free, its permit up
        and nothing pending, and goes in the next cycle ahead of refresh."""
        self.pending_bound = bound
        start = self.cycle
        for _ in range(count):
            while True:
                if self.cycle - start > budget:
                    self.error(f"{self.stats['points']} points in {budget} cycles")
                    raise AssertionError(self.errors[-1])
                ready = self.slot_free() and self.rng.random() < p_ready
                if ready and not self.out["ref_pending"]:
                    break
                if ready:
                    self.stats["point_waits"] += 1
                await self.one_cycle()
            self.present = ("point", rank)
            await self.one_cycle()
            self.stats["points"] += 1
        self.pending_bound = None


@cocotb.test()
async def test_leveling_hold(dut):
    """Write leveling of each rank in sessions beside refresh and ZQ
    calibration: no refresh, MRR or ZQ command reaches a rank in leveling, no
    calibration is open at the entry, the rank's debt keeps counting and the
    margin ends each session, and refresh catches up between sessions."""
    cfg = Config(trefi=64, postpone=24, urgent=14, cat_margin=16, mr4_en=1, zq_en=1,
                 mr4_interval=250, zq_interval=180, p_zql_ready=0.05, p_mr_ready=0.6,
                 p_refpb_ready=0.7, p_refab_ready=0.7)
    bench = LevelingBench(dut, cfg, 23)
    await bench.start()
    for _ in range(200):
        await bench.one_cycle()
    for turn in range(4):
        await bench.level(turn % 2, taps=60)
        for _ in range(bench.rng.randint(0, 40)):
            await bench.one_cycle()

    # Catch-up once leveling is over
    await bench.wait_until(lambda: max(bench.debt) <= 0, 600, "refresh catch-up")
    dut._log.info("stats %s, highest debt %s", bench.stats, bench.max_debt)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    assert min(bench.stats["cuts"]) >= 4, bench.stats
    assert min(bench.stats["zqstart"]) >= 5, bench.stats
    assert bench.stats["zq_open_waits"] > 0, bench.stats
    assert bench.stats["other_refs"] > 50, bench.stats


@cocotb.test()
async def test_pending_in_points(dut):
    """Eye points of both ranks that wait on ref_pending beside refresh, ZQ
    calibration and MR4 polling at the hot rate, in per-bank and all-bank
    mode. Every run of ref_pending ends within its bound while the trainer
    waits, no refresh command is presented a cycle after ref_pending was low,
    and every point is sent. The ZQ calibrations of the two ranks can follow
    each other, so the bound is two calibration times and 60 cycles."""
    zqcal = 40
    for all_bank in (0, 1):
        cfg = Config(trefi=64, postpone=24, urgent=14, cat_margin=16, mr4_en=1, zq_en=1,
                     mr4_interval=150, zq_interval=180, all_bank=all_bank,
                     p_mr_ready=0.6, p_mrr_ready=1.0, p_refpb_ready=0.7, p_refab_ready=0.7)
        bench = LevelingBench(dut, cfg, 31 + all_bank)
        bench.zqcal = zqcal
        await bench.start(clock=not all_bank)
        for _ in range(200):
            await bench.one_cycle()
        for turn in range(4):
            await bench.points(turn % 2, count=150, p_ready=0.3, budget=20000,
                               bound=2 * zqcal + 60)
        dut._log.info("all_bank %d stats %s, highest debt %s", all_bank, bench.stats,
                      bench.max_debt)
        assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
        assert bench.stats["points"] == 600, bench.stats
        assert bench.stats["point_waits"] > 50, bench.stats
        assert min(bench.stats["zqstart"]) >= 2, bench.stats
