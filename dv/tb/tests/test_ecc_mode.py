# =============================================================================
# test_ecc_mode.py : ECC mode changes with W beats ahead of their AW
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from pdm_tb import env as tb
from pdm_tb import phy
from pdm_tb.env import BURST_INCR, FULL_STROBE, TopEnv, WriteRequest

# Each port writes lines of its own. A port's W buffer holds 4 beats, so a
# one-line burst is taken whole ahead of its AW and a two-line burst leaves
# its fifth beat waiting for the AW.
BASE = 0x0C00_0000
PORT_STRIDE = 0x1000
W_BUFFER = 4

# Completion of a mode change, in cycles after the first of the two idle
# cycles from which it is counted: ECC_ON changes in the first cycle listed
# and ECC_BUSY clears in the second.
ON_SET, ON_CLEAR = 3, 4
OFF_CLEAR_ON, OFF_CLEAR = 2, 3
FLUSH_LINES = 16

W_LIMIT = 200
HOLD_CYCLES = 64
CHANGE_LIMIT = 20_000
WRITE_LIMIT = 20_000

WR = phy.COMMAND_CODES["WR"]
RD = phy.COMMAND_CODES["RD"]
MRR = phy.COMMAND_CODES["MRR"]
BEATS = 4


# -----------------------------------------------------------------------------
# Register accesses seen on the APB port
# -----------------------------------------------------------------------------
class ApbLog:
    """Every completed APB access as (access cycle, write, address, data).

    A read in access cycle A shows the register as it was in its setup or
    access cycle, so its value stands for a state in cycle A - 1 or A."""

    def __init__(self, env):
        self.env = env
        self.accesses = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        edge = FallingEdge(dut.clk)
        while True:
            await edge
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and \
                    int(dut.apb_pready.value):
                write = bool(int(dut.apb_pwrite.value))
                data = dut.apb_pwdata.value if write else dut.apb_prdata.value
                self.accesses.append((self.env.cycle(), write,
                                      int(dut.apb_paddr.value), int(data)))

    async def last_write(self, address):
        """Access cycle of the latest write of address.

        The APB driver returns at the falling edge of the access cycle, at
        which the access may not be logged yet."""
        await ReadOnly()
        cycles = [cycle for cycle, write, offset, _ in self.accesses
                  if write and offset == address]
        assert cycles, f"no APB write of {address:#x} seen"
        return max(cycles)

    def status_reads(self, after):
        return [(cycle, value) for cycle, write, offset, value in self.accesses
                if not write and offset == tb.REG_STATUS and cycle > after]

    def stop(self):
        self.task.cancel()


# -----------------------------------------------------------------------------
# Port and channel activity seen at the top's ports
# -----------------------------------------------------------------------------
class BusLog:
    """Cycles in which a host port or a channel is seen at work.

    A port is at work from the cycle of an AW or AR handshake to the cycle of
    its B or last R handshake. A channel is at work in the cycle of every PHY
    command, from a RD to its fourth read beat, from a WR to its fourth write
    beat and from a MRR to its response. Counting starts with no request
    outstanding, which the case checks at the EN write."""

    def __init__(self, env):
        self.env = env
        self.busy = set()
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        hosts = []
        for port in range(4):
            def wire(name, port=port):
                return getattr(dut, f"s{port}_axi_{name}")
            hosts.append([(wire("awvalid"), wire("awready"), 1),
                          (wire("arvalid"), wire("arready"), 1),
                          (wire("bvalid"), wire("bready"), -1),
                          (wire("rvalid"), wire("rready"), -1, wire("rlast"))])
        channels = [[getattr(dut, f"phy{c}_{name}") for name in
                     ("cmd_valid", "cmd", "wr_valid", "rd_valid", "mrr_valid")]
                    for c in range(2)]
        open_requests = [0] * 4
        owed = [{"rd": 0, "wr": 0, "mrr": 0} for _ in range(2)]
        edge = FallingEdge(dut.clk)
        while True:
            await edge
            active = False

            # Host ports
            for port, handshakes in enumerate(hosts):
                moved = False
                for valid, ready, step, *last in handshakes:
                    if int(valid.value) and int(ready.value):
                        moved = True
                        if not last or int(last[0].value):
                            open_requests[port] += step
                active |= moved or open_requests[port] > 0

            # Channels
            for channel, (cmd_valid, cmd, wr_valid, rd_valid, mrr_valid) in \
                    enumerate(channels):
                count = owed[channel]
                beats = [int(cmd_valid.value), int(wr_valid.value),
                         int(rd_valid.value), int(mrr_valid.value)]
                active |= any(beats) or any(count.values())
                count["wr"] -= beats[1]
                count["rd"] -= beats[2]
                count["mrr"] -= beats[3]
                if beats[0]:
                    code = int(cmd.value)
                    count["wr"] += BEATS if code == WR else 0
                    count["rd"] += BEATS if code == RD else 0
                    count["mrr"] += 1 if code == MRR else 0
            if active:
                self.busy.add(self.env.cycle())

    def stop(self):
        self.task.cancel()


def idle_pair(bus, log, first, last):
    """First cycle from first to last that begins two cycles in which no
    port and no channel is seen at work and no STATUS read shows a channel
    busy. A read in access cycle A showing a busy channel rules out only the
    pair A - 1 and A, because its value stands for either cycle."""
    idle = tb.STATUS_CH0_IDLE | tb.STATUS_CH1_IDLE
    shown_busy = {cycle for cycle, value in log.status_reads(first - 1)
                  if value & idle != idle}
    for cycle in range(first, last + 1):
        if cycle not in bus.busy and cycle + 1 not in bus.busy and \
                cycle + 1 not in shown_busy:
            return cycle
    return None


# -----------------------------------------------------------------------------
# W and AW sent apart
# -----------------------------------------------------------------------------
def send_w(driver, address, beats, awid):
    """Queue the W beats of a burst with no AW behind them."""
    request = WriteRequest(address, beats, awid, BURST_INCR, 4, 0, 0, 0)
    for index, (value, strobe) in enumerate(beats):
        beat = driver.w._transaction_obj()
        beat.wdata = value
        beat.wstrb = strobe
        beat.wlast = int(index == len(beats) - 1)
        driver.w.send_nowait(beat)
    return request


def send_aw(driver, request):
    driver.aw_feed.put_nowait(request)


def w_waiting(port):
    """W beats of a port not yet taken, the one presented included."""
    return port.w.count() + int(bool(port.w.active))


async def wait_w_taken(env, beats, limit=W_LIMIT):
    """Wait until every port has taken the W beats its buffer holds, and
    check that it takes no more while the AW is held back."""
    want = max(beats - W_BUFFER, 0)
    start = env.cycle()
    while not all(w_waiting(port) <= want for port in env.ports):
        if env.cycle() - start > limit:
            left = [w_waiting(port) for port in env.ports]
            raise AssertionError(f"W beats left per port {left} after {limit} "
                                 f"cycles, the W buffer must take "
                                 f"{min(beats, W_BUFFER)} ahead of the AW")
        await ClockCycles(env.dut.clk, 1)
    await ClockCycles(env.dut.clk, HOLD_CYCLES)
    left = [w_waiting(port) for port in env.ports]
    assert left == [want] * 4, (
        f"W beats left per port {left} {HOLD_CYCLES} cycles later, expected "
        f"{want} waiting for the AW behind a buffer of {W_BUFFER}")


def change_done(status, on):
    return not status & tb.STATUS_ECC_BUSY and \
        bool(status & tb.STATUS_ECC_ON) == on


async def wait_mode(env, on, limit):
    """Read STATUS back to back until ECC_ON shows the mode and ECC_BUSY is
    low, and return the last value read."""
    start = env.cycle()
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        if change_done(status, on):
            return status
        if env.cycle() - start > limit:
            held = [port.outstanding() for port in env.ports]
            raise AssertionError(
                f"watchdog: ECC change to {int(on)} not complete after "
                f"{limit} cycles, STATUS {status:#x}, (writes, reads) "
                f"outstanding per port {held}")


# -----------------------------------------------------------------------------
# Checks of the change against the completion table
# -----------------------------------------------------------------------------
def check_change(env, log, bus, on, written, requests):
    idle = tb.STATUS_CH0_IDLE | tb.STATUS_CH1_IDLE
    reads = log.status_reads(written)
    done = next(cycle for cycle, value in reads if change_done(value, on))
    problems = []

    # No AW while ECC_BUSY is high
    busy = [cycle for cycle, value in reads
            if value & tb.STATUS_ECC_BUSY and cycle <= done]
    for port, request in enumerate(requests):
        accepted = request.aw_cycle
        shown = [cycle for cycle in busy if cycle - 1 >= accepted]
        if accepted <= written:
            problems.append(f"port {port}: AW accepted in cycle {accepted}, "
                            f"not after the EN write in cycle {written}")
        elif shown:
            problems.append(f"port {port}: AW accepted in cycle {accepted}, "
                            f"after the EN write in cycle {written} and "
                            f"before STATUS read in cycle {shown[-1]} showed "
                            f"ECC_BUSY")

    # Start of the count. ECC_BUSY is high from the cycle after the EN
    # access phase. The bench sees a channel's work only at the PHY port, so
    # the pair it finds can begin earlier than the one the specification
    # counts from, when a scrub, a refresh, ZQ or MR4 command or the start of
    # the write-back is still held inside a channel, or read data is still
    # being merged after its last beat. It can begin later when the channel
    # already counts itself idle in the cycle of a command or beat on the
    # port. A STATUS read showing a channel busy after the pair is named in
    # the report, because it points to such hidden work.
    if on:
        first = written + 1
        set_after, clear_after = ON_SET, ON_CLEAR
        origin = f"first of two idle cycles from cycle {first}"
    else:
        flush = [(cycle, channel) for cycle, channel, code, *_ in env.commands
                 if code == WR and written < cycle < done]
        for channel in range(2):
            count = sum(1 for _, owner in flush if owner == channel)
            if not 1 <= count <= FLUSH_LINES:
                problems.append(f"channel {channel}: {count} WRs during the "
                                f"change, expected the write-back of 1 to "
                                f"{FLUSH_LINES} dirty ECC lines")
        last = max((cycle for cycle, _ in flush), default=written)
        first = max(written, last) + 1
        set_after, clear_after = OFF_CLEAR_ON, OFF_CLEAR
        origin = f"first of two idle cycles after the flush (last WR in cycle {last})"
    start = idle_pair(bus, log, first, done)
    if start is None:
        problems.append(f"no two idle cycles seen from cycle {first} to the "
                        f"STATUS read in cycle {done} that shows the change "
                        f"complete")
        return problems
    set_by, clear_by = start + set_after, start + clear_after
    origin += f", cycle {start}"
    late_busy = [cycle for cycle, value in reads
                 if start + 1 < cycle <= done and value & idle != idle]
    if late_busy:
        origin += (f", with STATUS showing a channel busy later, in the read "
                   f"of cycle {late_busy[0]}")

    # Mode in force within the bound
    for cycle, value in reads:
        if cycle - 1 >= set_by and bool(value & tb.STATUS_ECC_ON) != on:
            problems.append(f"STATUS {value:#x} read in cycle {cycle}: ECC_ON "
                            f"must be {int(on)} from cycle {set_by}, "
                            f"{set_by - start} cycles after the {origin}")
            break
    for cycle, value in reads:
        if cycle - 1 >= clear_by and value & tb.STATUS_ECC_BUSY:
            problems.append(f"STATUS {value:#x} read in cycle {cycle}: "
                            f"ECC_BUSY must be low from cycle {clear_by}, "
                            f"{clear_by - start} cycles after the {origin}")
            break
    env.log.info("ECC change to %d: EN written in cycle %d, count from cycle "
                 "%d, mode in force by cycle %d, AW accepted in cycles %s",
                 on, written, start, done,
                 [request.aw_cycle for request in requests])
    return problems


async def wait_writes(env, requests, limit):
    start = env.cycle()
    while not all(request.done.is_set() for request in requests):
        if env.cycle() - start > limit:
            open_ports = [index for index, request in enumerate(requests)
                          if not request.done.is_set()]
            raise AssertionError(f"watchdog: writes of ports {open_ports} "
                                 f"without B {limit} cycles after their AW "
                                 f"was sent")
        await ClockCycles(env.dut.clk, 8)


# -----------------------------------------------------------------------------
# Case body
# -----------------------------------------------------------------------------
async def change_with_w_first(dut, on, beats, seed):
    env = TopEnv(dut, seed=seed)
    await env.bring_up(watchdog=400_000)
    rng = env.rng
    span = 4 * PORT_STRIDE

    # ECC is turned on only over zeroed data and check bytes
    await env.zero_with_check_bytes(BASE, span)
    if not on:
        await env.set_ecc(True)

    # The lines hold known data in the old mode
    for port in range(4):
        old = [(rng.getrandbits(128), FULL_STROBE) for _ in range(beats)]
        env.ports[port].write_nowait(BASE + PORT_STRIDE * port, old,
                                     awid=port)
    await env.quiesce()

    # W beats of a burst on every port, then the ECC_CTRL.EN write
    requests = []
    for port in range(4):
        address = BASE + PORT_STRIDE * port
        data = [(rng.getrandbits(128), FULL_STROBE) for _ in range(beats)]
        requests.append(send_w(env.ports[port], address, data, awid=port))
    await wait_w_taken(env, beats)
    log = ApbLog(env)
    bus = BusLog(env)
    env.watch_commands()
    await env.write_reg(tb.REG_ECC_CTRL, int(on))
    held = [port.outstanding() for port in env.ports]

    # The driver returns within the access cycle, so each AW is presented
    # from the first cycle in which ECC_BUSY is high and must be held
    # from there on.
    for port in range(4):
        send_aw(env.ports[port], requests[port])
    written = await log.last_write(tb.REG_ECC_CTRL)
    env.model.set_ecc(on, written)
    assert held == [(0, 0)] * 4, (
        f"(writes, reads) outstanding per port {held} at the EN write")
    await wait_mode(env, on, CHANGE_LIMIT)
    await wait_writes(env, requests, WRITE_LIMIT)
    await ClockCycles(env.dut.clk, 2)
    log.stop()
    bus.stop()
    env.command_task.cancel()
    problems = check_change(env, log, bus, on, written, requests)
    for port, request in enumerate(requests):
        if request.resp != 0:
            problems.append(f"port {port}: BRESP {request.resp}")

    # A write accepted in the wrong mode reads back with a model error, so
    # the change is reported first.
    assert not problems, "; ".join(problems)

    # Every line reads back through another port, checked by the model
    reads = []
    for port in range(4):
        address = BASE + PORT_STRIDE * port
        reads.append(env.ports[(port + 1) % 4].read_nowait(
            address, beats - 1, arid=port))
    await env.drain(WRITE_LIMIT)
    for request in reads:
        if request.resp != [0] * beats:
            problems.append(f"read {request.address:#x}: RRESP {request.resp}")
    status = await env.read_reg(tb.REG_STATUS)
    if not change_done(status, on):
        problems.append(f"STATUS {status:#x} after the reads")
    try:
        if on:
            await env.check_ecc()
        await env.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


@cocotb.test()
async def ecc_mode_change_w_before_aw_on(dut):
    await change_with_w_first(dut, True, W_BUFFER, seed=81)


@cocotb.test()
async def ecc_mode_change_w_before_aw_off(dut):
    await change_with_w_first(dut, False, 2 * W_BUFFER, seed=82)
