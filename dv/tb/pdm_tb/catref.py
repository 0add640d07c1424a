# =============================================================================
# catref.py : reference sweep of CA training
# =============================================================================

from dataclasses import dataclass, field

TAPS       = 64
MAX_CODES  = 32
ATTEMPTS   = 2
WIDTH_MAX  = 63


# -----------------------------------------------------------------------------
# Sweep settings
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class SweepConfig:
    vref_min: int = 0
    vref_max: int = 124
    vref_step: int = 4
    tap_step: int = 4
    min_width: int = 4
    patterns: int = 4
    vref_settle: int = 16
    delay_settle: int = 8

    @classmethod
    def from_registers(cls, cfg0, cfg1):
        return cls(
            vref_min=cfg0 & 0x7F,
            vref_max=(cfg0 >> 8) & 0x7F,
            vref_step=(cfg0 >> 16) & 0xF,
            tap_step=(cfg0 >> 20) & 0xF,
            min_width=(cfg0 >> 24) & 0x3F,
            vref_settle=cfg1 & 0xFF,
            delay_settle=(cfg1 >> 8) & 0xFF,
            patterns=(cfg1 >> 16) & 0xF,
        )

    def codes(self):
        codes = []
        while len(codes) < MAX_CODES:
            code = self.vref_min + len(codes) * self.vref_step
            if code > self.vref_max:
                break
            codes.append(code)
        return codes

    def coarse_taps(self):
        if self.tap_step == 0:
            raise ValueError("TAP_STEP of zero gives no coarse tap sequence")
        return list(range(0, TAPS, self.tap_step))


# -----------------------------------------------------------------------------
# Outcome
# -----------------------------------------------------------------------------
@dataclass
class Attempt:
    failed: bool
    coarse_tap: int = None
    tap: int = None
    vref: int = None
    width: int = 0
    points: list = field(default_factory=list)


@dataclass
class Outcome:
    failed: bool
    tap: int
    vref: int
    width: int
    attempts: list

    @property
    def points(self):
        return [point for attempt in self.attempts for point in attempt.points]


def longest_run(flags):
    """First and last index of the first longest run of True, or None."""
    best = None
    start = None
    for index, flag in enumerate(list(flags) + [False]):
        if flag and start is None:
            start = index
        elif not flag and start is not None:
            if best is None or index - start > best[1] - best[0] + 1:
                best = (start, index - 1)
            start = None
    return best


# -----------------------------------------------------------------------------
# Sweep
# -----------------------------------------------------------------------------
class Sweep:
    """Both passes of one training against a pass oracle.

    oracle(tap, code, pattern, sequence) answers one pattern, where pattern
    counts within the point and sequence counts every pattern of the training.
    """

    def __init__(self, cfg, oracle):
        self.cfg = cfg
        self.oracle = oracle
        self.sequence = 0

    def point(self, tap, code, points):
        passed = True
        for pattern in range(self.cfg.patterns):
            if not self.oracle(tap, code, pattern, self.sequence):
                passed = False
            self.sequence += 1
        points.append((tap, code))
        return passed

    def attempt(self):
        cfg = self.cfg
        points = []
        codes = cfg.codes()
        taps = cfg.coarse_taps()

        # Coarse pass
        windows = []
        for code in codes:
            flags = [self.point(tap, code, points) for tap in taps]
            run = longest_run(flags)
            if run is None:
                windows.append(None)
            else:
                windows.append((taps[run[0]], taps[run[1]], run[1] - run[0] + 1))
        widest = None
        for window in windows:
            if window is not None and (widest is None or window[2] > widest[2]):
                widest = window
        if widest is None:
            return Attempt(failed=True, points=points)
        centre = (widest[0] + widest[1]) >> 1

        # VREF choice
        hits = [window is not None and window[0] <= centre <= window[1] for window in windows]
        first, last = longest_run(hits)
        vref = (codes[first] + codes[last]) >> 1

        # Fine pass
        flags = [self.point(tap, vref, points) for tap in range(TAPS)]
        run = longest_run(flags)
        if run is None:
            if cfg.min_width == 0:
                raise ValueError("MIN_WIDTH of zero with no passing fine tap has no defined result")
            return Attempt(failed=True, coarse_tap=centre, vref=vref, points=points)
        # A window of all 64 taps is reported as 63, the top of CAT_WIDTH
        width = min(run[1] - run[0] + 1, WIDTH_MAX)
        tap = (run[0] + run[1]) >> 1
        return Attempt(failed=width < cfg.min_width, coarse_tap=centre, tap=tap, vref=vref,
                       width=width, points=points)


def train(cfg, oracle):
    sweep = Sweep(cfg, oracle)
    attempts = []
    for _ in range(ATTEMPTS):
        attempt = sweep.attempt()
        attempts.append(attempt)
        if not attempt.failed:
            return Outcome(False, attempt.tap, attempt.vref, attempt.width, attempts)
    return Outcome(True, None, None, None, attempts)
