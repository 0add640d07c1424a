# =============================================================================
# eye.py : CA eye shapes and their centres for CA training
# =============================================================================

from dataclasses import dataclass

TAPS  = 64
CODES = 128

# -----------------------------------------------------------------------------
# Family ranges
# -----------------------------------------------------------------------------
HALF_WIDTH_RANGE = (8, 16)
SLOPE_RANGE      = (6, 16)
SHEAR_RANGE      = (-4, 4)
CODE_LIMIT       = 124

# An edge point fails each pattern with probability EDGE_FAIL / 65536.
EDGE_FAIL = 16384

MASK64 = (1 << 64) - 1


def mix(value):
    """splitmix64 finalizer, so noise is a pure function of its key."""
    value = (value + 0x9E3779B97F4A7C15) & MASK64
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & MASK64
    return value ^ (value >> 31)


def point_hash(seed, tap, code, pattern):
    return mix(mix(seed & MASK64) ^ (tap | (code << 8) | (pattern << 16)))


# -----------------------------------------------------------------------------
# Sheared diamond
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Eye:
    """Point (t, v) is inside when |t - tc(v)| <= H - |v - vc| * K / 16 with
    tc(v) = tc + (v - vc) * D / 16. Margins are kept in sixteenths of a tap so
    every test is exact in integers."""

    tc: int
    vc: int
    half_width: int
    slope: int
    shear: int
    noise: bool = False
    seed: int = 0

    @property
    def centre(self):
        return (self.tc, self.vc)

    def margin(self, tap, code):
        offset = code - self.vc
        reach = 16 * self.half_width - abs(offset) * self.slope
        return reach - abs(16 * (tap - self.tc) - offset * self.shear)

    def inside(self, tap, code, sequence=0):
        return self.margin(tap, code) >= 0

    def edge(self, tap, code):
        return 0 <= self.margin(tap, code) < 16

    def passes(self, tap, code, pattern, sequence=0):
        margin = self.margin(tap, code)
        if margin < 0:
            return False
        if self.noise and margin < 16:
            return (point_hash(self.seed, tap, code, pattern) & 0xFFFF) >= EDGE_FAIL
        return True


class ClosedEye:
    centre = None

    def inside(self, tap, code, sequence=0):
        return False

    def passes(self, tap, code, pattern, sequence=0):
        return False


class PhasedEye:
    """One eye for the patterns numbered below switch_at, another after."""

    def __init__(self, first, second, switch_at):
        self.first = first
        self.second = second
        self.switch_at = switch_at
        self.centre = getattr(second, "centre", None)

    def _shape(self, sequence):
        return self.first if sequence < self.switch_at else self.second

    def inside(self, tap, code, sequence=0):
        return self._shape(sequence).inside(tap, code, sequence)

    def passes(self, tap, code, pattern, sequence=0):
        return self._shape(sequence).passes(tap, code, pattern, sequence)


# -----------------------------------------------------------------------------
# Random members
# -----------------------------------------------------------------------------
def random_eye(rng, noise=True):
    half_width = rng.randint(*HALF_WIDTH_RANGE)
    slope = rng.randint(*SLOPE_RANGE)
    shear = rng.randint(*SHEAR_RANGE)
    height = -(-16 * half_width // slope)
    return Eye(
        tc=rng.randint(half_width, TAPS - 1 - half_width),
        vc=rng.randint(height, CODE_LIMIT - height),
        half_width=half_width,
        slope=slope,
        shear=shear,
        noise=noise,
        seed=rng.getrandbits(32),
    )


def narrow_eye(rng, min_width=4, tap_step=4):
    """Widest row 2H + 1 below min_width, with a coarse tap at its centre."""
    half_width = max((min_width - 2) // 2, 0)
    steps = (TAPS - 1 - half_width) // tap_step
    return Eye(
        tc=tap_step * rng.randint(1, max(steps, 1)),
        vc=rng.randint(16, CODE_LIMIT - 16),
        half_width=half_width,
        slope=max(half_width, 1),
        shear=0,
    )


def delay_hit(eye, tap, tolerance=1):
    return abs(tap - eye.tc) <= tolerance
