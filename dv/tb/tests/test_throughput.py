# =============================================================================
# test_throughput.py : data-bus efficiency at 3200 MT/s
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from pdm_tb.env import TopEnv

TARGET = 0.80
WINDOW = 20_000
WARMUP = 2_000
WRITES_IN_FLIGHT = 16
READS_IN_FLIGHT = 8


class Stream:
    """Sequential 64-byte lines through one bank, row by row."""

    def __init__(self, bank, rank=0, row=0):
        self.bank = bank
        self.rank = rank
        self.row = row
        self.line = 0

    def next(self):
        column, channel = divmod(self.line, 2)
        address = (channel << 6) | (column << 7) | (self.bank << 12)
        address |= (self.rank << 15) | (self.row << 16)
        self.line += 1
        if self.line == 64:
            self.line = 0
            self.row = (self.row + 1) & 0xFFFF
        return address


async def feed(env, port, stop, rng):
    driver = env.ports[port]
    writes = Stream(bank=port, row=0x100 * port)
    reads = Stream(bank=port + 4, row=0x100 * port)
    pattern = [1, 1, 0]
    step = 0
    while not stop["done"]:
        open_writes, open_reads = driver.outstanding()
        kind = pattern[step % 3]
        if kind and open_writes < WRITES_IN_FLIGHT:
            address = writes.next()
            beats = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
            driver.write_nowait(address, beats, awid=port)
            step += 1
        elif not kind and open_reads < READS_IN_FLIGHT:
            driver.read_nowait(reads.next(), 3, arid=port)
            step += 1
        else:
            await RisingEdge(env.dut.clk)


async def measure(dut, window=WINDOW, label="ecc=off sp=0"):
    env = TopEnv(dut, sp=0)
    await env.bring_up(watchdog=WARMUP + window + 80_000)
    stop = {"done": False}
    feeders = [cocotb.start_soon(feed(env, port, stop, env.rng))
               for port in range(4)]
    await ClockCycles(dut.clk, WARMUP)

    beats, phy_beats = await env.count_beats(window)
    cycles = window
    stop["done"] = True
    for task in feeders:
        await task

    efficiency = sum(beats) / (2.0 * cycles)
    dut._log.info("beats per channel %s (PHY counters %s) over %d cycles",
                  beats, phy_beats, cycles)
    print(f"THROUGHPUT {label} cycles={cycles} efficiency={100 * efficiency:.1f}%")
    await env.finish()
    for monitor, counter in zip(beats, phy_beats):
        assert abs(monitor - counter) <= 8, (
            f"beat monitor {monitor} and PHY counter {counter} disagree")
    return efficiency


@cocotb.test()
async def throughput_sp0(dut):
    efficiency = await measure(dut)
    assert efficiency >= TARGET, (
        f"efficiency {100 * efficiency:.1f}% below the {100 * TARGET:.0f}% target")
