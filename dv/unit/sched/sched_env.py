# =============================================================================
# sched_env.py : scheduler unit testbench environment
# =============================================================================

import random
import sys
from collections import deque
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from sched_model import (
    ACT, BANK_CMDS, CMD_NAME, MRR, MRW, PRE, PREA, RD, READ, REFAB, REFPB, RMW, TIM_3200,
    TIM_ORDER, TZQCAL_3200, WL_3200, WR, WRITE, ZQLATCH, ZQSTART, SpacingModel,
    starvation_bound,
)

TB = Path(__file__).resolve().parents[2] / "tb"
if str(TB) not in sys.path:
    sys.path.insert(0, str(TB))

from pdm_tb.bound import starvation_bound as full_bound  # noqa: E402

# Refresh figures of the full bound: the per-bank interval, MR4 and ZQ
# intervals of the 3200 MT/s set point and the reset POSTPONE and URGENT
FULL_REFRESH = {"TREFI": 195, "MR4_INTERVAL": 3200, "ZQ_INTERVAL": 16000}
FULL_POSTPONE = 56
FULL_URGENT = 48

ECC_FILL = 3
ECC_WB = 4
SCRUB = 5
MPC = 14
RANK_WIDE = (REFAB, PREA, MRW, MRR, ZQSTART, ZQLATCH, 12, 13, MPC)
ENTRIES = 32
HOST_ENTRIES = 24
MERGE_LINES = 8
CHAN_FIRST = 24


class TestFailure(Exception):
    pass


class Line:
    __slots__ = ("seq", "kind", "rank", "bank", "row", "col", "qos", "entry", "adm",
                 "adm_enabled", "state", "merge", "key", "beats_done", "wait", "ecc", "eline",
                 "fill", "wait_on", "wb", "adm_merge", "fixed", "cmds", "freed")

    def __init__(self, seq, kind, rank, bank, row, col, qos):
        self.seq = seq
        self.kind = kind
        self.rank = rank
        self.bank = bank
        self.row = row
        self.col = col
        self.qos = qos
        self.entry = None
        self.adm = None
        self.adm_enabled = None
        self.state = "WR" if kind == WRITE else "RD"
        self.merge = None
        self.key = (rank, bank, row, col)
        self.beats_done = None
        self.wait = None
        self.ecc = None
        self.eline = 0
        self.fill = None
        self.wait_on = None
        self.wb = None
        self.adm_merge = None
        self.fixed = 0
        self.cmds = []
        self.freed = None

    @property
    def is_write(self):
        return self.kind in (WRITE, RMW, SCRUB)

    @property
    def has_beats(self):
        return self.kind in (WRITE, RMW)


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class SchedEnv:
    def __init__(self, dut, seed=1, tim=None, tzqcal=TZQCAL_3200, wl=WL_3200, starve=0x400,
                 wr_high=16, wr_low=4, high_qos=12, merge_latency=14):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tim = dict(tim or TIM_3200)
        self.tzqcal = tzqcal
        self.wl = wl
        self.starve = starve
        self.wr_high = wr_high
        self.wr_low = wr_low
        self.high_qos = high_qos
        self.merge_latency = merge_latency
        self.model = SpacingModel(self.tim, tzqcal)
        self.bound = starvation_bound(self.tim, starve, ENTRIES, merge_latency)

        self.cyc = 0
        self.enabled = 0
        self.errors = []
        self.seq = 0
        self.pending = deque()
        self.entries = {}
        self.lines = {}
        self.merge_busy = set()
        self.completed = 0
        self.max_wait = 0
        self.waits = []
        self.col_cycles = []
        self.cmd_counts = {}
        self.steals = 0
        self.freed_now = {}
        self.late_row_cmds = 0

        # Inputs of the next cycle
        self.req_next = 0
        self.req_line = None
        self.beats = {}
        self.wr_grant_block = 0
        self.ret = {}
        self.merge_ret = {}
        self.merge_fixed = {}
        self.traffic_en = 0
        self.stop_left = 0
        self.derate = 0
        self.ref_block = 0
        self.ref_urgent = 0
        self.driven = {}
        self.tim_load = 0
        self.init_busy = 0
        self.ecc_next = 0

        # Competing source
        self.p_mrr = 0.0
        self.p_mrw = 0.0
        self.p_prea = 0.0
        self.p_refresh = 0.0
        self.p_zq = 0.0
        self.p_refab = 0.0
        self.p_osc = 0.0
        self.dqt_rank = 0
        self.wr_hold = 0
        self.wr_hold_plan = None
        self.held_cmds = {}
        self.zq_latch = [False, False]
        self.refab_want = [None, None]
        self.p_derate = 0.0
        self.p_stop = 0.0
        self.st1 = None
        self.st2 = None
        self.st_drive = None
        self.acc_prev = None
        self.ref_bank = None
        self.ref_state = None
        self.ref_since = 0
        self.refreshes = 0

        self.source = None
        self.ref_race = False
        self.races = 0

        # Steals in the slot of a presented head command: the commands to try,
        # as (command, same rank, bank offset), the stolen cycles of each hold
        # and of each head, and what was stolen
        self.head_steals = None
        self.head_steal_run = 4
        self.head_steal_limit = 8
        self.head_entry = None
        self.head_taken = 0
        self.head_last = None
        self.head_run = 0
        self.head_stolen = {}
        self.head_runs = []

        # Sequencer commands, taken in order whenever legal
        self.seq_queue = []
        self.tobs = 0
        self.switches = 0
        self.stop_held = []
        self.adm_stopped = 0
        self.queued = []

        # Scrubs, offered below every host line
        self.scrubs = deque()
        self.ready_scrub_now = 0
        self.scrub_log = []
        self.scrub_since = {}
        self.scrub_age = 64
        self.scrub_aged_count = {}
        self.scrub_aged_waits = []

    # -------------------------------------------------------------------------
    # Bring-up
    # -------------------------------------------------------------------------

    def _latencies(self):
        """Longest fill and copy latencies, F and Q of the full bound."""
        return 0, 0

    def _set_full_bound(self):
        """Loads the bound checker with the full bound of the loaded registers at
        the quarter rate with derating and two ranks, the largest of every set
        loaded. A set whose per-bank refresh has no finite figure takes that of
        all-bank refresh, as the programming rule requires."""
        fill, copy = self._latencies()
        regs = dict(self.tim, **FULL_REFRESH)
        for all_bank in (False, True):
            result = full_bound(regs, self.starve, FULL_POSTPONE, FULL_URGENT, two_ranks=True,
                                rate="quarter", derated=True, merge=self.merge_latency,
                                fill=fill, copy=copy, all_bank=all_bank)
            if result.finite:
                break
        if not result.finite:
            raise TestFailure(f"full starvation bound not finite: {result.reason}")
        self.full_bound = max(getattr(self, "full_bound", 0), result.bound)
        self.dut.u_sched.u_pdm_sched_checker.starve_full.value = self.full_bound

    def _set(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2500, unit="ps").start()
        tim_bus = 0
        for i, name in enumerate(TIM_ORDER):
            tim_bus |= (self.tim[name] & 0xFF) << (8 * i)
        self._set("rst_n", 0)
        self._set("cfg_wr_high", self.wr_high)
        self._set("cfg_wr_low", self.wr_low)
        self._set("cfg_starve", self.starve)
        self._set("cfg_high_qos", self.high_qos)
        self._set("fsw_traffic_en", 0)
        self._set("fsw_tim_load", 0)
        self._set("fsw_init_busy", 0)
        self._set("cfg_tim", tim_bus)
        self._set("cfg_tzqcal", self.tzqcal)
        self._set("ref_derate", 0)
        self._set("ref_block", 0)
        self._set("ref_urgent", 0)
        self._set("tb_req", 0)
        self._set("tb_beat", 0)
        self._set("tb_steal", 0)
        self._set("tb_dqt_rank", 0)
        self._set("tb_ret", 0)
        self._set("tb_ecc", 0)
        self._set("arb_scrub_aged", 0)
        self._set("tb_wr_hold", 0)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self._set("rst_n", 1)
        self._set_full_bound()
        await FallingEdge(dut.clk)
        self._set("fsw_tim_load", 1)
        await FallingEdge(dut.clk)
        self._set("fsw_tim_load", 0)
        for _ in range(3):
            await FallingEdge(dut.clk)
        self.traffic_en = 1

    @staticmethod
    def tim_bus(tim):
        bus = 0
        for i, name in enumerate(TIM_ORDER):
            bus |= (tim[name] & 0xFF) << (8 * i)
        return bus

    async def reload(self, tim, tzqcal, idle=600):
        """Loads a new register set while the channel is quiet, then leaves
        different values on the register inputs, which the engine must ignore."""
        saved_stop = self.p_stop
        saved_zq = self.p_zq
        self.p_stop = 0.0
        self.p_zq = 0.0
        self.stop_left = 0
        self.traffic_en = 1
        await self.drain(5000)
        await self._zq_latched(5000)
        self.p_zq = saved_zq
        self.traffic_en = 0
        await self.run(idle)
        self._set("cfg_tim", self.tim_bus(tim))
        self._set("cfg_tzqcal", tzqcal)
        self.tim_load = 1
        await self.step()
        self.tim = dict(tim)
        self.tzqcal = tzqcal
        self.model.t = dict(tim)
        self.model.tzqcal = tzqcal
        self.bound = starvation_bound(self.tim, self.starve, ENTRIES, self.merge_latency)
        self._set_full_bound()
        await self.run(3)
        self._set("cfg_tim", self.tim_bus({name: 1 for name in TIM_ORDER}))
        self._set("cfg_tzqcal", 1)
        self.traffic_en = 1
        self.p_stop = saved_stop

    async def _zq_latched(self, limit):
        """Runs until every ZQ calibration started has been latched."""
        start = self.cyc
        while any(self.zq_latch) or (self.st1 or self.st2 or self.st_drive):
            if self.cyc - start > limit:
                raise TestFailure(f"watchdog: ZQ calibration open after {limit} cycles")
            await self.step()

    async def _wait_ready(self, bit, what, limit=2000):
        start = self.cyc
        while not self.tobs >> bit & 1:
            if self.cyc - start > limit:
                raise TestFailure(f"watchdog: {what} not ready after {limit} cycles")
            await self.step()

    async def _seq(self, cmd, rank, limit=2000):
        self.seq_queue.append((cmd, rank))
        start = self.cyc
        while self.seq_queue or self.st1 is not None or self.st_drive is not None or \
                self.st2 is not None:
            if self.cyc - start > limit:
                raise TestFailure(f"watchdog: {CMD_NAME[cmd]} rank {rank} not taken")
            await self.step()

    async def _quiet(self, limit):
        """Hold maintenance off with traffic running until no refresh, ZQ
        calibration or refresh-busy time is left. Returns the command
        probabilities it cleared."""
        names = ("p_mrr", "p_mrw", "p_prea", "p_refresh", "p_zq", "p_refab", "p_stop")
        saved = {name: getattr(self, name) for name in names}
        for name in names:
            setattr(self, name, 0.0)
        self.stop_left = 0
        self.traffic_en = 1
        start = self.cyc
        while any(self.zq_latch) or self.ref_state is not None or \
                any(want is not None for want in self.refab_want) or \
                self.st1 is not None or self.st2 is not None or self.st_drive is not None:
            if self.cyc - start > limit:
                raise TestFailure(f"watchdog: maintenance still busy after {limit} cycles")
            await self.step()
        await self.run(max(self.tim["trfcpb"], self.tim["trfcab"]))
        return saved

    async def _drain(self, limit):
        start = self.cyc
        while self.ret or self.merge_ret:
            if self.cyc - start > limit:
                raise TestFailure(f"watchdog: data in flight after {limit} cycles")
            await self.step()

    async def _load(self, tim, tzqcal):
        """Load a timing set for one cycle and follow it in the models. Outside
        an initialization the load waits until no rule runs, as the sequencer's
        does, because it clears the counts of every rule."""
        while not self.init_busy and self.model.running(self.cyc):
            await self.step()
        self._set("cfg_tim", self.tim_bus(tim))
        self._set("cfg_tzqcal", tzqcal)
        self.tim_load = 1
        await self.step()
        self.tim = dict(tim)
        self.tzqcal = tzqcal
        self.model.restart(tim, tzqcal)
        self.bound = max(self.bound,
                         starvation_bound(self.tim, self.starve, ENTRIES, self.merge_latency))
        self._set_full_bound()
        self._set("cfg_tim", self.tim_bus({name: 1 for name in TIM_ORDER}))
        self._set("cfg_tzqcal", 1)

    async def switch(self, tim, tzqcal, gap, limit=5000):
        """The channel's side of a set-point switch. Maintenance is held off
        with traffic running until no refresh, ZQ calibration or refresh-busy
        time is left, traffic stops, write data and reads in flight complete,
        both ranks are closed by PREA and written by MRW from the sequencer's
        slot, and at least gap cycles later, once no rule runs, the new set is
        loaded and traffic resumes."""
        # Hold-off until quiet
        saved = await self._quiet(limit)

        # Blackout: stop, drain, close and write both ranks
        self.traffic_en = 0
        self.stop_held.append(len(self.entries))
        await self._drain(limit)
        for rank in range(2):
            await self._wait_ready(18 + rank, f"PREA rank {rank}")
            await self._seq(PREA, rank)
        for rank in range(2):
            await self._wait_ready(16 + rank, f"rank {rank} closed")
        if any(bank is not None for bank in self.model.open):
            raise TestFailure("a bank is open after PREA of both ranks")
        for rank in range(2):
            await self._wait_ready(20 + rank, f"MRW rank {rank}")
            await self._seq(MRW, rank)
        await self.run(gap)

        # Load and resume in the next cycle
        await self._load(tim, tzqcal)
        self.traffic_en = 1
        for name, value in saved.items():
            setattr(self, name, value)
        self.switches += 1

    async def reinit(self, tim, tzqcal, busy=300, limit=5000):
        """The channel's side of a second initialization. Maintenance is held
        off until quiet and traffic stops with rows still open. The DRAM reset
        closes every bank while the busy flag is high, the boot set is loaded
        inside it, and traffic resumes after it ends. Returns the number of
        banks open at the start."""
        saved = await self._quiet(limit)

        # Start: traffic stops and the busy flag rises together
        self.traffic_en = 0
        self.init_busy = 1
        self.stop_held.append(len(self.entries))
        await self._drain(limit)
        open_at_start = sum(bank is not None for bank in self.model.open)
        self.model.open = [None] * 16
        await self.run(4)
        await self._load(tim, tzqcal)
        for _ in range(busy):
            await self.step()
            if field(self.tobs, 26, 16):
                self.error(f"bank open {field(self.tobs, 26, 16):04x} during initialization")
        self.init_busy = 0
        await self.step()
        self.traffic_en = 1
        for name, value in saved.items():
            setattr(self, name, value)
        self.switches += 1
        return open_at_start

    def error(self, text):
        msg = f"cycle {self.cyc}: {text}"
        self.errors.append(msg)
        self.dut._log.error(msg)
        if len(self.errors) > 20:
            raise TestFailure("too many errors")

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------

    async def step(self):
        self._set("tb_req", self.req_next)
        self._set("arb_scrub_aged", self._scrub_aged())
        beat = self.beats.pop(self.cyc, None)
        self._set("tb_beat", 0 if beat is None else (4 | beat))
        ret = 0
        done = self.ret.pop(self.cyc, None)
        if done is not None:
            ret |= (1 << 9) | (done << 4)
        line = self.merge_ret.pop(self.cyc, None)
        if line is not None:
            ret |= (1 << 3) | line | (self.merge_fixed.pop(self.cyc, 0) << 10)
        self._set("tb_ret", ret)
        if self.head_steals is not None and self.st_drive is None:
            self.st_drive = self._head_steal()
            self.st2 = self.st_drive
        steal = self.st_drive
        self._set("tb_steal", 0 if steal is None else
                  (1 << 24) | (steal[0] << 20) | (steal[1] << 19) | (steal[2] << 16))
        self._set("tb_dqt_rank", self.dqt_rank)
        if self.wr_hold_plan is not None:
            self.wr_hold = self.wr_hold_plan(self)
        self._set("tb_wr_hold", self.wr_hold)
        self._set("fsw_traffic_en", self.traffic_en)
        self._set("fsw_tim_load", self.tim_load)
        self._set("fsw_init_busy", self.init_busy)
        self.tim_load = 0
        self._set("ref_derate", self.derate)
        self._set("ref_block", self.ref_block)
        self._set("ref_urgent", self.ref_urgent)
        self._drive_ecc()
        await ReadOnly()
        obs = int(self.dut.tb_obs.value)
        tobs = int(self.dut.tb_tim_obs.value)
        self._process(obs, tobs, done, line)
        await FallingEdge(self.dut.clk)
        self.cyc += 1

    def _drive_ecc(self):
        self._set("tb_ecc", self.ecc_next)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit):
        """Runs until every line has completed; the limit is the cycle watchdog."""
        self.source = None
        start = self.cyc
        while self.pending or self.scrubs or self.entries or self.req_line is not None or \
                self._ecc_busy():
            if self.cyc - start > limit:
                states = sorted((e, l.state, l.kind, self.cyc - l.adm) for e, l in self.entries.items())
                raise TestFailure(f"watchdog: {len(self.entries)} entries left after {limit} cycles: {states[:8]}")
            await self.step()
        for _ in range(20):
            await self.step()

    # -------------------------------------------------------------------------
    # Per-cycle checks and stimulus
    # -------------------------------------------------------------------------

    def _process(self, obs, tobs, done, merge_line):
        cyc = self.cyc
        cmd_valid = obs & 1
        cmd = field(obs, 1, 4)
        cmd_rank = field(obs, 5, 1)
        cmd_bank = field(obs, 6, 3)
        cmd_row = field(obs, 9, 16)
        cmd_entry = field(obs, 30, 5)
        cmd_merge = field(obs, 38, 3)
        accept = field(obs, 41, 1)
        acc_valid = field(obs, 42, 1)
        acc_cmd = field(obs, 43, 4)
        acc_rank = field(obs, 47, 1)
        acc_bank = field(obs, 48, 3)
        acc_row = field(obs, 51, 16)
        ready_rd = field(obs, 67, 1)
        ready_wr = field(obs, 68, 1)
        ready_rmw = field(obs, 69, 1)
        adm_entry = field(obs, 70, 5)
        count = field(obs, 76, 6)
        self.ready_scrub_now = field(obs, 82, 1)

        held_before = len(self.entries)
        if count != held_before:
            self.error(f"sched_count {count} but {held_before} lines held")
        if self.traffic_en:
            self.enabled += 1
        if cmd_valid and not self.traffic_en:
            self.error("command presented with traffic stopped")

        # Returns driven in this cycle
        self.freed_now = {}
        scrub_done = None
        if done is not None:
            line = self.entries.get(done)
            if line is None or line.state != "DONE":
                self.error(f"write done for entry {done} not waiting")
            else:
                if line.kind == SCRUB:
                    scrub_done = 1
                del self.entries[done]
                if line.merge is not None:
                    self.merge_busy.discard(line.merge)
                self._freed(line)
        if merge_line is not None:
            hits = [l for l in self.entries.values() if l.kind in (RMW, ECC_WB, SCRUB) and
                    l.state == "MERGE" and l.merge == merge_line]
            if len(hits) != 1:
                self.error(f"merge line {merge_line} names {len(hits)} entries")
            elif hits[0].kind == SCRUB and not hits[0].fixed:
                # A scrub without a corrected word ends at its merge report
                line = hits[0]
                line.state = "FREE"
                line.freed = cyc
                line.cmds.append((cyc, "merge"))
                self.freed_now[line.entry] = line
                scrub_done = 0
                del self.entries[line.entry]
                self.merge_busy.discard(line.merge)
                self._freed(line)
                self._final(cyc, line)
            else:
                hits[0].state = "WR"
                hits[0].cmds.append((cyc, "merge"))
        seen = int(self.dut.sched_scrub_done.value)
        if seen != (scrub_done is not None):
            self.error(f"sched_scrub_done {seen}, scrub freed {scrub_done is not None}")
        elif seen and int(self.dut.sched_scrub_fixed.value) != scrub_done:
            self.error(f"scrub free with sched_scrub_fixed {1 - scrub_done}, expected {scrub_done}")

        self._ecc_cycle(cyc, adm_entry)

        # Admission of this cycle
        if self.req_line is not None:
            line = self.req_line
            self.req_line = None
            if adm_entry in self.entries:
                self.error(f"entry {adm_entry} admitted while held")
            line.entry = adm_entry
            line.adm = cyc
            if not self.traffic_en:
                self.adm_stopped += 1
            line.adm_enabled = self.enabled
            line.beats_done = cyc + 3
            self.entries[adm_entry] = line
            self.lines.setdefault(line.key, []).append(line)
            if (adm_entry >= CHAN_FIRST) != (line.kind == SCRUB):
                self.error(f"{'scrub' if line.kind == SCRUB else 'host line'} admitted to "
                           f"entry {adm_entry}")
            if sum(1 for e in self.entries if e < CHAN_FIRST) > HOST_ENTRIES:
                self.error("more than 24 host entries held")

        # Accepted command
        acc = None
        if acc_valid:
            acc = (acc_cmd, acc_rank, acc_bank)
            for text in self.model.check(cyc, acc_cmd, acc_rank, acc_bank):
                self.error(f"{CMD_NAME.get(acc_cmd, acc_cmd)} r{acc_rank} b{acc_bank}: {text}")
            if accept:
                if self.wr_hold >> cmd_rank & 1:
                    if cmd == WR:
                        self.error(f"WR entry {cmd_entry} accepted to held rank {cmd_rank}")
                    self.held_cmds[cmd] = self.held_cmds.get(cmd, 0) + 1
                self._sched_accept(cyc, cmd, cmd_rank, cmd_bank, cmd_row, cmd_entry, cmd_merge)
            elif self.st2 is None or self.st2[:3] != acc:
                self.error("accepted command from no source")
            self.model.record(cyc, acc_cmd, acc_rank, acc_bank, acc_row, self.derate)
            self.cmd_counts[acc_cmd] = self.cmd_counts.get(acc_cmd, 0) + 1
        if self.st2 is not None:
            if not acc_valid or accept:
                self.error("stolen slot not taken")
            if self.st2[0] == REFPB:
                self.ref_state = "hold"
                self.ref_since = cyc
            elif self.st2[0] == ZQSTART:
                self.zq_latch[self.st2[1]] = True
            elif self.st2[0] == ZQLATCH:
                self.zq_latch[self.st2[1]] = False
            elif self.st2[0] == PREA and self.rng.random() < self.p_refab:
                self.refab_want[self.st2[1]] = cyc
            elif self.st2[0] == REFAB:
                self.refab_want[self.st2[1]] = None
            self.steals += 1
            self.st2 = None

        race_bank = self._race_bank() if self.ref_race else None
        self._competitor(cyc, acc, tobs, race_bank)
        self._traffic(cyc, ready_rd, ready_wr, ready_rmw)
        self._ecc_end(cyc, ready_rd, ready_wr, ready_rmw)
        self.acc_prev = acc

    # Hooks of the ECC environment, quiet with ECC off
    def _ecc_cycle(self, cyc, adm_entry):
        pass

    def _ecc_end(self, cyc, ready_rd, ready_wr, ready_rmw):
        pass

    def _ecc_busy(self):
        return False

    def _freed(self, line):
        pass

    def _sched_accept(self, cyc, cmd, rank, bank, row, entry, merge):
        bid = rank * 8 + bank
        if cmd == PRE and self.ref_block >> bid & 1:
            return
        line = self.entries.get(entry)
        if line is None and cmd in (ACT, PRE) and entry in self.freed_now:
            # The entry is still held in this cycle, and its clean merge report
            # frees it at the end of the cycle.
            self.late_row_cmds += 1
            return
        if line is None:
            self.error(f"{CMD_NAME.get(cmd)} for free entry {entry}")
            return
        if (line.rank, line.bank) != (rank, bank):
            self.error(f"{CMD_NAME.get(cmd)} entry {entry} to wrong bank")
        bid = rank * 8 + bank
        if cmd == ACT:
            if row != line.row:
                self.error(f"ACT entry {entry} wrong row")
            if self.ref_block >> bid & 1:
                self.error(f"ACT to bank {bid} under refresh block")
            if line.state == "DONE":
                self.error(f"ACT for finished entry {entry}")
            return
        if cmd == PRE:
            if line.state == "DONE":
                self.error(f"PRE for finished entry {entry}")
            return
        if cmd not in (RD, WR):
            self.error(f"entry command {cmd}")
            return
        if self.model.open[bid] != line.row:
            self.error(f"{CMD_NAME[cmd]} entry {entry} misses the open row")
        # Age is admission order, because a scrub can wait for its credit
        # while younger host lines are admitted.
        for other in self.lines.get(line.key, []):
            older = other.adm is not None and (other.adm, other.seq) < (line.adm, line.seq)
            if older and (other.is_write or line.is_write):
                self.error(f"hazard: {CMD_NAME[cmd]} of line {line.seq} before line {other.seq}")
        self.col_cycles.append(cyc)
        line.cmds.append((cyc, CMD_NAME[cmd]))
        if cmd == RD:
            if line.state != "RD":
                self.error(f"RD for entry {entry} in state {line.state}")
            if line.kind == READ:
                self._final(cyc, line)
                del self.entries[entry]
                self._freed(line)
            else:
                line.state = "MERGE"
                if merge in self.merge_busy:
                    self.error(f"merge line {merge} shared")
                line.merge = merge
                self.merge_busy.add(merge)
                when = cyc + self.merge_latency
                while when in self.merge_ret:
                    when += 1
                self.merge_ret[when] = merge
                self.merge_fixed[when] = line.fixed if line.kind == SCRUB else self.rng.getrandbits(1)
        else:
            if line.state != "WR":
                self.error(f"WR for entry {entry} in state {line.state}")
            if cyc <= line.beats_done:
                self.error(f"WR for entry {entry} before its beats")
            if line.kind == SCRUB and not line.fixed:
                self.error(f"WR of scrub entry {entry} without a corrected word")
            line.state = "DONE"
            self._final(cyc, line)
            when = cyc + 4 + self.wl
            while when in self.ret:
                when += 1
            self.ret[when] = entry

    def _final(self, cyc, line):
        self.lines[line.key].remove(line)
        if not self.lines[line.key]:
            del self.lines[line.key]
        wait = self.enabled - line.adm_enabled
        line.wait = wait
        self.waits.append(wait)
        self.max_wait = max(self.max_wait, wait)
        if wait > self.bound:
            self.error(f"line {line.seq} waited {wait} > bound {self.bound}")
        self.completed += 1

    # -------------------------------------------------------------------------
    # Competing command source
    # -------------------------------------------------------------------------

    @staticmethod
    def _conflict(cand, acc):
        if acc is None:
            return False
        ccmd, crank, cbank = cand[:3]
        acmd, arank, abank = acc
        if acmd in RANK_WIDE and arank == crank:
            return True
        if ccmd == MRR and acmd in (RD, WR, MRR):
            return True
        if ccmd == REFPB:
            if acmd in BANK_CMDS and (arank, abank) == (crank, cbank):
                return True
            if acmd in (ACT, REFPB) and arank == crank:
                return True
        if ccmd in (PREA, REFAB) and acmd in BANK_CMDS and arank == crank:
            return True
        return False

    def _race_bank(self):
        """Bank of an ACT that stage 2 has picked for the next cycle, if any."""
        pick = self.dut.u_sched.u_pick
        if int(pick.pick_ref_any_s2.value) or not int(pick.pick_select_s2.value):
            return None
        if int(pick.pick_cmd_s2.value) != ACT:
            return None
        return field(int(pick.pick_addr_s2.value), 21, 4)

    def _head_steal(self):
        """A legal command of another source for the slot of the head's
        presented command, in the first head_steal_run cycles of each hold and
        for at most head_steal_limit slots of one head."""
        pick = self.dut.u_sched.u_pick
        held = None
        if int(pick.pick_cmd_valid.value) and not int(pick.pick_cmd_refresh.value) and \
                self.traffic_en:
            entry = int(pick.pick_cmd_entry.value)
            if (int(pick.pick_head.value) >> entry) & 1:
                held = (entry, int(pick.pick_cmd.value), int(pick.pick_cmd_rank.value),
                        int(pick.pick_cmd_bank.value))
        if held is not None and held == self.head_last:
            self.head_run += 1
        else:
            if self.head_last is not None:
                self.head_runs.append(self.head_run)
            self.head_run = 0
        self.head_last = held
        if held is None:
            return None
        if held[0] != self.head_entry:
            self.head_entry = held[0]
            self.head_taken = 0
        if self.head_run >= self.head_steal_run or self.head_taken >= self.head_steal_limit:
            return None
        _, cmd, rank, bank = held
        # Random order, REFPB first in half the slots, since it is legal least
        # often
        order = self.rng.sample(self.head_steals, len(self.head_steals))
        if self.rng.random() < 0.5:
            order.sort(key=lambda kind: kind[0] != REFPB)
        for steal_cmd, same_rank, offset in order:
            steal_rank = rank if same_rank else 1 - rank
            steal_bank = (bank + offset) % 8 if steal_cmd == REFPB else 0
            if self.model.check(self.cyc, steal_cmd, steal_rank, steal_bank):
                continue
            self.head_taken += 1
            key = (CMD_NAME[steal_cmd], "same rank" if same_rank else "other rank",
                   self.head_run)
            self.head_stolen[key] = self.head_stolen.get(key, 0) + 1
            return (steal_cmd, steal_rank, steal_bank)
        return None

    def _competitor(self, cyc, acc, tobs, race_bank=None):
        rng = self.rng
        refpb_ready = field(tobs, 0, 16)
        refab_ready = field(tobs, 16, 2)
        zql_ready = field(tobs, 24, 2)
        prea_ready = field(tobs, 18, 2)
        mr_ready = field(tobs, 20, 2)
        mrr_ready = field(tobs, 22, 2)

        self.tobs = tobs

        # Stage 2 to presentation in the next cycle
        self.st_drive = None
        if self.st1 is not None:
            if not self._conflict(self.st1, acc):
                self.st_drive = self.st1
                self.st2 = self.st1
            self.st1 = None

        # Sequencer commands, whether or not traffic runs
        if self.seq_queue and self.st_drive is None:
            cmd, rank = self.seq_queue[0]
            ready = prea_ready if cmd == PREA else mr_ready
            cand = (cmd, rank, 0)
            if ready >> rank & 1 and not self._conflict(cand, acc) and \
                    not self._conflict(cand, self.acc_prev):
                self.st1 = cand
                self.seq_queue.pop(0)

        # Refresh block of one bank at a time, raised under a picked ACT when
        # the race is on
        if self.ref_state is None and race_bank is not None and rng.random() < 0.5:
            self.ref_bank = race_bank
            self.ref_block = 1 << self.ref_bank
            self.ref_state = "wait"
            self.ref_since = cyc
            self.races += 1
        elif self.ref_state is None and rng.random() < self.p_refresh:
            self.ref_bank = rng.randrange(16)
            self.ref_block = 1 << self.ref_bank
            self.ref_state = "wait"
            self.ref_since = cyc
        elif self.ref_state == "wait" and cyc - self.ref_since > 2000:
            self.error(f"bank {self.ref_bank} never closed for refresh")
            self.ref_state = "hold"
        elif self.ref_state == "hold" and cyc - self.ref_since > 3:
            self.ref_block = 0
            self.ref_state = None
            self.refreshes += 1

        # Stage 1 from the ready vectors of this cycle
        if self.st_drive is None and self.st1 is None and self.traffic_en:
            cand = None
            latch = [r for r in range(2) if self.zq_latch[r] and zql_ready >> r & 1]
            refab = [r for r in range(2) if self.refab_want[r] is not None and refab_ready >> r & 1]
            for r in range(2):
                if self.refab_want[r] is not None and cyc - self.refab_want[r] > 60:
                    self.refab_want[r] = None
            if self.ref_state == "wait" and refpb_ready >> self.ref_bank & 1:
                cand = (REFPB, self.ref_bank // 8, self.ref_bank % 8)
            elif latch:
                cand = (ZQLATCH, latch[0], 0)
            elif refab:
                cand = (REFAB, refab[0], 0)
            elif rng.random() < self.p_zq and not any(self.zq_latch):
                r = rng.randrange(2)
                if mr_ready >> r & 1:
                    cand = (ZQSTART, r, 0)
            else:
                r = rng.randrange(2)
                pick = rng.random()
                if pick < self.p_mrr and mrr_ready >> r & 1:
                    cand = (MRR, r, 0)
                elif pick < self.p_mrr + self.p_mrw and mr_ready >> r & 1:
                    cand = (MRW, r, 0)
                elif pick < self.p_mrr + self.p_mrw + self.p_prea and prea_ready >> r & 1:
                    cand = (PREA, r, 0)
                elif self.p_osc and pick < self.p_mrr + self.p_mrw + self.p_prea + self.p_osc and \
                        mr_ready >> r & 1:
                    cand = (MPC, r, rng.choice((3, 4)))
            if self.p_osc and rng.random() < 0.01:
                self.dqt_rank ^= 1
            if cand is not None and not self._conflict(cand, acc) and \
                    not self._conflict(cand, self.acc_prev):
                self.st1 = cand

        if rng.random() < self.p_derate:
            self.derate ^= 1

        if self.stop_left > 0:
            self.stop_left -= 1
            if self.stop_left == 0:
                self.traffic_en = 1
        elif rng.random() < self.p_stop:
            self.traffic_en = 0
            self.stop_left = rng.randrange(5, 60)

    # -------------------------------------------------------------------------
    # Arbiter side
    # -------------------------------------------------------------------------

    def queue(self, kind, rank, bank, row, col, qos=0):
        line = Line(self.seq, kind, rank, bank, row, col, qos)
        self.seq += 1
        self.pending.append(line)
        self.queued.append(line)
        return line

    def queue_scrub(self, rank, bank, row, col, fixed):
        """A scrub of the line, granted when no host line is and its credit
        is high. Fixed tells whether its merge report has a corrected word."""
        line = Line(self.seq, SCRUB, rank, bank, row, col, 0)
        line.fixed = fixed
        self.seq += 1
        self.scrub_since[line.seq] = self.cyc
        self.scrubs.append(line)
        self.queued.append(line)
        return line

    def _scrub_aged(self):
        """The arbiter's registered aged flag, high from the cycle in which
        the head scrub has waited scrub_age cycles until it is granted. The
        aged wait counts only cycles with traffic enabled and ECC room, as
        the grant bound does."""
        head = self.scrubs[0] if self.scrubs else None
        if head is None or self.cyc - self.scrub_since[head.seq] < self.scrub_age:
            return 0
        counted = self.traffic_en and getattr(self, "room", 1)
        self.scrub_aged_count[head.seq] = self.scrub_aged_count.get(head.seq, 0) + int(counted)
        return 1

    def _traffic(self, cyc, ready_rd, ready_wr, ready_rmw):
        self.req_next = 0
        if self.source is not None:
            self.source(self)
        line = self.pending[0] if self.pending else None
        # A scrub that has waited scrub_age cycles goes ahead of host lines,
        # though never inside a write's beat train
        head = self.scrubs[0] if self.scrubs else None
        if head is not None and self.ready_scrub_now and cyc >= self.wr_grant_block and \
                cyc - self.scrub_since[head.seq] >= self.scrub_age:
            line = None
        elif line is not None:
            ready = {READ: ready_rd, WRITE: ready_wr, RMW: ready_rmw}[line.kind]
            if not ready or (line.has_beats and cyc < self.wr_grant_block):
                line = None
            else:
                self.pending.popleft()
        # A scrub goes only in a cycle without a host grant
        if line is None and self.scrubs and self.ready_scrub_now:
            line = self.scrubs.popleft()
            self.scrub_log.append(cyc)
            if line.seq in self.scrub_aged_count:
                self.scrub_aged_waits.append(self.scrub_aged_count[line.seq])
        if line is None:
            return
        self.req_line = line
        self.req_next = ((1 << 38) | (line.kind << 35) | ((line.seq & 3) << 33) |
                         ((line.seq & 15) << 29) | (line.qos << 25) | (line.rank << 24) |
                         (line.bank << 21) | (line.row << 5) | line.col)
        if line.has_beats:
            for beat in range(1, 4):
                self.beats[cyc + 1 + beat] = beat
            self.beats[cyc + 1] = 0
            self.wr_grant_block = cyc + 4

    def check(self):
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")
