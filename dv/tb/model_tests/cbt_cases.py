# =============================================================================
# cbt_cases.py : raw CA path of the PHY model on the stand-in ports
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from pdm_tb import eye
from pdm_tb.phy import FreqBehaviour
from switch_cases import Bench

LATENCY = 3


# -----------------------------------------------------------------------------
# Pattern driver and sample monitor
# -----------------------------------------------------------------------------
class CaPort:
    """Sends patterns on both channels and collects samples at rising edges."""

    def __init__(self, bench):
        self.bench = bench
        self.sent = [[], []]
        self.samples = [[], []]
        cocotb.start_soon(self._collect())

    async def _collect(self):
        bench = self.bench
        while True:
            await RisingEdge(bench.dut.clk)
            for channel in range(2):
                if int(bench.port(channel, "ca_sample_valid").value):
                    value = int(bench.port(channel, "ca_sample").value)
                    self.samples[channel].append((bench.clock.now_ps(), value))

    async def send(self, rank, tap, code, value):
        bench = self.bench
        await RisingEdge(bench.dut.clk)
        for channel in range(2):
            bench.port(channel, "ca_valid").value = 1
            bench.port(channel, "ca_rank").value = rank
            bench.port(channel, f"ca_delay{rank}").value = tap
            bench.port(channel, "ca_vref").value = code
            bench.port(channel, "ca_pattern").value = value
            self.sent[channel].append((bench.clock.now_ps(), tap, code, value))

    async def quiet(self, cycles=1, taps=(0, 0)):
        bench = self.bench
        await RisingEdge(bench.dut.clk)
        for channel in range(2):
            bench.port(channel, "ca_valid").value = 0
            for rank, tap in enumerate(taps):
                bench.port(channel, f"ca_delay{rank}").value = tap
        for _ in range(cycles - 1):
            await RisingEdge(bench.dut.clk)


async def _enter(bench, target, rank):
    await bench.write_slot(target, 1)
    for rank_index in (rank,):
        await bench.issue("CBTENTER", rank=rank_index)
        await bench.idle(bench.register("tMRW"))
    # The stand-in registers the request, so it reaches the PHY up to two
    # cycles after it is made here.
    requested = bench.clock.now_ps() + 2 * bench.clock.period_ps
    assert await bench.change_clock(target, requested)


async def _leave(bench, old, rank):
    assert await bench.change_clock(old, bench.clock.now_ps())
    await bench.issue("CBTEXIT", rank=rank)
    await bench.idle(bench.register("tMRW"))


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def cbt_session_through_the_phy(dut):
    bench = Bench(dut, 3)
    await bench.start()
    await bench.initialize()
    shape = eye.Eye(tc=28, vc=70, half_width=9, slope=10, shear=-3)
    bench.devices[0].set_eye(0, 1, shape)
    bench.devices[1].set_eye(0, 1, eye.ClosedEye())
    for model in bench.phys:
        model.set_ca_latency(LATENCY)
    port = CaPort(bench)

    await _enter(bench, 0, 1)
    points = [(tap, code) for code in (55, 70, 85) for tap in range(10, 50, 2)]
    for index, (tap, code) in enumerate(points):
        await port.send(1, tap, code, (index * 11 + 3) & 0x3F)
    await port.quiet(2 * LATENCY + 4)
    await _leave(bench, 3, 1)

    assert bench.errors() == [], bench.errors()[:4]
    for channel in range(2):
        sent = port.sent[channel]
        samples = port.samples[channel]
        assert len(samples) == len(sent), (channel, len(samples), len(sent))
        for (launch, tap, code, value), (seen, sample) in zip(sent, samples):
            assert seen - launch == (LATENCY + 1) * 2500, (launch, seen)
            passed = channel == 0 and shape.inside(tap, code)
            assert (sample == value) == passed, (channel, tap, code, value, sample)
    assert bench.devices[0].counts["CA pattern failed"] > 0
    assert bench.devices[1].counts["CA pattern failed"] == len(points)


@cocotb.test()
async def cbt_pattern_inside_the_handshake_fails(dut):
    bench = Bench(dut, 3)
    await bench.start()
    await bench.initialize()
    port = CaPort(bench)
    bench.freq.plan(FreqBehaviour(ready_delay_ns=2_000))
    await bench.write_slot(0, 1)
    await bench.issue("CBTENTER", rank=0)
    await bench.idle(bench.register("tMRW"))
    await bench.request(0)
    assert await bench.wait_until(lambda: int(dut.seq_ack_q.value), 1_000)
    await port.send(0, 20, 40, 0x15)
    await port.quiet(8)
    assert bench.rules() == {"clock change", "tFC"}
    assert len(port.samples[0]) == 1


@cocotb.test()
async def cbt_pattern_without_cbt_is_not_answered(dut):
    bench = Bench(dut, 3)
    await bench.start()
    await bench.initialize()
    port = CaPort(bench)
    await port.send(0, 20, 40, 0x15)
    await port.quiet(8)
    assert bench.rules() == {"CBT"}
    assert port.samples == [[], []]
