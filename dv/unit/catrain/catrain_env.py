# =============================================================================
# catrain_env.py : sequencer and PHY stand-ins with port checks
# =============================================================================

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from pdm_tb import catref
from pdm_tb.eye import mix

# -----------------------------------------------------------------------------
# Observation bus of the unit top, low bit first
# -----------------------------------------------------------------------------
OBS_VREF        = 0
OBS_PATTERN     = 7
OBS_RANK        = 13
OBS_VALID       = 14
OBS_DELAY       = 15
OBS_DELAY_VALID = 21
OBS_WIDTH       = 22
OBS_RES_VREF    = 28
OBS_RES_TAP     = 35
OBS_FAIL        = 41
OBS_DONE        = 42
OBS_END         = 43
OBS_ATTEMPT     = 44

# Cycles past the settle, pattern and return time of a point after which a
# stop on the margin must have shown as cat_session_end
STOP_SLACK = 16

MAX_ERRORS = 20


class Observed:
    def __init__(self):
        self.points = []
        self.result = None
        self.sessions = 0
        self.empty_sessions = 0
        self.stops = 0
        self.cycles = 0
        # Points sent before each cat_attempt_fail pulse
        self.attempt_fails = []


# -----------------------------------------------------------------------------
# Sequencer stand-in
# -----------------------------------------------------------------------------
class Policy:
    """How the sequencer stand-in drives run and the refresh margin.

    stop_range draws the cycle of a session at which the margin runs out,
    glitch is the chance per cycle of a margin dip of one to three cycles,
    and low_start the chance that a session begins with the margin out.
    The first low_first sessions of a training always begin with it out.
    abort_after drops run inside the point that follows that many patterns,
    as a handshake time-out would, and the PHY loses the samples in flight.
    """

    def __init__(self, stop_range=None, glitch=0.0, low_start=0.0, exit_range=(1, 4),
                 gap_range=(2, 30), start_range=(1, 5), abort_after=None, low_first=0):
        self.abort_after = abort_after
        self.low_first = low_first
        self.stop_range = stop_range
        self.glitch = glitch
        self.low_start = low_start
        self.exit_range = exit_range
        self.gap_range = gap_range
        self.start_range = start_range


UNINTERRUPTED = Policy()


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class CatEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.falling = FallingEdge(dut.clk)
        self.obs = dut.tb_obs
        self.now = 0
        self.errors = []
        self.driven = {}
        self.latency = 2
        self.jitter = 0
        self.delay_held = 0
        self.last_training = None
        self.cfg = catref.SweepConfig()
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
        self.run_prev = 0
        self.start_prev = 0
        self.returns = deque()
        self.drop_samples = False
        self.last_return = -1
        self.last_pattern = -1
        self.tap_state = (0, 0)
        self.tap_change = -1
        self.code_state = 0
        self.code_change = -1
        self.last_high = -1
        self.last_low = -1
        self.low_since = None
        self.end_prev = 0
        self.done_prev = 0
        self.attempt_prev = 0
        self.result_prev = None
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
        self.drive("cfg_vref_min", cfg.vref_min)
        self.drive("cfg_vref_max", cfg.vref_max)
        self.drive("cfg_vref_step", cfg.vref_step)
        self.drive("cfg_tap_step", cfg.tap_step)
        self.drive("cfg_min_width", cfg.min_width)
        self.drive("cfg_vref_settle", cfg.vref_settle)
        self.drive("cfg_delay_settle", cfg.delay_settle)
        self.drive("cfg_patterns", cfg.patterns)

    def drive_inputs(self, sample_valid=0, sample=0):
        self.drive("fsw_cat_start", self.start)
        self.drive("fsw_cat_rank", self.rank)
        self.drive("fsw_cat_run", self.run)
        self.drive("ref_margin_ok", self.margin)
        self.drive("phy_ca_sample_valid", sample_valid)
        self.drive("phy_ca_sample", sample)

    async def begin(self, cfg):
        Clock(self.dut.clk, 10, unit="ns").start()
        self.configure(cfg)
        self.drive("rst_n", 0)
        self.drive_inputs()
        for _ in range(5):
            await self.falling
        self.drive("rst_n", 1)
        await self.falling
        self.now = 0
        self.check_reset_outputs()

    async def reset(self, cycles=3):
        """Assert the asynchronous reset between clock edges and release it."""
        self.drive("rst_n", 0)
        self.clear_state()
        self.drive_inputs()
        for _ in range(cycles):
            await self.falling
            self.now += 1
            self.check_reset_outputs()
        self.drive("rst_n", 1)
        await self.falling
        self.now += 1
        self.check_reset_outputs()

    def check_reset_outputs(self):
        obs = int(self.obs.value)
        for name, bit in (("phy_ca_valid", OBS_VALID), ("cat_session_end", OBS_END),
                          ("cat_rank_done", OBS_DONE), ("cat_delay_valid", OBS_DELAY_VALID)):
            if (obs >> bit) & 1:
                self.error(f"{name} high in reset")

    async def idle(self, cycles):
        """Cycles with run low, in which no pattern may appear."""
        for _ in range(cycles):
            await self.step()

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self):
        await self.falling
        self.now += 1
        obs = int(self.obs.value)
        self.observe(self.now, obs)
        if self.training is not None:
            self.training.decide(self.now, obs)
        sample_valid = 0
        sample = 0
        if self.returns and self.returns[0][0] == self.now:
            sample = self.returns.popleft()[1]
            sample_valid = 1
        self.run_prev = self.run
        self.start_prev = self.start
        if self.margin:
            self.last_high = self.now
            self.low_since = None
        else:
            self.last_low = self.now
            if self.low_since is None:
                self.low_since = self.now
        self.drive_inputs(sample_valid, sample)

    def observe(self, n, obs):
        cfg = self.cfg
        training = self.training
        valid = (obs >> OBS_VALID) & 1
        end = (obs >> OBS_END) & 1
        done = (obs >> OBS_DONE) & 1
        tap_state = ((obs >> OBS_DELAY_VALID) & 1, (obs >> OBS_DELAY) & 0x3F)
        code = (obs >> OBS_VREF) & 0x7F

        # Changes of tap and code
        if tap_state != self.tap_state:
            self.tap_state = tap_state
            self.tap_change = n
        if code != self.code_state:
            self.code_state = code
            self.code_change = n

        if valid:
            self.pattern(n, obs, tap_state, code)
        if tap_state[0] and not self.run_prev:
            self.delay_held += 1

        # Session end
        if end:
            if not self.run_prev:
                self.error("cat_session_end high although run was low in the cycle before")
            if not self.end_prev:
                self.session_end_rise(n, done)
        elif self.end_prev and self.run_prev:
            self.error("cat_session_end fell while run was high")

        # Stop on the margin
        if (self.run_prev and not end and self.low_since is not None and training is not None
                and not training.end_seen):
            bound = (max(cfg.vref_settle, cfg.delay_settle) + cfg.patterns + self.latency
                     + self.jitter + STOP_SLACK)
            if n - self.low_since > bound:
                self.error(f"margin low since cycle {self.low_since} and no session end")
                self.low_since = None

        # Failed first attempt
        attempt = (obs >> OBS_ATTEMPT) & 1
        if attempt:
            if training is None:
                self.error("cat_attempt_fail with no training")
            else:
                training.observed.attempt_fails.append(len(training.points))
            if self.attempt_prev:
                self.error("cat_attempt_fail high for more than one cycle")
            if done:
                self.error("cat_attempt_fail with cat_rank_done high")
        self.attempt_prev = attempt

        # Rank done and results
        result = ((obs >> OBS_FAIL) & 1, (obs >> OBS_RES_TAP) & 0x3F,
                  (obs >> OBS_RES_VREF) & 0x7F, (obs >> OBS_WIDTH) & 0x3F)
        if done:
            if not self.done_prev:
                if training is not None:
                    training.rank_done(n, result)
                else:
                    self.error("cat_rank_done rose with no training")
            elif result != self.result_prev:
                self.error(f"results changed while cat_rank_done held: {self.result_prev} "
                           f"to {result}")
            if training is not None and training.done_cycle is not None and self.run_prev:
                if not end and n - training.done_cycle > 4:
                    self.error("rank done without cat_session_end")
        elif self.done_prev and not self.start_prev:
            self.error("cat_rank_done fell without a start")
        if self.start_prev and done:
            self.error("cat_rank_done still high the cycle after a start")
        self.result_prev = result
        self.done_prev = done
        self.end_prev = end

    def pattern(self, n, obs, tap_state, code):
        cfg = self.cfg
        training = self.training
        tap = tap_state[1]
        pattern = (obs >> OBS_PATTERN) & 0x3F
        rank = (obs >> OBS_RANK) & 1
        if training is None:
            self.error("pattern with no training")
            return
        if not self.run_prev:
            self.error("pattern sent while run was low")
        if training.end_seen:
            self.error("pattern sent after cat_session_end")
        if rank != self.rank:
            self.error(f"pattern for rank {rank}, training rank {self.rank}")
        if not tap_state[0]:
            self.error("pattern sent with cat_delay_valid low")
        if not cfg.patterns:
            self.error("pattern sent with PATTERNS 0")
            return

        index = training.sequence % cfg.patterns
        if index == 0:
            window = training.prev_point_last if training.prev_point_last is not None \
                else training.session_rise
            if self.last_high < window:
                self.error("point started although the margin was low since the last point")
            training.window_start = window
            training.points.append((tap, code))
            if training.first_pattern_of_session:
                need = max(cfg.vref_settle, cfg.delay_settle)
                if n - training.session_rise < need:
                    self.error(f"first pattern {n - training.session_rise} cycles after run rose, "
                               f"settle {need}")
                training.first_pattern_of_session = False
                training.rise_slack.append(n - training.session_rise - need)
            quiet_from = self.last_return + 1
            for change, settle, name in ((self.tap_change, cfg.delay_settle, "tap"),
                                         (self.code_change, cfg.vref_settle, "code")):
                if change > self.last_pattern:
                    quiet = n - max(change, quiet_from)
                    if quiet < settle:
                        self.error(f"{name} change at {change} followed by {quiet} quiet cycles "
                                   f"before a pattern, settle {settle}")
                    training.settle_slack[name].append(quiet - settle)
        else:
            if n != self.last_pattern + 1:
                self.error(f"pattern {index} of a point {n - self.last_pattern} cycles after "
                           "the one before")
            if training.points and training.points[-1] != (tap, code):
                self.error(f"pattern {index} of point {training.points[-1]} sent at {(tap, code)}")

        # Sample return
        sequence = training.sequence
        training.sequence += 1
        self.last_pattern = n
        if index == cfg.patterns - 1:
            training.prev_point_last = n
        if self.drop_samples:
            return
        passed = training.oracle(tap, code, index, sequence)
        sample = pattern if passed else pattern ^ (1 + mix(sequence) % 63)
        due = n + self.latency + (self.rng.randint(0, self.jitter) if self.jitter else 0)
        due = max(due, self.last_return + 1)
        self.returns.append((due, sample))
        self.last_return = due

    def session_end_rise(self, n, done):
        training = self.training
        if training is None:
            self.error("cat_session_end with no training")
            return
        if self.last_return >= n:
            self.error("cat_session_end with a pattern in flight")
        if self.cfg.patterns and training.sequence % self.cfg.patterns:
            self.error("cat_session_end inside a point")
        if not done:
            window = training.window_start if training.window_start is not None \
                else training.session_rise
            if self.last_low < window:
                self.error("session ended with neither the margin out nor the training done")
            training.observed.stops += 1
        training.end_seen = True

    # -------------------------------------------------------------------------
    # One training of one rank
    # -------------------------------------------------------------------------
    async def train(self, rank, oracle, policy=UNINTERRUPTED, budget=None, cut=None):
        """Run the training of rank to its end and return what was seen.

        cut(training, cycle) may end the run early, and the training is then
        left as it stands for a reset.
        """
        training = Training(self, rank, oracle, policy)
        self.training = training
        if budget is None:
            budget = self.budget(policy)
        start = self.now
        while not training.finished:
            await self.step()
            if cut is not None and cut(training, self.now):
                training.observed.cycles = self.now - start
                self.last_training = training
                self.training = None
                return training.observed
            if self.now - start > budget:
                self.error(f"cycle watchdog: training not ended after {budget} cycles")
                break
        training.observed.cycles = self.now - start
        await self.idle(8)
        self.last_training = training
        self.training = None
        return training.observed

    def budget(self, policy):
        cfg = self.cfg
        codes = max(len(cfg.codes()), 1)
        points = 2 * (codes * len(cfg.coarse_taps()) + catref.TAPS)
        per_point = (cfg.patterns + self.latency + self.jitter + cfg.vref_settle
                     + cfg.delay_settle + STOP_SLACK)
        sessions = 1 if policy.stop_range is None else points
        return 2000 + points * per_point + sessions * 200


class Training:
    def __init__(self, env, rank, oracle, policy):
        self.env = env
        self.rank = rank
        self.oracle = oracle
        self.policy = policy
        self.observed = Observed()
        self.points = self.observed.points
        self.sequence = 0
        self.state = "start"
        self.timer = 0
        self.stop_at = None
        self.glitch_until = -1
        self.session_rise = env.now
        self.prev_point_last = None
        self.window_start = None
        self.first_pattern_of_session = False
        self.end_seen = False
        self.done_cycle = None
        self.finished = False
        self.rise_slack = []
        self.settle_slack = {"tap": [], "code": []}

    def rank_done(self, n, result):
        self.done_cycle = n
        self.observed.result = result

    def decide(self, n, obs):
        """Set the stand-in sequencer's run, start and margin for cycle n."""
        env = self.env
        policy = self.policy
        rng = env.rng
        end = (obs >> OBS_END) & 1
        env.start = 0

        if self.state == "start":
            env.drop_samples = False
            env.rank = self.rank
            env.start = 1
            env.run = 0
            env.margin = 1
            self.timer = rng.randint(*policy.start_range)
            self.state = "before"
        elif self.state == "before":
            self.timer -= 1
            if self.timer <= 0:
                self.rise(n, rng)
        elif self.state == "running":
            if (policy.abort_after is not None and self.sequence >= policy.abort_after
                    and self.sequence % env.cfg.patterns):
                env.run = 0
                env.returns.clear()
                env.drop_samples = True
                env.last_return = n
                self.state = "ended"
                self.timer = 20
            elif end:
                self.timer = rng.randint(*policy.exit_range)
                self.state = "leaving"
            elif env.margin == 1 and self.stop_at is not None and n >= self.stop_at:
                env.margin = 0
            elif self.stop_at is None or n < self.stop_at:
                if n < self.glitch_until:
                    env.margin = 0
                elif policy.glitch and rng.random() < policy.glitch:
                    env.margin = 0
                    self.glitch_until = n + rng.randint(1, 3)
                else:
                    env.margin = 1
        elif self.state == "leaving":
            self.timer -= 1
            if self.timer <= 0:
                env.run = 0
                if self.done_cycle is not None:
                    self.state = "ended"
                    self.timer = 4
                else:
                    self.state = "between"
                    self.timer = rng.randint(*policy.gap_range)
        elif self.state == "between":
            self.timer -= 1
            if self.timer == 1:
                env.margin = 1
            if self.timer <= 0:
                self.rise(n, rng)
        elif self.state == "ended":
            env.margin = 1
            self.timer -= 1
            if self.timer <= 0:
                self.finished = True

    def rise(self, n, rng):
        env = self.env
        policy = self.policy
        env.run = 1
        self.state = "running"
        self.session_rise = n
        self.prev_point_last = None
        self.window_start = None
        self.first_pattern_of_session = True
        self.end_seen = False
        self.glitch_until = -1
        self.observed.sessions += 1
        if self.observed.sessions <= policy.low_first or (
                policy.low_start and rng.random() < policy.low_start):
            env.margin = 0
            self.stop_at = n
            self.observed.empty_sessions += 1
        elif policy.stop_range is not None:
            env.margin = 1
            self.stop_at = n + rng.randint(*policy.stop_range)
        else:
            env.margin = 1
            self.stop_at = None
