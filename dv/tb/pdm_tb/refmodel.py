# =============================================================================
# refmodel.py : transaction reference model of the host ports
# =============================================================================

from collections import deque

LINE_BYTES = 64
BUS_BYTES = 16
NUM_PORTS = 4

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# A line whose open writes form more orders or states than this is tracked
# per byte until a read of the whole line settles it again.
MAX_DOWNSETS = 4096
MAX_STATES = 256


class ModelError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Address map
# -----------------------------------------------------------------------------
def device_size(row_bits=16, two_ranks=True):
    return 1 << (15 + (1 if two_ranks else 0) + row_bits)


def decode(address, row_bits=16, two_ranks=True, bank_xor=False):
    channel = (address >> 6) & 1
    column = (address >> 7) & 0x1F
    bank = (address >> 12) & 0x7
    if two_ranks:
        rank = (address >> 15) & 1
        row = (address >> 16) & ((1 << row_bits) - 1)
    else:
        rank = 0
        row = (address >> 15) & ((1 << row_bits) - 1)
    if bank_xor:
        bank ^= row & 0x7
    return channel, rank, bank, row, column


def encode(channel, rank, bank, row, column, row_bits=16, two_ranks=True,
           bank_xor=False):
    if bank_xor:
        bank ^= row & 0x7
    address = (channel << 6) | (column << 7) | (bank << 12)
    if two_ranks:
        address |= (rank << 15) | (row << 16)
    else:
        address |= row << 15
    return address


# -----------------------------------------------------------------------------
# Burst address sequence
# -----------------------------------------------------------------------------
def beat_lanes(address, length, size, burst):
    """Start address and byte addresses of every beat of an AXI burst."""
    beats = []
    count = length + 1
    nbytes = 1 << size
    aligned = address & ~(nbytes - 1)
    if burst == BURST_WRAP:
        span = nbytes * count
        lower = (address // span) * span
    for index in range(count):
        if burst == BURST_FIXED:
            start = address
        elif burst == BURST_WRAP:
            start = lower + ((aligned - lower) + index * nbytes) % span
        elif index == 0:
            start = address
        else:
            start = aligned + index * nbytes
        top = (start & ~(nbytes - 1)) + nbytes
        beats.append(list(range(start, top)))
    return beats


def check_burst_legal(address, length, size, burst):
    nbytes = 1 << size
    if nbytes > BUS_BYTES:
        raise ValueError("size wider than the bus")
    if burst == BURST_WRAP:
        if length + 1 not in (2, 4, 8, 16):
            raise ValueError("WRAP length must be 2, 4, 8 or 16")
        if address % nbytes:
            raise ValueError("WRAP start must be aligned to the size")
    elif burst == BURST_FIXED:
        if length > 15:
            raise ValueError("FIXED length above 16")
    elif burst == BURST_INCR:
        aligned = address & ~(nbytes - 1)
        end = aligned + (length + 1) * nbytes - 1
        if (address >> 12) != (end >> 12):
            raise ValueError("INCR burst crosses a 4 KB boundary")
    else:
        raise ValueError("reserved burst type")


def line_pieces(address, length, size, burst):
    """Split a burst into line accesses: (line, [(beat, [byte addresses])])."""
    pieces = []
    for beat, addresses in enumerate(beat_lanes(address, length, size, burst)):
        line = addresses[0] // LINE_BYTES
        if burst != BURST_FIXED and pieces and pieces[-1][0] == line:
            pieces[-1][1].append((beat, addresses))
        else:
            pieces.append((line, [(beat, addresses)]))
    return pieces


# -----------------------------------------------------------------------------
# Line history
# -----------------------------------------------------------------------------
class LineWrite:
    __slots__ = ("serial", "port", "order", "start", "end", "mask", "data")

    def __init__(self, serial, port, order, start, mask, data):
        self.serial = serial
        self.port = port
        self.order = order
        self.start = start
        self.end = None
        self.mask = mask
        self.data = data

    def __repr__(self):
        return (f"LineWrite(#{self.serial} port={self.port} "
                f"aw={self.start} b={self.end} mask={self.mask:016x})")


def precedes(first, second):
    """True when the specification forces first ahead of second."""
    if first.end is not None and first.end < second.start:
        return True
    if first.port == second.port and first.order < second.order:
        return (first.mask & second.mask) != 0
    return False


def apply_write(state, write):
    out = list(state)
    mask = write.mask
    data = write.data
    while mask:
        low = mask & -mask
        offset = low.bit_length() - 1
        out[offset] = data[offset]
        mask ^= low
    return tuple(out)


def project(state, offsets):
    return tuple(state[o] for o in offsets)


def matches(candidate, observed):
    for want, got in zip(candidate, observed):
        if want is not None and want != got:
            return False
    return True


class Line:
    """Knowledge of one line: folded writes plus the writes still open.

    The folded part is a map from the set of open writes that may have been
    ordered ahead of some folded write (by serial) to the states reachable
    with those writes and every folded write placed.
    """

    __slots__ = ("memo", "history", "loose", "settled")

    def __init__(self):
        self.memo = {frozenset(): {tuple([None] * LINE_BYTES)}}
        self.history = []
        self.loose = None
        self.settled = -1

    @property
    def states(self):
        out = set()
        for states in self.memo.values():
            out |= states
        return out

    def _loosen(self):
        """Track each byte by its possible last writers from here on."""
        self.loose = [[] for _ in range(LINE_BYTES)]
        for offset in range(LINE_BYTES):
            for value in {state[offset] for state in self.states}:
                settled = LineWrite(0, -1, 0, -1, 1 << offset,
                                    [value] * LINE_BYTES)
                settled.end = self.settled
                self.loose[offset].append(settled)
        self.memo = None

    def _drop(self, horizon):
        keep = []
        for w in self.history:
            if w.end is None or w.end >= horizon:
                keep.append(w)
                continue
            for offset in range(LINE_BYTES):
                if not w.mask >> offset & 1:
                    continue
                writers = [c for c in self.loose[offset] if not precedes(c, w)]
                if not any(precedes(w, c) for c in writers):
                    writers.append(w)
                self.loose[offset] = writers
        self.history = keep

    def _order(self, writes):
        count = len(writes)
        before = [0] * count
        for i in range(count):
            for j in range(count):
                if i != j and precedes(writes[j], writes[i]):
                    before[i] |= 1 << j
        return before

    def compact(self, horizon):
        """Fold the open writes that every read from now on must see."""
        if self.loose is not None:
            self._drop(horizon)
            return
        history = self.history
        count = len(history)
        if not count:
            return
        before = self._order(history)
        fold = 0
        for index, w in enumerate(history):
            if w.end is not None and w.end < horizon:
                fold |= 1 << index
        changed = True
        while changed:
            changed = False
            for index in range(count):
                bit = 1 << index
                if fold & bit and before[index] & ~fold:
                    fold &= ~bit
                    changed = True
        if not fold:
            return
        boundary = 0
        for index, w in enumerate(history):
            if fold >> index & 1:
                continue
            if any(fold >> f & 1 and not precedes(history[f], w)
                   for f in range(count)):
                boundary |= 1 << index
        changed = True
        while changed:
            changed = False
            for index in range(count):
                if boundary >> index & 1:
                    extra = before[index] & ~fold & ~boundary
                    if extra:
                        boundary |= extra
                        changed = True
        serial_index = {w.serial: i for i, w in enumerate(history)}
        items = fold | boundary

        memo = {}
        visited = 0
        for key, states in self.memo.items():
            start = 0
            for serial in key:
                start |= 1 << serial_index[serial]
            seen = {start: set(states)}
            frontier = [start]
            while frontier:
                nxt = []
                for placed in frontier:
                    if placed & fold == fold:
                        rest = frozenset(history[i].serial for i in range(count)
                                         if (placed & ~fold) >> i & 1)
                        memo.setdefault(rest, set()).update(seen[placed])
                        continue
                    for i in range(count):
                        bit = 1 << i
                        if not items & bit or placed & bit or before[i] & ~placed:
                            continue
                        result = {apply_write(x, history[i]) for x in seen[placed]}
                        target = placed | bit
                        if target in seen:
                            seen[target] |= result
                        else:
                            seen[target] = result
                            nxt.append(target)
                            visited += 1
                        if visited > MAX_DOWNSETS or len(seen[target]) > MAX_STATES:
                            self._loosen()
                            self._drop(horizon)
                            return
                frontier = nxt
        self.memo = memo
        self.history = [w for i, w in enumerate(history) if not fold >> i & 1]
        self.settled = horizon

    def legal(self, offsets, low, high):
        """Projected states a read ordered inside [low, high] may return."""
        if self.loose is not None:
            return None
        relevant = [w for w in self.history if w.start <= high]
        count = len(relevant)
        mandatory = 0
        for index, w in enumerate(relevant):
            if w.end is not None and w.end < low:
                mandatory |= 1 << index
        before = self._order(relevant)
        read_mask = 0
        for o in offsets:
            read_mask |= 1 << o
        projected = [_project_write(w, offsets) if w.mask & read_mask else None
                     for w in relevant]
        serial_index = {w.serial: i for i, w in enumerate(relevant)}

        seen = {}
        frontier = []
        for key, states in self.memo.items():
            start = 0
            for serial in key:
                start |= 1 << serial_index[serial]
            values = {project(x, offsets) for x in states}
            if start in seen:
                seen[start] |= values
            else:
                seen[start] = values
                frontier.append(start)
        while frontier:
            nxt = []
            for placed in frontier:
                for i in range(count):
                    bit = 1 << i
                    if placed & bit or before[i] & ~placed:
                        continue
                    target = placed | bit
                    if projected[i] is None:
                        result = seen[placed]
                    else:
                        result = {apply_write(x, projected[i]) for x in seen[placed]}
                    if target in seen:
                        seen[target] |= result
                    else:
                        seen[target] = set(result)
                        nxt.append(target)
                    if len(seen) > MAX_DOWNSETS or len(seen[target]) > MAX_STATES:
                        return None
            frontier = nxt
        legal = set()
        for placed, states in seen.items():
            if placed & mandatory == mandatory:
                legal |= states
        return legal

    def observed(self, offsets, values, cycle):
        """Keep only the folded states that agree with a read of them."""
        if self.loose is not None:
            if len(offsets) != LINE_BYTES or self.history:
                return False
            state = tuple(None if any(c.data[o] is None for c in self.loose[o])
                          else values[o] for o in range(LINE_BYTES))
            self.memo = {frozenset(): {state}}
            self.loose = None
            self.settled = cycle
            return True
        if len(self.memo) != 1 or frozenset() not in self.memo:
            return False
        states = self.memo[frozenset()]
        keep = {x for x in states if matches(project(x, offsets), values)}
        if keep and len(keep) < len(states):
            self.memo[frozenset()] = keep
            return True
        return False

    def byte_candidates(self, offset, high):
        if self.loose is not None:
            values = {c.data[offset] for c in self.loose[offset]}
        else:
            values = {x[offset] for x in self.states}
        for w in self.history:
            if w.start <= high and (w.mask >> offset) & 1:
                values.add(w.data[offset])
        return values


def _project_write(write, offsets):
    mask = 0
    data = [0] * len(offsets)
    for index, o in enumerate(offsets):
        if (write.mask >> o) & 1:
            mask |= 1 << index
            data[index] = write.data[o]
    projected = LineWrite(write.serial, write.port, write.order, write.start,
                          mask, data)
    projected.end = write.end
    return projected


# -----------------------------------------------------------------------------
# Outstanding bursts
# -----------------------------------------------------------------------------
class WriteBurst:
    __slots__ = ("awid", "address", "lines", "decerr", "start", "lock")

    def __init__(self, awid, address, start, lock):
        self.awid = awid
        self.address = address
        self.start = start
        self.lock = lock
        self.lines = []
        self.decerr = False


class ReadBurst:
    __slots__ = ("arid", "address", "start", "pieces", "beats", "length",
                 "received", "piece_index", "piece_data", "size", "burst")

    def __init__(self, arid, address, start, pieces, length, size, burst):
        self.arid = arid
        self.address = address
        self.start = start
        self.pieces = pieces
        self.length = length
        self.size = size
        self.burst = burst
        self.received = 0
        self.piece_index = 0
        self.piece_data = {}


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class RefModel:
    def __init__(self, row_bits=16, two_ranks=True, log=None):
        self.log = log
        self.errors = []
        self.stats = {"reads": 0, "writes": 0, "lines_checked": 0,
                      "bytes_only_checks": 0, "decerr_lines": 0,
                      "resolved": 0}
        self.configure(row_bits, two_ranks)
        self.reset()

    def configure(self, row_bits=16, two_ranks=True):
        self.size = device_size(row_bits, two_ranks)

    def reset(self):
        self.lines = {}
        self.serial = 0
        self.port_order = [0] * NUM_PORTS
        self.writes = [deque() for _ in range(NUM_PORTS)]
        self.reads = [dict() for _ in range(NUM_PORTS)]
        self.current = [None] * NUM_PORTS
        self.decerr_log = []

    def fail(self, text):
        self.errors.append(text)
        if self.log is not None:
            self.log.error("refmodel: %s", text)
        raise ModelError(text)

    def idle(self):
        if any(self.writes[p] for p in range(NUM_PORTS)):
            return False
        return not any(q for p in range(NUM_PORTS) for q in self.reads[p].values())

    def outstanding(self, port):
        reads = sum(len(q) for q in self.reads[port].values())
        return len(self.writes[port]), reads

    def _horizon(self, now):
        horizon = now
        for port in range(NUM_PORTS):
            for queue in self.reads[port].values():
                for burst in queue:
                    horizon = min(horizon, burst.start)
        return horizon

    def _line(self, line):
        entry = self.lines.get(line)
        if entry is None:
            entry = Line()
            self.lines[line] = entry
        return entry

    # -------------------------------------------------------------------------
    # Writes
    # -------------------------------------------------------------------------
    def write_address(self, port, awid, address, length, size, burst, beats,
                      cycle, lock=0):
        """AW accepted in cycle with its W beats as (data, strobe) pairs."""
        check_burst_legal(address, length, size, burst)
        if len(beats) != length + 1:
            raise ValueError("beat count does not match AWLEN")
        record = WriteBurst(awid, address, cycle, lock)
        lanes = beat_lanes(address, length, size, burst)
        pieces = line_pieces(address, length, size, burst)
        for line, members in pieces:
            if line * LINE_BYTES >= self.size:
                record.decerr = True
                self.stats["decerr_lines"] += 1
                self.decerr_log.append((line * LINE_BYTES, port, True,
                                        members[0][1][0]))
                continue
            mask = 0
            data = [0] * LINE_BYTES
            for beat, addresses in members:
                value, strobe = beats[beat]
                for byte_address in addresses:
                    lane = byte_address % BUS_BYTES
                    if (strobe >> lane) & 1:
                        offset = byte_address % LINE_BYTES
                        mask |= 1 << offset
                        data[offset] = (value >> (8 * lane)) & 0xFF
            if not mask:
                continue
            self.serial += 1
            self.port_order[port] += 1
            write = LineWrite(self.serial, port, self.port_order[port], cycle,
                              mask, data)
            self._line(line).history.append(write)
            record.lines.append(write)
        del lanes
        self.writes[port].append(record)
        self.stats["writes"] += 1
        return record

    def write_response(self, port, bid, bresp, cycle):
        if not self.writes[port]:
            self.fail(f"port {port}: B id {bid:#x} with no write outstanding")
        record = self.writes[port].popleft()
        if bid != record.awid:
            self.fail(f"port {port}: B id {bid:#x}, expected {record.awid:#x} "
                      f"(AW order, addr {record.address:#x})")
        expect = RESP_DECERR if record.decerr else RESP_OKAY
        if bresp != expect:
            self.fail(f"port {port}: BRESP {bresp} for addr {record.address:#x}, "
                      f"expected {expect}")
        for write in record.lines:
            write.end = cycle

    # -------------------------------------------------------------------------
    # Reads
    # -------------------------------------------------------------------------
    def read_address(self, port, arid, address, length, size, burst, cycle,
                     lock=0):
        check_burst_legal(address, length, size, burst)
        pieces = line_pieces(address, length, size, burst)
        record = ReadBurst(arid, address, cycle, pieces, length + 1, size,
                           burst)
        for line, members in pieces:
            if line * LINE_BYTES >= self.size:
                self.stats["decerr_lines"] += 1
                self.decerr_log.append((line * LINE_BYTES, port, False,
                                        members[0][1][0]))
        self.reads[port].setdefault(arid, deque()).append(record)
        self.stats["reads"] += 1
        return record

    def read_beat(self, port, rid, data, rresp, last, cycle):
        burst = self.current[port]
        if burst is None:
            queue = self.reads[port].get(rid)
            if not queue:
                self.fail(f"port {port}: R id {rid:#x} with no read outstanding")
            burst = queue[0]
            self.current[port] = burst
        elif burst.arid != rid:
            self.fail(f"port {port}: R id {rid:#x} interleaved into burst "
                      f"id {burst.arid:#x} at addr {burst.address:#x}")

        beat = burst.received
        burst.received += 1
        line, members = burst.pieces[burst.piece_index]
        above = line * LINE_BYTES >= self.size
        expect = RESP_DECERR if above else RESP_OKAY
        if rresp != expect:
            self.fail(f"port {port}: RRESP {rresp} on beat {beat} of read "
                      f"{burst.address:#x} id {rid:#x}, expected {expect}")
        want_last = burst.received == burst.length
        if bool(last) != want_last:
            self.fail(f"port {port}: RLAST {int(bool(last))} on beat {beat} of "
                      f"{burst.length} (read {burst.address:#x} id {rid:#x})")

        addresses = members[beat - members[0][0]][1]
        for byte_address in addresses:
            lane = byte_address % BUS_BYTES
            burst.piece_data[byte_address % LINE_BYTES] = (data >> (8 * lane)) & 0xFF
        if beat == members[-1][0]:
            if not above:
                self._check_piece(port, burst, line, cycle)
            burst.piece_data = {}
            burst.piece_index += 1

        if want_last:
            self.reads[port][rid].popleft()
            self.current[port] = None

    def _check_piece(self, port, burst, line, cycle):
        offsets = sorted(burst.piece_data)
        observed = tuple(burst.piece_data[o] for o in offsets)
        entry = self._line(line)
        entry.compact(self._horizon(cycle))
        self.stats["lines_checked"] += 1
        legal = entry.legal(offsets, burst.start, cycle)
        if legal is None:
            self.stats["bytes_only_checks"] += 1
            for o, value in zip(offsets, observed):
                allowed = entry.byte_candidates(o, cycle)
                if None not in allowed and value not in allowed:
                    self._data_fail(port, burst, line, offsets, observed, None)
        elif not any(matches(c, observed) for c in legal):
            self._data_fail(port, burst, line, offsets, observed, legal)

        # A read ordered after every folded write and ahead of every open one
        # saw the line itself, so the other candidate states are dropped.
        if all(w.start > cycle for w in entry.history):
            if entry.observed(offsets, observed, cycle):
                self.stats["resolved"] += 1

    def _data_fail(self, port, burst, line, offsets, observed, legal):
        address = line * LINE_BYTES

        def show(values):
            return " ".join("--" if v is None else f"{v:02x}" for v in values)

        text = (f"port {port}: read id {burst.arid:#x} addr {burst.address:#x} "
                f"AR cycle {burst.start}, line {address:#x} bytes "
                f"{offsets[0]}..{offsets[-1]}\n  observed {show(observed)}")
        if legal:
            def distance(candidate):
                return sum(1 for want, got in zip(candidate, observed)
                           if want is not None and want != got)
            ranked = sorted(legal, key=distance)
            for candidate in ranked[:2]:
                wrong = [offsets[i] for i, (want, got) in
                         enumerate(zip(candidate, observed))
                         if want is not None and want != got]
                text += f"\n  legal    {show(candidate)} (differs at {wrong})"
            text += f"\n  {len(legal)} legal states"
        entry = self.lines.get(line)
        if entry is not None:
            for write in entry.history[-6:]:
                text += f"\n  history {write}"
        self.fail(text)

    # -------------------------------------------------------------------------
    # Helpers for tests
    # -------------------------------------------------------------------------
    def known_line(self, line_address):
        """Settled bytes of a line, None where more than one value is legal."""
        entry = self.lines.get(line_address // LINE_BYTES)
        if entry is None:
            return [None] * LINE_BYTES
        if entry.loose is not None:
            return None
        states = entry.states
        if entry.history or len(states) != 1:
            return None
        return list(next(iter(states)))
