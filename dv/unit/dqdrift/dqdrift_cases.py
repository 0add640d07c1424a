# =============================================================================
# dqdrift_cases.py : cocotb cases of the drift tracker
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREA, CMD_REFPB, CMD_REFAB = 1, 2, 3, 4, 5, 6, 7
CMD_MRW, CMD_MRR, CMD_ZQSTART, CMD_ZQLATCH, CMD_MPC = 8, 9, 10, 11, 14
MPC_OSC_START, MPC_OSC_STOP = 3, 4
MRF_OSC_LO, MRF_OSC_HI = 12, 13
SRC_REF, SRC_DRIFT = 0, 1

# Commands of other sources drawn in the contention cases
OTHER_CMDS = (CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREA, CMD_REFPB, CMD_REFAB, CMD_MRW,
              CMD_MRR, CMD_ZQSTART, CMD_ZQLATCH)
BUS_CMDS = (CMD_RD, CMD_WR, CMD_MRR, CMD_MPC)
# Commands that place no rule on an MRW or MRR of their rank
NARROW_CMDS = (CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREA, CMD_REFPB, CMD_ZQSTART)
ROW_CMDS = NARROW_CMDS

# Accept of OSC_START to the accept of the same rank's periodic start after a due
DUE_TO_START = 4
MIN_RUN = 4

# Late runs in a row after which a rank keeps its correction until its next due,
# or its baseline fails
LATE_RUNS_MAX = 4
# Cycles from the late OSC_STOP that gives a baseline up to the latest pulse
BASE_FAIL_WITHIN = 4


def correction(count, base, tpc):
    """The interface formula, computed here from Python integers."""
    corr = ((count - base) * tpc) >> 4
    return max(-128, min(127, corr))


def signed8(value):
    return value - 256 if value & 0x80 else value


def new_delay(trained, rank, corr):
    lanes = []
    for lane in range(2):
        tap = (trained >> (6 * (2 * rank + lane))) & 0x3F
        lanes.append(max(0, min(63, tap + corr)))
    return lanes[0] | (lanes[1] << 6)


class Measurement:
    def __init__(self, rank, train, start, count):
        self.rank = rank
        self.train = train
        self.start = start
        self.count = count
        self.steps = [("start", start)]
        self.least = None
        self.dropped = False
        self.late = False
        self.hi_response = None


# -----------------------------------------------------------------------------
# Environment: DFI, timing and sequencer stand-in with a reference check
# -----------------------------------------------------------------------------
class DriftEnv:
    def __init__(self, dut, seed, two_ranks=1, contention=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.contention = contention
        self.other_cmds = OTHER_CMDS
        self.other_below = False
        self.permit_chance = 0.6 if contention else 1.0
        self.other_chance = 0.35 if contention else 0.0
        self.ref_mrr_chance = 0.01
        self.window_max = 12
        self.resp_latency = (3, 20)
        self.cfg = dict(drift_en=1, two_ranks=two_ranks, interval=900, run=40, tmrw=4,
                        tpc=16, limit=8, trained=0, base=[0x4000, 0x4000])
        # Spacing model of the timing engine's permits, or None for random ones
        self.spacing = None
        self.spacing_log = []
        self.stop_block = 0
        self.permit_hold = False
        self.late_row = [0, 0]
        self.give_up = [False, False]
        self.gave_up = []
        self.base_fail_wait = None
        self.base_failed = []
        self.traffic = 0
        self.load_now = 0
        self.osc_req = 0
        self.dqt_rank = 0
        self.errors = []
        self.history = []
        self.responses = []
        self.runs = {}
        self.meas_list = []
        self.results = []
        self.train_wanted = []
        self.window_done = None
        self.upd_model = 0
        self.upd_value = None
        self.measured = [0, 0]
        self.corr = [0, 0]
        self.pending_due = [0, 0]
        self.due_log = [[], []]
        self.run_count = 0
        self.last_upd = 0
        self.count_draw = None
        self.in_reset = False

    # Clock, reset and watchdog ---------------------------------------------
    async def start(self, watchdog=400_000):
        dut = self.dut
        self._idle_inputs()
        dut.rst_n.value = 1
        dut.clk.value = 0
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        await Timer(2, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self._after_reset()
        cocotb.start_soon(self._watchdog(watchdog))

    async def _watchdog(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"cycle watchdog: test still running after {cycles} cycles")

    def _idle_inputs(self):
        dut = self.dut
        for name in ("fsw_traffic_en", "fsw_tim_load", "dqt_osc_req", "fsw_dqt_rank",
                     "dfi_acc_valid", "dfi_acc_cmd", "dfi_acc_rank", "dfi_drift_accept",
                     "dfi_mrr_valid", "dfi_mrr_src", "dfi_mrr_value", "dfi_upd_done"):
            getattr(dut, name).value = 0
        dut.tim_osc_ready.value = 3
        dut.tim_mrr_ready.value = 3
        self._drive_cfg()

    def _drive_cfg(self):
        dut, cfg = self.dut, self.cfg
        dut.cfg_drift_en.value = cfg["drift_en"]
        dut.cfg_two_ranks.value = cfg["two_ranks"]
        dut.cfg_interval.value = cfg["interval"]
        dut.cfg_run.value = cfg["run"]
        dut.cfg_tmrw.value = cfg["tmrw"]
        dut.cfg_tpc.value = cfg["tpc"] & 0xFF
        dut.cfg_limit.value = cfg["limit"]
        dut.cfg_trained_wr.value = cfg["trained"]
        dut.cfg_baseline.value = cfg["base"][0] | (cfg["base"][1] << 16)

    def _after_reset(self):
        # After reset the interval count is spent, so the first running cycle
        # makes every rank due.
        self.responses = []
        self.runs = {}
        self.window_done = None
        self.upd_model = 0
        self.upd_value = None
        self.measured = [0, 0]
        self.corr = [0, 0]
        self.pending_due = [0, 0]
        self.late_row = [0, 0]
        self.give_up = [False, False]
        self.base_fail_wait = None
        # tMRW of the last timing load, all ones from reset
        self.tmrw_loaded = 0xFF
        self.run_count = self.cfg["interval"] - 1

    def ranks_used(self):
        return [0, 1] if self.cfg["two_ranks"] else [0]

    # Plan ------------------------------------------------------------------
    def randomize_cfg(self, run=None, interval=None, limit=None):
        rng = self.rng
        cfg = self.cfg
        cfg["tpc"] = rng.randrange(-128, 128)
        cfg["limit"] = rng.randrange(0, 128) if limit is None else limit
        cfg["trained"] = rng.getrandbits(24)
        cfg["base"] = [rng.getrandbits(16), rng.getrandbits(16)]
        if run is not None:
            cfg["run"] = run
        if interval is not None:
            cfg["interval"] = interval

    def draw_count(self, rank):
        if self.count_draw is not None:
            return self.count_draw(self, rank)
        base = self.cfg["base"][rank]
        return max(0, min(0xFFFF, base + self.rng.randrange(-400, 401)))

    def run_length(self):
        """The run that an OSC_START accepted now must have."""
        return max(self.cfg["run"], MIN_RUN, self.tmrw_loaded)

    def spaced_permits(self, cycle):
        """Permits of the timing engine for an accept two cycles from now,
        from the tracker's own accepts up to two cycles back: OSC_START and
        OSC_STOP need tMRW after an MPC and tMRR after an MRR, and an MRR
        needs tMRD after an MPC and tMRR after an MRR."""
        rule = self.spacing
        osc = mrr = 0
        for rank in (0, 1):
            since = {CMD_MPC: None, CMD_MRR: None}
            for when, cmd, who in reversed(self.spacing_log):
                if when > cycle - 2 or who != rank or since.get(cmd, 0) is not None:
                    continue
                since[cmd] = cycle + 2 - when
            mpc, read = since[CMD_MPC], since[CMD_MRR]
            after_mrr = read is None or read >= rule["tmrr"]
            if (mpc is None or mpc >= rule["tmrw"]) and after_mrr:
                osc |= 1 << rank
            if (mpc is None or mpc >= rule["tmrd"]) and after_mrr:
                mrr |= 1 << rank
        return osc, mrr

    def blocked_stops(self, cycle):
        """Ranks whose permit is held low until their stop can only be late."""
        blocked = 0
        if self.stop_block:
            for rank, meas in self.runs.items():
                if len(meas.steps) == 1 and cycle <= meas.start + meas.least + self.stop_block:
                    blocked |= 1 << rank
        return blocked

    # One cycle -------------------------------------------------------------
    async def step(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle

        # Inputs of this cycle
        self._drive_cfg()
        dut.fsw_traffic_en.value = self.traffic
        dut.fsw_tim_load.value = self.load_now
        dut.dqt_osc_req.value = self.osc_req
        dut.fsw_dqt_rank.value = self.dqt_rank
        if self.osc_req:
            # Every baseline request counts its own late runs
            self.late_row[self.dqt_rank] = 0
        if self.spacing is not None:
            osc, mrr = self.spaced_permits(cycle)
        else:
            osc = 3 if rng.random() < self.permit_chance else rng.getrandbits(2)
            mrr = 3 if rng.random() < self.permit_chance else rng.getrandbits(2)
        osc &= ~self.blocked_stops(cycle) & 3
        if self.permit_hold:
            osc = mrr = 0
        dut.tim_osc_ready.value = osc
        dut.tim_mrr_ready.value = mrr

        response = None
        if self.responses and self.responses[0][0] == cycle:
            response = self.responses.pop(0)
        elif not self.in_reset and rng.random() < self.ref_mrr_chance:
            response = (cycle, SRC_REF, rng.getrandbits(8))
            if self.responses and self.responses[0][0] == cycle + 1:
                response = None
        if response is not None:
            dut.dfi_mrr_valid.value = 1
            dut.dfi_mrr_src.value = response[1]
            dut.dfi_mrr_value.value = response[2]
        else:
            dut.dfi_mrr_valid.value = 0
            dut.dfi_mrr_src.value = rng.getrandbits(1)
            dut.dfi_mrr_value.value = rng.getrandbits(8)

        done = int(self.window_done == cycle)
        dut.dfi_upd_done.value = done

        # Accept of this cycle: another source first, then the tracker
        await Timer(1, unit="ns")
        presented = int(dut.drift_cmd_valid.value)
        cmd = int(dut.drift_cmd.value)
        cmd_rank = int(dut.drift_cmd_rank.value)
        cmd_mrf = int(dut.drift_cmd_mrf.value)
        # A source below the tracker takes only the cycles it leaves
        other = rng.random() < self.other_chance and not (self.other_below and presented)
        accept = None
        if other:
            acc = (rng.choice(self.other_cmds), rng.getrandbits(1))
            dut.dfi_drift_accept.value = 0
        elif presented:
            acc = (cmd, cmd_rank)
            accept = (cmd, cmd_mrf, cmd_rank)
            dut.dfi_drift_accept.value = 1
        else:
            acc = None
            dut.dfi_drift_accept.value = 0
        dut.dfi_acc_valid.value = int(acc is not None)
        dut.dfi_acc_cmd.value = acc[0] if acc else rng.getrandbits(4)
        dut.dfi_acc_rank.value = acc[1] if acc else rng.getrandbits(1)

        outputs = {name: int(getattr(dut, name).value) for name in (
            "drift_upd_req", "drift_upd_rank", "drift_upd_delay", "drift_measured",
            "drift_count_valid", "drift_count_rank", "drift_count", "drift_corr",
            "drift_limit", "drift_base_fail")}
        record = dict(cycle=cycle, osc=osc, mrr=mrr, acc=acc, accept=accept,
                      presented=presented, traffic=self.traffic, load=self.load_now,
                      done=done, **outputs)
        self.history.append(record)
        self._model(record, response)
        self.load_now = 0
        self.osc_req = 0

    # Reference model -------------------------------------------------------
    def _error(self, text):
        if len(self.errors) < 30:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def _model(self, rec, response):
        if self.in_reset:
            return
        cycle = rec["cycle"]
        cfg = self.cfg
        running = self.traffic and cfg["drift_en"]

        # Due events: each load and every INTERVAL running cycles after it
        if rec["load"]:
            self.run_count = 0
            self.tmrw_loaded = cfg["tmrw"]
            for rank in self.ranks_used():
                self._due(rank, cycle)
        elif running:
            self.run_count += 1
            if self.run_count >= max(cfg["interval"], 1):
                self.run_count = 0
                for rank in self.ranks_used():
                    self._due(rank, cycle)

        # Commands presented only with traffic, except the trainer's own
        if rec["presented"] and not self.traffic:
            if not self.train_wanted and not any(run.train for run in self.runs.values()):
                self._error("tracker command presented with traffic stopped")

        if rec["accept"] is not None:
            self.spacing_log = self.spacing_log[-8:] + [(cycle, rec["accept"][0],
                                                         rec["accept"][2])]
            self._accepted(rec)

        # Drop: traffic low in any cycle up to three after the last response
        # ends a periodic measurement without a result.
        if not self.traffic:
            for rank, meas in list(self.runs.items()):
                if meas.train:
                    continue
                if meas.hi_response is None or cycle <= meas.hi_response + 3:
                    meas.dropped = True
                    del self.runs[rank]

        # Results
        self._results(rec)

        # Window model
        if rec["done"]:
            self.window_done = None
            self.upd_model = 0
        if rec["load"]:
            self.measured = [0, 0]
            self.corr = [0, 0]
            self.late_row = [0, 0]
            self.give_up = [False, False]

    def _due(self, rank, cycle):
        self.pending_due[rank] = 1
        self.due_log[rank].append((cycle, self.traffic))

    @property
    def meas(self):
        """The oldest measurement in progress, or None."""
        if not self.runs:
            return None
        return min(self.runs.values(), key=lambda run: run.start)

    def _accepted(self, rec):
        cycle = rec["cycle"]
        cmd, mrf, rank = rec["accept"]
        self._check_spacing(rec)
        if (cmd == CMD_MRR and any(self.give_up)) or (cmd == CMD_MPC and
                                                      mrf == MPC_OSC_START and
                                                      self.give_up[rank]):
            self._error(f"command {cmd}/{mrf} to rank {rank} before the measured flag of a "
                        f"rank that gave up, {self.give_up}")
        if cmd == CMD_MPC and mrf == MPC_OSC_START:
            if rank in self.runs:
                self._error(f"OSC_START while a measurement of rank {rank} runs")
            train = bool(self.train_wanted) and not self.traffic
            if train:
                want = self.train_wanted.pop(0)
                if want != rank:
                    self._error(f"trainer asked for rank {want}, rank {rank} measured")
            else:
                if rank not in self.ranks_used():
                    self._error(f"OSC_START to unused rank {rank}")
                if not self.pending_due[rank]:
                    self._error(f"OSC_START to rank {rank} with no measurement due")
                self.pending_due[rank] = 0
            meas = Measurement(rank, train, cycle, self.draw_count(rank))
            meas.least = self.run_length()
            self.runs[rank] = meas
            self.meas_list.append(meas)
            return
        meas = self.runs.get(rank)
        if meas is None:
            self._error(f"command {cmd}/{mrf} to rank {rank} outside a measurement")
            return
        names = [name for name, _ in meas.steps]
        if cmd == CMD_MPC and mrf == MPC_OSC_STOP and names == ["start"]:
            meas.steps.append(("stop", cycle))
            gap = cycle - meas.start
            least = meas.least
            if gap < least or (not self.contention and not self.stop_block and gap != least):
                self._error(f"OSC_STOP {gap} cycles after OSC_START, run {least}")
            if gap != least:
                self.late_row[rank] += 1
            else:
                self.late_row[rank] = 0
            if gap != least:
                # A late run is never read. Its rank is measured again, and
                # after four late runs in a row it keeps its correction, or
                # its baseline is given up.
                meas.late = True
                del self.runs[rank]
                if self.late_row[rank] >= LATE_RUNS_MAX:
                    self.late_row[rank] = 0
                    if meas.train:
                        self.base_fail_wait = (cycle, rank)
                    else:
                        self.give_up[rank] = True
                elif meas.train:
                    self.train_wanted.insert(0, rank)
                else:
                    self.pending_due[rank] = 1
            return
        if cmd == CMD_MRR and any(names == ["start"] for names in
                                  ([n for n, _ in run.steps] for run in self.runs.values())):
            self._error(f"MRR of rank {rank} while an oscillator still runs")
        if cmd == CMD_MRR and mrf == MRF_OSC_LO and names == ["start", "stop"]:
            meas.steps.append(("lo", cycle))
            self._respond(cycle, meas.count & 0xFF)
        elif cmd == CMD_MRR and mrf == MRF_OSC_HI and names == ["start", "stop", "lo"]:
            meas.steps.append(("hi", cycle))
            meas.hi_response = self._respond(cycle, meas.count >> 8)
        else:
            self._error(f"command {cmd}/{mrf} out of order after {names}")

    def _respond(self, cycle, value):
        answer = cycle + self.rng.randrange(*self.resp_latency)
        if self.responses:
            answer = max(answer, self.responses[-1][0] + 1)
        self.responses.append((answer, SRC_DRIFT, value))
        return answer

    def _check_spacing(self, rec):
        # Permit two cycles back, and no conflicting accept in the three before
        cycle = rec["cycle"]
        cmd, _, rank = rec["accept"]
        back = {r["cycle"]: r for r in self.history[-5:]}
        early = back.get(cycle - 2)
        if early is None:
            return
        permit = early["mrr"] if cmd == CMD_MRR else early["osc"]
        if not (permit >> rank) & 1:
            self._error(f"command {cmd} to rank {rank} without its permit two cycles before")
        for past in range(cycle - 3, cycle):
            prior = back.get(past)
            if prior is None or prior["acc"] is None:
                continue
            other, other_rank = prior["acc"]
            if other_rank == rank and other not in NARROW_CMDS:
                self._error(f"command {cmd} {cycle - past} cycles after rank command {other}")
            if cmd == CMD_MRR and other in BUS_CMDS:
                self._error(f"MRR {cycle - past} cycles after bus command {other}")

    def _results(self, rec):
        cfg = self.cfg
        cycle = rec["cycle"]
        meas = self.runs.get(rec["drift_count_rank"])
        rise = rec["drift_upd_req"] and not self.upd_model
        if rec["drift_count_valid"]:
            if meas is None or meas.hi_response is None or meas.hi_response > cycle:
                self._error("count valid with no measurement complete")
            else:
                del self.runs[meas.rank]
                self.results.append((cycle, meas))
                if rec["drift_count"] != meas.count or rec["drift_count_rank"] != meas.rank:
                    self._error(f"count {rec['drift_count']:#x} rank {rec['drift_count_rank']}, "
                                f"expected {meas.count:#x} rank {meas.rank}")
                if not meas.train:
                    corr = correction(meas.count, cfg["base"][meas.rank], cfg["tpc"])
                    self.dut._log.debug(f"result rank {meas.rank} count {meas.count:#x} base "
                                        f"{cfg['base'][meas.rank]:#x} tpc {cfg['tpc']} corr {corr}")
                    delay = new_delay(cfg["trained"], meas.rank, corr)
                    self.corr[meas.rank] = corr
                    self.measured[meas.rank] = 1
                    meas.corr = corr
                    if not rise:
                        self._error("periodic result without an update window")
                    elif (rec["drift_upd_rank"], rec["drift_upd_delay"]) != (meas.rank, delay):
                        self._error(f"window rank {rec['drift_upd_rank']} delay "
                                    f"{rec['drift_upd_delay']:#x}, expected rank {meas.rank} "
                                    f"delay {delay:#x} (corr {corr})")
                    if rec["drift_limit"] != int(abs(corr) >= cfg["limit"]):
                        self._error(f"limit pulse {rec['drift_limit']} at corr {corr}, "
                                    f"LIMIT {cfg['limit']}")
                    self.upd_model = 1
                    self.upd_value = (rec["drift_upd_rank"], rec["drift_upd_delay"])
                    self.window_done = cycle + self.rng.randrange(1, self.window_max)
                else:
                    if rise or rec["drift_limit"]:
                        self._error("trainer measurement opened a window or pulsed the limit")
        elif rise or rec["drift_limit"]:
            self._error("window or limit pulse without a result")
        if rec["drift_base_fail"]:
            if self.base_fail_wait is None:
                self._error("baseline given up without four late runs in a row")
            else:
                self.base_failed.append((cycle, self.base_fail_wait[1]))
                self.base_fail_wait = None
        elif self.base_fail_wait is not None and cycle > self.base_fail_wait[0] + \
                BASE_FAIL_WITHIN:
            self._error(f"baseline of rank {self.base_fail_wait[1]} not given up after "
                        f"{LATE_RUNS_MAX} late runs")
            self.base_fail_wait = None
        if rec["drift_upd_req"] != self.upd_model:
            self._error(f"update request {rec['drift_upd_req']}, expected {self.upd_model}")
        elif self.upd_model and (rec["drift_upd_rank"], rec["drift_upd_delay"]) != self.upd_value:
            self._error("update request changed while held")
        # A rank that gave up counts as measured once the runs of its batch are
        # over, which the model takes from the tracker and checks at the next
        # command.
        for rank in (0, 1):
            if self.give_up[rank] and (rec["drift_measured"] >> rank) & 1:
                self.give_up[rank] = False
                self.measured[rank] = 1
                self.gave_up.append((cycle, rank))
        measured = self.measured[0] | (self.measured[1] << 1)
        loose = self.give_up[0] | (self.give_up[1] << 1)
        if (rec["drift_measured"] & ~loose) != (measured & ~loose):
            self._error(f"measured {rec['drift_measured']:#x}, expected {measured:#x}")
        corr = (self.corr[0] & 0xFF) | ((self.corr[1] & 0xFF) << 8)
        if rec["drift_corr"] != corr:
            self._error(f"correction {rec['drift_corr']:#06x}, expected {corr:#06x}")

    # Helpers of the cases ----------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await self.step()

    async def switch(self, **cfg):
        """Traffic stops, the tracker settles, the set point changes and loads."""
        self.traffic = 0
        await self.cycles(8)
        await self.until_idle()
        self.randomize_cfg(**cfg)
        await self.load()

    async def load(self, gap=4):
        """A timing load with traffic stopped, as the sequencer makes it."""
        self.traffic = 0
        await self.cycles(gap)
        self.load_now = 1
        await self.step()
        await self.cycles(2)

    async def until_idle(self, limit=4000):
        for _ in range(limit):
            if not self.runs and not self.upd_model and not self.responses and \
                    not self.train_wanted and self.base_fail_wait is None:
                return
            await self.step()
        raise AssertionError(f"tracker still busy after {limit} cycles, first errors: "
                             f"{self.errors[:3]}")

    def served_dues(self, bound):
        """Every due of a rank in use, with traffic on for bound cycles after it,
        is followed by a start of that rank within bound cycles."""
        starts = {0: [], 1: []}
        for meas in self.meas_list:
            if not meas.train:
                starts[meas.rank].append(meas.start)
        traffic = {rec["cycle"]: rec["traffic"] for rec in self.history}
        missed = []
        checked = 0
        for rank in self.ranks_used():
            for due, _ in self.due_log[rank]:
                window = range(due + 1, due + bound)
                if any(not traffic.get(c, 0) for c in window):
                    continue
                checked += 1
                if not any(due < s < due + bound for s in starts[rank]):
                    missed.append((rank, due))
        return checked, missed

    def finish(self, needs=()):
        counts = self.summary()
        self.dut._log.info(f"summary: {counts}")
        for name in needs:
            assert counts.get(name, 0) > 0, f"no {name} in the run: {counts}"
        assert not self.errors, "\n".join(self.errors)
        return counts

    def summary(self):
        periodic = [m for _, m in self.results if not m.train]
        return dict(
            measurements=len(self.meas_list),
            periodic=len(periodic),
            trainer=len([m for _, m in self.results if m.train]),
            base_failed=len(self.base_failed),
            dropped=len([m for m in self.meas_list if m.dropped]),
            late=len([m for m in self.meas_list if m.late]),
            limit=sum(r["drift_limit"] for r in self.history),
            clamp_high=len([m for m in periodic if m.corr == 127]),
            clamp_low=len([m for m in periodic if m.corr == -128]),
            rank1=len([m for m in periodic if m.rank == 1]),
        )


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqdrift_interval_order(dut):
    # With every permit up and no other source, a rank is started exactly four
    # cycles after it falls due, its OSC_STOP follows by RUN, and the ranks
    # follow each other every INTERVAL cycles.
    env = DriftEnv(dut, 11)
    await env.start()
    for run, interval in ((40, 700), (1, 400), (4, 500), (123, 1500)):
        await env.switch(run=run, interval=interval)
        env.traffic = 1
        await env.cycles(interval * 4 + 50)
    await env.switch()
    traffic = {rec["cycle"]: rec["traffic"] for rec in env.history}
    starts = {m.start for m in env.meas_list if m.rank == 0 and not m.train}
    exact = 0
    for due, _ in env.due_log[0]:
        first = next((c for c in range(due + 1, due + 20) if traffic.get(c, 0)), None)
        if first is None or not all(traffic.get(c, 0) for c in range(first, first + 4)):
            continue
        exact += 1
        if first + DUE_TO_START - 1 not in starts:
            env._error(f"rank 0 due at {due} not started at {first + DUE_TO_START - 1}")
    assert exact > 15, f"only {exact} rank 0 dues with traffic after them"
    checked, missed = env.served_dues(400)
    assert checked > 20 and not missed, f"{checked} dues checked, missed {missed[:5]}"
    counts = env.finish(("periodic", "rank1"))
    assert counts["periodic"] > 30, counts


@cocotb.test()
async def dqdrift_correction_random(dut):
    # Random counts, baselines, TPC, trained delays and LIMIT, each correction
    # and window checked against the formula.
    env = DriftEnv(dut, 12)
    await env.start()
    for _ in range(24):
        await env.switch(run=env.rng.randrange(1, 80), interval=env.rng.randrange(300, 900))
        env.traffic = 1
        await env.cycles(env.rng.randrange(1500, 3000))
    counts = env.finish(("periodic", "rank1", "limit"))
    assert counts["periodic"] > 150, counts


@cocotb.test()
async def dqdrift_clamp_and_limit(dut):
    # Counts at both ends of the range drive the correction into both clamps
    # and the write delays to 0 and 63.
    env = DriftEnv(dut, 13)

    def extreme(env, rank):
        pick = env.rng.random()
        if pick < 0.35:
            return 0xFFFF
        if pick < 0.7:
            return 0
        base = env.cfg["base"][rank]
        return max(0, min(0xFFFF, base + env.rng.randrange(-2000, 2001)))

    env.count_draw = extreme
    await env.start()
    for _ in range(16):
        await env.switch(run=20, interval=400, limit=env.rng.choice((0, 1, 8, 64, 127)))
        env.traffic = 1
        await env.cycles(2500)
    counts = env.finish(("clamp_high", "clamp_low", "limit"))
    assert counts["limit"] > 10, counts


@cocotb.test()
async def dqdrift_quiesce_drop(dut):
    # Traffic stops at a random point of a measurement. Its responses still
    # come back, and neither they nor its count may reach a later result. In
    # every other round the responses are slow and RUN is short, so that the
    # late responses of a dropped measurement reach the next one.
    env = DriftEnv(dut, 14)
    await env.start()
    await env.switch(run=60, interval=300)
    for index in range(60):
        if index % 2:
            env.resp_latency = (30, 90)
            await env.switch(run=env.rng.randrange(1, 8), interval=300)
        else:
            env.resp_latency = (3, 20)
        env.traffic = 1
        # Wait for a periodic measurement, then stop in one of its phases
        for _ in range(2000):
            if env.meas is not None:
                break
            await env.step()
        phase = env.rng.choice(("start", "stop", "lo", "hi"))
        for _ in range(2000):
            meas = env.meas
            if meas is None:
                break
            names = [name for name, _ in meas.steps]
            if phase in names and env.rng.random() < 0.3:
                break
            if meas.hi_response is not None and env.cycle >= meas.hi_response - 1:
                break
            await env.step()
        env.traffic = 0
        await env.cycles(env.rng.randrange(1, 40))
        env.traffic = 1
        await env.cycles(env.rng.randrange(200, 900))
        if index % 2 == 0 and env.rng.random() < 0.3:
            await env.switch(run=env.rng.randrange(1, 90), interval=env.rng.randrange(250, 600))
    counts = env.finish(("dropped", "periodic"))
    assert counts["dropped"] > 30, counts


@cocotb.test()
async def dqdrift_trainer_requests(dut):
    # The trainer asks for baselines with traffic stopped, with tracking on
    # and off. Each gives one count of the asked rank and changes no
    # correction, window or measured flag.
    env = DriftEnv(dut, 15)
    await env.start()
    for index in range(40):
        env.cfg["drift_en"] = int(index % 3 != 0)
        await env.switch(run=env.rng.randrange(1, 200))
        if index % 2:
            env.traffic = 1
            await env.cycles(env.rng.randrange(50, 700))
            env.traffic = 0
            await env.cycles(env.rng.randrange(1, 10))
            await env.until_idle()
        for _ in range(env.rng.randrange(1, 4)):
            env.dqt_rank = env.rng.getrandbits(1)
            env.osc_req = 1
            env.train_wanted.append(env.dqt_rank)
            await env.step()
            await env.until_idle()
            if env.train_wanted:
                env._error("trainer request not served")
                env.train_wanted = []
        env.dqt_rank = env.rng.getrandbits(1)
    counts = env.finish(("trainer",))
    assert counts["trainer"] > 60, counts


@cocotb.test()
async def dqdrift_contention(dut):
    # Permits drop at random and other sources take most cycles. Every
    # accepted command has its permit two cycles before and no conflicting
    # accept in the three cycles before it.
    env = DriftEnv(dut, 16, contention=True)
    await env.start()
    for _ in range(10):
        await env.switch(run=env.rng.randrange(1, 100), interval=env.rng.randrange(800, 1600))
        env.traffic = 1
        await env.cycles(5000)
    checked, missed = env.served_dues(1200)
    assert checked > 10 and not missed, f"{checked} dues checked, missed {missed[:5]}"
    counts = env.finish(("periodic", "rank1"))
    assert counts["periodic"] > 40, counts


@cocotb.test()
async def dqdrift_one_rank(dut):
    # With one rank only rank 0 is measured, and rank 1 stays unmeasured.
    env = DriftEnv(dut, 17, two_ranks=0)
    await env.start()
    for _ in range(6):
        await env.switch(run=30, interval=500)
        env.traffic = 1
        await env.cycles(3000)
    counts = env.finish(("periodic",))
    assert counts["rank1"] == 0 and counts["periodic"] > 25, counts


@cocotb.test()
async def dqdrift_reset_mid_measurement(dut):
    # Reset falls at random points of measurements and windows. The tracker
    # comes back idle, measures nothing until a load or its spent interval,
    # and then runs as from the start.
    env = DriftEnv(dut, 18)
    await env.start()
    resets = 0
    for _ in range(30):
        await env.switch(run=env.rng.randrange(1, 60), interval=env.rng.randrange(300, 700))
        env.traffic = 1
        await env.cycles(env.rng.randrange(5, 200))
        if env.rng.random() < 0.8:
            for _ in range(2000):
                if env.meas is not None:
                    break
                await env.step()
            await env.cycles(env.rng.randrange(0, 2 * env.cfg["run"] + 40))
        resets += env.meas is not None or env.upd_model
        env.in_reset = True
        env.traffic = 0
        dut.rst_n.value = 0
        env._after_reset()
        await env.cycles(1)
        await Timer(1, unit="ns")
        if int(dut.drift_upd_req.value) or int(dut.drift_measured.value) or \
                int(dut.drift_cmd_valid.value) or int(dut.drift_corr.value):
            env._error("outputs not idle in reset")
        await env.cycles(3)
        dut.rst_n.value = 1
        env.in_reset = False
        await env.cycles(5)
    assert resets > 15, f"only {resets} resets under a measurement or window"
    env.finish(("periodic",))


@cocotb.test()
async def dqdrift_late_stop(dut):
    # Commands that hold back an MRW or MRR of the rank take cycles ahead of
    # the tracker, and permits drop, so some stops come late. A late run is
    # never read, gives no count and no window, and its rank is started again.
    env = DriftEnv(dut, 19, contention=True)
    env.other_cmds = (CMD_REFAB, CMD_MRW, CMD_MRR, CMD_ZQLATCH)
    env.other_chance = 0.08
    env.permit_chance = 0.9
    await env.start()
    for _ in range(12):
        await env.switch(run=env.rng.randrange(4, 60), interval=env.rng.randrange(600, 1200))
        env.traffic = 1
        await env.cycles(3000)
    checked, missed = env.served_dues(1200)
    assert checked > 10 and not missed, f"{checked} dues checked, missed {missed[:5]}"
    counts = env.finish(("periodic", "rank1", "late"))
    assert counts["late"] > 10 and counts["periodic"] > 40, counts


@cocotb.test()
async def dqdrift_overlap_rows(dut):
    # Row and column commands of a source below the tracker fill most free
    # cycles. They re-time no tracker command, so every OSC_STOP comes exactly
    # RUN cycles after its OSC_START. When both ranks fall due together their
    # runs overlap, rank 1 starting within a few cycles of rank 0.
    env = DriftEnv(dut, 20)
    env.other_cmds = ROW_CMDS
    env.other_below = True
    env.other_chance = 0.8
    await env.start()
    for run in (40, 256, 9, 120):
        await env.switch(run=run, interval=1500)
        env.traffic = 1
        await env.cycles(6200)
    starts = {0: [], 1: []}
    for meas in env.meas_list:
        if not meas.train:
            starts[meas.rank].append(meas)
    overlapped = 0
    for first in starts[0]:
        second = next((m for m in starts[1] if first.start < m.start <= first.start + 8), None)
        if second is None:
            env._error(f"rank 0 started at {first.start} without rank 1 close behind")
            continue
        stop = dict(first.steps).get("stop")
        if stop is not None and second.start < stop:
            overlapped += 1
    counts = env.finish(("periodic", "rank1"))
    assert counts["late"] == 0, counts
    assert overlapped > 10 and counts["periodic"] > 30, (overlapped, counts)


# Spacing of each form: tMRW, tMRD and RUN
SPACING_FORMS = [(4, 6, run) for run in range(1, 6)] + [(6, 9, 8), (8, 12, 10), (8, 12, 5)]


def first_measured(env, since, ranks=3):
    """First cycle from since in which every rank in use reads as measured."""
    return next((rec["cycle"] for rec in env.history
                 if rec["cycle"] >= since and rec["drift_measured"] == ranks), None)


@cocotb.test()
async def dqdrift_run_spacing(dut):
    # The permits follow tMRW, tMRD and tMRR of the tracker's own commands, as
    # the timing engine gives them. Every OSC_STOP is accepted exactly at the
    # largest of RUN, four and tMRW after its OSC_START, every count is read,
    # and both ranks are measured soon after each load.
    env = DriftEnv(dut, 21)
    await env.start()
    for tmrw, tmrd, run in SPACING_FORMS:
        env.spacing = dict(tmrw=tmrw, tmrd=tmrd, tmrr=4)
        env.cfg["tmrw"] = tmrw
        await env.switch(run=run, interval=400)
        marks = (len(env.meas_list), len(env.results))
        begin = env.cycle + 1
        env.traffic = 1
        await env.cycles(1300)
        exact = max(run, MIN_RUN, tmrw)
        runs = [dict(m.steps)["stop"] - m.start for m in env.meas_list[marks[0]:]
                if "stop" in dict(m.steps)]
        read = [m.rank for _, m in env.results[marks[1]:] if not m.train]
        released = first_measured(env, begin)
        form = f"tMRW {tmrw} tMRD {tmrd} RUN {run}"
        if set(runs) != {exact}:
            env._error(f"{form}: runs {sorted(set(runs))}, expected {exact}")
        if read.count(0) < 3 or read.count(1) < 3:
            env._error(f"{form}: counts read of ranks {read}")
        if released is None or released - begin > 150 + 2 * exact:
            env._error(f"{form}: both ranks measured at {released}, traffic from {begin}")
    counts = env.finish(("periodic", "rank1"))
    assert counts["late"] == 0 and counts["periodic"] > 50, counts


@cocotb.test()
async def dqdrift_late_bound(dut):
    # The stop's permit is held low until the stop can only be late. Each
    # rank is started four times in a row and then keeps its correction and
    # reads as measured until its next due, so its WRs are released.
    env = DriftEnv(dut, 22)
    await env.start()
    for index in range(8):
        env.stop_block = 1 + index % 4
        await env.switch(run=env.rng.randrange(1, 50), interval=env.rng.randrange(700, 1200))
        marks = (len(env.meas_list), len(env.gave_up))
        begin = env.cycle + 1
        env.traffic = 1
        await env.cycles(3000)
        least = env.run_length()
        # A batch of both ranks may run one after the other
        bound = LATE_RUNS_MAX * (2 * (least + env.stop_block) + 16) + 20
        released = first_measured(env, begin)
        if released is None or released - begin > bound:
            env._error(f"both ranks measured at {released}, traffic from {begin}, "
                       f"bound {bound}")
        for rank in (0, 1):
            late = len([m for m in env.meas_list[marks[0]:] if m.rank == rank and m.late])
            gave = len([g for g in env.gave_up[marks[1]:] if g[1] == rank])
            if gave < 2 or not 0 <= late - LATE_RUNS_MAX * gave < LATE_RUNS_MAX:
                env._error(f"rank {rank}: {late} late runs, {gave} times given up")
    env.stop_block = 0
    await env.switch()
    counts = env.finish(("late",))
    assert counts["periodic"] == 0 and counts["late"] > 100, counts


@cocotb.test()
async def dqdrift_run_write_mid_measurement(dut):
    # DRIFT_RUN is written between the OSC_START of rank 0 and that of rank 1.
    # Each run keeps the RUN it started with, is stopped on time and is read.
    env = DriftEnv(dut, 23)
    await env.start()
    changed = 0
    for _ in range(12):
        old, new = env.rng.sample((256, 40, 7, 2, 90, 300), 2)
        await env.switch(run=old, interval=1500)
        env.traffic = 1
        for _ in range(100):
            if 0 in env.runs and 1 not in env.runs:
                break
            await env.step()
        first = env.runs.get(0)
        env.cfg["run"] = new
        await env.cycles(1400)
        second = next((m for m in env.meas_list if m.rank == 1 and first is not None
                       and m.start > first.start), None)
        if first is None or second is None:
            env._error("no pair of runs around the write")
            continue
        runs = [dict(m.steps).get("stop", 0) - m.start for m in (first, second)]
        if runs != [max(old, MIN_RUN), max(new, MIN_RUN)]:
            env._error(f"runs {runs} around a RUN write from {old} to {new}")
        read = [m for _, m in env.results if m in (first, second)]
        changed += len(read) == 2
    assert changed >= 10, f"only {changed} pairs read"
    env.finish(("periodic", "rank1"))


@cocotb.test()
async def dqdrift_baseline_late(dut):
    # The trainer asks for baselines with traffic stopped. In most rounds the
    # stop's permit is held low until the stop can only be late, so the rank
    # is run four times and the baseline is then given up, with no count. In
    # the others every stop is on time and one count is read.
    env = DriftEnv(dut, 24)
    await env.start()
    blocked = 0
    for index in range(24):
        await env.switch(run=env.rng.randrange(1, 60))
        env.stop_block = 0 if index % 4 == 3 else 1 + index % 3
        marks = (len(env.meas_list), len(env.results), len(env.base_failed))
        env.dqt_rank = env.rng.getrandbits(1)
        env.osc_req = 1
        env.train_wanted.append(env.dqt_rank)
        await env.step()
        await env.until_idle()
        runs = [m for m in env.meas_list[marks[0]:] if m.train]
        counts = [m for _, m in env.results[marks[1]:] if m.train]
        failed = env.base_failed[marks[2]:]
        late = [m for m in runs if m.late]
        if env.stop_block:
            blocked += 1
            if len(runs) != LATE_RUNS_MAX or len(late) != LATE_RUNS_MAX or counts or \
                    [rank for _, rank in failed] != [env.dqt_rank]:
                env._error(f"round {index}: {len(runs)} runs, {len(late)} late, "
                           f"{len(counts)} counts, given up {failed}")
        elif len(runs) != 1 or late or len(counts) != 1 or failed:
            env._error(f"round {index}: {len(runs)} runs, {len(late)} late, "
                       f"{len(counts)} counts, given up {failed}")
    env.stop_block = 0
    counts = env.finish(("trainer", "base_failed"))
    assert counts["base_failed"] == blocked, counts


@cocotb.test()
async def dqdrift_tmrw_write_mid_set_point(dut):
    # The set point's tMRW is rewritten while it runs, to values above and
    # below RUN. Every run keeps the floor of the last timing load, which is
    # the copy the timing engine spaces the commands by.
    env = DriftEnv(dut, 25)
    await env.start()
    rewritten = 0
    for _ in range(10):
        loaded = env.rng.randrange(4, 24)
        env.cfg["tmrw"] = loaded
        await env.switch(run=env.rng.randrange(1, 12), interval=400)
        marks = len(env.meas_list)
        env.traffic = 1
        await env.cycles(200)
        env.cfg["tmrw"] = env.rng.choice([value for value in range(2, 40) if value != loaded])
        rewritten += 1
        await env.cycles(1500)
        exact = max(env.cfg["run"], MIN_RUN, loaded)
        runs = {dict(m.steps)["stop"] - m.start for m in env.meas_list[marks:]
                if "stop" in dict(m.steps)}
        if runs != {exact}:
            env._error(f"tMRW {loaded} rewritten to {env.cfg['tmrw']}: runs {sorted(runs)}, "
                       f"expected {exact}")
    counts = env.finish(("periodic", "rank1"))
    assert rewritten == 10 and counts["late"] == 0 and counts["periodic"] > 40, counts


@cocotb.test()
async def dqdrift_enable_clear_mid_measurement(dut):
    # DRIFT_EN is cleared at a random point of the measurement that the load
    # made due. In one trial of three the first OSC_START still waits for a
    # permit, and in one of three both stops are held back until they are
    # late. The measurement runs to a result for every rank whose stop was on
    # time, with its window and limit checked by the model, a late rank is not
    # run again, and no rank starts while DRIFT_EN stays clear.
    env = DriftEnv(dut, 31)
    await env.start()
    cleared_early = 0
    for trial in range(18):
        kind = ("waiting", "late", "running")[trial % 3]
        env.cfg["drift_en"] = 1
        await env.switch(run=env.rng.randrange(4, 60), interval=env.rng.randrange(400, 900))
        load = env.cycle
        env.permit_hold = kind == "waiting"
        env.stop_block = 6 if kind == "late" else 0
        env.traffic = 1
        if kind == "waiting":
            await env.cycles(env.rng.randrange(2, 8))
        elif kind == "late":
            for _ in range(200):
                await env.step()
                if len([m for m in env.meas_list if m.start > load]) == len(env.ranks_used()):
                    break
        else:
            await env.cycles(env.rng.randrange(2, 120))
        env.cfg["drift_en"] = 0
        cleared = env.cycle
        await env.cycles(10)
        env.permit_hold = False
        await env.cycles(3 * env.cfg["interval"] + 200)
        env.stop_block = 0

        starts = [m for m in env.meas_list if not m.train and m.start > load]
        done = [m for cycle, m in env.results if not m.train and cycle > load]
        ranks = env.ranks_used()
        on_time = [] if kind == "late" else ranks
        if sorted(m.rank for m in starts) != ranks:
            env._error(f"trial {trial} ({kind}): OSC_STARTs of ranks "
                       f"{[m.rank for m in starts]} after the load, expected one of each of "
                       f"{ranks}")
        if sorted(m.rank for m in done) != on_time:
            env._error(f"trial {trial} ({kind}): results of ranks {[m.rank for m in done]} "
                       f"after the clear in {cleared}, expected {on_time}")
        if kind == "late" and not all(m.late for m in starts):
            env._error(f"trial {trial}: a held stop was not late")
        if kind == "waiting" and starts and min(m.start for m in starts) <= cleared:
            env._error(f"trial {trial}: OSC_START in {min(m.start for m in starts)} before "
                       f"the permits were released")
        cleared_early += int(any(cycle > cleared for cycle, m in env.results
                                 if not m.train and cycle > load))
    counts = env.finish(("periodic", "rank1", "late"))
    assert cleared_early >= 6, f"only {cleared_early} trials cleared before a result, {counts}"
