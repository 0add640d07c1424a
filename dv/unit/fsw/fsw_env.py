# =============================================================================
# fsw_env.py : stand-ins and event log of the set-point sequencer bench
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

# -----------------------------------------------------------------------------
# Project encodings
# -----------------------------------------------------------------------------
NOP, ACT, RD, WR, PREA, MRW, ZQSTART, ZQLATCH = 0, 1, 2, 3, 5, 8, 10, 11
CBTENTER, CBTEXIT = 12, 13
MR_FIELDS = ("LATENCY", "NWR", "ODT_DQ", "ODT_CA", "VREF_DQ", "VREF_CA")
MRF = {"LATENCY": 0, "NWR": 1, "ODT_DQ": 2, "ODT_CA": 3, "VREF_DQ": 4, "VREF_CA": 5,
       "FSP_WR": 6, "FSP_OP": 7}
MRF_NAME = {code: name for name, code in MRF.items()}

# FSW_STATUS fields as (bit, width)
STATUS = {
    "BUSY": (0, 1), "DONE": (1, 1), "ABORTED": (2, 1), "FATAL": (3, 1), "REFUSED": (4, 1),
    "LAST_TARGET": (8, 2), "ABORT_STEP": (12, 3), "ABORT_CAUSE": (16, 2),
    "SLOT0_SP": (20, 2), "SLOT0_VALID": (22, 1), "SLOT1_SP": (24, 2), "SLOT1_VALID": (26, 1),
    "OP_SLOT": (28, 1), "FATAL_STEP": (30, 2),
}
STEP = {"MRW": 1, "PAYDOWN": 2, "REF_WAIT": 3, "DRAIN": 4, "ACK": 5, "READY": 6}
CAUSE_TIMEOUT, CAUSE_WRONG_TAG = 1, 2
FATAL_STEP = {"ACK": 1, "READY": 2, "WITHDRAW": 3}

# FSW_TIMEOUT0 and FSW_TIMEOUT1 field positions
TIMEOUT_FIELD = {"MRW": (0, 0), "PAYDOWN": (0, 8), "REF_WAIT": (0, 16), "DRAIN": (0, 24),
                 "ACK": (1, 0), "READY": (1, 8), "WITHDRAW": (1, 16)}

PERIODS_PS = (2500, 5000, 10000, 20000)

# DQ training and drift inputs, all clear unless a case drives them
DQ_INPUTS = ("cfg_dqt_en", "cfg_drift_en", "cfg_dqt_valid", "cfg_dqt_stale", "cfg_tgt_vref_dq",
             "cfg_tgt_dq_valid", "regs_dqt_retrain", "chan_dqt_rank_done", "chan_dqt_rank_fail",
             "chan_dqt_attempt_fail", "chan_dqt_fail_step", "chan_dqt_fail_lane",
             "chan_drift_measured", "chan_drift_limit")

# Sessions in a row without a point that fail a training attempt
STALL_SESSIONS = 4
TICK_PS = 256000


def status_field(word, name):
    bit, width = STATUS[name]
    return (word >> bit) & ((1 << width) - 1)


def value_of(signal):
    return int(signal.value)


class BenchError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Set-point registers
# -----------------------------------------------------------------------------
class SetPoint:
    """Register values of one set point, different in every field and rank.

    The reserved bits of MR_RANKn and VREF_CA are set, so a field that takes
    them in shows up in the values written.
    """

    def __init__(self, index, period_ps, tfc_ns=250, split_vref=False):
        self.index = index
        self.period_ps = period_ps
        self.period = period_ps * 256 // 1000
        self.tfc = tfc_ns * 256
        self.tmrw = 4 + index
        self.tmrd = 5 + index
        self.tzqlat = 6 + index
        self.tzqcal = 20 + index
        self.register_vref_dq = None
        self.fields = {}
        for rank in (0, 1):
            base = {
                "LATENCY": 0x21 + 0x11 * index + rank,
                "NWR": 0x40 + 4 * index + rank,
                "ODT_DQ": (2 * index + rank + 1) & 15,
                "ODT_CA": (3 * index + rank + 2) & 15,
                "VREF_DQ": 0x10 + 8 * index + rank,
            }
            for chan in (0, 1):
                vref = 0x30 + 4 * index + rank + (2 * chan if split_vref else 0)
                self.fields[(chan, rank)] = dict(base, VREF_CA=vref)

    def mr_word(self, rank):
        fields = self.fields[(0, rank)]
        vref_dq = fields["VREF_DQ"] if self.register_vref_dq is None else \
            self.register_vref_dq[rank]
        return (fields["LATENCY"] | (fields["NWR"] << 8) | (fields["ODT_DQ"] << 16) |
                (fields["ODT_CA"] << 20) | (vref_dq << 24) | (1 << 31))

    def keep_register_vref_dq(self):
        """Hold the MR_RANKn VREF_DQ fields at their present values, so that the
        fields a slot must hold can take trained codes apart from them."""
        self.register_vref_dq = {rank: self.fields[(0, rank)]["VREF_DQ"] for rank in (0, 1)}

    def default_word(self):
        """VREF_CA register, taken as the channel 0 codes."""
        return (self.fields[(0, 0)]["VREF_CA"] | (self.fields[(0, 1)]["VREF_CA"] << 8) |
                0x8080)

    def vref_word(self):
        word = 0
        for chan in (0, 1):
            half = (self.fields[(chan, 0)]["VREF_CA"] | (self.fields[(chan, 1)]["VREF_CA"] << 8) |
                    0x8080)
            word |= half << (16 * chan)
        return word


# -----------------------------------------------------------------------------
# Device slots of one rank of one channel
# -----------------------------------------------------------------------------
class RankSlots:
    def __init__(self):
        self.values = [{}, {}]
        self.fsp_wr = 0
        self.fsp_op = 0

    def write(self, mrf, value):
        name = MRF_NAME.get(mrf)
        if name == "FSP_WR":
            self.fsp_wr = value & 1
        elif name == "FSP_OP":
            self.fsp_op = value & 1
        elif name in MR_FIELDS:
            self.values[self.fsp_wr][name] = value

    def holds(self, slot, fields):
        return all(self.values[slot].get(name) == fields[name] for name in MR_FIELDS)


# -----------------------------------------------------------------------------
# Channel stand-in
# -----------------------------------------------------------------------------
class Channel:
    """One channel as the sequencer sees it.

    Ready bits of cycle n account for commands up to n - 2 and tell whether
    a command accepted in n + 2 is legal. Closed bits have the same lag. The
    spacing-idle bit of cycle n tells that every rule of the commands up to
    n - 2 ends by n + 1. The scheduler stand-in issues ACT, RD and WR while
    traffic is enabled. With zq_at_quiet set, the refresh stand-in latches a
    ZQ calibration of rank 0 two cycles before its next quiet answer, as the
    refresh engine may, with the running set point's tZQLAT.
    """

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.rng = env.rng
        cfg = env.cfg
        self.accept_delay = cfg["accept_delay"]
        self.port_stuck = False
        self.pull_delay = cfg["pull_delay"]
        self.quiet_delay = cfg["quiet_delay"]
        self.drained_lag = cfg["drained_lag"]
        self.p_sched = cfg["p_sched"]
        self.p_ready = cfg["p_ready"]
        self.pull_stuck = False
        self.quiet_stuck = False
        self.zq_at_quiet = False
        self.drain_stuck = False
        self.close_stuck = [False, False]
        self.mr_stuck = [False, False]
        self.commands = []
        self.open = [set(), set()]
        self.last_sched = -100
        self.data_end = -100
        self.port_wait = None
        self.port_taken = False
        self.pull_at = None
        self.quiet_at = None
        self.load_cycle = -100
        self.slots = [RankSlots(), RankSlots()]
        self.drained_true = deque(maxlen=8)

    # Commands and their rules ----------------------------------------------
    def record(self, cycle, cmd, rank, source, bank=0):
        rng = self.rng
        entry = {"cycle": cycle, "cmd": cmd, "rank": rank, "source": source}
        if cmd == ACT:
            entry["prea_gap"] = rng.randint(3, 9)
            entry["mr_gap"] = rng.randint(1, 4)
            self.open[rank].add(bank)
        elif cmd in (RD, WR):
            entry["prea_gap"] = rng.randint(2, 6) if cmd == RD else rng.randint(4, 12)
            entry["mr_gap"] = rng.randint(1, 4)
            end = cycle + (rng.randint(4, 9) if cmd == RD else rng.randint(2, 5)) + 4
            self.data_end = max(self.data_end, end)
        elif cmd == PREA:
            entry["prea_gap"] = rng.randint(1, 3)
            entry["mr_gap"] = rng.randint(1, 3)
            entry["trpab"] = rng.randint(2, 10)
            self.open[rank] = set()
        elif cmd == MRW:
            entry["prea_gap"] = rng.randint(2, 6)
            entry["mr_gap"] = rng.randint(2, 6)
        elif cmd == ZQLATCH and source == "refresh":
            entry["prea_gap"] = entry["mr_gap"] = self.env.sp[self.env.out["run_sp"]].tzqlat
        else:
            entry["prea_gap"] = 1
            entry["mr_gap"] = 1
        entry["spacing"] = max(entry["prea_gap"], entry["mr_gap"], entry.get("trpab", 0))
        self.commands.append(entry)
        if len(self.commands) > 64:
            self.commands = self.commands[-64:]

    def legal_from(self, rank, kind, upto):
        start = self.load_cycle + 2
        for entry in self.commands:
            if entry["cycle"] > upto or entry["rank"] != rank:
                continue
            if entry["cycle"] < self.load_cycle:
                continue
            start = max(start, entry["cycle"] + entry[kind])
        return start

    def closed_at(self, rank, cycle, upto):
        """Every bank of the rank closed and tRPab past, commands up to upto."""
        opened = False
        last_prea = None
        for entry in self.commands:
            if entry["cycle"] > upto or entry["rank"] != rank:
                continue
            if entry["cmd"] == ACT:
                opened = True
            elif entry["cmd"] == PREA:
                opened = False
                last_prea = entry
        if opened:
            return False
        if last_prea is not None and last_prea["cycle"] >= self.load_cycle:
            return cycle >= last_prea["cycle"] + last_prea["trpab"]
        return True

    def running(self, upto, cycle):
        """Commands since the last load, up to upto, whose rules run past cycle."""
        return [entry for entry in self.commands
                if self.load_cycle <= entry["cycle"] <= upto and
                entry["cycle"] + entry["spacing"] > cycle]

    def drained_state(self, cycle):
        return (cycle - self.last_sched >= 4) and (cycle >= self.data_end)

    # Registered outputs of cycle n ------------------------------------------
    def outputs(self, cycle, out):
        rng = self.rng
        ready_prea = 0
        ready_mr = 0
        closed = 0
        for rank in (0, 1):
            if (cycle + 2 >= self.legal_from(rank, "prea_gap", cycle - 2) and
                    rng.random() < self.p_ready):
                ready_prea |= 1 << rank
            if (cycle + 2 >= self.legal_from(rank, "mr_gap", cycle - 2) and
                    rng.random() < self.p_ready and not self.mr_stuck[rank]):
                ready_mr |= 1 << rank
            if self.closed_at(rank, cycle, cycle - 2) and not self.close_stuck[rank]:
                closed |= 1 << rank
        pulled = int(self.pull_at is not None and cycle >= self.pull_at and not self.pull_stuck)
        quiet = int(self.quiet_at is not None and cycle >= self.quiet_at and
                    not self.quiet_stuck)
        lagged = self.drained_true[-self.drained_lag] if len(
            self.drained_true) >= self.drained_lag else False
        drained = int(lagged and not self.drain_stuck)
        idle = int(not self.running(cycle - 2, cycle + 1))
        return {"prea": ready_prea, "mr": ready_mr, "closed": closed, "pulled": pulled,
                "quiet": quiet, "drained": drained, "idle": idle}

    # One cycle of the channel ----------------------------------------------
    def step(self, cycle, out, direct):
        """Decide this cycle's accepts. Returns the port accept bit."""
        env = self.env
        rng = self.rng

        # Pull-in, quiet and drain state follow the sequencer's requests
        if out["pullin"]:
            if self.pull_at is None:
                self.pull_at = cycle + rng.randint(*self.pull_delay)
        elif not out["hold"]:
            self.pull_at = None
        if out["hold"]:
            if self.quiet_at is None:
                self.quiet_at = cycle + rng.randint(*self.quiet_delay)
                if self.zq_at_quiet:
                    self.quiet_at = max(self.quiet_at, cycle + 3)
        else:
            self.quiet_at = None
        if self.zq_at_quiet and self.quiet_at is not None and cycle == self.quiet_at - 2:
            self.zq_at_quiet = False
            self.record(cycle, ZQLATCH, 0, "refresh")
            env.log_event(cycle, "zqlatch", chan=self.index, rank=0)

        # The channel takes the load in the next cycle, and a load clears the
        # counters of every rule, so none may still run then. The DRAM reset
        # of an initialization ends every rule of the old DRAM.
        if out["tim_load"]:
            if not value_of(env.dut.fsw_init_seq_busy):
                for entry in self.running(cycle, cycle + 1):
                    env.error(f"channel {self.index}: timing load in cycle {cycle + 1} while "
                              f"the rule of {entry['source']} command {entry['cmd']} to rank "
                              f"{entry['rank']} in cycle {entry['cycle']} runs to "
                              f"{entry['cycle'] + entry['spacing']}")
            self.load_cycle = cycle

        accept = 0
        valid = (out["seq_valid"] >> self.index) & 1
        if valid and self.port_taken:
            env.error(f"channel {self.index}: port valid still high after its accept")
        if not valid:
            self.port_taken = False
            self.port_wait = None

        busy = direct is not None
        if valid and not self.port_taken and not busy:
            if self.port_wait is None:
                self.port_wait = rng.randint(*self.accept_delay)
            if self.port_wait == 0 and not self.port_stuck:
                accept = 1
                self.port_taken = True
                rank = out["seq_rank"]
                mrv = (out["seq_mrv"] >> (8 * self.index)) & 0xFF
                env.dram_command(self.index, cycle, MRW, rank, out["seq_mrf"], mrv, "port")
                self.record(cycle, MRW, rank, "port")
                env.log_event(cycle, "port", chan=self.index, rank=rank, mrf=out["seq_mrf"],
                              mrv=mrv, cmd=out["seq_cmd"])
                busy = True
            elif self.port_wait > 0:
                self.port_wait -= 1

        # Direct command, always taken
        if direct is not None:
            self.record(cycle, direct["cmd"], direct["rank"], "direct")

        # Scheduler stand-in, never in the cycle after a timing load
        if (not busy and out["traffic_en"] and not env.load_last_cycle and
                rng.random() < self.p_sched):
            rank = rng.randint(0, env.cfg["two_ranks"])
            if self.open[rank] and rng.random() < 0.6:
                cmd = rng.choice((RD, WR))
                bank = rng.choice(sorted(self.open[rank]))
            else:
                cmd = ACT
                bank = rng.randrange(8)
            env.dram_command(self.index, cycle, cmd, rank, 0, 0, "sched")
            self.record(cycle, cmd, rank, "sched", bank)
            self.last_sched = cycle
        self.drained_true.append(self.drained_state(cycle))
        return accept


# -----------------------------------------------------------------------------
# Training engine stand-in
# -----------------------------------------------------------------------------
class Engine:
    """One channel's training engine as the sequencer sees it.

    A rank's training is a number of points. While run is high the engine
    waits a settle time, then sweeps points one by one, and stops once the
    points of the session (the refresh margin) or of the rank are used up.
    session_end is high while run is high and the engine has stopped, and
    falls in the cycle after run falls. Outputs of cycle n come from the
    inputs of cycle n - 1.

    A plan entry is (points, per_session, fail) or (points, per_session,
    fail, first). attempt_fail pulses once the first attempt has failed,
    after first points of the rank, and a rank that fails always failed its
    first attempt (at half its points unless first is given). first of None
    is a first attempt that passes. margin_after_done, when set, drops the
    margin flag that many run cycles after the rank is done or the run rose,
    as a faster refresh rate would, and every run rise restores it.

    stalled, when set, begins every session with the margin out, so no point
    is swept. As the specification gives it, an attempt then fails as the run
    rises after STALL_SESSIONS runs in a row without a point: a first attempt
    pulses attempt_fail and starts again, and a second one ends the rank
    failed.
    """

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.plan = {0: (6, 4, False), 1: (6, 4, False)}
        self.margin_after_done = None
        self.stalled = False
        self.stall_count = 0
        self.stall_retried = False
        self.session_points = 0
        self.margin = 1
        self.margin_count = 0
        self.first_left = None
        self.attempt_fail = 0
        self.attempts = []
        self.settle = 3
        self.point_cycles = 2
        self.left = 0
        self.fail = False
        self.rank = 0
        self.results = {}
        self.session_end = 0
        self.done = 0
        self.stopped = False
        self.session_left = 0
        self.timer = 0
        self.run_prev = 0
        self.sessions = []

    def result(self, rank):
        # Distinct codes per channel, rank and set point
        return (0x20 + 16 * self.env.train_sp + 4 * rank + self.index) & 0x7F

    def first_fail(self, rank):
        """Points of the rank after which its first attempt fails, or None."""
        entry = self.plan[rank]
        if len(entry) > 3:
            return entry[3]
        return entry[0] // 2 if entry[2] else None

    def step(self, out):
        run = out["cat_run"]
        self.attempt_fail = 0
        if out["cat_start"]:
            self.rank = out["cat_rank"]
            points, _, fail = self.plan[self.rank][:3]
            self.left = points
            self.fail = fail
            self.done = 0
            self.stopped = False
            first = self.first_fail(self.rank)
            self.first_left = None if first is None else points - first
            self.stall_count = 0
            self.stall_retried = False
        elif self.first_left is not None and self.left == self.first_left:
            self.first_left = None
            self.attempt_fail = 1
            self.attempts.append((self.env.cycle, self.rank))
        if not run and self.run_prev and not self.done and self.session_points == 0:
            self.stall_count += 1
        if run and not self.run_prev:
            per_session = self.plan[self.rank][1]
            self.session_left = per_session
            self.timer = self.settle
            self.session_points = 0
            if not self.done and self.stall_count >= STALL_SESSIONS:
                self.stall_count = 0
                if self.stall_retried:
                    self.done = 1
                    self.fail = True
                else:
                    self.stall_retried = True
                    self.first_left = None
                    self.left = self.plan[self.rank][0]
                    self.attempt_fail = 1
                    self.attempts.append((self.env.cycle, self.rank))
            self.stopped = bool(self.done) or self.stalled
            self.sessions.append((self.env.cycle, self.rank))
            self.margin = 1
            self.margin_count = 0
        if run and not self.stopped:
            if self.timer > 0:
                self.timer -= 1
            else:
                self.session_points += 1
                self.stall_count = 0
                self.left -= 1
                self.session_left -= 1
                self.timer = self.point_cycles
                if self.left == 0:
                    self.done = 1
                    self.stopped = True
                    self.margin_count = 0
                elif self.session_left == 0:
                    self.stopped = True

        # Margin flag
        if not run:
            self.margin = 1
        elif not self.done:
            self.margin = int(not self.stopped)
        elif self.margin_after_done is not None:
            self.margin_count += 1
            if self.margin_count > self.margin_after_done:
                self.margin = 0
        self.session_end = int(run and self.stopped)
        self.run_prev = run
        return {"session_end": self.session_end, "done": self.done,
                "fail": int(self.done and self.fail), "vref": self.result(self.rank),
                "attempt_fail": self.attempt_fail, "margin": self.margin}


# -----------------------------------------------------------------------------
# PHY stand-in
# -----------------------------------------------------------------------------
class Behaviour:
    """How the PHY answers one request, in cycles.

    ack counts from the request, clock and ready from the acknowledge, and
    None for ack or ready means that it never comes. wrong lists cycles after
    the acknowledge that carry a one-cycle ready of another tag. ack_low
    counts from the withdrawal, and None keeps the acknowledge high. late
    gives the ready of a withdrawn request that many cycles after the
    withdrawal.
    """

    def __init__(self, ack=2, clock=1, ready=4, wrong=(), ack_low=1, late=None):
        self.ack = ack
        self.clock = clock
        self.ready = ready
        self.wrong = tuple(wrong)
        self.ack_low = ack_low
        self.late = late

    @classmethod
    def random(cls, rng, long_ready=False):
        clock = rng.randint(0, 4)
        ready = clock + (rng.randint(60, 140) if long_ready else rng.randint(0, 12))
        return cls(ack=rng.randint(1, 8), clock=clock, ready=ready, ack_low=rng.randint(0, 3))


class Phy:
    """Handshake stand-in. The clock changes after the acknowledge, and the
    bench treats the clock as unknown from the acknowledge to the ready."""

    def __init__(self, env, boot_sp):
        self.env = env
        self.clocked = boot_sp
        self.ready = 1
        self.tag = boot_sp
        self.ack = 0
        self.script = deque()
        self.request = None
        self.late = None

    def step(self, cycle, req, sp):
        env = self.env
        current = self.request
        if current is None and req:
            behaviour = self.script.popleft() if self.script else Behaviour.random(env.rng)
            current = {"sp": sp, "since": cycle, "acked": None, "withdrawn": None,
                       "behaviour": behaviour, "done": False}
            self.request = current
            env.log_event(cycle, "phy_req", sp=sp)

        if self.late is not None and cycle == self.late[0]:
            late_sp = self.late[1]
            self.late = None
            env.change_clock(late_sp)
            self.clocked = late_sp
            self.ready = 1
            self.tag = late_sp
            env.log_event(cycle, "late_ready", tag=late_sp)

        if current is None:
            return self.ack, self.ready, self.tag

        behaviour = current["behaviour"]
        if current["withdrawn"] is None and not req:
            current["withdrawn"] = cycle
            if current["acked"] is not None and not current["done"] and behaviour.late is not None:
                self.late = (cycle + behaviour.late, current["sp"])
        live = current["withdrawn"] is None

        if live and current["acked"] is None and behaviour.ack is not None and \
                cycle - current["since"] >= behaviour.ack:
            current["acked"] = cycle
            self.ack = 1
            self.ready = 0
            self.clocked = None
            env.log_event(cycle, "ack", value=1)

        if live and current["acked"] is not None and not current["done"]:
            after = cycle - current["acked"]
            if after == behaviour.clock:
                env.change_clock(current["sp"])
            if behaviour.ready is not None and after == max(behaviour.ready, behaviour.clock):
                self.ready = 1
                self.tag = current["sp"]
                self.clocked = current["sp"]
                current["done"] = True
                env.log_event(cycle, "ready", tag=current["sp"])
            elif after in behaviour.wrong:
                self.ready = 1
                self.tag = (current["sp"] + 1 + env.rng.randrange(3)) % 4
                env.log_event(cycle, "wrong_ready", tag=self.tag)
            else:
                self.ready = 0

        if current["withdrawn"] is not None:
            since = cycle - current["withdrawn"]
            if self.ack and behaviour.ack_low is not None and since >= behaviour.ack_low:
                self.ack = 0
                env.log_event(cycle, "ack", value=0)
            if not self.ack:
                self.request = None
        return self.ack, self.ready, self.tag


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
DEFAULTS = {
    "seed": 1,
    "two_ranks": 1,
    "boot_sp": 3,
    "init_reset": 12,
    "init_cke": 9,
    "init_cmd": 5,
    "view_latency": 2,
    "usable": 0xF,
    "recovery": 3,
    "timeout0": 0xFFFFFFFF,
    "timeout1": 0xFFFFFF,
    "accept_delay": (0, 4),
    "pull_delay": (1, 12),
    "quiet_delay": (1, 10),
    "drained_lag": 2,
    "p_sched": 0.5,
    "p_ready": 0.8,
    "tfc_ns": (250, 250, 250, 250),
    "split_vref": (False, True, True, True),
}


class Env:
    current = None

    def __init__(self, dut, **settings):
        unknown = set(settings) - set(DEFAULTS)
        if unknown:
            raise ValueError(f"unknown settings {sorted(unknown)}")
        self.cfg = dict(DEFAULTS, **settings)
        self.dut = dut
        self.rng = random.Random(self.cfg["seed"])
        self.sp = [SetPoint(i, PERIODS_PS[i], self.cfg["tfc_ns"][i], self.cfg["split_vref"][i])
                   for i in range(4)]
        self.errors = []
        self.events = []
        self.edges = []
        self.cycle = -1
        self.out = None
        self.prev = None
        self.run_history = deque([0] * 8, maxlen=8)
        self.tgt_history = deque([0] * 8, maxlen=8)
        self.chan = [Channel(self, 0), Channel(self, 1)]
        self.engine = [Engine(self, 0), Engine(self, 1)]
        self.engine_out = [{"done": 0}, {"done": 0}]
        self.train_sp = 0
        self.needs = 0
        self.trained_flags = [0, 0, 0, 0]
        self.reg_delay = []
        self.phy = Phy(self, self.cfg["boot_sp"])
        self.clock = None
        self.period_ps = self.sp[self.cfg["boot_sp"]].period_ps
        self.pulse = {}
        self.load_last_cycle = False
        self.ignore_checks = False
        self.pending_clock = None

    # Log --------------------------------------------------------------------
    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(f"cycle {self.cycle}: {text}")

    def log_event(self, cycle, kind, **data):
        self.events.append(dict(data, cycle=cycle, kind=kind))

    def find(self, kind, since=0, **match):
        return [event for event in self.events if event["kind"] == kind and
                event["cycle"] >= since and
                all(event.get(name) == value for name, value in match.items())]

    def edge(self, cycle):
        return self.edges[cycle]

    def finish(self):
        if self.errors:
            raise BenchError("\n".join(self.errors[:20]))

    # Clock ------------------------------------------------------------------
    def start_clock(self):
        self.clock = Clock(self.dut.clk, self.period_ps, unit="ps")
        self.clock.start()

    def change_clock(self, sp):
        """Change the clock at this falling edge. The next rise comes half a
        new period later, so the cycle is never shorter than either clock."""
        period = self.sp[sp].period_ps
        self.log_event(self.cycle, "clock", period=period)
        if period == self.period_ps:
            return
        if self.pending_clock is None:
            self.clock.stop()
        self.period_ps = period
        self.pending_clock = Clock(self.dut.clk, period, unit="ps")
        self.clock = self.pending_clock

    async def _edges(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edges.append(int(get_sim_time(unit="ps")))

    def close(self):
        """Stop this environment's clock and edge monitor before another one
        takes over the same simulation."""
        if self.pending_clock is None and self.clock is not None:
            self.clock.stop()
        self.pending_clock = None
        self.edge_task.cancel()

    # Register views --------------------------------------------------------
    def drive_static(self):
        dut, cfg = self.dut, self.cfg
        dut.cfg_two_ranks.value = cfg["two_ranks"]
        dut.cfg_boot_sp.value = cfg["boot_sp"]
        dut.cfg_init_reset.value = cfg["init_reset"]
        dut.cfg_init_cke.value = cfg["init_cke"]
        dut.cfg_init_cmd.value = cfg["init_cmd"]
        dut.cfg_fsw_usable.value = cfg["usable"]
        dut.cfg_fsw_recovery.value = cfg["recovery"]
        dut.cfg_fsw_timeout0.value = cfg["timeout0"]
        dut.cfg_fsw_timeout1.value = cfg["timeout1"]

    def set_timeout(self, name, value):
        reg, bit = TIMEOUT_FIELD[name]
        key = "timeout0" if reg == 0 else "timeout1"
        self.cfg[key] = (self.cfg[key] & ~(0xFF << bit)) | (value << bit)
        self.drive_static()

    def drive_views(self):
        latency = self.cfg["view_latency"]
        run = self.sp[self.run_history[-latency]]
        tgt = self.sp[self.tgt_history[-latency]]
        dut = self.dut
        dut.cfg_tmrw.value = run.tmrw
        dut.cfg_tmrd.value = run.tmrd
        dut.cfg_tzqlat.value = run.tzqlat
        dut.cfg_tzqcal.value = run.tzqcal
        dut.cfg_period.value = run.period
        dut.cfg_tgt_mr_rank0.value = tgt.mr_word(0)
        dut.cfg_tgt_mr_rank1.value = tgt.mr_word(1)
        dut.cfg_tgt_vref_ca.value = tgt.vref_word()
        dut.cfg_tgt_vref_default.value = tgt.default_word()
        dut.cfg_tgt_period.value = tgt.period
        dut.cfg_tgt_tfc.value = tgt.tfc

    # Reset ------------------------------------------------------------------
    async def reset(self):
        dut = self.dut
        previous = Env.current
        if previous is not None:
            previous.close()
        Env.current = self
        self.start_clock()
        self.edge_task = cocotb.start_soon(self._edges())
        dut.rst_n.value = 0
        self.drive_static()
        self.drive_views()
        for name in ("regs_init_start", "regs_fsw_req", "cfg_fsw_target", "chan_seq_accept",
                     "chan_pullin_done", "chan_ref_quiet", "chan_tim_idle",
                     "chan_drained", "chan_prea_ready",
                     "chan_mr_ready", "chan_rank_closed", "regs_cat_start", "cfg_cat_target",
                     "cfg_cat_needs", "cfg_cat_trained", "chan_cat_session_end",
                     "chan_cat_rank_done", "chan_cat_rank_fail", "chan_cat_res_vref",
                     "chan_cat_attempt_fail", *DQ_INPUTS):
            getattr(dut, name).value = 0
        dut.chan_ref_margin_ok.value = 3
        dut.phy_freq_ack.value = 0
        dut.phy_freq_ready.value = 1
        dut.phy_freq_ready_sp.value = self.cfg["boot_sp"]
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # Stimulus --------------------------------------------------------------
    def request(self, target):
        self.pulse["req"] = target

    def cat_start(self, target):
        self.pulse["cat"] = target

    def trained(self, sp):
        """TRAINED set for every rank in use of both channels."""
        ranks = (0, 1) if self.cfg["two_ranks"] else (0,)
        return all(self.trained_flags[sp] >> (2 * chan + rank) & 1
                   for chan in (0, 1) for rank in ranks)

    def commit(self, sp, rank, fails):
        """Register block at fsw_cat_commit, as the specification gives it."""
        for chan in (0, 1):
            bit = 1 << (2 * chan + rank)
            if fails[chan]:
                self.trained_flags[sp] &= ~bit
                usable = value_of(self.dut.cfg_fsw_usable) & ~(1 << sp)
                self.dut.cfg_fsw_usable.value = usable
                self.log_event(self.cycle, "usable", value=usable)
            else:
                self.trained_flags[sp] |= bit

    def init_start(self):
        self.pulse["init"] = True

    # DRAM model ------------------------------------------------------------
    def dram_command(self, chan, cycle, cmd, rank, mrf, mrv, source):
        """Every command must fit the rank's operating slot to the clock that
        runs. Only MRW may go out otherwise, and only at the recovery clock."""
        slots = self.chan[chan].slots[rank]
        if self.ignore_checks or self.out["init_busy"]:
            if cmd == MRW:
                slots.write(mrf, mrv)
            return
        clocked = self.phy.clocked
        if rank == 1 and not self.cfg["two_ranks"]:
            self.error(f"{source} command {cmd} to rank 1 with one rank")
        if clocked is None:
            self.error(f"{source} command {cmd} to channel {chan} rank {rank} while the "
                       "clock is changing")
        elif not slots.holds(slots.fsp_op, self.sp[clocked].fields[(chan, rank)]):
            if cmd != MRW or clocked != self.cfg["recovery"]:
                self.error(f"{source} command {cmd} to channel {chan} rank {rank} at SP"
                           f"{clocked}, whose values the operating slot {slots.fsp_op} "
                           "does not hold")
        if cmd == MRW:
            if MRF_NAME.get(mrf) == "FSP_WR" and source == "port" and mrv == slots.fsp_op:
                self.error(f"slot write selects the operating slot {mrv}")
            slots.write(mrf, mrv)

    # One cycle -------------------------------------------------------------
    def sample(self):
        dut = self.dut
        return {
            "run_sp": value_of(dut.fsw_run_sp),
            "tgt_sp": value_of(dut.fsw_tgt_sp),
            "tim_load": value_of(dut.fsw_tim_load),
            "traffic_en": value_of(dut.fsw_traffic_en),
            "init_done": value_of(dut.fsw_init_done),
            "init_busy": value_of(dut.fsw_init_busy),
            "pullin": value_of(dut.fsw_pullin_req),
            "hold": value_of(dut.fsw_ref_hold),
            "window": value_of(dut.fsw_freq_window),
            "status": value_of(dut.fsw_status),
            "busy": value_of(dut.fsw_busy),
            "irq_done": value_of(dut.fsw_irq_done),
            "irq_abort": value_of(dut.fsw_irq_abort),
            "irq_fatal": value_of(dut.fsw_irq_fatal),
            "irq_refused": value_of(dut.fsw_irq_refused),
            "cmd_valid": value_of(dut.seq_cmd_valid),
            "cmd": value_of(dut.seq_cmd),
            "cmd_rank": value_of(dut.seq_cmd_rank),
            "cmd_mrf": value_of(dut.seq_cmd_mrf),
            "cmd_mrv": value_of(dut.seq_cmd_mrv),
            "seq_valid": value_of(dut.fsw_seq_valid),
            "seq_cmd": value_of(dut.fsw_seq_cmd),
            "seq_rank": value_of(dut.fsw_seq_rank),
            "seq_mrf": value_of(dut.fsw_seq_mrf),
            "seq_mrv": value_of(dut.fsw_seq_mrv),
            "reset_n": value_of(dut.fsw_reset_n),
            "cke": value_of(dut.fsw_cke),
            "req": value_of(dut.phy_freq_req),
            "req_sp": value_of(dut.phy_freq_sp),
            "cat_start": value_of(dut.fsw_cat_start),
            "cat_rank": value_of(dut.fsw_cat_rank),
            "cat_run": value_of(dut.fsw_cat_run),
            "cat_commit": value_of(dut.fsw_cat_commit),
            "cat_sp": value_of(dut.fsw_cat_sp),
            "cat_status": value_of(dut.fsw_cat_status),
            "irq_cat_done": value_of(dut.fsw_irq_cat_done),
            "irq_cat_fail": value_of(dut.fsw_irq_cat_fail),
            "cat_fail_valid": value_of(dut.fsw_cat_fail_valid),
            "cat_fail_sp": value_of(dut.fsw_cat_fail_sp),
            "cat_fail_chan": value_of(dut.fsw_cat_fail_chan),
            "cat_fail_rank": value_of(dut.fsw_cat_fail_rank),
            "cat_fail_retry": value_of(dut.fsw_cat_fail_retry),
        }

    def log_changes(self, cycle, out):
        prev = self.prev
        for name in ("traffic_en", "pullin", "hold", "window", "run_sp", "tgt_sp", "busy",
                     "init_busy", "init_done", "reset_n", "cke", "status", "cat_run",
                     "cat_rank", "cat_status"):
            if prev is None or prev[name] != out[name]:
                self.log_event(cycle, name, value=out[name])
        if prev is None or prev["req"] != out["req"]:
            self.log_event(cycle, "req", value=out["req"], sp=out["req_sp"])
        if out["seq_valid"] and (prev is None or not prev["seq_valid"]):
            self.log_event(cycle, "present", rank=out["seq_rank"], mrf=out["seq_mrf"])
        if out["cat_start"]:
            self.log_event(cycle, "cat_start", rank=out["cat_rank"])
        if out["cat_commit"]:
            self.log_event(cycle, "cat_commit", sp=out["cat_sp"], rank=out["cat_rank"])
        if out["cat_fail_valid"]:
            self.log_event(cycle, "cat_fail", sp=out["cat_fail_sp"], chan=out["cat_fail_chan"],
                           rank=out["cat_fail_rank"], retry=out["cat_fail_retry"])
        for name in ("irq_done", "irq_abort", "irq_fatal", "irq_refused", "irq_cat_done",
                     "irq_cat_fail"):
            if out[name]:
                self.log_event(cycle, name)
        if out["tim_load"]:
            self.log_event(cycle, "load", run_sp=out["run_sp"])

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        cycle = len(self.edges) - 1
        self.cycle = cycle
        out = self.sample()
        self.out = out
        self.log_changes(cycle, out)
        self.run_history.append(out["run_sp"])
        self.tgt_history.append(out["tgt_sp"])

        # Direct command of this cycle, taken by both channels, each with its
        # own MRW value: mrv for channel 0 and mrv1 for channel 1
        direct = None
        if out["cmd_valid"]:
            direct = {"cmd": out["cmd"], "rank": out["cmd_rank"], "mrf": out["cmd_mrf"],
                      "mrv": out["cmd_mrv"] & 0xFF, "mrv1": out["cmd_mrv"] >> 8}
            self.log_event(cycle, "direct", clocked=self.phy.clocked, **direct)
            if self.load_last_cycle:
                self.error("direct command in the cycle after fsw_tim_load")
            field = MRF_NAME.get(direct["mrf"]) if direct["cmd"] == MRW else None
            per_channel = (out["init_busy"] and field in ("VREF_DQ", "VREF_CA")) or \
                (out["cat_status"] & 1 and field == "VREF_DQ")
            if direct["mrv"] != direct["mrv1"] and not per_channel:
                self.error(f"direct command {direct} with a value per channel")
            self.check_direct(cycle, direct)
            for chan, name in enumerate(("mrv", "mrv1")):
                self.dram_command(chan, cycle, direct["cmd"], direct["rank"], direct["mrf"],
                                  direct[name], "direct")

        # Channel answers of this cycle come from the state before it
        answers = [self.chan[c].outputs(cycle, out) for c in range(2)]
        accepts = [self.chan[c].step(cycle, out, direct) for c in range(2)]
        self.chan_answers = answers
        dut.chan_seq_accept.value = accepts[0] | (accepts[1] << 1)
        dut.chan_pullin_done.value = answers[0]["pulled"] | (answers[1]["pulled"] << 1)
        dut.chan_ref_quiet.value = answers[0]["quiet"] | (answers[1]["quiet"] << 1)
        dut.chan_tim_idle.value = answers[0]["idle"] | (answers[1]["idle"] << 1)
        dut.chan_drained.value = answers[0]["drained"] | (answers[1]["drained"] << 1)
        dut.chan_prea_ready.value = answers[0]["prea"] | (answers[1]["prea"] << 2)
        dut.chan_mr_ready.value = answers[0]["mr"] | (answers[1]["mr"] << 2)
        dut.chan_rank_closed.value = answers[0]["closed"] | (answers[1]["closed"] << 2)
        self.load_last_cycle = bool(out["tim_load"])

        # Training engines and the register block's training fields
        engines = [engine.step(out) for engine in self.engine]
        dut.chan_cat_session_end.value = engines[0]["session_end"] | (
            engines[1]["session_end"] << 1)
        dut.chan_cat_rank_done.value = engines[0]["done"] | (engines[1]["done"] << 1)
        dut.chan_cat_rank_fail.value = engines[0]["fail"] | (engines[1]["fail"] << 1)
        dut.chan_cat_res_vref.value = engines[0]["vref"] | (engines[1]["vref"] << 7)
        dut.chan_cat_attempt_fail.value = engines[0]["attempt_fail"] | (
            engines[1]["attempt_fail"] << 1)
        dut.chan_ref_margin_ok.value = engines[0]["margin"] | (engines[1]["margin"] << 1)
        self.engine_out_prev = self.engine_out
        self.engine_out = engines
        for chan, engine in enumerate(engines):
            if engine["done"] and not self.engine_out_prev[chan]["done"]:
                self.log_event(cycle, "engine_done", chan=chan, fail=engine["fail"])
            if engine["attempt_fail"]:
                self.log_event(cycle, "attempt_fail", chan=chan, rank=self.engine[chan].rank)
            lost = engine["done"] and not engine["margin"]
            if out["cat_run"] and ((engine["session_end"] and not engine["done"]) or lost):
                self.log_event(cycle, "margin_stop", chan=chan)
        if out["cat_run"] and (self.phy.clocked != self.train_sp or out["req"] == 0 and
                               self.phy.clocked is None):
            self.error(f"fsw_cat_run high while SP{self.phy.clocked} is clocked")
        if out["cat_commit"]:
            self.commit(out["cat_sp"], out["cat_rank"], [e["fail"] for e in engines])
        dut.cfg_cat_trained.value = sum(int(self.trained(sp)) << sp for sp in range(4))
        dut.cfg_cat_needs.value = self.needs
        # PHY
        ack, ready, tag = self.phy.step(cycle, out["req"], out["req_sp"])
        dut.phy_freq_ack.value = ack
        dut.phy_freq_ready.value = ready
        dut.phy_freq_ready_sp.value = tag
        if out["traffic_en"] and (out["req"] or self.phy.clocked is None):
            self.error("traffic enabled with a request up or the clock changing")
        if out["traffic_en"] and out["init_done"] and self.phy.clocked != out["run_sp"]:
            self.error(f"traffic at SP{self.phy.clocked} with the timing of SP{out['run_sp']}")

        # Register views and pulses
        self.drive_views()
        dut.regs_fsw_req.value = 0
        dut.regs_init_start.value = 0
        if "req" in self.pulse:
            dut.regs_fsw_req.value = 1
            dut.cfg_fsw_target.value = self.pulse["req"]
            self.log_event(cycle, "request", target=self.pulse["req"])
        dut.regs_cat_start.value = 0
        if "cat" in self.pulse:
            dut.regs_cat_start.value = 1
            dut.cfg_cat_target.value = self.pulse["cat"]
            self.log_event(cycle, "cat_request", target=self.pulse["cat"])
        if "init" in self.pulse:
            dut.regs_init_start.value = 1
            self.log_event(cycle, "init_start")
        self.pulse = {}
        self.prev = out

        # A changed clock starts half its period after this falling edge
        if self.pending_clock is not None:
            clock = self.pending_clock
            self.pending_clock = None
            await Timer(self.period_ps // 2, unit="ps")
            clock.start(start_high=True)

    def check_direct(self, cycle, direct):
        cmd, rank = direct["cmd"], direct["rank"]
        if cmd not in (PREA, MRW, ZQSTART, ZQLATCH, CBTENTER, CBTEXIT):
            self.error(f"direct command {cmd}")
        if self.out["init_busy"] or self.ignore_checks:
            return
        training = self.out["cat_status"] & 1
        session_write = training and cmd == MRW and MRF_NAME.get(direct["mrf"]) in (
            "FSP_WR",) + MR_FIELDS
        if cmd in (CBTENTER, CBTEXIT) and not training:
            self.error(f"CBT command {cmd} outside a training")
        if cmd in (CBTENTER, CBTEXIT, MRW) and training and \
                self.phy.clocked != self.out["run_sp"]:
            self.error(f"session command {cmd} while SP{self.phy.clocked} is clocked")
        if cmd not in (PREA, CBTENTER, CBTEXIT) and not session_write and \
                not (cmd == MRW and MRF_NAME.get(direct["mrf"]) == "FSP_OP"):
            self.error(f"direct command {cmd} field {direct['mrf']} outside initialization")
        if self.out["traffic_en"]:
            self.error(f"direct command {cmd} with traffic enabled")
        ranks = (0, 1) if self.cfg["two_ranks"] else (0,)
        for chan in self.chan:
            kind = "prea_gap" if cmd == PREA else "mr_gap"
            start = chan.legal_from(rank, kind, cycle - 1)
            if cycle < start:
                self.error(f"direct command {cmd} to channel {chan.index} rank {rank} in cycle "
                           f"{cycle}, legal from {start}")
            if cmd == PREA and not chan.drained_state(cycle - 1):
                self.error(f"PREA before channel {chan.index} is drained")
            if cmd in (MRW, CBTENTER):
                for other in ranks:
                    if not chan.closed_at(other, cycle, cycle - 1):
                        self.error(f"FSP-OP before channel {chan.index} rank {other} is closed "
                                   "and past tRPab")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            await self.step()
            if condition(self):
                return self.cycle
        raise BenchError(f"{what} not within {limit} cycles (cycle {self.cycle})")
