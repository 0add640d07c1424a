# =============================================================================
# dqtrain_env.py : sequencer, timing, refresh, PHY and device stand-ins
# =============================================================================

import random
from collections import Counter, deque
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from pdm_tb import dqeye
from pdm_tb.catref import SweepConfig

# -----------------------------------------------------------------------------
# Observation bus of the unit top, low bit first
# -----------------------------------------------------------------------------
OBS_FIELDS = [
    ("cmd_valid", 1), ("cmd", 4), ("cmd_rank", 1), ("mrf", 4), ("mrv", 8), ("wl_pulse", 1),
    ("pullin", 1), ("lane_valid", 1), ("wl", 12), ("wr", 12), ("rd", 12), ("rd_vref", 14),
    ("osc_req", 1), ("done", 1), ("fail", 1), ("attempt", 1), ("fail_step", 2),
    ("fail_lane", 1),
]
RES_FIELDS = [("wl", 12), ("wr", 12), ("rd", 12), ("rd_vref", 14), ("vref_dq", 7), ("base", 16)]


def layout(fields):
    out = {}
    bit = 0
    for name, width in fields:
        out[name] = (bit, (1 << width) - 1)
        bit += width
    return out


OBS = layout(OBS_FIELDS)
RES = layout(RES_FIELDS)


def unpack(value, fields):
    return {name: (value >> bit) & mask for name, (bit, mask) in fields.items()}


def lanes(value, width):
    mask = (1 << width) - 1
    return [value & mask, (value >> width) & mask]


# Command and field codes of the interface specification
CMD_MRW = 8
CMD_MPC = 14
MRF_VREF_DQ = 4
MRF_WR_LEV = 9
MRF_RD_PAT_A = 10
MRF_RD_PAT_B = 11
MPC_RDDQ_CAL = 0
MPC_WR_FIFO = 1
MPC_RD_FIFO = 2
MPC_NAMES = {0: "RDDQ_CAL", 1: "WR_FIFO", 2: "RD_FIFO", 3: "OSC_START", 4: "OSC_STOP"}
MRF_NAMES = {4: "VREF_DQ", 9: "WR_LEV", 10: "RD_PAT_A", 11: "RD_PAT_B"}

# Command classes of the permits
MR = "mr"
RD = "rd"
WR = "wr"

# A read's last beat must arrive within this many cycles of its command.
READ_WINDOW = 63
MAX_ERRORS = 20


# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class DqtConfig:
    lev_samples: int = 2
    lev_run: int = 4
    lev_settle: int = 4
    delay_settle: int = 16
    vref_settle: int = 16
    rd_vref_min: int = 0
    rd_vref_max: int = 127
    rd_vref_step: int = 4
    tap_step: int = 4
    min_width: int = 12
    wr_vref_min: int = 0
    wr_vref_max: int = 127
    wr_vref_step: int = 4
    patterns: int = 1
    rd_pat_a: int = 0x5A
    rd_pat_b: int = 0x00

    def read_sweep(self):
        return SweepConfig(vref_min=self.rd_vref_min, vref_max=self.rd_vref_max,
                           vref_step=self.rd_vref_step, tap_step=self.tap_step,
                           min_width=self.min_width, patterns=self.patterns,
                           vref_settle=self.vref_settle, delay_settle=self.delay_settle)

    def write_sweep(self):
        return SweepConfig(vref_min=self.wr_vref_min, vref_max=self.wr_vref_max,
                           vref_step=self.wr_vref_step, tap_step=self.tap_step,
                           min_width=self.min_width, patterns=self.patterns,
                           vref_settle=self.vref_settle, delay_settle=self.delay_settle)


@dataclass
class Timing:
    """Minimum cycles from a command of one class to the next of another.
    A waiting refresh goes only ref_gap cycles after the trainer's last
    command, so the trainer must hold every command, those inside a point
    and a leveling exit with the margin in too, until the refresh has gone."""

    gaps: dict = field(default_factory=lambda: {
        (MR, MR): 6, (MR, RD): 6, (MR, WR): 6, (RD, MR): 6, (RD, RD): 4, (RD, WR): 8,
        (WR, MR): 8, (WR, RD): 10, (WR, WR): 4})
    read_latency: int = 8
    beat_gap: float = 0.0
    wl_latency: int = 4
    osc_latency: int = 40
    ref_gap: int = 16

    @classmethod
    def random(cls, rng):
        gaps = {(a, b): rng.randint(4, 14) for a in (MR, RD, WR) for b in (MR, RD, WR)}
        return cls(gaps=gaps, read_latency=rng.randint(2, 24), beat_gap=rng.choice((0, 0, 0.3)),
                   wl_latency=rng.randint(1, 8), osc_latency=rng.randint(4, 80),
                   ref_gap=rng.randint(15, 30))


@dataclass
class Policy:
    """How the sequencer and refresh stand-ins behave during a training.

    pending is the chance per cycle that a refresh starts to wait, cut_range
    the leveling cycles after which the refresh margin runs out, recover_range
    the cycles after the leveling exit until it is back. run_drop is the
    chance per cycle that fsw_dqt_run falls for drop_range cycles. With
    tap_refresh a refresh starts to wait as the last sample of each leveling
    tap returns and is held for tap_hold cycles, so it is still waiting when
    the exit after the last tap is decided."""

    pending: float = 0.0
    cut_range: tuple = None
    recover_range: tuple = (4, 40)
    run_drop: float = 0.0
    drop_range: tuple = (1, 30)
    pullin_range: tuple = (1, 20)
    tap_refresh: bool = False
    tap_hold: tuple = (6, 16)


QUIET = Policy()


@dataclass
class Lanes:
    """Eyes and leveling edges of the rank under training."""

    read: list
    write: list
    edges: list


def random_lanes(rng):
    return Lanes([dqeye.random_read_eye(rng) for _ in range(2)], list(dqeye.random_write_eyes(rng)),
                 [dqeye.random_edge(rng) for _ in range(2)])


# -----------------------------------------------------------------------------
# Outcome of one training
# -----------------------------------------------------------------------------
@dataclass
class Observed:
    done: bool = False
    failed: bool = False
    fail_step: int = 0
    fail_lane: int = 0
    results: dict = None
    attempts: int = 1
    attempt_fails: list = field(default_factory=list)
    # Per attempt and lane: tap -> samples of the last full burst
    samples: list = field(default_factory=lambda: [[{}, {}]])
    bursts: list = field(default_factory=lambda: [[]])
    cuts: int = 0
    entries: int = 0
    drops: int = 0
    cycles: int = 0
    baseline: int = None
    baseline_requests: int = 0
    points: dict = field(default_factory=lambda: {"read": 0, "write": 0})


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class DqtEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.falling = FallingEdge(dut.clk)
        self.now = 0
        self.errors = []
        self.stats = Counter()
        self.driven = {}
        self.cfg = DqtConfig()
        self.timing = Timing()
        self.policy = QUIET
        self.lanes = None
        # Baseline requests still to be answered by the tracker giving up
        self.base_fails = 0
        self.clear_state()

    def error(self, text):
        if len(self.errors) < MAX_ERRORS:
            self.dut._log.error("cycle %d: %s", self.now, text)
        self.errors.append(f"cycle {self.now}: {text}")

    def clear_state(self):
        self.start = 0
        self.rank = 0
        self.run = 0
        self.margin = 1
        self.pending = 0
        self.pending_prev = 0
        # A refresh of the leveling rank itself, which waits for the exit
        self.pending_own = False

        # Refreshes raised at the end of a leveling tap
        self.pending_hold = 0
        self.tap_refresh_at = None
        self.last_refresh = -100

        self.pending_low_seen = True
        self.pullin_done = 0
        self.pullin_timer = None
        self.run_prev = 0
        self.margin_prev = 1
        self.tap_margin = 1
        self.changes = {"wl": None, "wr": None, "rd": None, "rd_vref": None, "vref_dq": None,
                        "run": None}
        self.history = deque(maxlen=8)
        self.last_accept = -100
        self.last_trainer = -100
        self.pending_since = 0
        self.acc_next = 0
        self.beats = deque()
        self.last_beat = -1
        self.lines_due = deque()
        self.levels = deque()
        self.count_due = None
        self.base_fail_due = None
        self.in_lev = [False, False]
        self.pat_a = [self.rng.randrange(256), self.rng.randrange(256)]
        self.pat_b = [self.rng.randrange(256), self.rng.randrange(256)]
        self.vref_dq = [0, 0]
        self.fifo = [[0, 0, 0, 0], [0, 0, 0, 0]]
        self.point_reads = 0
        self.point_phase_wr = False
        self.stale_until = -1
        self.burst_tap = None
        self.burst_len = 0
        self.last_pulse = -10
        self.lev_entry = None
        self.cut_at = None
        self.margin_low_since = None
        self.recover_at = None
        self.prev = None
        self.training = None

    # -------------------------------------------------------------------------
    # Drive and reset
    # -------------------------------------------------------------------------
    def drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def configure(self, cfg):
        self.cfg = cfg
        for name, value in cfg.__dict__.items():
            self.drive("cfg_" + name, value)

    async def begin(self, cfg=DqtConfig(), timing=None):
        Clock(self.dut.clk, 10, unit="ns").start()
        self.configure(cfg)
        if timing is not None:
            self.timing = timing
        self.drive("rst_n", 0)
        self.drive_inputs()
        for _ in range(5):
            await self.falling
        self.drive("rst_n", 1)
        await self.falling
        self.now = 0
        self.check_idle("after reset")

    async def reset(self, cycles=3):
        """Assert the asynchronous reset between clock edges and release it."""
        self.drive("rst_n", 0)
        self.clear_state()
        self.drive_inputs()
        for _ in range(cycles):
            await self.falling
            self.now += 1
            self.check_idle("in reset")
        self.drive("rst_n", 1)
        await self.falling
        self.now += 1
        self.check_idle("after reset")

    def check_idle(self, when):
        obs = unpack(int(self.dut.tb_obs.value), OBS)
        for name in ("cmd_valid", "wl_pulse", "pullin", "lane_valid", "osc_req", "done",
                     "attempt"):
            if obs[name]:
                self.error(f"{name} high {when}")

    def drive_inputs(self, beat=None, level=None, count=None, base_fail=0):
        self.drive("fsw_dqt_start", self.start)
        self.drive("fsw_dqt_rank", self.rank)
        self.drive("fsw_dqt_run", self.run)
        self.drive("ref_margin_ok", self.margin)
        self.drive("ref_pending", self.pending)
        self.drive("ref_pullin_done", self.pullin_done)
        self.drive("tim_mr_ready", (self.ready(MR) << 1) | self.ready(MR))
        self.drive("tim_mpc_rd_ready", self.ready(RD))
        self.drive("tim_mpc_wr_ready", self.ready(WR))
        self.drive("dfi_acc_valid", self.acc_next)
        self.drive("dfi_train_rd_valid", int(beat is not None))
        self.drive("dfi_train_rd_data", beat if beat is not None else 0)
        self.drive("phy_wl_valid", int(level is not None))
        self.drive("phy_wl_level", level if level is not None else 0)
        self.drive("drift_count_valid", int(count is not None))
        self.drive("drift_count", count if count is not None else 0)
        self.drive("drift_base_fail", base_fail)

    # -------------------------------------------------------------------------
    # Timing permits
    # -------------------------------------------------------------------------
    def ready(self, cls):
        """Permit seen in cycle now, as the timing engine gives it: a command
        accepted two cycles later meets every rule against the commands up
        to now - 2."""
        for when, before in self.history:
            if when <= self.now - 2 and self.now + 2 - when < self.timing.gaps[(before, cls)]:
                return 0
        return 1

    def slack(self, cls, n):
        """Cycles by which a command at n clears its tightest rule."""
        return min((n - when - self.timing.gaps[(before, cls)] for when, before in self.history),
                   default=None)

    def legal(self, cls, n):
        for when, before in self.history:
            if n - when < self.timing.gaps[(before, cls)]:
                return False
        return True

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self):
        await self.falling
        self.now += 1
        n = self.now
        obs = unpack(int(self.dut.tb_obs.value), OBS)
        training = self.training

        # Sequencer stand-in: start, run and the refresh signals of cycle n
        self.start = 0
        if training is not None:
            training.decide(n)
        self.refresh(n, obs)

        # Outputs of cycle n. The port is read before run of cycle n is
        # driven, so it shows what the trainer presents, and the command or
        # pulse goes out only while run is high. The bound checker holds the
        # rule that nothing is presented after a cycle with run low.
        sent = obs["cmd_valid"] and self.run
        pulse = obs["wl_pulse"] and self.run
        self.settings = (lanes(obs["wl"], 6), lanes(obs["wr"], 6), lanes(obs["rd"], 6),
                         lanes(obs["rd_vref"], 7)) if obs["lane_valid"] else None
        if self.prev is not None:
            self.lane_changes(n, obs)
        if sent:
            self.command(n, obs)
        if pulse:
            self.pulse(n, obs)
        elif self.burst_len:
            self.burst_end()
        if training is not None:
            training.observe(n, obs)
        elif obs["done"] and not (self.prev or {}).get("done", 0):
            self.error("dqt_rank_done rose with no training")

        # Refresh command in a cycle the trainer leaves free. Refresh keeps
        # every command of a leveling rank out of its pick, so a refresh that
        # waits during leveling is of the other rank and goes, except the
        # leveling rank's own refresh raised by the end of the margin.
        held = self.pending_own and self.in_lev[self.rank]
        acc = 0
        if sent:
            acc = 1
            self.last_accept = n
        elif (self.pending and not held and n >= self.pending_hold
              and n - self.last_accept >= 4 and n - self.last_trainer >= self.timing.ref_gap
              and not obs["cmd_valid"]):
            acc = 1
            self.last_accept = n
            self.last_refresh = n
            self.pending = 0
            self.pending_own = False
            self.history.append((n, MR))
            if self.point_reads or self.point_phase_wr:
                self.stats["refresh_in_point"] += 1
        self.acc_next = acc

        # A refresh waits at most one point, since the trainer leaves it the
        # slot between points.
        if not self.pending or held:
            self.pending_since = n
        elif n - self.pending_since > self.pending_bound():
            self.error(f"refresh waiting since cycle {self.pending_since}")
            self.pending_since = n

        # Returns due in cycle n
        beat = None
        if self.beats and self.beats[0][0] <= n:
            beat = self.beats.popleft()[1]
        level = None
        if self.levels and self.levels[0][0] <= n:
            level = self.levels.popleft()[1]
        count = None
        if self.count_due is not None and self.count_due[0] <= n:
            count = self.count_due[1]
            self.count_due = None
            if training is not None:
                training.observed.baseline = count
        base_fail = 0
        if self.base_fail_due is not None and self.base_fail_due <= n:
            base_fail = 1
            self.base_fail_due = None
        # A refresh that starts to wait with the last sample of a tap
        if (level is not None and not self.levels and self.policy.tap_refresh
                and self.in_lev[self.rank] and not self.pending):
            self.pending = 1
            self.pending_hold = n + self.rng.randint(*self.policy.tap_hold)
            self.tap_refresh_at = n
        while self.lines_due and self.lines_due[0] <= n:
            self.lines_due.popleft()
            if not self.lines_due and self.point_reads == 0:
                self.pending_low_seen = False

        if obs["osc_req"]:
            if training is None:
                self.error("dqt_osc_req with no training")
            else:
                # Each baseline run starts from its own pull-in, released
                # before the run, so no pull-in refresh lands on its stop.
                if not training.baseline_pulled_in:
                    self.error("oscillator baseline asked before refresh was pulled in")
                if obs["pullin"]:
                    self.error("oscillator baseline asked with the pull-in still requested")
                training.baseline_pulled_in = False
                training.observed.baseline_requests += 1
            if self.base_fails:
                self.base_fails -= 1
                self.base_fail_due = n + self.timing.osc_latency
            else:
                self.count_due = (n + self.timing.osc_latency, self.rng.randrange(1 << 16))

        self.run_prev = self.run
        self.margin_prev = self.margin
        self.pending_prev = self.pending
        if not self.pending:
            self.pending_low_seen = True
        self.prev = obs
        self.drive_inputs(beat, level, count, base_fail)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    # -------------------------------------------------------------------------
    # Refresh stand-in: pending, margin and pull-in
    # -------------------------------------------------------------------------
    def refresh(self, n, obs):
        policy = self.policy
        training = self.training
        if obs["pullin"]:
            if self.pullin_timer is None:
                self.pullin_timer = n + self.rng.randint(*policy.pullin_range)
            self.pullin_done = int(n >= self.pullin_timer)
            if self.pullin_done and training is not None:
                training.session_pulled_in = True
                training.baseline_pulled_in = True
        else:
            self.pullin_timer = None
            self.pullin_done = 0
        if not self.pending and policy.pending and self.rng.random() < policy.pending:
            self.pending = 1

        # The margin runs out inside a leveling session and is back some
        # cycles after its exit, once refresh has gone.
        if self.in_lev[self.rank]:
            if self.cut_at is None and policy.cut_range is not None:
                self.cut_at = n + self.rng.randint(*policy.cut_range)
            if self.cut_at is not None and n >= self.cut_at and self.margin:
                self.margin = 0
                self.pending = 1
                self.pending_own = True
                self.margin_low_since = n
                if training is not None:
                    training.observed.cuts += 1
        elif not self.margin:
            if self.recover_at is None:
                self.recover_at = n + self.rng.randint(*policy.recover_range)
            if n >= self.recover_at and not self.pending:
                self.margin = 1
                self.recover_at = None
                self.cut_at = None
                self.margin_low_since = None

        if self.margin_low_since is not None and self.in_lev[self.rank]:
            cfg = self.cfg
            bound = (cfg.lev_settle + max(cfg.lev_samples, 1) + self.timing.wl_latency
                     + 2 * max(self.timing.gaps.values()) + 24)
            if n - self.margin_low_since > bound:
                self.error(f"refresh margin out since cycle {self.margin_low_since} and the "
                           "rank is still in leveling")
                self.margin_low_since = None

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------
    def command(self, n, obs):
        cmd, mrf, mrv = obs["cmd"], obs["mrf"], obs["mrv"]
        training = self.training
        rank = obs["cmd_rank"]
        name = f"MRW {MRF_NAMES.get(mrf, mrf)}={mrv}" if cmd == CMD_MRW else \
            f"MPC {MPC_NAMES.get(mrf, mrf)}" if cmd == CMD_MPC else f"command {cmd}"
        if training is None:
            self.error(f"{name} with no training")
            return
        exit_lev = cmd == CMD_MRW and mrf == MRF_WR_LEV and mrv == 0
        if rank != self.rank and not (exit_lev and self.in_lev[rank]):
            self.error(f"{name} to rank {rank}, training rank {self.rank}")
        if n - self.last_accept < 4:
            self.error(f"{name} {n - self.last_accept} cycles after the last accepted command")
        self.last_trainer = n
        if not obs["lane_valid"]:
            self.error(f"{name} with dqt_lane_valid low")
        if cmd == CMD_MRW:
            cls = MR
        elif cmd == CMD_MPC and mrf in (MPC_RDDQ_CAL, MPC_RD_FIFO):
            cls = RD
        elif cmd == CMD_MPC and mrf == MPC_WR_FIFO:
            cls = WR
        else:
            self.error(f"{name}: not a command of the trainer")
            return
        if not self.legal(cls, n):
            self.error(f"{name} without its permit")
        if self.slack(cls, n) == 0:
            self.stats["tight"] += 1
        self.history.append((n, cls))

        # Leveling accepts nothing but its own exit.
        if self.in_lev[rank] and not exit_lev:
            self.error(f"{name} while the rank is in write leveling")
        # Only an exit decided with the margin out goes ahead of refresh.
        if self.pending_prev and not (exit_lev and not self.margin_prev):
            self.error(f"{name} while a refresh was waiting")

        if cmd == CMD_MRW:
            self.mode_register(n, rank, mrf, mrv, name, obs)
        elif cls == WR:
            self.point_command(n, True)
            self.write_fifo(rank, mrv)
        else:
            self.point_command(n, mrf == MPC_RD_FIFO)
            self.read_line(n, rank, mrf)

    def mode_register(self, n, rank, mrf, mrv, name, obs):
        cfg = self.cfg
        training = self.training
        if mrf == MRF_WR_LEV:
            if mrv not in (0, 1):
                self.error(f"{name}: value")
            if mrv == 1:
                if self.in_lev[rank]:
                    self.error("leveling entered twice")
                if not self.margin:
                    self.error("leveling entered with the refresh margin out")
                if not training.session_pulled_in:
                    self.error("leveling entered without a pull-in since the last session")
                # The pull-in is held up to the entry, so a wait before the
                # entry cannot raise the debt that the first tap starts from.
                if not obs["pullin"]:
                    self.error("leveling entered with the pull-in released")
                training.session_pulled_in = False
                self.in_lev[rank] = True
                self.tap_margin = self.margin_prev
                training.baseline_pulled_in = False
                self.lev_entry = n
                training.observed.entries += 1
            else:
                if not self.in_lev[rank]:
                    self.error("leveling exit outside leveling")
                if self.levels:
                    self.error("leveling left with samples in flight")
                # A refresh that went six or more cycles after it started to
                # wait was still waiting when the exit could first be decided.
                if (self.tap_refresh_at is not None
                        and self.last_refresh >= self.tap_refresh_at + 6):
                    self.stats["exit_behind_refresh"] += 1
                self.tap_refresh_at = None
                self.in_lev[rank] = False
                self.margin_low_since = None
        elif mrf == MRF_RD_PAT_A:
            if mrv != cfg.rd_pat_a:
                self.error(f"{name}, RD_PAT_A is {cfg.rd_pat_a:#x}")
            self.pat_a[rank] = mrv
        elif mrf == MRF_RD_PAT_B:
            if mrv != cfg.rd_pat_b:
                self.error(f"{name}, RD_PAT_B is {cfg.rd_pat_b:#x}")
            self.pat_b[rank] = mrv
        elif mrf == MRF_VREF_DQ:
            if not cfg.wr_vref_min <= mrv <= cfg.wr_vref_max:
                self.error(f"{name} outside WR_VREF_MIN to WR_VREF_MAX")
            if self.beats and n > self.stale_until:
                self.error(f"{name} with reads in flight")
            self.vref_dq[rank] = mrv
            self.changes["vref_dq"] = n
            training.vref_writes.append(mrv)
        else:
            self.error(f"{name}: not a field of the trainer")

    def point_command(self, n, write):
        """Point boundaries: PATTERNS reads or pairs make one point. Its first
        command waits out the settle times of the lane settings it uses."""
        if self.point_reads or self.point_phase_wr:
            return
        if not self.pending_low_seen:
            self.error("point started while a refresh waited since the last point")
        cfg = self.cfg
        delay, code = ("wr", "vref_dq") if write else ("rd", "rd_vref")
        for name, settle in ((delay, cfg.delay_settle), (code, cfg.vref_settle),
                             ("run", cfg.vref_settle + cfg.delay_settle)):
            change = self.changes[name]
            if change is not None and n - change <= settle:
                self.error(f"point started {n - change} cycles after a change of {name}, "
                           f"settle {settle}")

    def write_fifo(self, rank, seed):
        if self.point_phase_wr:
            self.error("two WR_FIFO without a RD_FIFO between them")
        self.point_phase_wr = True
        line = dqeye.fifo_line(seed)
        failing = []
        if self.settings is not None:
            wr = self.settings[1]
            failing = [lane for lane in range(2)
                       if not self.lanes.write[lane].passes(wr[lane], self.vref_dq[rank])]
        self.fifo[rank] = dqeye.corrupt_line(line, failing, self.rng)
        self.training.seeds.append(seed)

    def read_line(self, n, rank, operation):
        cfg = self.cfg
        if operation == MPC_RD_FIFO:
            if not self.point_phase_wr:
                self.error("RD_FIFO without a WR_FIFO before it in its pair")
            self.point_phase_wr = False
            line = self.fifo[rank]
            self.training.observed.points["write"] += 1
        else:
            line = dqeye.rddq_cal_line(self.pat_a[rank], self.pat_b[rank])
            self.training.observed.points["read"] += 1
        failing = [0, 1]
        if self.settings is not None:
            rd, vref = self.settings[2], self.settings[3]
            failing = [lane for lane in range(2)
                       if not self.lanes.read[lane].passes(rd[lane], vref[lane])]
        line = dqeye.corrupt_line(line, failing, self.rng)
        self.point_reads += 1
        if self.point_reads >= max(cfg.patterns, 1):
            self.point_reads = 0

        # Beats in order, after the read latency, with idle cycles at random
        due = max(n + self.timing.read_latency, self.last_beat + 1)
        for beat in line:
            while self.timing.beat_gap and self.rng.random() < self.timing.beat_gap:
                due += 1
            due = max(due, self.last_beat + 1)
            if due > n + READ_WINDOW:
                due = max(n + READ_WINDOW, self.last_beat + 1)
            self.beats.append((due, beat))
            self.last_beat = due
            due += 1
        self.lines_due.append(self.last_beat)

    # -------------------------------------------------------------------------
    # Leveling pulses
    # -------------------------------------------------------------------------
    def pulse(self, n, obs):
        training = self.training
        rank = self.rank
        if training is None:
            self.error("leveling pulse with no training")
            return
        if not self.in_lev[rank]:
            self.error("leveling pulse outside leveling")
        if self.settings is None:
            self.error("leveling pulse with dqt_lane_valid low")
            return
        wl = self.settings[0]
        if wl[0] != wl[1]:
            self.error(f"leveling lanes at taps {wl}, expected one tap for both")
        tap = wl[0]
        if n != self.last_pulse + 1:
            # First pulse of a tap
            if self.burst_len:
                self.burst_end()
            if not self.tap_margin:
                self.error("leveling tap started with the refresh margin out")
            settle = self.cfg.lev_settle
            for change, what in ((self.lev_entry, "leveling entry"),
                                 (self.changes["wl"], "leveling delay change")):
                if change is not None and n - change <= settle:
                    self.error(f"first pulse of a tap {n - change} cycles after the {what}, "
                               f"LEV_SETTLE {settle}")
            bursts = training.observed.bursts[-1]
            last = bursts[-1] if bursts else None
            allowed = {0} if last is None else {last[0] + 1} | ({last[0]} if not last[1] else
                                                               set())
            if training.drops_since_burst:
                allowed |= {last[0]} if last is not None else set()
            if tap not in allowed:
                self.error(f"leveling tap {tap} after tap {last}, expected one of {allowed}")
            bursts.append([tap, False])
            training.drops_since_burst = False
            self.burst_tap = tap
            self.burst_len = 0
            self.burst_samples = [[], []]
        self.burst_len += 1
        self.last_pulse = n
        levels = [self.lanes.edges[lane].sample(wl[lane], self.rng) for lane in range(2)]
        for lane in range(2):
            self.burst_samples[lane].append(levels[lane])
        due = max(n + self.timing.wl_latency, self.levels[-1][0] + 1 if self.levels else 0)
        self.levels.append((due, levels[0] | (levels[1] << 1)))

    def burst_end(self):
        training = self.training
        if training is None:
            self.burst_len = 0
            return
        full = self.burst_len == max(self.cfg.lev_samples, 1)
        if self.burst_len > max(self.cfg.lev_samples, 1):
            self.error(f"{self.burst_len} pulses at one tap, LEV_SAMPLES {self.cfg.lev_samples}")
        bursts = training.observed.bursts[-1]
        if full:
            bursts[-1][1] = True
            for lane in range(2):
                training.observed.samples[-1][lane][self.burst_tap] = self.burst_samples[lane]
        self.burst_len = 0

    # -------------------------------------------------------------------------
    # Lane fields
    # -------------------------------------------------------------------------
    def lane_changes(self, n, obs):
        prev = self.prev
        if obs["lane_valid"] and not prev["lane_valid"]:
            self.changes["run"] = n
        for name in ("wl", "wr", "rd", "rd_vref"):
            if obs[name] != prev[name] or (obs["lane_valid"] and not prev["lane_valid"]):
                self.changes[name] = n
        # A tap starts at its delay change, with the settle time
        if obs["wl"] != prev["wl"]:
            self.tap_margin = self.margin_prev
        if not (obs["lane_valid"] and prev["lane_valid"]) or n <= self.stale_until:
            return
        for name in ("wr", "rd", "rd_vref"):
            if obs[name] != prev[name] and (self.lines_due or self.beats or self.point_reads
                                            or self.point_phase_wr):
                self.error(f"lane field {name} changed inside a point")
        if obs["wl"] != prev["wl"] and self.levels:
            self.error("leveling delay changed with samples in flight")

    # -------------------------------------------------------------------------
    # One training of one rank
    # -------------------------------------------------------------------------
    async def train(self, rank, lanes, policy=QUIET, budget=None, cut=None, switch=None):
        """Run one rank's training to its end and return what was seen.

        cut(training, cycle) may end the run early, for a reset. switch(env,
        attempt) is called as each attempt after the first begins."""
        self.policy = policy
        self.lanes = lanes
        training = Training(self, rank, policy, switch)
        self.training = training
        if budget is None:
            budget = self.budget(policy)
        start = self.now
        while not training.finished:
            await self.step()
            if cut is not None and cut(training, self.now):
                training.observed.cycles = self.now - start
                self.training = None
                return training.observed
            if self.now - start > budget:
                self.error(f"cycle watchdog: training not ended after {budget} cycles")
                break
        training.observed.cycles = self.now - start
        await self.idle(4)
        self.training = None
        self.last = training
        return training.observed

    def pending_bound(self):
        cfg = self.cfg
        timing = self.timing
        line = 2 * max(timing.gaps.values()) + timing.read_latency + READ_WINDOW
        return (timing.ref_gap + 2 * max(cfg.patterns, 1) * line + cfg.vref_settle
                + cfg.delay_settle + 64)

    def budget(self, policy):
        cfg = self.cfg
        timing = self.timing
        per_line = max(timing.gaps.values()) * 2 + timing.read_latency + 16
        points = 0
        for sweep in (cfg.read_sweep(), cfg.write_sweep()):
            points += len(sweep.codes()) * len(sweep.coarse_taps()) + 64
        per_point = per_line * 2 * max(cfg.patterns, 1) + cfg.vref_settle + cfg.delay_settle + 8
        level = 64 * (cfg.lev_settle + max(cfg.lev_samples, 1) + timing.wl_latency + 8)
        budget = 2000 + timing.osc_latency + level + points * per_point
        if policy.cut_range is not None or policy.run_drop:
            budget *= 3
        return 2 * budget


class Training:
    def __init__(self, env, rank, policy, switch):
        self.env = env
        self.rank = rank
        self.policy = policy
        self.switch = switch
        self.observed = Observed()
        self.state = "start"
        self.timer = 0
        self.finished = False
        self.done_cycle = None
        self.vref_writes = []
        self.seeds = []
        self.drops_since_burst = False
        self.start_cycle = None
        self.session_pulled_in = False
        self.baseline_pulled_in = False

    def decide(self, n):
        """Start and run of cycle n."""
        env = self.env
        policy = self.policy
        rng = env.rng
        if self.state == "start":
            env.rank = self.rank
            env.start = 1
            self.start_cycle = n
            # Whatever an abandoned training left in flight is not its own.
            env.stale_until = max(env.last_beat, env.levels[-1][0] if env.levels else -1)
            env.point_reads = 0
            env.point_phase_wr = False
            env.burst_len = 0
            env.pending_low_seen = True
            env.run = 0
            self.timer = rng.randint(1, 4)
            self.state = "before"
        elif self.state == "before":
            self.timer -= 1
            if self.timer <= 0:
                env.run = 1
                self.state = "running"
        elif self.state == "running":
            if self.done_cycle is not None:
                self.timer = rng.randint(1, 6)
                self.state = "leaving"
            elif policy.run_drop and rng.random() < policy.run_drop:
                env.run = 0
                self.timer = rng.randint(*policy.drop_range)
                self.state = "dropped"
                self.observed.drops += 1
                self.drops_since_burst = True
                env.point_reads = 0
                env.point_phase_wr = False
        elif self.state == "dropped":
            self.timer -= 1
            if self.timer <= 0:
                env.run = 1
                self.state = "running"
        elif self.state == "leaving":
            self.timer -= 1
            if self.timer <= 0:
                env.run = 0
                self.state = "ended"
                self.timer = 4
        elif self.state == "ended":
            self.timer -= 1
            if self.timer <= 0:
                self.finished = True

    def observe(self, n, obs):
        env = self.env
        observed = self.observed
        prev = env.prev or {}

        # The start takes effect at the end of its cycle, so the outputs of the
        # training before are still seen in it.
        if self.start_cycle is None or n <= self.start_cycle:
            return
        if n == self.start_cycle + 1:
            prev = {}
            if obs["done"]:
                env.error("dqt_rank_done still high the cycle after a start")
        if obs["attempt"]:
            if prev.get("attempt"):
                env.error("dqt_attempt_fail high for more than one cycle")
            observed.attempt_fails.append((obs["fail_step"], obs["fail_lane"], n))
            if len(observed.attempt_fails) > 2:
                env.error("more than two failed attempts")
            if len(observed.attempt_fails) == 1:
                if obs["done"]:
                    env.error("first dqt_attempt_fail with dqt_rank_done high")
                observed.attempts += 1
                self.session_pulled_in = False
                self.baseline_pulled_in = False
                observed.samples.append([{}, {}])
                observed.bursts.append([])
                if self.switch is not None:
                    self.switch(env, observed.attempts)
            elif not (obs["done"] and obs["fail"]):
                env.error("second dqt_attempt_fail without dqt_rank_done and dqt_rank_fail")
        if obs["done"]:
            if not prev.get("done"):
                self.done_cycle = n
                observed.done = True
                observed.failed = bool(obs["fail"])
                observed.fail_step = obs["fail_step"]
                observed.fail_lane = obs["fail_lane"]
                observed.results = unpack(int(env.dut.tb_res.value), RES)
                if env.in_lev[self.rank]:
                    env.error("rank done with the rank left in leveling")
                if env.lines_due or env.beats:
                    env.error("rank done with reads in flight")
            else:
                results = unpack(int(env.dut.tb_res.value), RES)
                if obs["fail"] != prev.get("fail") or results != observed.results:
                    env.error("results or fail changed while dqt_rank_done held")
        elif prev.get("done") and not self.state == "start":
            env.error("dqt_rank_done fell without a start")
        if obs["fail"] and not obs["done"]:
            env.error("dqt_rank_fail without dqt_rank_done")
