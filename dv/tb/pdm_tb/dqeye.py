# =============================================================================
# dqeye.py : DQ lane eyes, leveling edges, drift and expected results
# =============================================================================

from dataclasses import dataclass, field
from fractions import Fraction
from math import floor

from .catref import SweepConfig, longest_run

TAPS     = 64
CODES    = 128
LANES    = 2
ATTEMPTS = 2
WORDS    = 32

# -----------------------------------------------------------------------------
# Family ranges
# -----------------------------------------------------------------------------
HALF_WIDTH_RANGE  = (8, 20)
HALF_HEIGHT_RANGE = (16, 40)
TAP_MARGIN        = 2
CODE_MARGIN       = 4
CODE_TOP          = 123
WRITE_CODE_SPREAD = 6
EDGE_RANGE        = (4, 59)

# -----------------------------------------------------------------------------
# Register reset values
# -----------------------------------------------------------------------------
DQT_CFG0_RESET = 0x1010_0442
DQT_CFG1_RESET = 0x0C44_7F00
DQT_CFG2_RESET = 0x0014_7F00
DQT_CFG3_RESET = 0x0000_005A

STEP_LEVELING = 1
STEP_READ     = 2
STEP_WRITE    = 3


# -----------------------------------------------------------------------------
# Lane eye and leveling edge
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class LaneEye:
    centre_delay: int
    centre_vref: int
    half_width: int
    half_height: int

    @property
    def centre(self):
        return (self.centre_delay, self.centre_vref)

    def passes(self, delay, vref):
        reach = self.half_width * self.half_height
        return (self.half_height * abs(delay - self.centre_delay)
                + self.half_width * abs(vref - self.centre_vref)) <= reach

    def shifted(self, taps):
        return LaneEye(self.centre_delay + taps, self.centre_vref, self.half_width,
                       self.half_height)


class ClosedLaneEye:
    centre = None

    def passes(self, delay, vref):
        return False

    def shifted(self, taps):
        return self


@dataclass(frozen=True)
class LevelEdge:
    edge: int

    def sample(self, delay, rng):
        if delay >= self.edge:
            return 1
        if delay == self.edge - 1:
            return rng.getrandbits(1)
        return 0


# -----------------------------------------------------------------------------
# Random members
# -----------------------------------------------------------------------------
def _random_lane(rng, half_height=None, vref=None):
    half_width = rng.randint(*HALF_WIDTH_RANGE)
    if half_height is None:
        half_height = rng.randint(*HALF_HEIGHT_RANGE)
    delay = rng.randint(half_width + TAP_MARGIN, TAPS - 1 - TAP_MARGIN - half_width)
    if vref is None:
        vref = rng.randint(half_height + CODE_MARGIN, CODE_TOP - half_height)
    return LaneEye(delay, vref, half_width, half_height)


def random_read_eye(rng):
    return _random_lane(rng)


def random_write_eyes(rng):
    first = _random_lane(rng)
    while True:
        half_height = rng.randint(*HALF_HEIGHT_RANGE)
        low = max(half_height + CODE_MARGIN, first.centre_vref - WRITE_CODE_SPREAD)
        high = min(CODE_TOP - half_height, first.centre_vref + WRITE_CODE_SPREAD)
        if low <= high:
            return (first, _random_lane(rng, half_height, rng.randint(low, high)))


def random_edge(rng):
    return LevelEdge(rng.randint(*EDGE_RANGE))


def trainable_lanes(rng, read_cfg, write_cfg, fits=None):
    """Read eyes, write eyes and leveling edges of one rank's two lanes
    that the rule trains. fits, when given, must accept the write pair."""
    while True:
        read = (random_read_eye(rng), random_read_eye(rng))
        if not any(expected_read(read_cfg, lane.passes).failed for lane in read):
            break
    while True:
        write = random_write_eyes(rng)
        if fits is not None and not fits(write):
            continue
        if not expected_write(write_cfg, [lane.passes for lane in write]).failed:
            break
    return read, write, (random_edge(rng), random_edge(rng))


def delay_hit(target, delay, tolerance=1):
    return delay is not None and abs(delay - target) <= tolerance


# -----------------------------------------------------------------------------
# Sweep settings
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class LevelConfig:
    samples: int = 2
    run: int = 4
    settle: int = 4

    @classmethod
    def from_register(cls, cfg0):
        return cls(samples=cfg0 & 0xF, run=(cfg0 >> 4) & 0xF, settle=(cfg0 >> 8) & 0xFF)


def read_sweep(cfg0=DQT_CFG0_RESET, cfg1=DQT_CFG1_RESET, cfg2=DQT_CFG2_RESET):
    return SweepConfig(
        vref_min=cfg1 & 0x7F,
        vref_max=(cfg1 >> 8) & 0x7F,
        vref_step=(cfg1 >> 16) & 0xF,
        tap_step=(cfg1 >> 20) & 0xF,
        min_width=(cfg1 >> 24) & 0x3F,
        patterns=(cfg2 >> 20) & 0xF,
        delay_settle=(cfg0 >> 16) & 0xFF,
        vref_settle=(cfg0 >> 24) & 0xFF,
    )


def write_sweep(cfg0=DQT_CFG0_RESET, cfg1=DQT_CFG1_RESET, cfg2=DQT_CFG2_RESET):
    read = read_sweep(cfg0, cfg1, cfg2)
    return SweepConfig(
        vref_min=cfg2 & 0x7F,
        vref_max=(cfg2 >> 8) & 0x7F,
        vref_step=(cfg2 >> 16) & 0xF,
        tap_step=read.tap_step,
        min_width=read.min_width,
        patterns=read.patterns,
        delay_settle=read.delay_settle,
        vref_settle=read.vref_settle,
    )


# -----------------------------------------------------------------------------
# Expected results
# -----------------------------------------------------------------------------
@dataclass
class LaneResult:
    failed: bool
    delay: int = None
    vref: int = None
    width: int = 0
    coarse_tap: int = None


@dataclass
class WriteResult:
    failed: bool
    vref: int = None
    lanes: list = field(default_factory=list)
    fail_lane: int = None

    @property
    def delays(self):
        return [lane.delay for lane in self.lanes]


def reads_high(samples, count):
    return len(samples) == count and all(samples)


def expected_level(high, run):
    """First tap of the first run of `run` taps that read high, or None.
    high[t] is the tap's outcome, from the samples the PHY returned."""
    length = 0
    for tap, flag in enumerate(high):
        length = length + 1 if flag else 0
        if run and length == run:
            return tap - run + 1
    return None


def level_from_pulses(pulses, lane, samples, run):
    """Leveling result of one lane from the levels returned for a sequence of
    pulses, given as (delays per lane, levels as a bit per lane). Pulses at
    one tap form visits of `samples`, and the last attempt starts after the
    last fall of the tap."""
    visits = []
    for delays, level in pulses:
        tap = delays[lane]
        bit = (level >> lane) & 1
        if visits and visits[-1][0] == tap and len(visits[-1][1]) < samples:
            visits[-1][1].append(bit)
        else:
            visits.append((tap, [bit]))
    start = 0
    for index in range(1, len(visits)):
        if visits[index][0] < visits[index - 1][0]:
            start = index
    high = [False] * TAPS
    for tap, levels in visits[start:]:
        high[tap] = reads_high(levels, samples)
    return expected_level(high, run)


def _middle(values, run):
    return values[(run[0] + run[1]) >> 1]


def coarse_windows(cfg, passes):
    """Longest run of passing coarse taps per code, as (first, last, points)."""
    taps = cfg.coarse_taps()
    windows = []
    for code in cfg.codes():
        run = longest_run(passes(tap, code) for tap in taps)
        windows.append(None if run is None else (taps[run[0]], taps[run[1]], run[1] - run[0] + 1))
    return windows


def _widest_centre(windows):
    widest = None
    for window in windows:
        if window is not None and (widest is None or window[2] > widest[2]):
            widest = window
    return None if widest is None else (widest[0] + widest[1]) >> 1


def _holds(window, tap):
    return window is not None and window[0] <= tap <= window[1]


def _fine(cfg, passes, vref, coarse_tap):
    run = longest_run(passes(tap, vref) for tap in range(TAPS))
    if run is None:
        return LaneResult(True, vref=vref, coarse_tap=coarse_tap)
    width = run[1] - run[0] + 1
    return LaneResult(width < cfg.min_width, (run[0] + run[1]) >> 1, vref, width, coarse_tap)


def expected_read(cfg, passes):
    """Read eye of one lane. passes(delay, vref) is the lane's point oracle."""
    codes = cfg.codes()
    windows = coarse_windows(cfg, passes)
    centre = _widest_centre(windows)
    if centre is None:
        return LaneResult(True)
    run = longest_run(_holds(window, centre) for window in windows)
    return _fine(cfg, passes, _middle(codes, run), centre)


def expected_write(cfg, passes):
    """Write eye of both lanes of a rank. passes[l](delay, vref) per lane."""
    codes = cfg.codes()
    windows = [coarse_windows(cfg, lane) for lane in passes]
    centres = [_widest_centre(lane) for lane in windows]
    for lane, centre in enumerate(centres):
        if centre is None:
            return WriteResult(True, fail_lane=lane)
    hits = [all(_holds(windows[lane][index], centres[lane]) for lane in range(len(passes)))
            for index in range(len(codes))]
    run = longest_run(hits)
    if run is None:
        return WriteResult(True)
    vref = _middle(codes, run)
    lanes = [_fine(cfg, lane, vref, centre) for lane, centre in zip(passes, centres)]
    failing = [index for index, lane in enumerate(lanes) if lane.failed]
    return WriteResult(bool(failing), vref, lanes, failing[0] if failing else None)


# -----------------------------------------------------------------------------
# Data patterns
# -----------------------------------------------------------------------------
def words_to_line(words):
    beats = [0, 0, 0, 0]
    for index, word in enumerate(words):
        beats[index >> 3] |= (word & 0xFFFF) << (16 * (index & 7))
    return beats


def line_to_words(beats):
    return [(beats[index >> 3] >> (16 * (index & 7))) & 0xFFFF for index in range(WORDS)]


def rddq_cal_line(pat_a, pat_b):
    words = []
    for index in range(WORDS):
        byte = (0xFF if (pat_a >> (index & 7)) & 1 else 0) ^ (pat_b & 0xFF)
        words.append(byte | (byte << 8))
    return words_to_line(words)


FIFO_LFSR_TAPS = 0xB400


def fifo_line(seed):
    seed &= 0xFF
    word = (seed << 8) | (~seed & 0xFF)
    words = []
    for _ in range(WORDS):
        words.append(word)
        word = (word >> 1) ^ (FIFO_LFSR_TAPS if word & 1 else 0)
    return words_to_line(words)


def lane_mask(lanes):
    """128-bit mask of the bytes of the given lanes in every word."""
    mask = 0
    for lane in lanes:
        for word in range(8):
            mask |= 0xFF << (16 * word + 8 * lane)
    return mask


def corrupt_line(beats, lanes, rng):
    """Flip bits in every byte of the failing lanes, never none of them."""
    if not lanes:
        return list(beats)
    out = []
    for beat in beats:
        flips = 0
        for word in range(8):
            for lane in lanes:
                flips |= rng.randint(1, 255) << (16 * word + 8 * lane)
        out.append(beat ^ flips)
    return out


def failing_lanes(expected, observed):
    lanes = []
    for lane in range(LANES):
        mask = lane_mask([lane])
        if any((want ^ got) & mask for want, got in zip(expected, observed)):
            lanes.append(lane)
    return lanes


# -----------------------------------------------------------------------------
# Drift
# -----------------------------------------------------------------------------
# Ramps are in taps per million controller cycles. The fastest ramp moves the
# centre by 0.13 tap per default measurement interval, about a third of the
# tracking budget, and by 26 taps over 200 intervals.
RAMP_FASTEST     = 4
INTERVAL_DEFAULT = 0x8000
RUN_DEFAULT      = 0x100
LIMIT_DEFAULT    = 8
DELAY_NOMINAL    = 32
OSC_ZERO         = 64
OSC_SCALE        = 16
COUNT_MAX        = 0xFFFF
CORR_RANGE       = (-128, 127)
TPC_RANGE        = (-128, 127)


# The count grows by (OSC_ZERO - delay) / OSC_SCALE for every cycle of the
# run, so an OSC_STOP that comes late by one cycle moves the correction by
# (OSC_ZERO - delay) / run taps, an eighth of a tap at the nominal delay.
def osc_count(delay, run):
    """Oscillator count of a run of `run` cycles at DQS-to-DQ delay `delay`."""
    count = (run * (OSC_ZERO - Fraction(delay))) // OSC_SCALE
    return max(0, min(COUNT_MAX, int(count)))


def tpc_for_run(run):
    """TPC in 1/16 tap per count that turns a count change into taps."""
    value = -Fraction(16 * OSC_SCALE, run)
    return max(TPC_RANGE[0], min(TPC_RANGE[1], round(value)))


def correction(count, baseline, tpc):
    value = ((count - baseline) * tpc) >> 4
    return max(CORR_RANGE[0], min(CORR_RANGE[1], value))


def tracked_delay(trained, corr):
    return max(0, min(TAPS - 1, trained + corr))


class DriftRamp:
    """DQS-to-DQ delay of one rank, in taps, as a piecewise linear ramp.

    The write eye centre moves with the delay, rounded to the nearest tap,
    from the delay at which the rank's eyes were drawn."""

    def __init__(self, delay=DELAY_NOMINAL, rate=0, cycle=0):
        self.reference = Fraction(delay)
        self._start = Fraction(delay)
        self._rate = Fraction(rate)
        self._since = cycle

    def set_rate(self, rate, cycle):
        self._start = self.delay(cycle)
        self._rate = Fraction(rate)
        self._since = cycle

    @property
    def rate(self):
        return self._rate

    def delay(self, cycle):
        return self._start + self._rate * (cycle - self._since) / 1_000_000

    def shift(self, cycle):
        offset = self.delay(cycle) - self.reference
        return floor(offset + Fraction(1, 2))

    def count(self, cycle, run):
        return osc_count(self.delay(cycle), run)

    def eye(self, base, cycle):
        return base.shifted(self.shift(cycle))
