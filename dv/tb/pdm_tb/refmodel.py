# =============================================================================
# refmodel.py : transaction reference model of the host ports
# =============================================================================

from collections import deque

from . import secded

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


# ECC report kinds and the fields of ECC_CE_INFO and ECC_UE_INFO
CE = "ce"
UE = "ue"
INFO_WORD_LSB = 8
INFO_RMW = 1 << 12
INFO_SCRUB = 1 << 13
COUNT_LIMIT = 0xFFFF

# Earlier state of a line whose check bytes were stale
UNKNOWN_STATE = "unknown"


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


def in_carveout(address, row_bits=16, two_ranks=True):
    """True for a host address in the top eighth of the rows of its bank."""
    row = decode(address, row_bits, two_ranks)[3]
    return row >> (row_bits - 3) == 0x7


def ecc_line(address, row_bits=16, two_ranks=True, bank_xor=False):
    """Channel, DRAM ECC line (rank, bank, row, column) and sector of a line."""
    channel, rank, bank, row, column = decode(address, row_bits, two_ranks,
                                              bank_xor)
    ecc_row = (0x7 << (row_bits - 3)) | (row >> 3)
    ecc_column = ((row & 0x7) << 2) | (column >> 3)
    return channel, (rank, bank ^ 4, ecc_row, ecc_column), column & 0x7


def ecc_host_address(address, row_bits=16, two_ranks=True, bank_xor=False):
    """Host address of the ECC line that holds the check bytes of a line."""
    channel, (rank, bank, row, column), _ = ecc_line(address, row_bits,
                                                     two_ranks, bank_xor)
    return encode(channel, rank, bank, row, column, row_bits, two_ranks,
                  bank_xor)


def ecc_covered(address, row_bits=16, two_ranks=True, bank_xor=False):
    """Host line addresses whose check bytes an ECC line holds, by sector."""
    channel, rank, bank, row, column = decode(address, row_bits, two_ranks,
                                              bank_xor)
    data_row = ((row & ((1 << (row_bits - 3)) - 1)) << 3) | (column >> 2)
    base_column = (column & 0x3) << 3
    return [encode(channel, rank, bank ^ 4, data_row, base_column | sector,
                   row_bits, two_ranks, bank_xor) for sector in range(8)]


def dram_line_field(address, row_bits=16, two_ranks=True, bank_xor=False):
    """Line address in the layout of ECC_CE_ADDR and ECC_UE_ADDR."""
    _, rank, bank, row, column = decode(address, row_bits, two_ranks, bank_xor)
    return column | (row << 5) | (bank << 21) | (rank << 24)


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


def line_accesses(address, length, size, burst):
    """Lines of a burst as line_pieces, except that a WRAP burst that enters
    a line twice moves it by one access, so its two pieces are merged."""
    pieces = line_pieces(address, length, size, burst)
    if burst == BURST_FIXED:
        return pieces
    merged = {}
    for line, members in pieces:
        merged.setdefault(line, []).extend(members)
    return list(merged.items())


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
                 "received", "piece_index", "piece_data", "size", "burst",
                 "expect", "recurs", "held")

    def __init__(self, arid, address, start, pieces, length, size, burst,
                 whole_lines=False):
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
        self.expect = []

        # Pieces of a line that a WRAP burst enters again later. The line is
        # read by one access, so its bytes are held and checked together.
        self.recurs = set()
        if whole_lines and burst != BURST_FIXED:
            for index, (line, _) in enumerate(pieces):
                if any(later == line for later, _ in pieces[index + 1:]):
                    self.recurs.add(index)
        self.held = {}


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class RefModel:
    def __init__(self, row_bits=16, two_ranks=True, log=None):
        self.log = log
        self.errors = []

        # A WRAP burst that enters a line twice moves it by one access
        self.whole_wrap_lines = True
        self.stats = {"reads": 0, "writes": 0, "lines_checked": 0,
                      "bytes_only_checks": 0, "decerr_lines": 0,
                      "resolved": 0}
        self.ecc_on = False
        self.configure(row_bits, two_ranks)
        self.reset()

    def configure(self, row_bits=16, two_ranks=True, bank_xor=False):
        self.size = device_size(row_bits, two_ranks)
        self.row_bits = row_bits
        self.two_ranks = two_ranks
        self.bank_xor = bank_xor

    def reset(self):
        self.lines = {}
        self.serial = 0
        self.port_order = [0] * NUM_PORTS
        self.writes = [deque() for _ in range(NUM_PORTS)]
        self.reads = [dict() for _ in range(NUM_PORTS)]
        self.current = [None] * NUM_PORTS
        self.decerr_log = []
        self._reset_ecc()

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

    def _outside(self, line):
        address = line * LINE_BYTES
        if address >= self.size:
            return True
        return self.ecc_on and in_carveout(address, self.row_bits,
                                           self.two_ranks)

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
        accesses = line_accesses if self.whole_wrap_lines else line_pieces
        for line, members in accesses(address, length, size, burst):
            if self._outside(line):
                record.decerr = True
                self.stats["decerr_lines"] += 1
                self.decerr_log.append((line * LINE_BYTES, port, True,
                                        members[0][1][0]))
        for line, members in accesses(address, length, size, burst):
            if self._outside(line):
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
            before = self._ecc_write(port, line, mask)
            self.serial += 1
            self.port_order[port] += 1
            write = LineWrite(self.serial, port, self.port_order[port], cycle,
                              mask, data)
            self._line(line).history.append(write)
            if before is not None:
                self.ecc_settling.setdefault(line, []).append((write, before))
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
                           burst, self.whole_wrap_lines)
        accesses = line_accesses if self.whole_wrap_lines else line_pieces
        for line, members in accesses(address, length, size, burst):
            if self._outside(line):
                self.stats["decerr_lines"] += 1
                self.decerr_log.append((line * LINE_BYTES, port, False,
                                        members[0][1][0]))
        for line, members in pieces:
            if self._outside(line):
                record.expect.append(({RESP_DECERR}, False))
            else:
                record.expect.append(self._ecc_read(line, cycle))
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
        allowed, checked = burst.expect[burst.piece_index]
        above = RESP_DECERR in allowed
        if rresp not in allowed:
            self.fail(f"port {port}: RRESP {rresp} on beat {beat} of read "
                      f"{burst.address:#x} id {rid:#x} (line {line * 64:#x}), "
                      f"expected {' or '.join(map(str, sorted(allowed)))}")
        want_last = burst.received == burst.length
        if bool(last) != want_last:
            self.fail(f"port {port}: RLAST {int(bool(last))} on beat {beat} of "
                      f"{burst.length} (read {burst.address:#x} id {rid:#x})")

        addresses = members[beat - members[0][0]][1]
        for byte_address in addresses:
            lane = byte_address % BUS_BYTES
            burst.piece_data[byte_address % LINE_BYTES] = (data >> (8 * lane)) & 0xFF
        if beat == members[-1][0]:
            if burst.piece_index in burst.recurs:
                burst.held.setdefault(line, {}).update(burst.piece_data)
            elif not above and checked:
                burst.piece_data.update(burst.held.pop(line, {}))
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
    # Inline ECC
    # -------------------------------------------------------------------------
    # The ECC state covers what DRAM holds apart from the host data itself:
    # the error syndrome of every damaged word, the lines whose check bytes
    # no longer match their data, and the counters and logs a read or RMW of
    # a damaged line must leave. Outcomes are predicted when the request is
    # accepted, so a damaged line must not be read and written at once.
    # A write that repairs a line takes effect at its own pace, so until its
    # B returns a read of the line may still find the state before it.
    def _reset_ecc(self):
        self.ecc_on = False
        self.ecc_settling = {}
        self.damage = getattr(self, "damage", {})
        self.unknown = getattr(self, "unknown", set())
        self.unknown |= getattr(self, "ecc_written", set())
        self.ecc_written = set()
        self.ecc_count = [{CE: [0, 0], UE: [0, 0]} for _ in range(2)]
        self.ecc_log = [{CE: {(0, 0)}, UE: {(0, 0)}} for _ in range(2)]
        self.ecc_irq = {CE: [False, False], UE: [False, False]}

    def set_ecc(self, on, cycle=None):
        """Mode for every request accepted from now on."""
        if on and not self.ecc_on:
            if cycle is not None:
                horizon = self._horizon(cycle)
                for entry in self.lines.values():
                    entry.compact(horizon)
            for line in sorted(self.unknown):
                if self._zero_and_checked(line):
                    self.unknown.discard(line)
        if not on:
            self.ecc_written = set()
        self.ecc_on = bool(on)

    def _zero_and_checked(self, line):
        address = line * LINE_BYTES
        data = self.known_line(address)
        if data is None or any(b != 0 for b in data):
            return False
        check_address = ecc_host_address(address, self.row_bits,
                                         self.two_ranks, self.bank_xor)
        _, _, sector = ecc_line(address, self.row_bits, self.two_ranks,
                                self.bank_xor)
        check = self.known_line(check_address)
        if check is None:
            return False
        return all(b == 0 for b in check[8 * sector:8 * sector + 8])

    def inject(self, address, word, data_bits=(), check_bits=()):
        """Record bits flipped in DRAM in one word of a line and its sector."""
        line = address // LINE_BYTES
        words = self.damage.setdefault(line, {})
        flips, value = words.get(word, (0, 0))
        for bit in data_bits:
            flips ^= 1 << bit
        value ^= secded.error_syndrome(data_bits, check_bits)
        if value or flips:
            words[word] = (flips, value)
        else:
            words.pop(word, None)
        if not words:
            del self.damage[line]

    def word_kind(self, address, word):
        entry = self.damage.get(address // LINE_BYTES, {}).get(word)
        return secded.classify(entry[1] if entry else 0)[0]

    def _damaged(self, line):
        """Damaged words of a line as {word: (kind, syndrome)}."""
        out = {}
        for word, (_, value) in self.damage.get(line, {}).items():
            kind = secded.classify(value)[0]
            if kind != secded.CLEAN:
                out[word] = (kind, value)
        return out

    def _open_writes(self, line):
        entry = self.lines.get(line)
        return entry is not None and any(w.end is None for w in entry.history)

    def _report(self, line, words, rmw, optional=(), scrub=False):
        """Count and log the errors one access of a line finds."""
        address = line * LINE_BYTES
        channel = (address >> 6) & 1
        field = dram_line_field(address, self.row_bits, self.two_ranks,
                                self.bank_xor)
        for kind, report in ((CE, secded.CORRECTED),
                             (UE, secded.UNCORRECTABLE)):
            sure = sorted(w for w, (k, _) in words.items()
                          if k == report and w not in optional)
            maybe = sorted(w for w, (k, _) in words.items()
                           if k == report and w in optional)
            count = self.ecc_count[channel][kind]
            count[0] = min(COUNT_LIMIT, count[0] + len(sure))
            count[1] = min(COUNT_LIMIT, count[1] + len(sure) + len(maybe))

            def info(word):
                value = words[word][1] | (word << INFO_WORD_LSB)
                value |= INFO_SCRUB if scrub else 0
                return field, value | (INFO_RMW if rmw else 0)

            if sure:
                last = max(sure)
                allowed = {info(last)}
                allowed |= {info(w) for w in maybe if w > last}
                self.ecc_log[channel][kind] = allowed
                self.ecc_irq[kind][channel] = True
            elif maybe:
                self.ecc_log[channel][kind] |= {info(w) for w in maybe}

    def _ecc_read(self, line, cycle):
        """Allowed RRESP of one line read and whether its data is checked."""
        if not self.ecc_on:
            if any(flips for flips, _ in self.damage.get(line, {}).values()):
                return {RESP_OKAY}, False
            return {RESP_OKAY}, True
        if line in self.unknown:
            return {RESP_OKAY, RESP_SLVERR}, False
        earlier = self._earlier_state(line, cycle)
        if earlier is not None:
            if earlier:
                self._report(line, earlier, rmw=False, optional=set(earlier))
            if earlier and all(kind == secded.CORRECTED
                               for kind, _ in earlier.values()):
                return {RESP_OKAY}, True
            return {RESP_OKAY, RESP_SLVERR}, False
        words = self._damaged(line)
        if not words:
            return {RESP_OKAY}, True
        if self._open_writes(line):
            return {RESP_OKAY, RESP_SLVERR}, False
        self._report(line, words, rmw=False)
        if any(kind == secded.UNCORRECTABLE for kind, _ in words.values()):
            return {RESP_SLVERR}, False
        return {RESP_OKAY}, True

    def _earlier_state(self, line, cycle):
        """Damaged words a read may still find behind open repairing writes.

        None when no such write is open, an empty dict when the earlier state
        had stale check bytes."""
        pending = [(w, before) for w, before in self.ecc_settling.get(line, [])
                   if w.end is None or w.end >= cycle]
        if not pending:
            self.ecc_settling.pop(line, None)
            return None
        self.ecc_settling[line] = pending
        if any(before is UNKNOWN_STATE for _, before in pending):
            return {}
        words = {}
        for _, before in pending:
            words.update(before)
        return words

    def _ecc_write(self, port, line, mask):
        """Effect of one line write on the stored check state.

        Returns the state the write repairs (UNKNOWN_STATE or the damaged
        words), or None when it repairs nothing."""
        address = line * LINE_BYTES
        full = mask == (1 << LINE_BYTES) - 1
        if not self.ecc_on:
            self._plain_write(line, full)
            return None
        check_line = ecc_host_address(address, self.row_bits, self.two_ranks,
                                      self.bank_xor) // LINE_BYTES
        self.lines.pop(check_line, None)
        self.ecc_written.add(line)
        if full:
            before = UNKNOWN_STATE if line in self.unknown else \
                self._damaged(line) or None
            self.unknown.discard(line)
            self.damage.pop(line, None)
            return before
        if line in self.unknown:
            return None
        words = self._damaged(line)
        if not words:
            return None
        covered = {w for w in range(secded.WORDS_PER_LINE)
                   if (mask >> (8 * w)) & 0xFF == 0xFF}
        self._report(line, words, rmw=True, optional=covered)

        # The RMW rewrites every word, so only an uncovered uncorrectable word
        # keeps an error, now the poison pattern over its merged bytes.
        kept = {}
        for word, (flips, _) in self.damage[line].items():
            if word in covered or words.get(word, (None,))[0] != \
                    secded.UNCORRECTABLE:
                continue
            kept[word] = (flips & ~self._word_mask(mask, word), secded.POISON)
        if kept:
            self.damage[line] = kept
        else:
            del self.damage[line]
        return words

    def scrub_line(self, address):
        """Damaged words one scrub of a data line finds, as {word: (kind,
        syndrome)}, with their effect on the stored line.

        A scrub that corrects a word writes the line back, so corrected words
        become clean and uncorrectable words keep their data under the poison
        pattern. Without a corrected word the line is left as it was."""
        line = address // LINE_BYTES
        words = self._damaged(line)
        if not words:
            return words
        self._report(line, words, rmw=False, scrub=True)
        if any(kind == secded.CORRECTED for kind, _ in words.values()):
            kept = {word: (self.damage[line][word][0], secded.POISON)
                    for word, (kind, _) in words.items()
                    if kind == secded.UNCORRECTABLE}
            if kept:
                self.damage[line] = kept
            else:
                del self.damage[line]
        return words

    @staticmethod
    def _word_mask(mask, word):
        bits = 0
        for byte in range(8):
            if mask >> (8 * word + byte) & 1:
                bits |= 0xFF << (8 * byte)
        return bits

    def _plain_write(self, line, full):
        """A write with ECC off leaves its line's check bytes stale."""
        address = line * LINE_BYTES
        if in_carveout(address, self.row_bits, self.two_ranks):
            for covered in ecc_covered(address, self.row_bits, self.two_ranks,
                                       self.bank_xor):
                self.unknown.add(covered // LINE_BYTES)
            return
        self.unknown.add(line)
        if line in self.damage:
            flipped = any(f for f, _ in self.damage[line].values())
            del self.damage[line]
            if flipped and not full:
                self.lines[line] = Line()

    def ecc_expected(self, channel):
        """Counter ranges, allowed log values and IRQ bits of a channel."""
        return {"count": {k: tuple(v) for k, v in self.ecc_count[channel].items()},
                "log": {k: set(v) for k, v in self.ecc_log[channel].items()},
                "irq": {k: self.ecc_irq[k][channel] for k in (CE, UE)}}

    def clear_ecc_count(self, channel):
        """A write of ECC_COUNTn, which clears both counts of the channel."""
        self.ecc_count[channel] = {CE: [0, 0], UE: [0, 0]}

    def clear_ecc_irq(self):
        self.ecc_irq = {CE: [False, False], UE: [False, False]}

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
