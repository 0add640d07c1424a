# =============================================================================
# inorder.py : AXI master that issues one request sequence in order
# =============================================================================

from collections import deque

from cocotb.triggers import RisingEdge

from pdm_tb.env import WriteRequest, ReadRequest
from pdm_tb.refmodel import BURST_INCR

WRITE = "write"
READ  = "read"


class InOrderMaster:
    """Drives the AW and AR channels of one HostPort from a request sequence.

    The sequence yields (kind, address, id, beats), beats being the W beats
    of a write and None for a read. The queues mode sets how requests wait
    for their handshake:

    shared   at most window requests, AW and AR together, so a write that
             waits for awready holds back every request behind it
    ordered  at most window requests on each channel, still taken in
             sequence order, so a full AW window holds back a read
    split    at most window requests on each channel, each channel taking
             the next request of its own kind from the sequence

    The W beats of a write are queued on the port's W channel when its AW
    is presented, and the port's B and R sinks complete the requests.
    """

    MODES = ("shared", "ordered", "split")

    def __init__(self, port, sequence, window=2, queues="shared", writes=16,
                 reads=16, length=3, size=4):
        if queues not in self.MODES:
            raise ValueError(f"queues {queues!r} is not one of {self.MODES}")
        self.port = port
        self.sequence = sequence
        self.window = window
        self.queues = queues
        self.limit = {WRITE: writes, READ: reads}
        self.length = length
        self.size = size
        self.issued = {WRITE: 0, READ: 0}
        self.stalls = {WRITE: 0, READ: 0}
        self.waiting = {WRITE: deque(), READ: deque()}
        self.ahead = deque()
        self.running = False
        self.task = None
        dut = port.env.dut
        prefix = f"s{port.index}_axi_"
        self.channels = {}
        for kind, letter in ((WRITE, "aw"), (READ, "ar")):
            names = ("valid", "ready", "id", "addr", "len", "size", "burst",
                     "lock", "cache", "prot", "qos")
            self.channels[kind] = {name: getattr(dut, prefix + letter + name)
                                   for name in names}

    # -------------------------------------------------------------------------
    # Control
    # -------------------------------------------------------------------------
    def start(self):
        import cocotb

        self.running = True
        self.task = cocotb.start_soon(self._run())
        return self.task

    def stop(self):
        """Issue no further request. Those already presented still complete."""
        self.running = False

    def outstanding(self, kind):
        done = self.port.completed_writes if kind == WRITE else self.port.completed_reads
        return self.issued[kind] - done

    def presented(self):
        return sum(len(queue) for queue in self.waiting.values())

    # -------------------------------------------------------------------------
    # Issue
    # -------------------------------------------------------------------------
    def _next(self, kind=None):
        """Oldest request of a kind from the sequence, or the oldest of all."""
        for index, entry in enumerate(self.ahead):
            if kind is None or entry[0] == kind:
                del self.ahead[index]
                return entry
        while True:
            entry = next(self.sequence)
            if kind is None or entry[0] == kind:
                return entry
            self.ahead.append(entry)

    def _peek_kind(self):
        if not self.ahead:
            self.ahead.append(next(self.sequence))
        return self.ahead[0][0]

    def _issue(self, entry):
        kind, address, ident, beats = entry
        port = self.port
        if kind == WRITE:
            request = WriteRequest(address, beats, ident, BURST_INCR, self.size,
                                   0, 0, 0)
            for index, (value, strobe) in enumerate(beats):
                beat = port.w._transaction_obj()
                beat.wdata = value
                beat.wstrb = strobe
                beat.wlast = int(index == len(beats) - 1)
                port.w.send_nowait(beat)
            port.aw_waiting.append(request)
        else:
            request = ReadRequest(address, self.length, ident, BURST_INCR,
                                  self.size, 0, 0)
            port.ar_waiting.append(request)
            port.reads.setdefault(ident, deque())
        self.issued[kind] += 1
        self.waiting[kind].append(request)

    def _room(self, kind):
        return self.outstanding(kind) < self.limit[kind]

    def _fill(self):
        if not self.running:
            return
        if self.queues == "shared":
            while self.presented() < self.window:
                kind = self._peek_kind()
                if not self._room(kind):
                    break
                self._issue(self._next())
        elif self.queues == "ordered":
            while True:
                kind = self._peek_kind()
                if len(self.waiting[kind]) >= self.window or not self._room(kind):
                    break
                self._issue(self._next())
        else:
            for kind in (WRITE, READ):
                while len(self.waiting[kind]) < self.window and self._room(kind):
                    self._issue(self._next(kind))

    # -------------------------------------------------------------------------
    # Channel drive
    # -------------------------------------------------------------------------
    def _drive(self, kind):
        channel = self.channels[kind]
        queue = self.waiting[kind]
        if not queue:
            channel["valid"].value = 0
            return
        request = queue[0]
        channel["id"].value = request.awid if kind == WRITE else request.arid
        channel["addr"].value = request.address
        channel["len"].value = request.length
        channel["size"].value = request.size
        channel["burst"].value = request.burst
        for name in ("lock", "cache", "prot", "qos"):
            channel[name].value = 0
        channel["valid"].value = 1

    # Handshakes are sampled at the rising edge as the port's own sources
    # do, and the next request is driven at once so that a freed place in
    # the window is taken in the same cycle on either channel.
    async def _run(self):
        port = self.port
        edge = RisingEdge(port.env.dut.clk)
        accept = {WRITE: port._aw_accepted, READ: port._ar_accepted}
        for kind in (WRITE, READ):
            self.channels[kind]["valid"].value = 0
        while True:
            await edge
            cycle = port.env.cycle()
            for kind in (WRITE, READ):
                queue = self.waiting[kind]
                if not queue:
                    continue
                channel = self.channels[kind]
                if int(channel["valid"].value) and int(channel["ready"].value):
                    queue.popleft()
                    accept[kind](None, cycle)
                else:
                    self.stalls[kind] += 1
            self._fill()
            for kind in (WRITE, READ):
                self._drive(kind)
