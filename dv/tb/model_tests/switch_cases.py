# =============================================================================
# switch_cases.py : PHY, device and blackout models through whole switches
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from pdm_tb import spec
from pdm_tb.clocking import ClockDriver
from pdm_tb.env import attach_switch_models
from pdm_tb.lpddr4x import FIELD_NAMES, Lpddr4xChannel
from pdm_tb.phy import COMMAND_CODES, FreqBehaviour, PhyModel

FIELD = {name: code for code, name in enumerate(FIELD_NAMES)}
COMMAND_FIELDS = ("cmd_rank", "cmd_bank", "cmd_row", "cmd_col", "cmd_mrf",
                  "cmd_mrv")
CA_FIELDS = ("ca_valid", "ca_rank", "ca_pattern", "ca_vref", "ca_delay0",
             "ca_delay1")


# -----------------------------------------------------------------------------
# Bench: models on the stand-in ports, a sequencer written in Python
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, sp):
        self.dut = dut
        self.sp = sp
        self.boot_sp = sp
        self.clock = ClockDriver(dut.clk, spec.period_ps(sp))
        self.devices = [Lpddr4xChannel(f"ch{c}") for c in range(2)]
        self.phys = [PhyModel(dut, c, device, sp=sp)
                     for c, device in enumerate(self.devices)]
        self.freq = None
        self.meter = None
        self.rises = []
        self.launches = []

    def port(self, channel, name):
        return getattr(self.dut, f"phy{channel}_{name}")

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        dut.clk.value = 0
        dut.seq_req.value = 0
        dut.seq_sp.value = self.sp
        for channel in range(2):
            for name in ("cmd_valid", "cmd", "wr_valid", "wr_data", "reset_n",
                         "cke") + COMMAND_FIELDS + CA_FIELDS:
                self.port(channel, name).value = 0
        await Timer(self.clock.period_ps // 4, unit="ps")
        dut.rst_n.value = 0
        await Timer(self.clock.period_ps // 4, unit="ps")
        self.clock.start()
        for model in self.phys:
            model.start()
        self.freq, self.meter = attach_switch_models(
            dut, self.clock, self.sp, self.phys, self.devices, 2)
        self.freq.start()
        cocotb.start_soon(self._rises())
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # Test only: rising edges as the simulator shows them
    async def _rises(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            self.rises.append(self.clock.now_ps())

    def errors(self):
        found = list(self.freq.errors)
        for model in self.phys:
            found += model.errors
        return found

    def rules(self):
        return {rule for device in self.devices
                for _, rule, _ in device.violations}

    def register(self, name):
        return spec.timing_registers(self.sp)[name]

    # -------------------------------------------------------------------------
    # Command issue, one cycle per call
    # -------------------------------------------------------------------------
    async def issue(self, name, channels=(0, 1), **fields):
        await RisingEdge(self.dut.clk)
        now = self.clock.now_ps()
        for channel in range(2):
            valid = channel in channels
            self.port(channel, "cmd_valid").value = int(valid)
            if valid:
                self.port(channel, "cmd").value = COMMAND_CODES[name]
                for field in COMMAND_FIELDS:
                    self.port(channel, field).value = fields.get(field[4:], 0)
                self.launches.append((now, channel, name))
        return now

    async def idle(self, cycles=1):
        await RisingEdge(self.dut.clk)
        for channel in range(2):
            self.port(channel, "cmd_valid").value = 0
        if cycles > 1:
            await ClockCycles(self.dut.clk, cycles - 1)

    async def idle_ns(self, ns):
        end = self.clock.now_ps() + round(ns * 1000)
        await self.idle()
        while self.clock.now_ps() < end:
            await RisingEdge(self.dut.clk)

    async def mrw(self, field, value, rank):
        launched = await self.issue("MRW", rank=rank, mrf=FIELD[field],
                                    mrv=value)
        await self.idle(self.register("tMRW") - 1)
        return launched

    # -------------------------------------------------------------------------
    # Initialization, traffic and drain
    # -------------------------------------------------------------------------
    async def initialize(self):
        waits = spec.init_cycles(self.sp)
        await self.idle(waits["INIT_RESET"])
        for channel in range(2):
            self.port(channel, "reset_n").value = 1
        await self.idle(waits["INIT_CKE"])
        for channel in range(2):
            self.port(channel, "cke").value = 3
        await self.idle(waits["INIT_CMD"] + 1)
        for rank in range(2):
            await self.mrw("FSP_WR", 0, rank)
            await self.mrw("FSP_OP", 0, rank)
            await self.write_fields(self.sp, rank)
        await self.idle(self.register("tMRD"))
        for rank in range(2):
            await self.issue("ZQSTART", rank=rank)
        await self.idle(self.register("TZQCAL"))
        for rank in range(2):
            await self.issue("ZQLATCH", rank=rank)
        await self.idle(self.register("tZQLAT") + 1)

    async def write_fields(self, sp, rank):
        values = spec.mr_values(sp)
        for field in spec.MR_FIELDS:
            await self.mrw(field, values[field][rank], rank)

    async def write_slot(self, sp, slot):
        for rank in range(2):
            await self.mrw("FSP_WR", slot, rank)
            await self.write_fields(sp, rank)
        await self.idle(self.register("tMRD"))

    async def traffic(self, bank=0):
        """ACT and RD on rank 0 of both channels; the launch of the RD."""
        await self.issue("ACT", bank=bank, row=5)
        await self.idle(self.register("tRCD") - 1)
        launched = await self.issue("RD", bank=bank, col=1)
        await self.idle(max(self.register("tRAS"), self.register("tRTP")))
        return launched

    async def drain(self):
        for rank in range(2):
            await self.issue("PREA", rank=rank)
        await self.idle(self.register("tRPab"))

    async def fsp_op(self, slot):
        launched = None
        for rank in range(2):
            launched = await self.mrw("FSP_OP", slot, rank)
        return launched

    # -------------------------------------------------------------------------
    # Frequency handshake, sampled like a registered sequencer
    # -------------------------------------------------------------------------
    async def request(self, sp):
        await RisingEdge(self.dut.clk)
        self.dut.seq_req.value = 1
        self.dut.seq_sp.value = sp

    async def withdraw(self):
        await RisingEdge(self.dut.clk)
        self.dut.seq_req.value = 0
        assert await self.wait_until(lambda: not int(self.dut.seq_ack_q.value),
                                     10_000)
        await ClockCycles(self.dut.clk, 3)

    async def wait_until(self, condition, limit_ns):
        end = self.clock.now_ps() + round(limit_ns * 1000)
        while self.clock.now_ps() < end:
            await RisingEdge(self.dut.clk)
            if condition():
                return True
        return False

    async def wait_ready(self, sp, limit_ns):
        """A ready tagged sp in a cycle after the acknowledge was seen."""
        dut = self.dut
        acked = False

        def seen():
            nonlocal acked
            ready = acked and int(dut.seq_ready_q.value) and \
                int(dut.seq_ready_sp_q.value) == sp
            acked = acked or bool(int(dut.seq_ack_q.value))
            return ready
        return await self.wait_until(seen, limit_ns)

    async def change_clock(self, sp, after_ps, limit_ns=5_000):
        """Request sp, await its tagged ready and tFC from after_ps, withdraw."""
        await self.request(sp)
        ready = await self.wait_ready(sp, limit_ns)
        if ready:
            tfc_end = after_ps + round(float(spec.tfc_ns(sp)) * 1000)
            while self.clock.now_ps() <= tfc_end:
                await RisingEdge(self.dut.clk)
            self.sp = sp
        await self.withdraw()
        return ready

    # -------------------------------------------------------------------------
    # Independent blackout count from the edges the simulator gave
    # -------------------------------------------------------------------------
    def count_edges(self, last_ps, resume_ps, fspop_ps, tfc_ns=250):
        inside = [t for t in self.rises if last_ps < t < resume_ps]
        high = fspop_ps + round(tfc_ns * 1000)
        outside = [t for t in inside if t < fspop_ps or t > high]
        return len(inside), len(outside)


async def _normal_switch(bench, target, slot=1):
    await bench.traffic()
    await bench.write_slot(target, slot)
    last = await bench.traffic(bank=1)
    await bench.drain()
    fspop = await bench.fsp_op(slot)
    assert await bench.change_clock(target, fspop)
    resume = await bench.issue("ACT", bank=2, row=9)
    await bench.idle(4)
    return last, fspop, resume


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def switch_up_and_down(dut):
    bench = Bench(dut, 3)
    await bench.start()
    await bench.initialize()

    last, fspop, resume = await _normal_switch(bench, 0, slot=1)
    assert bench.errors() == [], bench.errors()[:4]
    assert bench.freq.current_sp == 0 and bench.clock.period_ps == 2500
    record = bench.meter.records[-1]
    assert (record["old_sp"], record["new_sp"]) == (3, 0)
    assert round(record["t_start"] * 1000) > last
    assert round(record["t_end"] * 1000) == resume
    assert round(record["t_fspop"] * 1000) == fspop
    total, outside = bench.count_edges(last, resume, fspop)
    dut._log.info("blackout SP3 to SP0: %s", record)
    assert (record["edges_total"], record["edges_outside_tfc"]) == \
        (total, outside), record

    # Down again, writing slot 0
    await bench.idle(bench.register("tRAS"))
    await bench.drain()
    last, fspop, resume = await _normal_switch(bench, 2, slot=0)
    assert bench.errors() == [], bench.errors()[:4]
    record = bench.meter.records[-1]
    assert (record["old_sp"], record["new_sp"]) == (0, 2)
    assert (record["edges_total"], record["edges_outside_tfc"]) == \
        bench.count_edges(last, resume, fspop)
    assert len(bench.meter.records) == 2


@cocotb.test()
async def switch_abort_through_recovery(dut):
    bench = Bench(dut, 0)
    await bench.start()
    await bench.initialize()
    bench.freq.plan(FreqBehaviour(ready=False))

    await bench.write_slot(1, 1)
    last = await bench.traffic()
    await bench.drain()
    fspop = await bench.fsp_op(1)
    assert not await bench.change_clock(1, fspop, limit_ns=2_000)

    # The recovery clock, FSP-OP back to the old slot, tFC, the old clock
    request_ps = bench.clock.now_ps()
    assert await bench.change_clock(3, request_ps)
    back = await bench.fsp_op(0)
    await bench.idle_ns(260)
    assert await bench.change_clock(0, back)
    resume = await bench.issue("ACT", bank=3)
    await bench.idle(4)

    assert bench.errors() == [], bench.errors()[:4]
    assert bench.devices[0].counts["recovery MRW"] == 2
    records = bench.meter.records
    assert [(r["old_sp"], r["new_sp"]) for r in records] == [(0, 1), (3, 0)]
    for record, fspop_ps in zip(records, (fspop, back)):
        assert round(record["t_fspop"] * 1000) == fspop_ps
        assert (record["edges_total"], record["edges_outside_tfc"]) == \
            bench.count_edges(last, resume, fspop_ps)


@cocotb.test()
async def switch_write_back_at_old_clock_fails(dut):
    bench = Bench(dut, 0)
    await bench.start()
    await bench.initialize()
    bench.freq.plan(FreqBehaviour(ready=False))
    await bench.write_slot(1, 1)
    await bench.drain()
    fspop = await bench.fsp_op(1)
    assert not await bench.change_clock(1, fspop, limit_ns=2_000)

    # Straight back to the old clock: the write-back crosses SP1's CA settings
    assert await bench.change_clock(0, bench.clock.now_ps())
    await bench.fsp_op(0)
    assert bench.rules() == {"FSP"}
    assert all("MRW to rank" in e for e in bench.errors())


@cocotb.test()
async def switch_command_inside_the_handshake_fails(dut):
    bench = Bench(dut, 3)
    await bench.start()
    await bench.initialize()
    bench.freq.plan(FreqBehaviour(ready_delay_ns=2_000))
    await bench.write_slot(0, 1)
    await bench.drain()
    fspop = await bench.fsp_op(1)
    await bench.request(0)
    assert await bench.wait_until(lambda: int(dut.seq_ack_q.value), 1_000)
    await bench.issue("MRW", rank=0, mrf=FIELD["FSP_OP"], mrv=1)
    await bench.idle()
    assert bench.rules() == {"clock change"}
    assert fspop < bench.clock.now_ps()


@cocotb.test()
async def switch_resume_inside_tfc_fails(dut):
    bench = Bench(dut, 3)
    await bench.start()
    await bench.initialize()
    bench.freq.plan(FreqBehaviour(change_delay_ns=5, ready_delay_ns=5))
    await bench.write_slot(0, 1)
    await bench.drain()
    fspop = await bench.fsp_op(1)

    # Resume at the ready, without waiting for tFC
    await bench.request(0)
    assert await bench.wait_ready(0, 1_000)
    bench.sp = 0
    launched = await bench.issue("ACT", rank=1, bank=1)
    await bench.idle()
    assert launched - fspop < 250_000
    assert bench.rules() == {"tFC"}


async def _long_handshake(dut, hot):
    bench = Bench(dut, 3)
    await bench.start()
    await bench.initialize()
    if hot:
        for device in bench.devices:
            device.set_temperature(6)
    await bench.issue("MRR", mrf=FIELD["REF_RATE"])
    await bench.idle(bench.register("tMRR"))
    bench.freq.plan(FreqBehaviour(ready_delay_ns=9_000))
    await bench.write_slot(0, 1)
    await bench.drain()
    fspop = await bench.fsp_op(1)
    assert await bench.change_clock(0, fspop, limit_ns=12_000)
    await bench.issue("ACT", bank=1)
    await bench.idle()
    return bench


@cocotb.test()
async def switch_long_handshake_cool(dut):
    bench = await _long_handshake(dut, hot=False)
    assert bench.errors() == [], bench.errors()[:4]


@cocotb.test()
async def switch_long_handshake_hot_owes_refresh(dut):
    # At the quarter rate 64 intervals are 7.8 us, less than the handshake
    bench = await _long_handshake(dut, hot=True)
    assert bench.rules() == {"refresh debt"}
