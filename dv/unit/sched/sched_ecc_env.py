# =============================================================================
# sched_ecc_env.py : scheduler testbench with the ECC unit side
# =============================================================================

from sched_env import (
    CHAN_FIRST, ECC_FILL, ECC_WB, ENTRIES, HOST_ENTRIES, MERGE_LINES, SCRUB, SchedEnv, field,
)
from sched_model import ACT, CMD_NAME, PRE, RD, READ, RMW, WR, WRITE

CHAN_ENTRIES = ENTRIES - CHAN_FIRST
# Fill and write-back entries, and write-back and RMW merge lines, of two lines
POOL_NEED = 4
COPY_CYCLES = 4
ECC_LINES = 64
ECC_LINE_MASK = ECC_LINES - 1
ROW_TOP = 0xE000


def ecc_address(rank, bank, row, col):
    """ECC line address of a data line with 16 row bits."""
    return (rank, bank ^ 4, ROW_TOP | (row >> 3), ((row & 7) << 2) | (col >> 3))


def pack_address(addr):
    rank, bank, row, col = addr
    return (rank << 24) | (bank << 21) | (row << 5) | col


class ChanWork:
    """A fill or write-back held in a channel entry."""

    __slots__ = ("kind", "key", "rank", "bank", "row", "col", "eline", "full", "entry", "adm",
                 "adm_enabled", "state", "merge", "seq", "done_cyc", "copy_at", "done_at",
                 "hold_done", "beats_done", "wait", "cmds", "qos")

    def __init__(self, kind, addr, eline=0, full=True):
        self.kind = kind
        self.key = tuple(addr)
        self.rank, self.bank, self.row, self.col = addr
        self.eline = eline
        self.full = full
        self.entry = None
        self.adm = None
        self.adm_enabled = None
        self.state = "RD" if kind == ECC_FILL else "COPY"
        self.merge = None
        self.seq = None
        self.done_cyc = None
        self.copy_at = None
        self.done_at = None
        self.hold_done = False
        self.beats_done = -1
        self.wait = None
        self.cmds = []
        self.qos = 0

    @property
    def is_write(self):
        return self.kind == ECC_WB


class EccEnv(SchedEnv):
    def __init__(self, dut, ecc_on=1, fill_latency=(20, 40), copy_delay=0, **kwargs):
        super().__init__(dut, **kwargs)
        self.ecc_on = ecc_on
        self.fill_latency = fill_latency
        self.copy_delay = copy_delay
        self.room = 1
        self.room_now = 1
        self.p_room_low = 0.0
        self.room_left = 0
        self.p_hold = 0.0
        self.hold_left = 0
        self.hold_until = -1
        self.hold_now = 0
        self.lines_left = 0
        self.copy_lines = 0
        self.copy_lines_now = 0
        self.wr_under_hold = 0
        self.wr_line_held = 0
        self.policy = None
        self.wb_alone = []
        self.presented = None
        self.adm_order = 0
        self.fill_done_at = {}
        self.copy_done_at = {}
        self.merge_held = {}
        self.fills = []
        self.wbs = []
        self.ecc_obs = 0
        self.prev_pool = None
        self.last_adm = None
        self.blocker_checks = []
        self.withdrawn = 0
        self.chan_peak = 0
        self.pool_stalls = 0
        self.write_only_credit = 0
        self.chan_col_in_hold = 0
        self.driven_fill_done = None
        self.driven_copy_done = None
        self.scrub_adm_cycle = None
        self.scrub_credits = 0
        self.scrub_ahead = 0

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------


    def _latencies(self):
        # Directed cases hold a fill done for up to 300 cycles after its RD and
        # a copy done for up to 40 cycles, and copies queue behind one another.
        fill = max(self.fill_latency[1], 300)
        copy = 16 * (COPY_CYCLES + 1 + max(self.copy_delay, 40))
        return fill, copy
    def queue_ecc(self, kind, rank, bank, row, col, qos=0, eline=0, fill=None, wait_on=None,
                  wb=None):
        """A host line with the cache outcome given in full."""
        line = self.queue(kind, rank, bank, row, col, qos)
        line.ecc = 1
        line.eline = eline
        line.fill = fill
        line.wait_on = wait_on
        line.wb = wb
        return line

    def queue_wb_alone(self, addr, full, eline=0):
        wb = ChanWork(ECC_WB, addr, eline, full)
        self.wb_alone.append(wb)
        return wb

    def _ecc_busy(self):
        return bool(self.wb_alone) or self.presented is not None

    def _drive_ecc(self):
        cyc = self.cyc
        bus = self.ecc_on
        bus |= self.room << 67
        self.room_now = self.room
        hold = 1 if cyc <= self.hold_until or self.hold_left > 0 else 0
        self.hold_now = hold
        bus |= hold << 80
        copy_lines = self.copy_lines if (cyc <= self.hold_until or self.lines_left > 0) else 0
        self.copy_lines_now = copy_lines
        bus |= copy_lines << 81
        fill = self.fill_done_at.pop(cyc, None)
        if fill is not None:
            bus |= (1 << 68) | (fill.entry << 69)
        wb = self.copy_done_at.pop(cyc, None)
        if wb is not None:
            bus |= (1 << 74) | (wb.entry << 75)
        self.driven_fill_done = fill
        self.driven_copy_done = wb
        if self.presented is not None:
            line, fill_new, wait_on, wb_new = self.presented
            if line is not None:
                bus |= (line.ecc & 1) << 1
                bus |= (line.eline & ECC_LINE_MASK) << 2
            if fill_new is not None:
                bus |= (1 << 8) | (pack_address(fill_new.key) << 9)
            if wait_on is not None:
                bus |= (1 << 34) | (wait_on.entry << 35)
            if wb_new is not None:
                bus |= (1 << 40) | ((1 if wb_new.full else 0) << 41)
                bus |= pack_address(wb_new.key) << 42
        self._set("tb_ecc", bus)

    def _traffic(self, cyc, ready_rd, ready_wr, ready_rmw):
        super()._traffic(cyc, ready_rd, ready_wr, ready_rmw)
        self.presented = None
        line = self.req_line
        if line is not None:
            if line.ecc is None:
                line.ecc = self.ecc_on
                if self.policy is not None and self.ecc_on:
                    self.policy(self, line)
            wait_on = line.wait_on
            if wait_on is not None and (wait_on.entry is None or wait_on.done_cyc is not None):
                wait_on = None
            self.presented = (line, line.fill, wait_on, line.wb)
        elif self.wb_alone and field(self.ecc_obs, 13, 1):
            self.presented = (None, None, None, self.wb_alone.pop(0))

        # Cache copies and random holds
        if self.hold_left > 0:
            self.hold_left -= 1
        elif self.rng.random() < self.p_hold:
            self.hold_left = self.rng.randrange(2, 12)
        if self.lines_left > 0:
            self.lines_left -= 1
        elif self.rng.random() < self.p_hold:
            self.lines_left = self.rng.randrange(2, 12)
            self.copy_lines = self.rng.getrandbits(ECC_LINES) & self.rng.getrandbits(ECC_LINES)
        if self.room_left > 0:
            self.room_left -= 1
            if self.room_left == 0:
                self.room = 1
        elif self.rng.random() < self.p_room_low:
            self.room = 0
            self.room_left = self.rng.randrange(2, 30)

    # -------------------------------------------------------------------------
    # Per-cycle checks
    # -------------------------------------------------------------------------

    def _freed(self, line):
        if line.entry in self.merge_held:
            del self.merge_held[line.entry]

    def _ecc_cycle(self, cyc, adm_entry):
        obs = int(self.dut.tb_ecc_obs.value)
        self.ecc_obs = obs
        fill_entry = field(obs, 0, 5)
        wb_entry = field(obs, 5, 5)
        wb_merge = field(obs, 10, 3)
        adm_merge = field(obs, 14, 3)
        adm_ecc = field(obs, 17, 1)

        if self.last_adm is not None:
            self._check_age(self.last_adm)
            self.last_adm = None
        self._check_blockers(cyc)
        if int(self.dut.u_sched.sched_cmd_col_held.value):
            self.withdrawn += 1
            self.wr_line_held += int(self.dut.u_sched.sched_cmd.value) == WR

        # Completions driven in this cycle
        fill = self.driven_fill_done
        if fill is not None:
            if fill.state != "FILLWAIT" or self.entries.get(fill.entry) is not fill:
                self.error(f"fill done for entry {fill.entry} in state {fill.state}")
            else:
                del self.entries[fill.entry]
                fill.state = "FREE"
                fill.done_cyc = cyc
        wb = self.driven_copy_done
        if wb is not None:
            if wb.state != "COPY":
                self.error(f"copy done for entry {wb.entry} in state {wb.state}")
            wb.state = "WR" if wb.full else "RD"
            wb.cmds.append((cyc, "copy"))

        # Admissions of this cycle, write-back oldest and line youngest
        if self.presented is None:
            return
        line, fill_new, wait_on, wb_new = self.presented
        self.presented = None
        if line is not None and line is not self.req_line:
            self.error("ECC outcome presented without its line")
        held_before = dict(self.entries)
        taken = []
        if wb_new is not None:
            self._admit_chan(cyc, wb_new, wb_entry, held_before)
            wb_new.merge = wb_merge
            if wb_merge in self.merge_held.values() or wb_merge in self.merge_busy:
                self.error(f"write-back takes merge line {wb_merge} already held")
            self.merge_held[wb_entry] = wb_merge
            self.merge_busy.add(wb_merge)
            self.hold_until = max(self.hold_until, cyc + COPY_CYCLES)
            self.copy_lines |= 1 << (wb_new.eline & ECC_LINE_MASK)
            when = cyc + COPY_CYCLES + 1 + self.copy_delay
            while when in self.copy_done_at:
                when += 1
            self.copy_done_at[when] = wb_new
            taken.append(wb_entry)
        if fill_new is not None:
            self._admit_chan(cyc, fill_new, fill_entry, held_before)
            taken.append(fill_entry)
        if line is not None:
            if adm_ecc != (line.ecc & self.ecc_on):
                self.error(f"sched_adm_ecc {adm_ecc} for a line with ECC use {line.ecc}")
            if line.kind in (RMW, SCRUB):
                line.adm_merge = adm_merge
                if adm_merge in self.merge_held.values():
                    self.error(f"RMW takes merge line {adm_merge} already held")
                self.merge_held[adm_entry] = adm_merge
            taken.append(adm_entry)
            self.blocker_checks.append((cyc + 2, line, adm_entry, fill_new, wait_on))
            if line.kind == SCRUB:
                self.scrub_adm_cycle = cyc
        if len(set(taken)) != len(taken):
            self.error(f"admissions of one cycle share an entry: {taken}")
        self.last_adm = (taken, held_before)
        chan = sum(1 for e in self.entries if e >= CHAN_FIRST)
        if line is not None and line.kind == SCRUB:
            chan += 1
        self.chan_peak = max(self.chan_peak, chan)
        if chan > CHAN_ENTRIES:
            self.error(f"{chan} channel entries held")
        if len(self.merge_held) > MERGE_LINES:
            self.error(f"{len(self.merge_held)} merge lines held")
        scrubs = [e for e, w in self.entries.items() if getattr(w, "kind", None) == SCRUB]
        if line is not None and line.kind == SCRUB and scrubs:
            self.error(f"scrub admitted to entry {adm_entry} while scrub entry {scrubs} is held")

    def _admit_chan(self, cyc, work, entry, held_before):
        if entry < CHAN_FIRST:
            self.error(f"{'fill' if work.kind == ECC_FILL else 'write-back'} in host entry {entry}")
        if entry in held_before or entry in self.entries:
            self.error(f"channel entry {entry} admitted while held")
        work.entry = entry
        work.adm = cyc
        work.adm_enabled = self.enabled
        work.seq = self.adm_order
        self.adm_order += 1
        self.entries[entry] = work
        self.lines.setdefault(work.key, []).append(work)
        (self.fills if work.kind == ECC_FILL else self.wbs).append(work)

    def _check_age(self, last):
        taken, before = last
        older = int(self.dut.u_sched.sched_older.value)
        for i, a in enumerate(taken):
            for b in taken[i + 1:]:
                if not older >> (ENTRIES * a + b) & 1:
                    self.error(f"entry {a} admitted with {b} is not older")
            for other, work in before.items():
                if other in taken or self.entries.get(other) is not work:
                    continue
                if not older >> (ENTRIES * other + a) & 1:
                    self.error(f"held entry {other} not older than new entry {a}")

    def _check_blockers(self, cyc):
        while self.blocker_checks and self.blocker_checks[0][0] <= cyc:
            _, line, entry, fill, wait_on = self.blocker_checks.pop(0)
            vector = field(int(self.dut.u_sched.sched_blocker.value), ENTRIES * entry, ENTRIES)
            if fill is not None and not vector >> fill.entry & 1:
                self.error(f"line in entry {entry} does not wait on its fill {fill.entry}")
            if wait_on is not None and wait_on.done_cyc is None and not vector >> wait_on.entry & 1:
                self.error(f"line in entry {entry} does not wait on pending fill {wait_on.entry}")

    def _ecc_end(self, cyc, ready_rd, ready_wr, ready_rmw):
        ready_ecc = field(self.ecc_obs, 13, 1)
        ready_scrub = self.ready_scrub_now
        scrub_held = any(getattr(w, "kind", None) == SCRUB for w in self.entries.values())
        if self.prev_pool is not None:
            # The pool is judged from the cycle before, the room flag in the
            # same cycle as the ready it gates.
            on, _, chan, lines, shown, held_before = self.prev_pool
            room = self.room_now
            pool_ok = chan + POOL_NEED <= CHAN_ENTRIES and lines + POOL_NEED <= MERGE_LINES
            # The line that may still arrive needs what its credit allowed. A
            # scrub needs itself, a fill and a write-back, and two merge lines.
            was_rd, was_wr, was_rmw, was_scrub = shown
            ahead = 3 if was_scrub else 2 if (was_rd or was_rmw) else 1 if was_wr else 0
            ahead_lines = 2 if (was_rmw or was_scrub) else 1 if (was_rd or was_wr) else 0
            self.scrub_ahead += bool(was_scrub and (ready_rd or ready_wr or ready_rmw))
            # The scrub credit keeps room for a host line of the largest need
            # on top of the scrub itself
            need = {"ready_rd": (2, 1), "ready_wr": (1, 1), "ready_rmw": (2, 2),
                    "ready_scrub": (3 + 2, 2 + 2)}
            if ready_scrub:
                self.scrub_credits += 1
                if not on or not self.ecc_on:
                    self.error("sched_ready_scrub with ECC off")
                if held_before or was_scrub:
                    self.error(f"sched_ready_scrub with a scrub held ({held_before}) or still "
                               f"to arrive ({was_scrub})")
            for name, ready in (("ready_rd", ready_rd), ("ready_wr", ready_wr),
                                ("ready_rmw", ready_rmw), ("ready_scrub", ready_scrub)):
                entries, merges = need[name]
                fits = (chan + ahead + entries <= CHAN_ENTRIES and
                        lines + ahead_lines + merges <= MERGE_LINES)
                if on and ready and not (room and fits):
                    self.error(f"{name} with room {room}, {chan} channel entries, {lines} merge "
                               f"lines, credits shown {shown}")
            if ready_ecc and not (on and pool_ok):
                self.error(f"sched_ready_ecc with {chan} channel entries, {lines} merge lines")
            read_fits = chan + ahead + 2 <= CHAN_ENTRIES and lines + ahead_lines + 1 <= MERGE_LINES
            if on and not (room and read_fits):
                self.pool_stalls += 1
                self.write_only_credit += bool(ready_wr)
        chan = sum(1 for e in self.entries if e >= CHAN_FIRST)
        self.prev_pool = (self.ecc_on, self.room_now, chan, len(self.merge_held),
                          (ready_rd, ready_wr, ready_rmw, ready_scrub), scrub_held)

    def _sched_accept(self, cyc, cmd, rank, bank, row, entry, merge):
        bid = rank * 8 + bank
        if cmd == PRE and self.ref_block >> bid & 1:
            return
        work = self.entries.get(entry)
        cmd_ecc = field(self.ecc_obs, 18, 1)
        cmd_eline = field(self.ecc_obs, 19, 6)
        if isinstance(work, ChanWork):
            self._chan_accept(cyc, cmd, rank, bank, row, work, merge, cmd_ecc, cmd_eline)
            return
        if work is not None and work.ecc is not None:
            line = work
            name = CMD_NAME.get(cmd, cmd)
            if cmd_ecc != (line.ecc & self.ecc_on):
                self.error(f"{name} entry {entry}: sched_cmd_ecc {cmd_ecc}")
            if line.ecc and self.ecc_on and cmd_eline != line.eline:
                self.error(f"{name} entry {entry}: sched_cmd_eline {cmd_eline}")
            if cmd == RD and line.ecc and self.ecc_on and self.hold_now:
                self.error(f"{name} entry {entry} accepted under ecc_col_hold")
            if cmd == WR and line.ecc and self.ecc_on and self.copy_lines_now >> line.eline & 1:
                self.error(f"{name} entry {entry} accepted with line {line.eline} in ecc_copy_lines")
            if cmd == WR and line.ecc and self.ecc_on and self.hold_now:
                self.wr_under_hold += 1
            for blocker in (line.fill, line.wait_on):
                if blocker is not None and (blocker.done_cyc is None or blocker.done_cyc >= cyc):
                    self.error(f"{name} entry {entry} before fill {blocker.entry} is done")
            if cmd == RD and line.kind in (RMW, SCRUB) and merge != line.adm_merge:
                self.error(f"entry {entry} reads into merge {merge}, admitted with {line.adm_merge}")
        super()._sched_accept(cyc, cmd, rank, bank, row, entry, merge)

    def _chan_accept(self, cyc, cmd, rank, bank, row, work, merge, cmd_ecc, cmd_eline):
        name = CMD_NAME.get(cmd, cmd)
        what = f"{name} {'fill' if work.kind == ECC_FILL else 'write-back'} {work.entry}"
        work.cmds.append((cyc, name))
        if cmd_ecc:
            self.error(f"{what}: sched_cmd_ecc set")
        if work.kind == ECC_FILL and cmd_eline != work.eline:
            self.error(f"{what}: sched_cmd_eline {cmd_eline}, cache line {work.eline}")
        if (work.rank, work.bank) != (rank, bank):
            self.error(f"{what} to wrong bank")
        if work.state in ("COPY", "FILLWAIT", "DONE"):
            self.error(f"{what} in state {work.state}")
            return
        if self.hold_now:
            self.chan_col_in_hold += cmd in (RD, WR)
        if cmd == ACT:
            if row != work.row:
                self.error(f"{what} wrong row")
            return
        if cmd == PRE:
            return
        if self.model.open[rank * 8 + bank] != work.row:
            self.error(f"{what} misses the open row")
        for other in self.lines.get(work.key, []):
            if other.seq < work.seq and (other.is_write or work.is_write):
                self.error(f"hazard: {what} before channel entry {other.entry}")
        self.col_cycles.append(cyc)
        if work.kind == ECC_FILL:
            if cmd != RD or work.state != "RD":
                self.error(f"{what} in state {work.state}")
                return
            work.state = "FILLWAIT"
            self._final(cyc, work)
            if not work.hold_done:
                self.release_fill(work, cyc + self.rng.randint(*self.fill_latency))
            return
        if merge != work.merge:
            self.error(f"{what} uses merge line {merge}, admitted with {work.merge}")
        if cmd == RD:
            if work.state != "RD" or work.full:
                self.error(f"{what} in state {work.state}")
                return
            work.state = "MERGE"
            when = cyc + self.merge_latency
            while when in self.merge_ret:
                when += 1
            self.merge_ret[when] = work.merge
            return
        if work.state != "WR":
            self.error(f"{what} in state {work.state}")
            return
        work.state = "DONE"
        self._final(cyc, work)
        when = cyc + 4 + self.wl
        while when in self.ret:
            when += 1
        self.ret[when] = work.entry

    def release_fill(self, fill, when):
        """Schedules the fill's done, at the earliest one cycle after its RD."""
        when = max(when, self.cyc + 1)
        while when in self.fill_done_at:
            when += 1
        fill.done_at = when
        self.fill_done_at[when] = fill


def cache_policy(p_fill=0.7, p_wb=0.3, p_full=0.5, lines=ECC_LINES):
    """Outcomes of a simple cache: a miss fills unless its fill is pending, in
    which case the line waits on it, and some misses evict a dirty victim."""

    def policy(env, line):
        rng = env.rng
        addr = ecc_address(line.rank, line.bank, line.row, line.col)
        line.eline = rng.randrange(lines)
        pending = [f for f in env.fills if f.key == addr and f.done_cyc is None and
                   f.entry is not None]
        if line.kind != WRITE and pending:
            line.wait_on = pending[-1]
        elif line.kind != WRITE and rng.random() < p_fill:
            line.fill = ChanWork(ECC_FILL, addr, line.eline)
        if rng.random() < p_wb:
            victim = (rng.randrange(2), rng.randrange(8), ROW_TOP | rng.randrange(64),
                      rng.randrange(32))
            line.wb = ChanWork(ECC_WB, victim, line.eline, rng.random() < p_full)

    return policy


__all__ = ["ChanWork", "EccEnv", "cache_policy", "ecc_address", "HOST_ENTRIES", "READ", "RMW",
           "WRITE", "ECC_FILL", "ECC_WB"]
