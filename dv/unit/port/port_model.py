# =============================================================================
# port_model.py : expected-value model of one host port
# =============================================================================

from collections import Counter, defaultdict, deque

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

BUS_BYTES = 16
LINE_BYTES = 64


class ModelError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Address map
# -----------------------------------------------------------------------------
class AddressMap:
    def __init__(self, two_ranks, row_bits, bank_xor, ecc_on=0):
        self.two_ranks = int(two_ranks)
        self.row_bits = int(row_bits)
        self.bank_xor = int(bank_xor)
        self.ecc_on = int(ecc_on)
        self.rows = {0: 14, 1: 15}.get(self.row_bits, 16)
        self.row_lsb = 16 if self.two_ranks else 15
        self.size = 1 << (self.row_lsb + self.rows)
        # With ECC on, the top eighth of the rows of every bank holds check bits
        self.carve_row = 7 << (self.rows - 3)

    def above(self, addr):
        return addr >= self.size

    def carved(self, addr):
        row = (addr >> self.row_lsb) & ((1 << self.rows) - 1)
        return bool(self.ecc_on) and row >= self.carve_row

    def decerr(self, addr):
        return self.above(addr) or self.carved(addr)

    def row_addr(self, row):
        """Lowest host address of a row."""
        return row << self.row_lsb

    def decode(self, addr):
        chan = (addr >> 6) & 1
        col = (addr >> 7) & 0x1F
        row = (addr >> self.row_lsb) & ((1 << self.rows) - 1)
        rank = (addr >> 15) & 1 if self.two_ranks else 0
        bank = (addr >> 12) & 7
        if self.bank_xor:
            bank ^= row & 7
        return chan, (rank, bank, row, col)


def default_line(chan, coords):
    """Contents of a DRAM line never written, a fixed function of its place."""
    rank, bank, row, col = coords
    seed = (chan * 0x9E3779B1 + rank * 0x85EBCA77 + bank * 0xC2B2AE3D
            + row * 0x27D4EB2F + col * 0x165667B1) & 0xFFFFFFFF
    out = bytearray(LINE_BYTES)
    for index in range(LINE_BYTES):
        seed = (seed * 1103515245 + 12345) & 0xFFFFFFFF
        out[index] = (seed >> 16) & 0xFF
    return out


class Poison:
    """Beats the channel model returns with an error, by DRAM place: a hashed
    spread over the memory, plus lines named with the beats to flag."""

    def __init__(self, hashed=False, lines=None):
        self.hashed = bool(hashed)
        self.lines = dict(lines or {})

    def beat(self, chan, coords, beat):
        if beat in self.lines.get((chan, coords), ()):
            return True
        if not self.hashed:
            return False
        rank, bank, row, col = coords
        key = (chan * 131 + rank * 37 + bank * 11 + row * 7 + col * 3) % 29
        return key == 0 and beat == (col & 3)

    def line(self, chan, coords):
        return any(self.beat(chan, coords, beat) for beat in range(4))


# -----------------------------------------------------------------------------
# AXI burst arithmetic
# -----------------------------------------------------------------------------
def beat_addresses(addr, length, size, burst):
    count = length + 1
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    if burst == BURST_FIXED:
        return [addr] * count
    out = [addr]
    if burst == BURST_WRAP:
        span = count * nbytes
        lower = (addr // span) * span
        cur = aligned
        for _ in range(1, count):
            cur += nbytes
            if cur >= lower + span:
                cur = lower
            out.append(cur)
        return out
    for beat in range(1, count):
        out.append(aligned + beat * nbytes)
    return out


def beat_lanes(addr, size, first):
    """Byte lanes that carry data for a beat at addr."""
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    start = (addr if first else aligned) % BUS_BYTES
    stop = (aligned % BUS_BYTES) + nbytes
    return range(start, stop)


def line_runs(addrs, burst):
    """Line accesses of a burst as lists of beat numbers. A wrap that ends in
    the line it started in accesses that line once, for both runs."""
    runs = []
    for index, addr in enumerate(addrs):
        if runs and burst != BURST_FIXED and (addrs[runs[-1][-1]] >> 6) == (addr >> 6):
            runs[-1].append(index)
        else:
            runs.append([index])
    if (burst == BURST_WRAP and len(runs) > 1
            and (addrs[runs[0][0]] >> 6) == (addrs[runs[-1][0]] >> 6)):
        runs[0].extend(runs.pop())
    return runs


# -----------------------------------------------------------------------------
# Port model
# -----------------------------------------------------------------------------
class PortModel:
    """Expected responses of one port, fed from AXI handshakes."""

    def __init__(self, amap, poison):
        self.amap = amap
        self.poison = poison
        self.memory = {}
        self.aw_queue = deque()
        self.w_beats = deque()
        self.read_expect = defaultdict(deque)
        self.r_current = None
        self.r_index = 0
        self.expect_write_lines = Counter()
        self.expect_read_lines = Counter()
        self.expect_decerr = Counter()
        self.outstanding = 0
        self.writes_done = 0
        self.reads_done = 0
        self.beats_checked = 0
        self.on_write_done = None
        self.on_read_done = None
        self.trace_line = None
        self.cover = Counter()
        self.channels = None
        self.write_matched = Counter()
        self.w_claimed = 0
        self.log = None

    def trace(self, kind, cmd, addrs):
        if self.trace_line is not None and self.log is not None:
            if any((addr >> 6) == self.trace_line for addr in addrs):
                self.log(f"{kind} id {cmd['id']} addr {cmd['addr']:#x} len {cmd.get('len')} "
                         f"size {cmd.get('size')} burst {cmd.get('burst')}")

    # Host view of memory
    def read_byte(self, addr):
        if addr in self.memory:
            return self.memory[addr]
        chan, coords = self.amap.decode(addr)
        return default_line(chan, coords)[addr % LINE_BYTES]

    # Write side
    def aw(self, awid, addr, length, size, burst, qos, tag=None):
        self.aw_queue.append(dict(id=awid, addr=addr, len=length, size=size,
                                  burst=burst, qos=qos, tag=tag))
        self.cover[f"aw_burst{burst}_size{size}"] += 1
        self.w_claimed += length + 1
        self.outstanding += 1

    def w(self, data, strb):
        self.w_beats.append((data, strb))
        self.w_seen = getattr(self, "w_seen", 0) + 1
        if self.w_seen > self.w_claimed:
            self.cover["w_before_aw"] += 1

    def b(self, bid, bresp):
        if not self.aw_queue:
            raise ModelError(f"B id {bid:#x} with no write outstanding")
        cmd = self.aw_queue.popleft()
        if bid != cmd["id"]:
            raise ModelError(f"B id {bid:#x}, expected {cmd['id']:#x} (AW order)")
        if len(self.w_beats) < cmd["len"] + 1:
            raise ModelError("B before every W beat of its burst")
        beats = [self.w_beats.popleft() for _ in range(cmd["len"] + 1)]
        addrs = beat_addresses(cmd["addr"], cmd["len"], cmd["size"], cmd["burst"])
        decerr = any(self.amap.decerr(addr) for addr in addrs)
        self.trace("B", cmd, addrs)
        want = RESP_DECERR if decerr else RESP_OKAY
        if bresp != want:
            raise ModelError(f"BRESP {bresp} for AW {cmd['addr']:#x}, expected {want}")
        if any(self.amap.carved(addr) for addr in addrs):
            self.cover["aw_carved"] += 1
        for run in line_runs(addrs, cmd["burst"]):
            base = addrs[run[0]] & ~(LINE_BYTES - 1)
            if self.amap.decerr(base):
                self.expect_decerr[(base, 1)] += 1
                continue
            mask = 0
            for index in run:
                mask |= beats[index][1] << (((addrs[index] >> 4) & 3) * BUS_BYTES)
            self.cover["line_zero" if mask == 0 else
                       "line_full" if mask == (1 << 64) - 1 else "line_partial"] += 1
            if mask:
                chan, coords = self.amap.decode(base)
                key = (chan, coords, cmd["qos"], mask)
                self.expect_write_lines[key] += 1
                # Every line of the burst has reached its channel before B
                if self.channels is not None:
                    seen = self.channels[chan].write_lines[key]
                    if seen <= self.write_matched[key]:
                        raise ModelError(f"B for AW {cmd['addr']:#x} before its line at "
                                         f"{base:#x} was written")
                    self.write_matched[key] += 1
        for index, addr in enumerate(addrs):
            if not self.amap.decerr(addr):
                data, strb = beats[index]
                base = addr & ~(BUS_BYTES - 1)
                for lane in range(BUS_BYTES):
                    if (strb >> lane) & 1:
                        self.memory[base + lane] = (data >> (8 * lane)) & 0xFF
        self.cover[f"b_resp{bresp}"] += 1
        self.outstanding -= 1
        self.writes_done += 1
        if self.on_write_done:
            self.on_write_done(cmd)

    # Read side
    def ar(self, arid, addr, length, size, burst, qos, tag=None):
        addrs = beat_addresses(addr, length, size, burst)
        self.cover[f"ar_burst{burst}_size{size}"] += 1
        if any(self.amap.carved(beat_addr) for beat_addr in addrs):
            self.cover["ar_carved"] += 1
        if addr % (1 << size):
            self.cover["ar_unaligned"] += 1
        beats = []
        for index, beat_addr in enumerate(addrs):
            lanes = list(beat_lanes(beat_addr, size, index == 0))
            base = beat_addr & ~(BUS_BYTES - 1)
            if self.amap.decerr(beat_addr):
                beats.append((RESP_DECERR, lanes, None))
                continue
            values = {lane: self.read_byte(base + lane) for lane in lanes}
            # An error on any beat of the line answers SLVERR on every beat
            # that carries bytes of that line
            chan, coords = self.amap.decode(beat_addr)
            bad = self.poison.line(chan, coords)
            if bad and not self.poison.beat(chan, coords, (beat_addr >> 4) & 3):
                self.cover["r_slverr_other_beat"] += 1
            beats.append((RESP_SLVERR if bad else RESP_OKAY, lanes, values))
        for run in line_runs(addrs, burst):
            base = addrs[run[0]] & ~(LINE_BYTES - 1)
            if self.amap.decerr(base):
                self.expect_decerr[(base, 0)] += 1
            else:
                chan, coords = self.amap.decode(base)
                self.expect_read_lines[(chan, coords, qos)] += 1
        self.trace("AR", dict(id=arid, addr=addr, len=length, size=size, burst=burst), addrs)
        self.read_expect[arid].append(dict(id=arid, addr=addr, beats=beats, tag=tag))
        self.outstanding += 1

    def r(self, rid, rdata, rresp, rlast):
        if self.r_current is None:
            if not self.read_expect[rid]:
                raise ModelError(f"R id {rid:#x} with no read outstanding")
            self.r_current = self.read_expect[rid].popleft()
            self.r_index = 0
        cmd = self.r_current
        if rid != cmd["id"]:
            raise ModelError(f"R id {rid:#x} inside burst of id {cmd['id']:#x}")
        resp, lanes, values = cmd["beats"][self.r_index]
        last = self.r_index == len(cmd["beats"]) - 1
        if rresp != resp:
            raise ModelError(f"RRESP {rresp} at beat {self.r_index} of AR {cmd['addr']:#x}, "
                             f"expected {resp}")
        if bool(rlast) != last:
            raise ModelError(f"RLAST {rlast} at beat {self.r_index} of AR {cmd['addr']:#x}")
        if values is not None:
            for lane in lanes:
                got = (rdata >> (8 * lane)) & 0xFF
                if got != values[lane]:
                    raise ModelError(f"R data lane {lane} beat {self.r_index} of AR "
                                     f"{cmd['addr']:#x}: {got:#04x}, expected {values[lane]:#04x}")
        self.beats_checked += 1
        self.cover[f"r_resp{rresp}"] += 1
        self.r_index += 1
        if last:
            self.r_current = None
            self.outstanding -= 1
            self.reads_done += 1
            if self.on_read_done:
                self.on_read_done(cmd)

    def finish_checks(self, channels, decerr_seen):
        if self.aw_queue or self.w_beats or any(self.read_expect.values()) or self.r_current:
            raise ModelError("transactions left outstanding at the end")
        seen_writes = Counter()
        seen_reads = Counter()
        for chan in channels:
            seen_writes.update(chan.write_lines)
            seen_reads.update(chan.read_lines)
        if seen_writes != self.expect_write_lines:
            raise ModelError(f"write lines differ: extra {seen_writes - self.expect_write_lines}, "
                             f"missing {self.expect_write_lines - seen_writes}")
        if seen_reads != self.expect_read_lines:
            raise ModelError(f"read lines differ: extra {seen_reads - self.expect_read_lines}, "
                             f"missing {self.expect_read_lines - seen_reads}")
        if Counter(decerr_seen) != self.expect_decerr:
            raise ModelError(f"DECERR reports differ: seen {Counter(decerr_seen)}, "
                             f"expected {self.expect_decerr}")
        for addr, value in self.memory.items():
            chan, coords = self.amap.decode(addr)
            got = channels[chan].line(coords)[addr % LINE_BYTES]
            if got != value:
                raise ModelError(f"DRAM byte {addr:#x} holds {got:#04x}, expected {value:#04x}")
