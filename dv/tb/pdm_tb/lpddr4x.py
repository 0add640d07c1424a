# =============================================================================
# lpddr4x.py : LPDDR4X channel model with timing and state checks
# =============================================================================

from collections import Counter, deque
from fractions import Fraction
from math import floor

from . import dqeye, spec
from .eye import mix

EPS = 1e-6

# -----------------------------------------------------------------------------
# Mode-register map
# -----------------------------------------------------------------------------
# Field name to (MA, lsb, mask) in the device's mode registers
FIELD_MAP = {
    "LATENCY":  (2,  0, 0x7F),
    "NWR":      (1,  4, 0x07),
    "ODT_DQ":   (11, 0, 0x07),
    "ODT_CA":   (11, 4, 0x07),
    "VREF_DQ":  (14, 0, 0x7F),
    "VREF_CA":  (12, 0, 0x7F),
    "FSP_WR":   (13, 6, 0x01),
    "FSP_OP":   (13, 7, 0x01),
    "REF_RATE": (4,  0, 0x07),
    "WR_LEV":   (2,  7, 0x01),
    "RD_PAT_A": (32, 0, 0xFF),
    "RD_PAT_B": (15, 0, 0xFF),
    "OSC_LO":   (18, 0, 0xFF),
    "OSC_HI":   (19, 0, 0xFF),
}
FIELD_NAMES = ("LATENCY", "NWR", "ODT_DQ", "ODT_CA", "VREF_DQ", "VREF_CA",
               "FSP_WR", "FSP_OP", "REF_RATE", "WR_LEV", "RD_PAT_A",
               "RD_PAT_B", "OSC_LO", "OSC_HI")
READ_ONLY   = ("REF_RATE", "OSC_LO", "OSC_HI")

MR_RESET = {1: 0x00, 2: 0x00, 3: 0x31, 11: 0x00, 12: 0x4D, 13: 0x00,
            14: 0x4D, 22: 0x00}
FSP_REGISTERS = (1, 2, 3, 11, 12, 14, 22)
MR13_CBT    = 0x01
MR13_FSP_WR = 0x40
MR13_FSP_OP = 0x80

MR2_WR_LEV  = 0x80
MA_OSC      = (18, 19)

MPC_RD_FIFO   = 0x41
MPC_RDDQ_CAL  = 0x43
MPC_WR_FIFO   = 0x47
MPC_OSC_START = 0x4B
MPC_OSC_STOP  = 0x4D
MPC_ZQSTART   = 0x4F
MPC_ZQLATCH   = 0x51

MPC_SINGLE = {MPC_ZQSTART: "ZQSTART", MPC_ZQLATCH: "ZQLATCH",
              MPC_OSC_START: "OSC_START", MPC_OSC_STOP: "OSC_STOP"}
MPC_DATA   = {MPC_RD_FIFO: "RD_FIFO", MPC_RDDQ_CAL: "RDDQ_CAL",
              MPC_WR_FIFO: "WR_FIFO"}
MPC_READS  = ("RDDQ_CAL", "RD_FIFO")

TRAFFIC = ("ACT", "RD", "WR", "PRE", "PREA", "REFPB", "REFAB", "RDDQ_CAL",
           "RD_FIFO", "WR_FIFO")
DERATED_RULES = ("tRCD", "tRAS", "tRPpb", "tRPab", "tRRD", "tRC")


class Lpddr4xError(AssertionError):
    pass


class DecodeError(ValueError):
    pass


# -----------------------------------------------------------------------------
# CA decode
# -----------------------------------------------------------------------------
class Decoded:
    __slots__ = ("name", "rank", "bank", "row", "column", "ma", "op", "bl",
                 "ap", "data", "value", "key")

    def __init__(self, name, rank):
        self.name = name
        self.rank = rank
        self.bank = 0
        self.row = 0
        self.column = 0
        self.ma = 0
        self.op = 0
        self.bl = 0
        self.ap = 0
        self.data = None
        self.value = None
        self.key = None

    @property
    def col(self):
        return (self.column >> 5) & 0x1F


def _bit(value, index):
    return (value >> index) & 1


def _pairs(frames):
    if len(frames) % 2:
        raise DecodeError(f"odd number of CA frames ({len(frames)})")
    for index in range(0, len(frames), 2):
        (cs_high, ca_high), (cs_low, ca_low) = frames[index], frames[index + 1]
        if cs_high not in (1, 2) or cs_low != 0:
            raise DecodeError(f"CS pattern {cs_high}/{cs_low} at frame {index}")
        yield cs_high >> 1, ca_high & 0x3F, ca_low & 0x3F


def _first(ca):
    if ca & 0x3 == 0x1:
        return "ACT-1"
    if ca & 0x3 == 0x3:
        return "ACT-2"
    return {
        0x00: "MPC",
        0x10: "PRE",
        0x08: "REF",
        0x18: "SRE",
        0x04: "WR-1",
        0x14: "SRX",
        0x0C: "MWR-1",
        0x02: "RD-1",
        0x12: "CAS-2",
        0x06: "MRW-1",
        0x16: "MRW-2",
        0x0E: "MRR-1",
    }.get(ca & 0x1F, "RFU")


def decode_frames(frames):
    parts = list(_pairs(frames))
    if not parts:
        raise DecodeError("no CA frames")
    rank = parts[0][0]
    if any(part[0] != rank for part in parts):
        raise DecodeError("CS moves between ranks inside one command")
    kinds = [_first(high) for _, high, _ in parts]

    # Single-part commands
    if len(parts) == 1:
        _, high, low = parts[0]
        kind = kinds[0]
        if kind in ("PRE", "REF"):
            all_banks = _bit(high, 5)
            name = {("PRE", 0): "PRE", ("PRE", 1): "PREA",
                    ("REF", 0): "REFPB", ("REF", 1): "REFAB"}[(kind, all_banks)]
            command = Decoded(name, rank)
            command.bank = low & 0x7
            return command
        if kind == "MPC":
            op = low | (_bit(high, 5) << 6)
            name = MPC_SINGLE.get(op)
            if name is None:
                raise DecodeError(f"MPC operand {op:#04x} not supported")
            command = Decoded(name, rank)
            command.op = op
            return command
        raise DecodeError(f"{kind} is not a complete command")

    if len(parts) != 2:
        raise DecodeError(f"{len(parts)} command parts")
    (_, high1, low1), (_, high2, low2) = parts

    # ACT-1 then ACT-2
    if kinds == ["ACT-1", "ACT-2"]:
        command = Decoded("ACT", rank)
        command.bank = low1 & 0x7
        row = (_bit(high1, 2) << 12) | (_bit(high1, 3) << 13)
        row |= (_bit(high1, 4) << 14) | (_bit(high1, 5) << 15)
        row |= (_bit(low1, 3) << 11) | (_bit(low1, 4) << 10)
        row |= (_bit(low1, 5) << 16)
        row |= ((high2 >> 2) & 0xF) << 6
        row |= low2 & 0x3F
        command.row = row
        return command

    # Data MPC with CAS-2
    if kinds == ["MPC", "CAS-2"]:
        op = low1 | (_bit(high1, 5) << 6)
        name = MPC_DATA.get(op)
        if name is None:
            raise DecodeError(f"MPC operand {op:#04x} not supported with CAS-2")
        command = Decoded(name, rank)
        command.op = op
        return command

    # Column commands with CAS-2
    if kinds[1] == "CAS-2" and kinds[0] in ("RD-1", "WR-1", "MWR-1", "MRR-1"):
        name = {"RD-1": "RD", "WR-1": "WR", "MWR-1": "MWR",
                "MRR-1": "MRR"}[kinds[0]]
        command = Decoded(name, rank)
        if name == "MRR":
            command.ma = low1 & 0x3F
            return command
        command.bl = _bit(high1, 5)
        command.bank = low1 & 0x7
        command.ap = _bit(low1, 5)
        column = (_bit(low1, 4) << 9) | (_bit(high2, 5) << 8)
        column |= (low2 & 0x3F) << 2
        command.column = column
        return command

    # MRW-1 then MRW-2
    if kinds == ["MRW-1", "MRW-2"]:
        command = Decoded("MRW", rank)
        command.ma = low1 & 0x3F
        command.op = (_bit(high1, 5) << 7) | (_bit(high2, 5) << 6) | low2
        return command

    raise DecodeError(f"sequence {kinds[0]}, {kinds[1]}")


# -----------------------------------------------------------------------------
# Per-rank state
# -----------------------------------------------------------------------------
class _Bank:
    __slots__ = ("open", "row", "act", "pre", "rd", "wr", "refpb")

    def __init__(self):
        self.open = False
        self.row = 0
        self.act = None
        self.pre = None
        self.rd = None
        self.wr = None
        self.refpb = None


class _Rank:
    def __init__(self, index):
        self.index = index
        self.cke = 0
        self.cke_time = None
        self.temperature = spec.MR4_DEFAULT_CODE
        self.clear()

    def clear(self):
        self.banks = [_Bank() for _ in range(8)]
        self.acts = deque(maxlen=4)
        self.mr = dict(MR_RESET)
        self.slots = [{ma: MR_RESET[ma] for ma in FSP_REGISTERS}
                      for _ in range(2)]
        self.written = [set(), set()]
        self.fsp_ok = None
        self.cbt = False
        self.cbt_sp = None
        self.cbt_delay = None
        self.ca_run = None
        self.ca_index = 0
        self.ca_passed = None
        self.initialized = False
        self.prea = None
        self.refab = None
        self.mrw = None
        self.mrr = None
        self.zqstart = None
        self.zqlatch = None
        self.fsp_change = None
        self.read = None
        self.write = None
        self.round = set()
        self.rate = 2
        self.derated = False
        self.derating = []
        self.debt_time = None
        self.debt_acc = 0.0
        self.refs = 0
        self.debt_flag = False
        self.burst = deque()
        self.leveling = False
        self.osc_start = None
        self.osc_count = None
        self.fifo = bytes(64)

    @property
    def fsp_wr(self):
        return 1 if self.mr[13] & MR13_FSP_WR else 0

    @property
    def fsp_op(self):
        return 1 if self.mr[13] & MR13_FSP_OP else 0


# -----------------------------------------------------------------------------
# Channel model
# -----------------------------------------------------------------------------
class Lpddr4xChannel:
    def __init__(self, name, ranks=2, row_bits=16, strict=False,
                 init_scale=spec.INIT_SCALE, fill=bytes(64),
                 check_refresh=True):
        self.name = name
        self.rank_count = ranks
        self.row_bits = row_bits
        self.strict = strict
        self.fill = fill
        self.check_refresh = check_refresh
        self.errors = []
        self.violations = []
        self.error_count = 0
        self.rule_counts = Counter()
        self.keep_per_rule = 200
        self.mr_table = spec.mr_values
        refi = Fraction(spec.DEVICE["tREFIpb"][0])
        self.intervals = {rate: float(refi * factor)
                          for rate, factor in spec.RATE_FACTOR.items()}
        self.counts = Counter()
        self.memory = {}
        self.column_log = None
        self.ranks = [_Rank(index) for index in range(ranks)]
        self.waits = {key: float(value)
                      for key, value in spec.init_waits_ns(init_scale).items()}
        self.reset_n = None
        self.reset_time = None
        self.release_time = None
        self.powered_up = False
        self.last_read = None
        self.wl_override = None
        self.minimum_cycles = {}
        self.sp = None
        self.recovery_sp = spec.RECOVERY_SP
        self.clock_stable = True
        self.unstable_since = None
        self.request_time = None
        self.eyes = {}
        self.ca_sequence = Counter()
        self.ca_patterns = 4
        self.ca_delay = [0] * ranks
        self.trained_vref = {}
        self.restored_vref_dq = {}
        self.response_cycles = None
        self.dq = False
        self.dq_eyes = {}
        self.drift = [dqeye.DriftRamp() for _ in range(ranks)]
        self.osc_log = None
        self.cycle = 0
        self.set_clock(3, spec.SET_POINTS[3]["period_ns"])

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------
    def set_clock(self, sp, period_ns):
        self.sp = sp
        self.period_ns = float(period_ns)
        point = spec.SET_POINTS[sp]
        self.rl = point["RL"]
        self.wl_nck = point["WL_nck"]
        self.wl = self.wl_override if self.wl_override else point["WL"]
        self._load_minimums()
        for rank in self.ranks:
            rank.fsp_ok = None

    # The PHY lowers the clock to unstable from its acknowledge to its ready
    def set_clock_stable(self, stable, time=None):
        self.clock_stable = bool(stable)
        self.unstable_since = None if stable else time

    def clock_request(self, time):
        self.request_time = time

    def set_write_latency(self, cycles):
        self.wl_override = cycles
        self.wl = cycles
        self._load_minimums()

    def set_minimum_cycles(self, cycles):
        """Hold the named rules at these clk cycle counts at every clock."""
        self.minimum_cycles = dict(cycles)
        self._load_minimums()

    def _load_minimums(self):
        minimum = spec.device_minimums(self.period_ns, self.wl, self.rl,
                                       self.wl_nck)
        self.minimum = {name: float(value) for name, value in minimum.items()}
        self.minimum["tFC"] = float(spec.device_ns("tFC", self.period_ns))
        for name, cycles in self.minimum_cycles.items():
            self.minimum[name] = float(cycles * Fraction(str(self.period_ns)))
        derate = float(spec.DEVICE["derate_ns"])
        self.derated = dict(self.minimum)
        for name in DERATED_RULES:
            self.derated[name] += derate

    def set_temperature(self, rate_code, rank=None):
        targets = self.ranks if rank is None else [self.ranks[rank]]
        for target in targets:
            target.temperature = rate_code & 7

    # -------------------------------------------------------------------------
    # CA eyes and training results
    # -------------------------------------------------------------------------
    def set_eye(self, sp, rank, shape):
        """CA eye of one rank at one set point, None for an open bus."""
        if shape is None:
            self.eyes.pop((sp, rank), None)
        else:
            self.eyes[sp, rank] = shape
        self.ca_sequence[sp, rank] = 0

    def expect_vref(self, sp, rank, code):
        """VREF(CA) a slot must hold for sp once the rank is trained."""
        if code is None:
            self.trained_vref.pop((sp, rank), None)
        else:
            self.trained_vref[sp, rank] = code & 0x7F
        for target in self.ranks:
            target.fsp_ok = None

    def expect_vref_dq(self, sp, rank, code):
        """VREF(DQ) a slot must hold for sp while its DQ results are VALID,
        None for the MR_RANKn field."""
        if code is None:
            self.restored_vref_dq.pop((sp, rank), None)
        else:
            self.restored_vref_dq[sp, rank] = code & 0x7F
        for target in self.ranks:
            target.fsp_ok = None

    def set_ca_delays(self, taps):
        for rank, tap in enumerate(taps[:self.rank_count]):
            self.ca_delay[rank] = tap & 0x3F

    def eye_open(self, sp, rank_index, tap, code):
        shape = self.eyes.get((sp, rank_index))
        if shape is None:
            return True
        return shape.inside(tap, code, self.ca_sequence[sp, rank_index])

    # -------------------------------------------------------------------------
    # DQ eyes, leveling edges and drift
    # -------------------------------------------------------------------------
    def enable_dq(self, on=True):
        self.dq = bool(on)
        for rank in self.ranks:
            rank.fsp_ok = None

    def set_dq_eyes(self, sp, rank, read=None, write=None, level=None,
                    closed_to_training=False):
        """Lane pairs of one rank at one set point: read and write eyes and
        leveling edges. A pair left None is open. An eye closed to training
        fails every RDDQ_CAL, WR_FIFO and RD_FIFO and serves RD and WR as
        before, so that a retraining fails while traffic still runs."""
        self.dq_eyes[sp, rank] = {"read": read, "write": write, "level": level,
                                  "closed": closed_to_training}

    def set_drift(self, rank, rate, cycle=None):
        self.drift[rank].set_rate(rate, self.cycle if cycle is None else cycle)

    def _lanes(self, kind, rank_index):
        if not self.dq:
            return None
        entry = self.dq_eyes.get((self.sp, rank_index))
        return None if entry is None else entry[kind]

    def _closed(self, name, rank_index):
        entry = self.dq_eyes.get((self.sp, rank_index)) if self.dq else None
        return entry is not None and entry["closed"] and name in MPC_DATA.values()

    def vref_dq(self, rank_index, slot=None):
        rank = self.ranks[rank_index]
        return rank.slots[rank.fsp_op if slot is None else slot][14] & 0x7F

    def write_eyes(self, rank_index, cycle=None):
        shapes = self._lanes("write", rank_index)
        if shapes is None:
            return None
        cycle = self.cycle if cycle is None else cycle
        return [self.drift[rank_index].eye(shape, cycle) for shape in shapes]

    def read_fails(self, name, rank_index, delays, vrefs):
        if self._closed(name, rank_index):
            return [0, 1]
        shapes = self._lanes("read", rank_index)
        if shapes is None:
            return []
        return [lane for lane, shape in enumerate(shapes)
                if not shape.passes(delays[lane], vrefs[lane])]

    def write_fails(self, name, rank_index, delays, time):
        if self._closed(name, rank_index):
            return [0, 1]
        shapes = self.write_eyes(rank_index)
        if shapes is None:
            return []
        vref = self.vref_dq(rank_index)
        lanes = [lane for lane, shape in enumerate(shapes)
                 if not shape.passes(delays[lane], vref)]
        if lanes:
            self.counts[f"{name} outside the write eye"] += 1
            if name == "WR":
                centres = [shape.centre_delay for shape in shapes]
                self._error(time, "DQ write eye",
                            f"WR to rank {rank_index} at SP{self.sp} on lanes "
                            f"{lanes} with delays {list(delays)} and VREF(DQ) "
                            f"{vref:#x}, eye centres {centres}")
        return lanes

    def level_sample(self, rank_index, lane, delay, rng):
        edges = self._lanes("level", rank_index)
        return 1 if edges is None else edges[lane].sample(delay, rng)

    def leveling_ranks(self):
        return [rank.index for rank in self.ranks if rank.leveling]

    # -------------------------------------------------------------------------
    # Error reporting
    # -------------------------------------------------------------------------
    # Only the first messages of a rule are kept so that a broken slot or
    # clock cannot flood the log. error_count holds the full number.
    def _error(self, time, rule, text):
        message = f"{self.name} {time:.3f} ns {rule}: {text}"
        self.error_count += 1
        self.rule_counts[rule] += 1
        if self.rule_counts[rule] <= self.keep_per_rule:
            self.violations.append((time, rule, text))
            self.errors.append(message)
        if self.strict:
            raise Lpddr4xError(message)

    def drop_errors(self, rule):
        """Remove the kept messages of one rule, for a case that expects it."""
        kept = [entry for entry in self.violations if entry[1] != rule]
        self.errors = [message for message in self.errors
                       if f" ns {rule}: " not in message]
        self.violations = kept
        return self.rule_counts[rule]

    def _need(self, rule, since, now, minimum, what):
        if since is not None and now - since < minimum - EPS:
            self._error(now, rule,
                        f"{what} after {now - since:.3f} ns, "
                        f"minimum {minimum:.3f} ns")

    # -------------------------------------------------------------------------
    # Reset and CKE pins
    # -------------------------------------------------------------------------
    def set_pins(self, reset_n, cke, time):
        if reset_n != self.reset_n:
            if not reset_n:
                self.reset_time = time
                for rank in self.ranks:
                    rank.clear()
                    rank.cke_time = None
            elif self.reset_time is None:
                self._error(time, "tINIT1", "RESET_n high without a low phase")
            else:
                # The device needs CKE low before RESET_n is released
                for rank in self.ranks:
                    if rank.cke or (cke >> rank.index) & 1:
                        self._error(time, "init order",
                                    f"RESET_n high with CKE{rank.index} high")
                low = time - self.reset_time
                rule = "tPW_RESET" if self.powered_up else "tINIT1"
                limit = self.waits["pulse" if self.powered_up else "reset"]
                if low < limit - EPS:
                    self._error(time, rule,
                                f"RESET_n low for {low:.3f} ns, "
                                f"minimum {limit:.3f} ns")
                self.powered_up = True
                self.release_time = time
            self.reset_n = reset_n

        for rank in self.ranks:
            level = (cke >> rank.index) & 1
            if level == rank.cke:
                continue
            rank.cke = level
            if not level:
                continue
            rank.cke_time = time
            if not self.reset_n:
                self._error(time, "init order",
                            f"CKE{rank.index} high while RESET_n is low")
            else:
                self._need("tINIT3", self.release_time, time,
                           self.waits["cke"], f"CKE{rank.index} high")

    # -------------------------------------------------------------------------
    # Refresh debt
    # -------------------------------------------------------------------------
    def _interval(self, rank):
        return self.intervals[rank.rate]

    def _accrue(self, rank, time):
        if rank.debt_time is None:
            return
        rank.debt_acc += (time - rank.debt_time) / self._interval(rank)
        rank.debt_time = time

    def _check_debt(self, rank, time):
        if rank.debt_time is None or not self.check_refresh:
            return
        limit = 8 * spec.DEVICE["postpone_trefi"]
        debt = floor(rank.debt_acc + EPS) - rank.refs
        if debt > limit and not rank.debt_flag:
            rank.debt_flag = True
            self._error(time, "refresh debt",
                        f"rank {rank.index} owes {debt} per-bank refreshes, "
                        f"limit {limit}")
        elif debt <= limit:
            rank.debt_flag = False

        # Refreshing ahead is legal, but credit past the pull-in limit is not
        # banked, so a later postponement counts from the limit.
        if debt < -limit:
            rank.refs = floor(rank.debt_acc + EPS) + limit

    def _check_burst(self, rank, time, weight):
        # At most 16 all-bank refreshes, or their per-bank equivalent, in any
        # window of two tREFI.
        window = 2 * 8 * self.intervals[2]
        rank.burst.append((time, weight))
        while rank.burst and rank.burst[0][0] <= time - window:
            rank.burst.popleft()
        total = sum(entry[1] for entry in rank.burst)
        if total > 16 * 8:
            self._error(time, "refresh burst",
                        f"rank {rank.index} took {total} per-bank refreshes "
                        f"in 2 x tREFI, limit 128")

    def refresh_debt(self, rank_index, time):
        rank = self.ranks[rank_index]
        self._accrue(rank, time)
        return floor(rank.debt_acc + EPS) - rank.refs

    def advance(self, time):
        for rank in self.ranks:
            self._accrue(rank, time)
            self._check_debt(rank, time)

    finish = advance

    # -------------------------------------------------------------------------
    # FSP slot contents
    # -------------------------------------------------------------------------
    def slot_mismatch(self, rank_index, slot, sp, trained=True):
        rank = self.ranks[rank_index]
        expected = self.mr_table(sp)
        problems = []
        for field in spec.MR_FIELDS:
            # VREF(DQ) is swept by DQ training, and the write eye checks it
            if field == "VREF_DQ" and self.dq:
                continue
            ma, lsb, mask = FIELD_MAP[field]
            want = expected[field][rank_index]
            if field == "VREF_CA" and trained:
                want = self.trained_vref.get((sp, rank_index), want)
            if field == "VREF_DQ":
                want = self.restored_vref_dq.get((sp, rank_index), want)
            if ma not in rank.written[slot]:
                problems.append(f"{field} not written")
                continue
            value = (rank.slots[slot][ma] >> lsb) & mask
            if value != want:
                problems.append(f"{field} {value:#x} expected {want:#x}")
        return problems

    def slot_holds(self, rank_index, slot):
        for sp in range(len(spec.SET_POINTS)):
            if not self.slot_mismatch(rank_index, slot, sp):
                return sp
        return None

    def _check_fsp(self, rank, command, mrw, time):
        if rank.fsp_ok is None:
            rank.fsp_problem = self.slot_mismatch(rank.index, rank.fsp_op,
                                                  self.sp)
            rank.fsp_ok = not rank.fsp_problem
        if rank.fsp_ok:
            return

        # The recovery set point is slow enough for either slot's CA
        # settings, so an MRW may cross there while the slot does not match.
        if mrw and self.sp == self.recovery_sp:
            self.counts["recovery MRW"] += 1
            return
        self._error(time, "FSP",
                    f"{command} to rank {rank.index} at SP{self.sp} while "
                    f"FSP_OP slot {rank.fsp_op} does not hold it: "
                    + ", ".join(rank.fsp_problem))

    # -------------------------------------------------------------------------
    # Raw CA patterns of CA bus training
    # -------------------------------------------------------------------------
    def ca_pattern(self, rank_index, pattern, code, time):
        """Sample of one training pattern, or None when the rank does not
        answer. The tap is the rank's CA delay as last set."""
        if rank_index >= self.rank_count:
            self._error(time, "CBT", f"pattern to rank {rank_index}, not fitted")
            return None
        rank = self.ranks[rank_index]
        self.counts["CA pattern"] += 1
        if not self.reset_n or not rank.cbt:
            self._error(time, "CBT", f"pattern to rank {rank_index}, which is "
                        "not in CA bus training")
            return None
        if not self.clock_stable:
            self._error(time, "clock change",
                        f"pattern to rank {rank_index} while the PHY is "
                        "changing the clock")
        self._need("tFC", self.request_time, time, self.minimum["tFC"],
                   f"pattern to rank {rank_index} after the clock request")

        # The rank trains on its FSP_WR slot, which must hold the whole set of
        # the clocked set point with its default VREF(CA).
        problems = self.slot_mismatch(rank_index, rank.fsp_wr, self.sp,
                                      trained=False)
        if problems:
            self._error(time, "CBT slot",
                        f"pattern to rank {rank_index} at SP{self.sp} while "
                        f"FSP_WR slot {rank.fsp_wr} does not hold it: "
                        + ", ".join(problems))

        # Patterns in a row at one point are numbered within the point
        tap = self.ca_delay[rank_index]
        point = (tap, code & 0x7F, self.sp)
        if point == rank.ca_run and rank.ca_index + 1 < self.ca_patterns:
            rank.ca_index += 1
        else:
            rank.ca_run = point
            rank.ca_index = 0
        key = (self.sp, rank_index)
        sequence = self.ca_sequence[key]
        self.ca_sequence[key] += 1
        shape = self.eyes.get(key)
        passed = shape is None or shape.passes(tap, code & 0x7F, rank.ca_index,
                                               sequence)
        if rank.ca_index == 0:
            rank.ca_passed = passed
        else:
            rank.ca_passed = rank.ca_passed and passed
        if passed:
            return pattern & 0x3F
        self.counts["CA pattern failed"] += 1
        return (pattern ^ (1 + mix(sequence) % 63)) & 0x3F

    # -------------------------------------------------------------------------
    # Memory
    # -------------------------------------------------------------------------
    def read_line(self, key):
        line = self.memory.get(key)
        if line is not None:
            return line
        return self.fill(key) if callable(self.fill) else self.fill

    def write_line(self, key, data):
        self.memory[key] = bytes(data)

    # -------------------------------------------------------------------------
    # Stored bytes for error injection
    # -------------------------------------------------------------------------
    # A key is (rank, bank, row, column) as issued on the command bus, so the
    # bank is the one after BANK_XOR and the row and column are DRAM values.
    def read_raw(self, key):
        return bytes(self.read_line(key))

    def write_raw(self, key, data):
        if len(data) != 64:
            raise ValueError(f"a stored line holds 64 bytes, not {len(data)}")
        self.write_line(key, data)

    def flip_bits(self, key, bits):
        """Invert stored bits of a line, bit i being bit i % 8 of byte i / 8."""
        line = bytearray(self.read_raw(key))
        for bit in bits:
            if not 0 <= bit < 512:
                raise ValueError(f"bit {bit} is outside a 64-byte line")
            line[bit // 8] ^= 1 << (bit % 8)
        self.write_line(key, line)

    def flip_byte(self, key, offset, mask):
        self.flip_bits(key, [8 * offset + bit for bit in range(8)
                             if mask >> bit & 1])

    # -------------------------------------------------------------------------
    # Command entry
    # -------------------------------------------------------------------------
    def issue(self, frames, time):
        try:
            command = decode_frames(frames)
        except DecodeError as error:
            self._error(time, "CA decode", str(error))
            return None
        if command.rank >= self.rank_count:
            self._error(time, "CA decode", f"rank {command.rank} not fitted")
            return None
        rank = self.ranks[command.rank]
        name = command.name
        if name == "MRW" and command.ma == 13:
            cbt = command.op & MR13_CBT
            if cbt and not rank.cbt:
                name = "CBTENTER"
            elif rank.cbt and not cbt:
                name = "CBTEXIT"
        self.counts[name] += 1

        self._check_common(rank, command, name, time)
        handler = getattr(self, "_do_" + command.name, None)
        if handler is None:
            self._error(time, "CA decode", f"{command.name} not supported")
            return command
        handler(rank, command, time)
        if self.column_log is not None and name in ("RD", "WR"):
            self.column_log.append((time, name, command.key))
        return command

    def _check_common(self, rank, command, name, time):
        if not self.reset_n:
            self._error(time, "reset", f"{name} while RESET_n is low")
            return
        if not rank.cke and name not in ("CBTENTER", "CBTEXIT"):
            self._error(time, "CKE", f"{name} to rank {rank.index} with CKE low")
        if rank.cke_time is not None and not rank.initialized:
            self._need("tINIT5", rank.cke_time, time, self.waits["cmd"],
                       f"{name} after CKE")
        training = [other.index for other in self.ranks if other.cbt]
        if training and not (name == "CBTEXIT" and rank.cbt):
            self._error(time, "CBT",
                        f"{name} to rank {rank.index} while rank "
                        f"{training[0]} is in CA bus training")
        if name == "CBTEXIT" and rank.cbt:
            self._check_cbt_exit(rank, time)
        leaving = command.name == "MRW" and command.ma == 2 and not command.op & MR2_WR_LEV
        if rank.leveling and not leaving:
            self._error(time, "WR_LEV",
                        f"{name} to rank {rank.index} in write leveling")
        if not self.clock_stable:
            self._error(time, "clock change",
                        f"{name} to rank {rank.index} while the PHY is "
                        "changing the clock")

        limits = self.minimum
        self._need("tRFCab", rank.refab, time, limits["tRFCab"],
                   f"{name} after REFAB")
        self._need("tMRR", rank.mrr, time, limits["tMRR"], f"{name} after MRR")
        self._need("tZQLAT", rank.zqlatch, time, limits["tZQLAT"],
                   f"{name} after ZQLATCH")
        if command.name not in ("MRW", "OSC_START", "OSC_STOP"):
            self._need("tMRD", rank.mrw, time, limits["tMRD"],
                       f"{name} after MRW")
            self._need("tFC", rank.fsp_change, time, limits["tFC"],
                       f"{name} after an FSP_OP change")

        if command.name in TRAFFIC and not rank.initialized:
            self._error(time, "init order",
                        f"{name} to rank {rank.index} before ZQ "
                        "calibration was latched")

        # Initialization writes the boot set point's slot at the boot clock,
        # and its order is checked by the ZQ commands, so the slot rule
        # starts once ZQ calibration has been latched.
        if rank.initialized:
            self._check_fsp(rank, name, command.name == "MRW", time)

        # A slot that does not hold the clocked set point is the slot rule's
        # case, and its MRW at the recovery clock crosses whatever the eye.
        if rank.initialized and rank.fsp_ok:
            self._check_eye(rank, name, time)

        # The debt is checked before a refresh pays it, because it peaks there
        self._accrue(rank, time)
        self._check_debt(rank, time)

    def _check_eye(self, rank, name, time):
        tap = self.ca_delay[rank.index]
        code = rank.slots[rank.fsp_op][12] & 0x7F
        if not self.eye_open(self.sp, rank.index, tap, code):
            self._error(time, "CA eye",
                        f"{name} to rank {rank.index} at SP{self.sp} through "
                        f"tap {tap} and VREF(CA) {code:#x} of slot "
                        f"{rank.fsp_op}, outside the eye")

    def _check_cbt_exit(self, rank, time):
        if rank.cbt_sp != self.sp:
            self._error(time, "CBT",
                        f"CBTEXIT to rank {rank.index} at SP{self.sp}, "
                        f"entered at SP{rank.cbt_sp}")
        if rank.ca_passed is False:
            self.counts["CBTEXIT after a failing point"] += 1
        tap = self.ca_delay[rank.index]
        if tap != rank.cbt_delay:
            self._error(time, "CBT delay",
                        f"CBTEXIT to rank {rank.index} with CA delay {tap}, "
                        f"entered with {rank.cbt_delay}")

    # A pair of commands is held to the derated figure when derating was in
    # force as its earlier command was sent. The controller learns a new rate
    # only from the MR4 response, so a read moves that state once ref_derate
    # has followed the response and a command accepted then reaches the PHY.
    def _derated_at(self, rank, time):
        for start, derated in reversed(rank.derating):
            if time >= start - EPS:
                return derated
        return False

    def _limit(self, rank, rule, since):
        if since is not None and self._derated_at(rank, since):
            return self.derated[rule]
        return self.minimum[rule]

    def _derate_start(self, time):
        response = self.response_cycles
        if response is None:
            response = spec.SET_POINTS[self.sp]["rd_latency"]
        cycles = response + spec.DERATE_FOLLOW_CYCLES + spec.COMMAND_PATH_CYCLES
        return time + cycles * self.period_ns

    def _other_ranks(self, rank):
        return [other for other in self.ranks if other is not rank]

    def _bank(self, rank, command, time):
        if command.bank >= 8:
            self._error(time, "CA decode", f"bank {command.bank}")
        return rank.banks[command.bank & 7]

    def _last_other_bank(self, rank, bank, attributes):
        latest = None
        for other in rank.banks:
            if other is bank:
                continue
            for attribute in attributes:
                value = getattr(other, attribute)
                if value is not None and (latest is None or value > latest):
                    latest = value
        return latest

    # -------------------------------------------------------------------------
    # Row commands
    # -------------------------------------------------------------------------
    def _do_ACT(self, rank, command, time):
        limits = self.minimum
        bank = self._bank(rank, command, time)
        where = f"rank {rank.index} bank {command.bank}"
        if bank.open:
            self._error(time, "bank state", f"ACT to open {where}")
        if command.row >> self.row_bits:
            self._error(time, "CA decode", f"row {command.row:#x} out of range")
        self._need("tRPpb", bank.pre, time, self._limit(rank, "tRPpb", bank.pre),
                   f"ACT {where} after PRE")
        self._need("tRPab", rank.prea, time, self._limit(rank, "tRPab", rank.prea),
                   f"ACT {where} after PREA")
        self._need("tRC", bank.act, time, self._limit(rank, "tRC", bank.act),
                   f"ACT {where} after ACT")
        self._need("tRFCpb", bank.refpb, time, limits["tRFCpb"],
                   f"ACT {where} after REFPB")
        last = self._last_other_bank(rank, bank, ("act", "refpb"))
        self._need("tRRD", last, time, self._limit(rank, "tRRD", last),
                   f"ACT {where} after ACT or REFPB")
        if len(rank.acts) == 4:
            self._need("tFAW", rank.acts[0], time, limits["tFAW"],
                       f"fifth ACT to rank {rank.index}")
        rank.acts.append(time)
        bank.open = True
        bank.row = command.row
        bank.act = time

    def _close(self, rank, bank, where, name, time):
        limits = self.minimum
        self._need("tRAS", bank.act, time, self._limit(rank, "tRAS", bank.act),
                   f"{name} {where} after ACT")
        self._need("tRTP", bank.rd, time, limits["tRTP"], f"{name} {where} after RD")
        self._need("tWRPRE", bank.wr, time, limits["tWRPRE"],
                   f"{name} {where} after WR")
        bank.open = False
        bank.pre = time

    def _do_PRE(self, rank, command, time):
        bank = self._bank(rank, command, time)
        where = f"rank {rank.index} bank {command.bank}"
        if not bank.open:
            self._error(time, "bank state", f"PRE to closed {where}")
            return
        self._close(rank, bank, where, "PRE", time)

    def _do_PREA(self, rank, command, time):
        for index, bank in enumerate(rank.banks):
            if bank.open:
                self._close(rank, bank, f"rank {rank.index} bank {index}",
                            "PREA", time)
        rank.prea = time

    # -------------------------------------------------------------------------
    # Column commands
    # -------------------------------------------------------------------------
    def _column(self, rank, command, time):
        bank = self._bank(rank, command, time)
        where = f"rank {rank.index} bank {command.bank}"
        if not bank.open:
            self._error(time, "bank state", f"{command.name} to closed {where}")
        self._need("tRCD", bank.act, time, self._limit(rank, "tRCD", bank.act),
                   f"{command.name} {where} after ACT")
        if command.column & 0x1F:
            self._error(time, "CA decode",
                        f"column {command.column:#x} is not line aligned")
        if command.ap:
            self._error(time, "CA decode", "auto precharge is not used")
        burst = rank.slots[rank.fsp_op][1] & 0x3
        if not (burst == 1 or (burst == 2 and command.bl)):
            self._error(time, "burst length",
                        f"{command.name} is not BL32 (MR1 BL {burst})")
        command.key = (rank.index, command.bank, bank.row, command.col)
        return bank

    def _bus_read_rules(self, rank, name, time):
        limits = self.minimum
        self._need("tCCD", rank.read, time, limits["tCCD"],
                   f"{name} after RD or MRR on rank {rank.index}")
        self._need("tWTR", rank.write, time, limits["tWTR"],
                   f"{name} after WR on rank {rank.index}")
        for other in self._other_ranks(rank):
            self._need("tRTRS", other.read, time, limits["tRTRS"],
                       f"{name} after RD or MRR on rank {other.index}")
            self._need("tWTRR", other.write, time, limits["tWTRR"],
                       f"{name} after WR on rank {other.index}")
        rank.read = time
        self.last_read = time

    def _do_RD(self, rank, command, time):
        bank = self._column(rank, command, time)
        self._bus_read_rules(rank, "RD", time)
        bank.rd = time
        command.data = self.read_line(command.key)

    def _bus_write_rules(self, rank, name, time):
        limits = self.minimum
        self._need("tCCD", rank.write, time, limits["tCCD"],
                   f"{name} after WR on rank {rank.index}")
        for other in self._other_ranks(rank):
            self._need("tRTRS", other.write, time, limits["tRTRS"],
                       f"{name} after WR on rank {other.index}")
        self._need("tRTW", self.last_read, time, limits["tRTW"],
                   f"{name} after RD or MRR")
        rank.write = time

    def _do_WR(self, rank, command, time):
        bank = self._column(rank, command, time)
        self._bus_write_rules(rank, "WR", time)
        bank.wr = time

    def _do_MWR(self, rank, command, time):
        self._error(time, "CA decode", "masked write is not used")

    # -------------------------------------------------------------------------
    # Multi-purpose commands
    # -------------------------------------------------------------------------
    def _mpc_data(self, rank, command, time):
        if any(bank.open for bank in rank.banks):
            self._error(time, "MPC",
                        f"{command.name} to rank {rank.index} with a bank open")
        if command.name in MPC_READS:
            self._bus_read_rules(rank, command.name, time)
        else:
            self._bus_write_rules(rank, command.name, time)

    def _do_RDDQ_CAL(self, rank, command, time):
        self._mpc_data(rank, command, time)
        beats = dqeye.rddq_cal_line(rank.mr.get(32, 0), rank.mr.get(15, 0))
        command.data = b"".join(beat.to_bytes(16, "little") for beat in beats)

    def _do_RD_FIFO(self, rank, command, time):
        self._mpc_data(rank, command, time)
        command.data = rank.fifo

    def _do_WR_FIFO(self, rank, command, time):
        self._mpc_data(rank, command, time)

    def write_fifo(self, rank_index, data):
        self.ranks[rank_index].fifo = bytes(data)

    def _osc_spacing(self, rank, name, time):
        self._need("tMRW", rank.mrw, time, self.minimum["tMRW"],
                   f"{name} to rank {rank.index} after MRW or OSC")
        rank.mrw = time

    def _do_OSC_START(self, rank, command, time):
        self._osc_spacing(rank, "OSC_START", time)
        rank.osc_start = self.cycle
        rank.osc_count = None

    def _do_OSC_STOP(self, rank, command, time):
        self._osc_spacing(rank, "OSC_STOP", time)
        if rank.osc_start is None:
            self._error(time, "OSC", f"OSC_STOP to rank {rank.index} without OSC_START")
            return
        run = self.cycle - rank.osc_start
        rank.osc_count = self.drift[rank.index].count(self.cycle, run)
        rank.osc_start = None
        self.counts["oscillator run"] += 1
        if self.osc_log is not None:
            self.osc_log.append((self.cycle, rank.index, run, rank.osc_count))

    # -------------------------------------------------------------------------
    # Refresh
    # -------------------------------------------------------------------------
    def _do_REFPB(self, rank, command, time):
        limits = self.minimum
        bank = self._bank(rank, command, time)
        where = f"rank {rank.index} bank {command.bank}"
        if bank.open:
            self._error(time, "bank state", f"REFPB to open {where}")
        self._need("tRPpb", bank.pre, time, self._limit(rank, "tRPpb", bank.pre),
                   f"REFPB {where} after PRE")
        self._need("tRPab", rank.prea, time, self._limit(rank, "tRPab", rank.prea),
                   f"REFPB {where} after PREA")
        self._need("tRFCpb", bank.refpb, time, limits["tRFCpb"],
                   f"REFPB {where} after REFPB")
        last = self._last_other_bank(rank, bank, ("act", "refpb"))
        self._need("tRRD", last, time, self._limit(rank, "tRRD", last),
                   f"REFPB {where} after ACT or REFPB")
        self._need("tPBR2PBR", self._last_other_bank(rank, bank, ("refpb",)),
                   time, limits["tPBR2PBR"], f"REFPB {where} after REFPB")
        if command.bank in rank.round:
            self._error(time, "refresh round",
                        f"{where} refreshed twice in one round")
        rank.round.add(command.bank)
        if len(rank.round) == 8:
            rank.round = set()
        bank.refpb = time
        rank.refs += 1
        self._check_debt(rank, time)
        self._check_burst(rank, time, 1)

    def _do_REFAB(self, rank, command, time):
        limits = self.minimum
        for index, bank in enumerate(rank.banks):
            where = f"rank {rank.index} bank {index}"
            if bank.open:
                self._error(time, "bank state", f"REFAB with open {where}")

            # Not in the command table, but the device needs the bank's own
            # precharge and per-bank refresh to finish before REFAB.
            self._need("tRPpb", bank.pre, time,
                       self._limit(rank, "tRPpb", bank.pre),
                       f"REFAB after PRE to {where}")
            self._need("tRFCpb", bank.refpb, time, limits["tRFCpb"],
                       f"REFAB after REFPB to {where}")
        self._need("tRPab", rank.prea, time, self._limit(rank, "tRPab", rank.prea),
                   f"REFAB to rank {rank.index} after PREA")
        rank.round = set()
        rank.refab = time
        rank.refs += 8
        self._check_debt(rank, time)
        self._check_burst(rank, time, 8)

    # -------------------------------------------------------------------------
    # Mode registers
    # -------------------------------------------------------------------------
    def _do_MRW(self, rank, command, time):
        self._need("tMRW", rank.mrw, time, self.minimum["tMRW"],
                   f"MRW to rank {rank.index} after MRW")
        rank.mrw = time
        ma, op = command.ma, command.op
        if ma == 13:
            if (op ^ rank.mr[13]) & MR13_FSP_OP:
                rank.fsp_change = time
            if op & MR13_CBT and not rank.cbt:
                rank.cbt_sp = self.sp
                rank.cbt_delay = self.ca_delay[rank.index]
                rank.ca_run = None
                rank.ca_passed = None
            rank.cbt = bool(op & MR13_CBT)
            rank.mr[13] = op
            rank.fsp_ok = None
        elif ma in FSP_REGISTERS:
            slot = rank.fsp_wr
            rank.slots[slot][ma] = op
            rank.written[slot].add(ma)
            rank.fsp_ok = None
        elif ma == 4 or ma in MA_OSC:
            self._error(time, "MRW", f"MR{ma} is read only")
        else:
            rank.mr[ma] = op
        if ma == 2:
            self._leveling(rank, bool(op & MR2_WR_LEV), time)

    def _leveling(self, rank, enter, time):
        if enter and not rank.leveling and any(bank.open for bank in rank.banks):
            self._error(time, "WR_LEV",
                        f"write leveling entered on rank {rank.index} with a bank open")
        if enter != rank.leveling:
            self.counts["WR_LEV entry" if enter else "WR_LEV exit"] += 1
        rank.leveling = enter

    def mode_register(self, rank_index, ma):
        rank = self.ranks[rank_index]
        if ma == 4:
            return rank.temperature
        if ma in MA_OSC:
            count = rank.osc_count or 0
            return count & 0xFF if ma == 18 else count >> 8
        if ma in FSP_REGISTERS:
            return rank.slots[rank.fsp_wr][ma]
        return rank.mr.get(ma, 0)

    def _do_MRR(self, rank, command, time):
        self._bus_read_rules(rank, "MRR", time)
        rank.mrr = time
        if command.ma in MA_OSC and rank.osc_count is None:
            self._error(time, "OSC",
                        f"MRR of MR{command.ma} on rank {rank.index} before an OSC_STOP")
        command.value = self.mode_register(rank.index, command.ma)

        # The new rate counts for the debt from this read because it is the
        # first moment the controller can know it. Spacing follows later.
        if command.ma == 4:
            self._accrue(rank, time)
            rank.rate = spec.decode_ref_rate(command.value)
            derated = rank.rate in spec.RATE_DERATED
            if derated != rank.derated:
                rank.derating.append((self._derate_start(time), derated))
            rank.derated = derated

    # -------------------------------------------------------------------------
    # ZQ calibration
    # -------------------------------------------------------------------------
    def _do_ZQSTART(self, rank, command, time):
        if not rank.initialized and self.slot_mismatch(rank.index, rank.fsp_op,
                                                       self.sp):
            self._error(time, "init order",
                        f"ZQSTART to rank {rank.index} before the mode "
                        f"registers of SP{self.sp} were written")
        rank.zqstart = time

    def _do_ZQLATCH(self, rank, command, time):
        if rank.zqstart is None:
            self._error(time, "init order",
                        f"ZQLATCH to rank {rank.index} without ZQSTART")
        self._need("tZQCAL", rank.zqstart, time, self.minimum["tZQCAL"],
                   f"ZQLATCH to rank {rank.index} after ZQSTART")
        rank.zqlatch = time
        if not rank.initialized:
            rank.initialized = True
            rank.debt_time = time
            rank.debt_acc = 0.0
            rank.refs = 0
