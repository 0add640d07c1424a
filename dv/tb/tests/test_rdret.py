# =============================================================================
# test_rdret.py : read tracking FIFO at the PHY read latency limit
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from pdm_tb.env import TopEnv
from pdm_tb.phy import COMMAND_CODES

TRACK_DEPTH = 16
COLUMN_SPACING = 4
BEATS = 4

# A record is pushed in the RD command cycle and popped on the last beat, so
# at the push of an RD issued in cycle n the FIFO still holds every RD of
# cycles n - L - 3 to n - 4. That is floor((L + 3) / 4) records, which must
# stay below the depth for the push to find room.
LATENCY_LIMIT = COLUMN_SPACING * TRACK_DEPTH - BEATS

BURSTS_IN_FLIGHT = 8
BURST_LINES = 4
LINES = 768


def track_fifo(dut, channel):
    chan = getattr(dut, f"u_chan{channel}")
    return chan.u_dfi.u_rdret.u_track_fifo


async def peak_occupancy(dut, peaks, stop):
    fifos = [track_fifo(dut, channel) for channel in range(2)]
    edge = RisingEdge(dut.clk)
    while not stop["done"]:
        await edge
        for channel, fifo in enumerate(fifos):
            peaks[channel] = max(peaks[channel], int(fifo.count.value))


# Each port reads one row of its own bank of rank 0 in 256-byte bursts, so
# every RD is a page hit and the channel can issue them tCCD apart. A port
# holds eight read bursts, and single-line bursts would leave the channel
# with at most 16 lines in flight.
async def read_stream(env, port, lines):
    driver = env.ports[port]
    pending = []
    for line in range(0, lines, BURST_LINES):
        column, channel = divmod(line % 64, 2)
        row = 0x40 * port + line // 64
        address = (channel << 6) | (column << 7) | (port << 12) | (row << 16)
        while driver.outstanding()[1] >= BURSTS_IN_FLIGHT:
            await RisingEdge(env.dut.clk)
        pending.append(driver.read_nowait(address, 4 * BURST_LINES - 1, arid=port))
    for request in pending:
        await request.done.wait()


def densest(commands, channel, span):
    """Most RDs of one channel issued within span consecutive cycles."""
    cycles = [cycle for cycle, chan, code, *_ in commands
              if chan == channel and code == COMMAND_CODES["RD"]]
    best = 0
    first = 0
    for last, cycle in enumerate(cycles):
        while cycles[first] <= cycle - span:
            first += 1
        best = max(best, last - first + 1)
    return best


# Refresh, MR4 polling and ZQ are off, so that nothing breaks up the reads.
async def run_reads(dut, latency):
    env = TopEnv(dut, sp=0)
    await env.bring_up(watchdog=120_000, ref=False, mr4=False, zq=False)
    for model in env.phys:
        model.rd_latency = latency
    env.watch_commands()
    peaks = [0, 0]
    stop = {"done": False}
    watcher = cocotb.start_soon(peak_occupancy(dut, peaks, stop))
    streams = [cocotb.start_soon(read_stream(env, port, LINES)) for port in range(4)]
    for task in streams:
        await task
    stop["done"] = True
    await watcher
    await ClockCycles(dut.clk, 8)

    # An RD finds the FIFO full when it is the last of densest RDs in L + 4
    # cycles, which needs more than the depth.
    windows = [densest(env.commands, channel, latency + BEATS) for channel in range(2)]
    dut._log.info("read latency %d cycles, peak tracking FIFO occupancy %s, "
                  "most RDs in %d cycles %s", latency, peaks, latency + BEATS, windows)
    await env.finish()
    return peaks, windows


@cocotb.test()
async def rdret_latency_at_limit(dut):
    peaks, windows = await run_reads(dut, LATENCY_LIMIT)
    assert max(peaks) == TRACK_DEPTH and max(windows) == TRACK_DEPTH, (
        f"peak occupancy {peaks} and densest RD windows {windows} short of "
        f"{TRACK_DEPTH}, so the reads did not run tCCD apart for long enough")


@cocotb.test()
async def rdret_latency_past_limit(dut):
    _, windows = await run_reads(dut, LATENCY_LIMIT + 1)
    assert max(windows) <= TRACK_DEPTH, (
        f"{max(windows)} RDs in {LATENCY_LIMIT + 1 + BEATS} cycles overfilled the "
        "tracking FIFO without a checker failure")
