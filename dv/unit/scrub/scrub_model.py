# =============================================================================
# scrub_model.py : reference walk and interval of the scrubber
# =============================================================================

COL_BITS = 5
ROW_BITS_FIELD = 16
BANKS = 8
LINE_LIMIT = 1 << 25


def join(rank, bank, row, col):
    return (rank << 24) | (bank << 21) | (row << 5) | col


def split(line):
    return (line >> 24) & 1, (line >> 21) & 7, (line >> 5) & 0xFFFF, line & 31


def row_bits_of(code):
    return {0: 14, 1: 15}.get(code, 16)


# -----------------------------------------------------------------------------
# Walk
# -----------------------------------------------------------------------------
class Walk:
    """Walk order of the scrubber over the usable lines of one channel."""

    def __init__(self, row_code, two_ranks, start, end):
        self.rows = 1 << row_bits_of(row_code)
        self.carve_first = self.rows - self.rows // 8
        self.ranks = 2 if two_ranks else 1
        self.start = start
        self.end = end

    def usable(self, line):
        rank, _, row, _ = split(line)
        return rank < self.ranks and row < self.carve_first

    def at_or_after(self, line):
        """Smallest usable line not below line, searched row by row, or None."""
        rank, bank, row, col = split(line)
        while True:
            if rank >= self.ranks:
                return None
            if row < self.carve_first:
                return join(rank, bank, row, col)
            row, col = row + 1, 0
            if row == 1 << ROW_BITS_FIELD:
                row, bank = 0, bank + 1
            if bank == BANKS:
                bank, rank = 0, rank + 1

    def first(self):
        start = self.start
        if self.ranks == 1:
            start &= ~(1 << 24)
        line = self.at_or_after(start)
        return 0 if line is None else line

    def step(self, line):
        """Line after a scrubbed line, and whether a pass ended with it."""
        after = self.at_or_after(line + 1) if line + 1 < LINE_LIMIT else None
        if after is None or line <= self.end < after:
            return self.first(), True
        return after, False


# -----------------------------------------------------------------------------
# Interval
# -----------------------------------------------------------------------------
def request_cycle(done_cycle, interval, paused):
    """Cycle in which the request after a completion (or EN rising) is raised.

    The interval counts the unpaused cycles after the completion, and the
    request follows the last of them. With interval 0 it follows the first
    unpaused cycle from the completion on.
    """
    cycle = done_cycle if interval == 0 else done_cycle + 1
    left = max(interval, 1)
    while cycle < done_cycle + interval + 1_000_000:
        if not paused(cycle):
            left -= 1
            if left == 0:
                return cycle + 1
        cycle += 1
    raise AssertionError(f"paused for a million cycles after cycle {done_cycle}")
