# =============================================================================
# freq_cases.py : PHY frequency model against a sequencer stand-in
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from pdm_tb import spec
from pdm_tb.clocking import ClockDriver
from pdm_tb.lpddr4x import Lpddr4xChannel
from pdm_tb.phy import FreqBehaviour, FreqModel, PhyCore

BOOT_SP = 3


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, sp=BOOT_SP):
        self.dut = dut
        self.sp = sp
        self.clock = ClockDriver(dut.clk, spec.period_ps(sp))
        self.devices = [Lpddr4xChannel(f"ch{c}") for c in range(2)]
        self.cores = [PhyCore(c, device, sp)
                      for c, device in enumerate(self.devices)]
        self.freq = FreqModel(dut, self.clock, sp, self.cores, self.devices)
        self.windows = []
        for device in self.devices:
            device.set_clock_stable = self._window(device.set_clock_stable)
        self.edges = []
        self.edge_task = None

    def _window(self, method):
        def record(stable, time=None):
            self.windows.append((time, stable))
            method(stable, time)
        return record

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        dut.seq_req.value = 0
        dut.seq_sp.value = self.sp
        dut.clk.value = 0
        await Timer(self.clock.period_ps // 4, unit="ps")
        dut.rst_n.value = 0
        await Timer(self.clock.period_ps // 4, unit="ps")
        self.clock.start()
        self.freq.start()
        self.edge_task = cocotb.start_soon(self._edges())
        await self.clock.wait_cycles(4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.clock.wait_cycles(4)

    # Test only: every clk edge with its time, to check the driver
    async def _edges(self):
        clk = self.dut.clk
        while True:
            await clk.value_change
            self.edges.append((self.clock.now_ps(), int(clk.value)))

    def now_ns(self):
        return self.clock.now_ps() / 1000

    def period_ns(self):
        return self.clock.period_ps / 1000

    # -------------------------------------------------------------------------
    # Sequencer stand-in, sampling registered PHY outputs on rising edges
    # -------------------------------------------------------------------------
    async def request(self, sp):
        await RisingEdge(self.dut.clk)
        self.dut.seq_req.value = 1
        self.dut.seq_sp.value = sp

    async def withdraw(self):
        await RisingEdge(self.dut.clk)
        self.dut.seq_req.value = 0

    async def wait_for(self, condition, limit):
        rising = RisingEdge(self.dut.clk)
        for _ in range(limit):
            await rising
            if condition():
                return True
        return False

    def ack(self):
        return int(self.dut.seq_ack_q.value)

    def ready_for(self, sp):
        return (int(self.dut.seq_ready_q.value)
                and int(self.dut.seq_ready_sp_q.value) == sp)

    async def switch(self, sp, ack_limit=64, ready_limit=400):
        """One request by the handshake rules; the step that timed out or None."""
        await self.request(sp)
        failed = None
        if not await self.wait_for(self.ack, ack_limit):
            failed = "ack"
        elif not await self.wait_for(lambda: self.ready_for(sp), ready_limit):
            failed = "ready"
        await self.withdraw()
        if not await self.wait_for(lambda: not self.ack(), 64):
            failed = failed or "withdraw"

        # The stand-in registers the request, so the PHY sees it go low later
        await self.clock.wait_cycles(3)
        return failed

    # -------------------------------------------------------------------------
    # Clock checks
    # -------------------------------------------------------------------------
    def check_phases(self):
        """Every phase lasts half the period of a set point, and no less."""
        halves = {spec.period_ps(sp) // 2 for sp in range(len(spec.SET_POINTS))}
        shortest = min(halves)
        for (start, level), (end, _) in zip(self.edges, self.edges[1:]):
            width = end - start
            assert width >= shortest, (
                f"clk {level} for {width} ps from {start} ps, a glitch")
            if level:
                assert width in halves, (
                    f"clk high for {width} ps from {start} ps")

    def rises_between(self, start_ps, end_ps):
        return sum(1 for time, level in self.edges
                   if level and start_ps < time <= end_ps)


def _close(value, expected, tolerance):
    return value is not None and abs(value - expected) <= tolerance


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def freq_normal_switch(dut):
    bench = Bench(dut)
    await bench.start()
    old_period = bench.period_ns()
    behaviour = FreqBehaviour(ack_delay=3, change_delay_ns=40,
                              ready_delay_ns=100)
    bench.freq.plan(behaviour)

    assert await bench.switch(0) is None
    record = bench.freq.records[-1]
    new_period = spec.SET_POINTS[0]["period_ns"]
    assert record["sp"] == 0 and record["behaviour"] is behaviour
    assert _close(record["t_ack"] - record["t_req"], 3 * old_period, 0.001), record
    change = record["t_change"] - record["t_ack"]
    assert 40 <= change <= 40 + old_period, record
    ready = record["t_ready"] - record["t_change"]
    assert 100 <= ready <= 100 + new_period, record
    assert record["t_withdraw"] > record["t_ready"]
    assert bench.freq.current_sp == 0 and bench.period_ns() == new_period
    assert [core.sp for core in bench.cores] == [0, 0]
    assert all(device.sp == 0 and device.clock_stable for device in bench.devices)
    assert int(dut.phy_freq_ready_sp.value) == 0
    assert int(dut.phy_freq_ack.value) == 0
    assert [stable for _, stable in bench.windows] == [False, False, True, True]
    assert bench.windows[0][0] == record["t_ack"]
    assert bench.windows[-1][0] == record["t_ready"]

    # Back to the boot set point with the default behaviour
    assert await bench.switch(BOOT_SP) is None
    assert bench.freq.current_sp == BOOT_SP
    assert bench.period_ns() == old_period
    bench.check_phases()
    assert bench.freq.errors == []


@cocotb.test()
async def freq_cycle_count_across_changes(dut):
    bench = Bench(dut)
    await bench.start()
    start_cycle = bench.clock.cycle()
    start_edges = int(dut.seq_edges_q.value)
    start_ps = bench.clock.now_ps()
    for sp in (0, 2, 1, 3, 0):
        assert await bench.switch(sp) is None
        await bench.clock.wait_cycles(17)
    await FallingEdge(dut.clk)
    cycles = bench.clock.cycle() - start_cycle
    assert cycles == int(dut.seq_edges_q.value) - start_edges
    assert cycles == bench.rises_between(start_ps, bench.clock.now_ps())

    # A wait of a fixed count spans a change of period
    bench.freq.plan(FreqBehaviour(change_delay_ns=200, ready_delay_ns=10))
    begin_ps = bench.clock.now_ps()
    deadline = bench.clock.cycle() + 500
    waiting = cocotb.start_soon(bench.clock.wait_cycles(500))
    assert await bench.switch(3) is None
    await waiting
    assert bench.clock.cycle() == deadline
    assert bench.rises_between(begin_ps, bench.clock.now_ps()) == 500
    assert bench.freq.records[-1]["t_change"] * 1000 < bench.clock.now_ps()
    bench.check_phases()
    assert bench.freq.errors == []


@cocotb.test()
async def freq_missing_ack(dut):
    bench = Bench(dut)
    await bench.start()
    bench.freq.plan(FreqBehaviour(ack=False))
    assert await bench.switch(0, ack_limit=100) == "ack"
    record = bench.freq.records[-1]
    assert record["t_ack"] is None and record["t_change"] is None
    assert record["t_withdraw"] is not None
    assert bench.freq.current_sp == BOOT_SP
    assert int(dut.phy_freq_ready.value) == 1
    assert int(dut.phy_freq_ready_sp.value) == BOOT_SP
    assert bench.windows == []

    # The next request is answered normally
    assert await bench.switch(1) is None
    assert bench.freq.current_sp == 1
    assert bench.freq.errors == []


@cocotb.test()
async def freq_missing_ready(dut):
    bench = Bench(dut)
    await bench.start()
    bench.freq.plan(FreqBehaviour(ready=False, ack_delay=5))
    assert await bench.switch(0, ready_limit=300) == "ready"
    record = bench.freq.records[-1]
    assert record["t_ready"] is None and record["t_change"] is not None
    assert bench.freq.current_sp == 0
    assert int(dut.phy_freq_ready.value) == 0
    assert record["t_ack_low"] - record["t_withdraw"] <= 5 * bench.period_ns()
    assert not any(device.clock_stable for device in bench.devices)

    # Recovery request: ready comes back with its own tag
    assert await bench.switch(3) is None
    assert bench.freq.current_sp == 3
    assert all(device.clock_stable for device in bench.devices)
    bench.check_phases()
    assert bench.freq.errors == []


@cocotb.test()
async def freq_late_ready(dut):
    bench = Bench(dut)
    await bench.start()
    bench.freq.plan(FreqBehaviour(late_ready_ns=2000, ready_delay_ns=60))
    assert await bench.switch(0, ready_limit=50) == "ready"
    first = bench.freq.records[-1]
    assert first["t_change"] is None and first["t_ready"] is None
    assert bench.freq.current_sp == BOOT_SP

    # A new request waits for the late change to end before its acknowledge
    assert await bench.switch(2, ack_limit=400) is None
    second = bench.freq.records[-1]
    assert first["t_change"] - first["t_withdraw"] >= 2000
    assert first["t_ready"] >= first["t_change"] + 60
    assert second["t_req"] < first["t_ready"] < second["t_ack"]
    assert bench.freq.current_sp == 2
    bench.check_phases()
    assert bench.freq.errors == []


@cocotb.test()
async def freq_wrong_tag(dut):
    bench = Bench(dut)
    await bench.start()
    bench.freq.plan(FreqBehaviour(tag=1))
    assert await bench.switch(0, ready_limit=200) == "ready"
    record = bench.freq.records[-1]
    assert record["clock_sp"] == 1 and record["t_ready"] is not None
    assert bench.freq.current_sp == 1
    assert bench.period_ns() == spec.SET_POINTS[1]["period_ns"]
    assert int(dut.phy_freq_ready_sp.value) == 1
    assert bench.freq.errors == []


@cocotb.test()
async def freq_no_change(dut):
    bench = Bench(dut)
    await bench.start()
    bench.freq.plan(FreqBehaviour(change=False))
    assert await bench.switch(0, ready_limit=200) == "ready"
    record = bench.freq.records[-1]
    assert record["t_change"] is None and record["t_ready"] is not None
    assert bench.freq.current_sp == BOOT_SP
    assert int(dut.phy_freq_ready_sp.value) == BOOT_SP
    assert bench.freq.errors == []


@cocotb.test()
async def freq_reset_mid_change(dut):
    bench = Bench(dut)
    await bench.start()
    bench.freq.plan(FreqBehaviour(ready_delay_ns=5000))
    await bench.request(0)
    assert await bench.wait_for(lambda: bench.freq.current_sp == 0, 200)
    assert bench.period_ns() == spec.SET_POINTS[0]["period_ns"]

    # Assert between edges, as an asynchronous reset would
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    dut.seq_req.value = 0
    await Timer(10, unit="ns")
    assert bench.freq.current_sp == BOOT_SP
    assert bench.period_ns() == spec.SET_POINTS[BOOT_SP]["period_ns"]
    assert int(dut.phy_freq_ack.value) == 0
    assert int(dut.phy_freq_ready.value) == 1
    assert int(dut.phy_freq_ready_sp.value) == BOOT_SP
    assert [core.sp for core in bench.cores] == [BOOT_SP, BOOT_SP]
    assert all(device.clock_stable for device in bench.devices)
    await bench.clock.wait_cycles(4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.clock.wait_cycles(4)

    # The planned ready of the request cut by reset never arrives
    await Timer(6000, unit="ns")
    assert int(dut.phy_freq_ready.value) == 1
    assert bench.freq.current_sp == BOOT_SP
    assert await bench.switch(1) is None
    bench.check_phases()
    assert bench.freq.errors == []


@cocotb.test()
async def freq_sequencer_rules(dut):
    bench = Bench(dut)
    await bench.start()

    # Set point moved while the request is high
    bench.freq.plan(FreqBehaviour(ack=False))
    await bench.request(0)
    await bench.clock.wait_cycles(6)
    await RisingEdge(dut.clk)
    dut.seq_sp.value = 1
    await bench.clock.wait_cycles(6)
    await bench.withdraw()
    await bench.clock.wait_cycles(4)
    assert len(bench.freq.errors) == 1
    assert "phy_freq_sp changed" in bench.freq.errors[0]

    # A new request before the acknowledge was seen low
    bench.freq.plan(FreqBehaviour(ack_delay=12))
    await bench.request(0)
    assert await bench.wait_for(bench.ack, 100)
    await bench.withdraw()
    await bench.clock.wait_cycles(2)
    await bench.request(1)
    await bench.clock.wait_cycles(40)
    assert len(bench.freq.errors) == 2
    assert "while phy_freq_ack is still high" in bench.freq.errors[1]
