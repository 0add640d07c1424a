# =============================================================================
# test_hunt.py : random traffic at configurations beside the main list
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Combine, RisingEdge

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE / "tests", HERE.parent):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from pdm_tb import env as tb  # noqa: E402
from pdm_tb import refmodel, spec  # noqa: E402
from pdm_tb.env import (  # noqa: E402
    TopEnv,
    random_ports,
    run_random,
    set_pauses,
)
from pdm_tb.refmodel import BURST_INCR  # noqa: E402


# -----------------------------------------------------------------------------
# Seed
# -----------------------------------------------------------------------------
def hunt_seed(default):
    """Seed of a case, overridden by the plusarg +hunt_seed=N."""
    value = cocotb.plusargs.get("hunt_seed") if cocotb.is_simulation else None
    return int(value) if value not in (None, True) else default


# -----------------------------------------------------------------------------
# AXI4 response channel rules
# -----------------------------------------------------------------------------
class ResponseRules:
    """VALID held until READY, payload stable, codes legal, on B and R."""

    def __init__(self, env):
        self.env = env
        self.errors = []
        self.counts = {"b_stalls": 0, "r_stalls": 0}
        self.tasks = [cocotb.start_soon(self._run()),
                      cocotb.start_soon(self._order())]

    def _signals(self, port, channel):
        dut = self.env.dut
        prefix = f"s{port}_axi_"
        if channel == "b":
            payload = ("bid", "bresp")
        else:
            payload = ("rid", "rdata", "rresp", "rlast")
        return (getattr(dut, prefix + channel + "valid"),
                getattr(dut, prefix + channel + "ready"),
                [getattr(dut, prefix + name) for name in payload])

    async def _run(self):
        channels = [(port, channel) + self._signals(port, channel)
                    for port in range(4) for channel in ("b", "r")]
        held = {}
        edge = RisingEdge(self.env.dut.clk)
        while True:
            await edge
            if not int(self.env.dut.rst_n.value):
                held = {}
                continue
            for port, channel, valid, ready, payload in channels:
                key = (port, channel)
                is_valid = int(valid.value)
                values = tuple(int(signal.value) for signal in payload)
                if key in held:
                    if not is_valid:
                        self.fail(f"port {port}: {channel.upper()}VALID dropped "
                                  f"before READY")
                    elif values != held[key]:
                        self.fail(f"port {port}: {channel.upper()} payload "
                                  f"changed while stalled, {held[key]} to "
                                  f"{values}")
                    del held[key]
                if is_valid:
                    response = values[1] if channel == "b" else values[2]
                    if response == 1:
                        self.fail(f"port {port}: {channel.upper()}RESP EXOKAY "
                                  "although exclusives are not supported")
                    if not int(ready.value):
                        held[key] = values
                        self.counts[channel + "_stalls"] += 1

    async def _order(self):
        """No BVALID before its AW and last W beat, no RVALID before AR."""
        dut = self.env.dut
        ports = []
        for port in range(4):
            prefix = f"s{port}_axi_"
            ports.append([getattr(dut, prefix + name) for name in (
                "awvalid", "awready", "wvalid", "wready", "wlast", "bvalid",
                "bready", "arvalid", "arready", "rvalid", "rready", "rlast")])
        counts = [[0, 0, 0, 0, 0] for _ in range(4)]
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            if not int(dut.rst_n.value):
                counts = [[0, 0, 0, 0, 0] for _ in range(4)]
                continue
            for port, signals in enumerate(ports):
                (awvalid, awready, wvalid, wready, wlast, bvalid, bready,
                 arvalid, arready, rvalid, rready, rlast) = \
                    [int(signal.value) for signal in signals]
                aw, wl, b, ar, r = counts[port]
                if bvalid and b >= min(aw, wl):
                    self.fail(f"port {port}: BVALID with {b} B done, {aw} AW "
                              f"and {wl} last W beats taken before")
                if rvalid and r >= ar:
                    self.fail(f"port {port}: RVALID with {r} bursts done and "
                              f"{ar} AR taken before")
                counts[port] = [aw + (awvalid & awready),
                                wl + (wvalid & wready & wlast),
                                b + (bvalid & bready), ar + (arvalid & arready),
                                r + (rvalid & rready & rlast)]

    def fail(self, text):
        if len(self.errors) < 16:
            self.errors.append(f"cycle {self.env.cycle()}: {text}")
            self.env.log.error("response rules: %s", text)

    def check(self):
        for task in self.tasks:
            task.cancel()
        self.env.log.info("response rules: %s, %d errors", self.counts,
                          len(self.errors))
        assert not self.errors, "; ".join(self.errors[:6])


# -----------------------------------------------------------------------------
# Opening of a case
# -----------------------------------------------------------------------------
async def hunt_env(dut, seed, watchdog, ecc=False, irq=None, **options):
    """Top env after bring-up with the response rules running."""
    env = TopEnv(dut, seed=seed, **options)
    await env.bring_up(watchdog=watchdog)
    if ecc:
        await env.set_ecc(True)
    rules = ResponseRules(env)
    if irq is not None:
        await env.write_reg(tb.REG_IRQ_ENABLE, irq)
    return env, rules


async def check_irq_pin(env):
    """irq must equal the OR of IRQ_STATUS & IRQ_ENABLE."""
    status = await env.read_reg(tb.REG_IRQ_STATUS)
    enable = await env.read_reg(tb.REG_IRQ_ENABLE)
    pin = int(env.dut.irq.value)
    assert pin == int(bool(status & enable)), (
        f"irq {pin} with IRQ_STATUS {status:#x} and IRQ_ENABLE {enable:#x}")
    return status


async def check_decerr_log(env, before):
    """DECERR_INFO counts every DECERR line the model saw, IRQ raised."""
    lines = env.model.stats["decerr_lines"] - before
    info = await env.read_reg(tb.REG_DECERR_INFO)
    count = info >> 16
    assert count == min(0xFFFF, lines), (
        f"DECERR_INFO {info:#x}: {count} lines counted, the model saw {lines}")
    status = await check_irq_pin(env)
    if lines:
        assert status & tb.IRQ_DECERR, f"IRQ_STATUS {status:#x} without DECERR"
        logged = await env.read_reg(tb.REG_DECERR_ADDR)
        seen = {address for address, *_ in env.model.decerr_log}
        assert logged in seen, (
            f"DECERR_ADDR {logged:#x} is no DECERR line of the run")


async def derate_before_traffic(env):
    """Set the derate code and wait for its MR4 read with the ports idle.

    Traffic across that read is the case of hunt_derate_rise_row_misses, so
    the other cases start their traffic derated."""
    env.set_temperature(DERATE_CODE)
    want = 0
    for index in range(4):
        want |= spec.decode_ref_rate(DERATE_CODE) << (4 * index)
    for _ in range(400):
        status = await env.read_reg(tb.REG_MR4_STATUS)
        if status == want:
            break
        await ClockCycles(env.dut.clk, 64)
    assert status == want, f"MR4_STATUS {status:#06x}, expected {want:#06x}"


# -----------------------------------------------------------------------------
# Command trace, with +hunt_trace=LOW:HIGH in ns
# -----------------------------------------------------------------------------
TRACED = {1: "ACT", 4: "PRE", 6: "REFPB", 9: "MRR"}


def start_trace(env):
    if cocotb.plusargs.get("hunt_trace"):
        env.watch_commands()
        env.trace_cycles = []
        cocotb.start_soon(_watch_ports(env))


async def _watch_ports(env):
    while True:
        await RisingEdge(env.dut.clk)
        for channel in range(2):
            if int(getattr(env.dut, f"phy{channel}_mrr_valid").value):
                env.trace_cycles.append((env.cycle(), channel, "mrr_valid"))
        if int(env.dut.phy0_cmd_valid.value) and \
                int(env.dut.phy0_cmd.value) in TRACED:
            env.trace_cycles.append((env.cycle(), "ch0 at the rising edge",
                                   TRACED[int(env.dut.phy0_cmd.value)]))


def dump_trace(env):
    if not cocotb.plusargs.get("hunt_trace"):
        return
    low, high = [float(x) for x in cocotb.plusargs["hunt_trace"].split(":")]
    period = env.clock_period_ns()
    for cycle, channel, code, rank, bank, _ in env.commands:
        if low <= cycle * period <= high and code in TRACED:
            env.log.info("trace cycle %d ch%d %s rank %d bank %d", cycle,
                         channel, TRACED[code], rank, bank)
    for cycle, where, what in env.trace_cycles:
        if low <= cycle * period <= high:
            env.log.info("trace cycle %d %s %s", cycle, where, what)


# -----------------------------------------------------------------------------
# One rank, 14 row bits, a region above the device size
# -----------------------------------------------------------------------------
# The device is 512 MB, so port 3 works across the top of the backed range
ONE_RANK_REGIONS = [(0x0900_0000, 0x4000), (0x0900_0000, 0x800),
                    (0x1234_0000, 0x2000), (0x1FFF_E000, 0x4000)]


@cocotb.test()
async def hunt_one_rank_rows14(dut):
    seed = hunt_seed(61)
    env, rules = await hunt_env(dut, seed, 900_000, irq=tb.IRQ_DECERR,
                                row_bits=14, two_ranks=False)
    set_pauses(env, seed, 0.3)
    for port, (base, span) in enumerate(ONE_RANK_REGIONS[:3]):
        await env.preload(base, span, port)
    await env.preload(0x1FFF_E000, 0x2000, 3)
    before = env.model.stats["decerr_lines"]
    await random_ports(env, seed, ONE_RANK_REGIONS, 200)
    await env.quiesce()
    await check_decerr_log(env, before)
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# ECC on, one rank, BANK_XOR, traffic across the carve-out edge
# -----------------------------------------------------------------------------
# With one rank and 16 row bits the carve-out starts at 0x7000_0000
ECC_XOR_REGIONS = [(0x0900_0000, 0x2000), (0x0900_0000, 0x800),
                   (0x3456_0000, 0x2000), (0x6FFF_F000, 0x2000)]


@cocotb.test()
async def hunt_ecc_one_rank_bank_xor(dut):
    from test_ecc import flush_and_verify

    seed = hunt_seed(62)
    env, rules = await hunt_env(
        dut, seed, 1_200_000, ecc=True,
        irq=tb.IRQ_DECERR | tb.IRQ_ECC_CE | tb.IRQ_ECC_UE,
        two_ranks=False, bank_xor=True)
    set_pauses(env, seed, 0.3)
    for port, (base, span) in enumerate(ECC_XOR_REGIONS[:3]):
        await env.preload(base, span, port)
    await env.preload(0x6FFF_F000, 0x1000, 3)
    before = env.model.stats["decerr_lines"]
    await random_ports(env, seed, ECC_XOR_REGIONS, 160)
    await env.quiesce()
    await env.check_ecc()
    status = await check_irq_pin(env)
    assert not status & (tb.IRQ_ECC_CE | tb.IRQ_ECC_UE), (
        f"IRQ_STATUS {status:#x}: ECC error raised with no error injected")
    await check_decerr_log(env, before)
    lines = set()
    for base, span in ECC_XOR_REGIONS:
        for address in range(base, base + span, 0x40):
            if not refmodel.in_carveout(address, env.row_bits, env.two_ranks):
                lines.add(address)
    await flush_and_verify(env, lines)
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Every port on one ID, all on the same lines
# -----------------------------------------------------------------------------
@cocotb.test()
async def hunt_one_id_shared_lines(dut):
    seed = hunt_seed(63)
    env, rules = await hunt_env(dut, seed, 900_000)
    set_pauses(env, seed, 0.5)
    await env.preload(0x0900_0000, 0x1000, 0)
    regions = [(0x0900_0000, 0x1000)] * 4
    await random_ports(env, seed, regions, 150, ids=1)
    await env.quiesce()
    rules.check()
    assert rules.counts["b_stalls"] and rules.counts["r_stalls"], (
        f"no response was stalled {rules.counts}")
    await env.finish()


# -----------------------------------------------------------------------------
# Top set point, MR4 derating, scrubs beside host traffic on shared ECC lines
# -----------------------------------------------------------------------------
DERATE_CODE = 6


@cocotb.test()
async def hunt_sp0_derate_scrub_shared_ecc_lines(dut):
    from test_ecc import flush_and_verify
    from test_scrub import (
        LAST_COLUMN,
        ColumnLog,
        Tally,
        check_tally,
        clear_logs,
        configure,
        enable,
        host_address,
        position,
        replay,
        stop,
        wait_passes,
    )

    seed = hunt_seed(64)
    env, rules = await hunt_env(dut, seed, 1_500_000, ecc=True,
                                irq=tb.IRQ_ECC_CE | tb.IRQ_ECC_UE, sp=0,
                                bank_xor=True)
    rng = random.Random(seed)
    await derate_before_traffic(env)
    log = ColumnLog(env)

    # Row 0x900 of bank 0 after the XOR. Columns 0 to 3 hold the injected
    # errors and share their ECC lines with columns 4 to 7, which carry
    # traffic from every port, so scrub write-backs and host writes merge
    # into the same cached ECC lines.
    row = 0x0900
    start = position(0, 0, row, 0)
    end = position(0, 0, row, LAST_COLUMN)
    traffic = [host_address(env, channel, position(0, 0, row, column))
               for channel in range(2) for column in range(4, 8)]
    damaged = [host_address(env, channel, position(0, 0, row, column))
               for channel in range(2) for column in range(4)]
    lines = [host_address(env, channel, position(0, 0, row, column))
             for channel in range(2) for column in range(32)]
    for index, address in enumerate(lines):
        env.ports[index % 4].write_nowait(
            address, [(rng.getrandbits(128), tb.FULL_STROBE)] * 4,
            awid=index % 4)
    await env.quiesce()
    set_pauses(env, seed, 0.2)

    await configure(env, start, end, 8)
    await clear_logs(env)
    for index, address in enumerate(damaged):
        env.inject_data(address, index % 8, [rng.randrange(64)])
    mark = log.mark()
    await enable(env)

    async def source(port):
        port_rng = random.Random(seed * 100 + port)
        pending = []
        for _ in range(120):
            address = port_rng.choice(traffic) + port_rng.randrange(0, 64, 4)
            size = port_rng.randrange(3)
            address &= ~((1 << size) - 1)
            room = 64 - (address % 64)
            length = port_rng.randrange(max(1, room >> size))
            if port_rng.random() < 0.5:
                beats = tb.random_beats(port_rng, address, length, size,
                                        BURST_INCR)
                pending.append(env.ports[port].write_nowait(
                    address, beats, awid=port_rng.randrange(4), size=size))
            else:
                pending.append(env.ports[port].read_nowait(
                    address, length, arid=port_rng.randrange(4), size=size))
            if len(pending) >= 8:
                await pending.pop(0).done.wait()
        for request in pending:
            await request.done.wait()

    await Combine(*[cocotb.start_soon(source(port)) for port in range(4)])
    await wait_passes(env, 1)
    await stop(env)

    problems = []
    for channel in range(2):
        mine = {refmodel.dram_line_field(a, env.row_bits, env.two_ranks,
                                         env.bank_xor)
                for a in damaged if (a >> 6) & 1 == channel}
        seen = log.reads(channel, mark, lines=mine)
        tally = replay(env, channel, seen, Tally())
        if tally.fixed != len(mine):
            problems.append(f"channel {channel}: scrubs of the damaged lines "
                            f"fix {tally.fixed}, {len(mine)} injected")
        problems += await check_tally(env, channel, tally)
    assert not problems, "; ".join(problems)
    status = await check_irq_pin(env)
    assert status & tb.IRQ_ECC_CE and not status & tb.IRQ_ECC_UE, (
        f"IRQ_STATUS {status:#x}: ECC_CE alone expected")
    await env.check_ecc()

    # Every line, damaged or not, must read back as last written
    for address in lines:
        env.ports[(address >> 7) % 4].read_nowait(address, 3, arid=1)
    await env.quiesce()
    await flush_and_verify(env, lines)
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Random reads over damaged lines beside random traffic, ECC log and IRQ
# -----------------------------------------------------------------------------
REG_ECC_CE_LIMIT = 0x04C
REG_ECC_FIRST_ADDR = (0x0C4, 0x0CC)
REG_ECC_FIRST_INFO = (0x0C8, 0x0D0)
IRQ_ECC_LIMIT = 1 << 11
FIRST_UE = 1 << 14
FIRST_VALID = 1 << 15
CE_LIMIT = 6
DAMAGED_REGION = (0x0900_0000, 0x2000)
CLEAN_REGIONS = [(0x1234_0000, 0x2000), (0x1234_1000, 0x1000)]


@cocotb.test()
async def hunt_ecc_errors_under_random_reads(dut):
    seed = hunt_seed(66)
    env, rules = await hunt_env(dut, seed, 1_200_000, ecc=True)
    rng = random.Random(seed)
    base, span = DAMAGED_REGION
    await env.preload(base, span, 0)
    for region_base, region_span in CLEAN_REGIONS[:1]:
        await env.preload(region_base, region_span, 2)
    await env.evict_ecc_lines()
    await env.write_reg(REG_ECC_CE_LIMIT, CE_LIMIT)
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_ECC_CE | tb.IRQ_ECC_UE
                        | IRQ_ECC_LIMIT)

    # Single data, single check and double data errors in distinct lines
    lines = rng.sample(range(base, base + span, 0x40), 24)
    infos = [set(), set()]
    for index, address in enumerate(lines):
        word = rng.randrange(8)
        if index % 3 == 0:
            env.inject_check(address, word, [rng.randrange(8)])
        elif index % 3 == 1:
            env.inject_data(address, word, [rng.randrange(64)])
        else:
            env.inject_data(address, word, rng.sample(range(64), 2))
    for address in lines:
        channel = (address >> 6) & 1
        field = refmodel.dram_line_field(address, env.row_bits, env.two_ranks,
                                         env.bank_xor)
        for word, (kind, syndrome) in env.model._damaged(address // 64).items():
            infos[channel].add((field, syndrome | (word << refmodel.INFO_WORD_LSB),
                                kind))

    # Ports 0 and 1 only read the damaged region, ports 2 and 3 mix
    set_pauses(env, seed, 0.3)
    tasks = []
    for port in range(4):
        port_rng = random.Random(seed * 100 + port)
        if port < 2:
            tasks.append(cocotb.start_soon(run_random(
                env, port, port_rng, 150, base, span, limit=10, ids=4,
                write_share=0.0, max_beats=32)))
        else:
            region_base, region_span = CLEAN_REGIONS[port - 2]
            tasks.append(cocotb.start_soon(run_random(
                env, port, port_rng, 150, region_base, region_span, limit=10,
                ids=4, write_share=0.5, max_beats=32)))
    await Combine(*tasks)
    await env.quiesce()

    for channel in range(2):
        env.log.info("channel %d ECC %s, model %s", channel,
                     await env.read_ecc(channel), env.model.ecc_expected(channel))

    # Counts come from the model. The last and first reports depend on the
    # order in which the channel decodes concurrent reads, so they are only
    # required to name a damaged word of the channel.
    problems = []
    status = await check_irq_pin(env)
    ce_ranges = []
    for channel in range(2):
        got = await env.read_ecc(channel)
        want = env.model.ecc_expected(channel)
        for kind, report in ((refmodel.CE, "corrected"),
                             (refmodel.UE, "uncorrectable")):
            low, high = want["count"][kind]
            if not low <= got[f"{kind}_count"] <= high:
                problems.append(f"channel {channel} {kind} count "
                                f"{got[f'{kind}_count']}, expected {low} to {high}")
            allowed = {(f, i) for f, i, k in infos[channel] if k == report}
            if high and got[kind] not in allowed:
                problems.append(f"channel {channel} {kind} log "
                                f"({got[kind][0]:#x}, {got[kind][1]:#x}) names "
                                "no damaged word")
            bit = tb.IRQ_ECC_CE if kind == refmodel.CE else tb.IRQ_ECC_UE
            if low and not status & bit:
                problems.append(f"IRQ_STATUS {status:#x} without {kind}")
            if not high and status & bit and not any(
                    env.model.ecc_expected(c)["count"][kind][1] for c in range(2)):
                problems.append(f"IRQ_STATUS {status:#x} with {kind} but no "
                                "such error found")
        first = (await env.read_reg(REG_ECC_FIRST_ADDR[channel]),
                 await env.read_reg(REG_ECC_FIRST_INFO[channel]))
        allowed = {(f, i | FIRST_VALID | (FIRST_UE if k == "uncorrectable"
                                          else 0))
                   for f, i, k in infos[channel]}
        if any(want["count"][k][0] for k in (refmodel.CE, refmodel.UE)) and \
                first not in allowed:
            problems.append(f"channel {channel} ECC_FIRST ({first[0]:#x}, "
                            f"{first[1]:#x}) names no damaged word")
        ce_ranges.append(want["count"][refmodel.CE])
    if any(low >= CE_LIMIT for low, _ in ce_ranges) and \
            not status & IRQ_ECC_LIMIT:
        problems.append(f"IRQ_STATUS {status:#x} without ECC_LIMIT")
    if all(high < CE_LIMIT for _, high in ce_ranges) and \
            status & IRQ_ECC_LIMIT:
        problems.append(f"IRQ_STATUS {status:#x} with ECC_LIMIT below the limit")
    assert not problems, "; ".join(problems)
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Switches under ECC traffic of narrow bursts on one ID
# -----------------------------------------------------------------------------
async def narrow_source(env, port, rng, count, base, span, ids=1, limit=8):
    """Random bursts of 1 to 4 bytes per beat with sparse strobes."""
    driver = env.ports[port]
    pending = []
    for _ in range(count):
        while True:
            address, length, size, burst = tb.random_burst(rng, base, span, 16)
            if size <= 2:
                break
        arid = rng.randrange(ids)
        if rng.random() < 0.5:
            beats = tb.random_beats(rng, address, length, size, burst,
                                    sparse=0.6, empty=0.1)
            pending.append(driver.write_nowait(address, beats, awid=arid,
                                               burst=burst, size=size))
        else:
            pending.append(driver.read_nowait(address, length, arid=arid,
                                              burst=burst, size=size))
        if len(pending) >= limit:
            await pending.pop(0).done.wait()
    for request in pending:
        await request.done.wait()


@cocotb.test()
async def hunt_switch_ecc_narrow_one_id(dut):
    import test_stress

    class NarrowStress(test_stress.Stress):
        def start_traffic(self):
            for port, (base, span) in enumerate(test_stress.REGIONS):
                rng = random.Random(1000 * self.seed + port)
                self.env.ports[port].set_backpressure(rng, 0.2, 0.2, 0.3,
                                                      0.2, 0.3)
                self.tasks.append(cocotb.start_soon(narrow_source(
                    self.env, port, rng, 10 ** 9, base, span)))

    seed = hunt_seed(65)
    bench = NarrowStress(dut, "hunt_switch_ecc_narrow_one_id", seed,
                         switches=24, ecc=True, training=False)
    await bench.bring_up(watchdog=200_000 + 60_000 * 24)
    rules = ResponseRules(bench.env)
    await bench.run()
    await bench.finish()
    rules.check()


# -----------------------------------------------------------------------------
# Scheduler and arbiter registers at their corners under random traffic
# -----------------------------------------------------------------------------
# SCHED_WM, SCHED_STARVE, SCHED_QOS, ARB_AGE, PORT_QOS per phase. WR_LOW is
# kept below WR_HIGH as the scheduler datasheet requires.
CORNERS = [
    ("turn at every write, all urgent, all high-QoS",
     (1 | 0 << 8, 1, 0, 0, 0x0000)),
    ("write mark above the host entries, never urgent, no high-QoS",
     (63 | 62 << 8, 0xFFFF, 15, 0xFFFF, 0x0000)),
    ("marks at the host entries, short starvation, port minimums",
     (24 | 23 << 8, 2, 8, 1, 0xF80F)),
]
CORNER_REGIONS = [(0x0900_0000, 0x2000), (0x0900_0000, 0x800),
                  (0x2345_0000, 0x4_0000), (0x0900_1000, 0x1000)]


@cocotb.test()
async def hunt_sched_register_corners(dut):
    seed = hunt_seed(67)
    env, rules = await hunt_env(dut, seed, 1_500_000, sp=0)
    start_trace(env)
    await derate_before_traffic(env)
    for port, (base, span) in enumerate(CORNER_REGIONS):
        await env.preload(base, min(span, 0x2000), port)
    for phase, (label, (wm, starve, qos, age, port_qos)) in enumerate(CORNERS):
        env.log.info("corner %d: %s", phase, label)
        await env.write_reg(tb.REG_SCHED_WM, wm)
        await env.write_reg(tb.REG_SCHED_STARVE, starve)
        await env.write_reg(tb.REG_SCHED_QOS, qos)
        await env.write_reg(tb.REG_ARB_AGE, age)
        await env.write_reg(tb.REG_PORT_QOS, port_qos)
        set_pauses(env, seed + phase, 0.15 * phase)
        await random_ports(env, seed * 10 + phase, CORNER_REGIONS, 70)
        await env.quiesce()
    dump_trace(env)
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Long INCR bursts, W ahead of AW, reads held back on R
# -----------------------------------------------------------------------------
LONG_REGIONS = [(0x0900_0000, 0x4000), (0x0900_2000, 0x2000),
                (0x4567_0000, 0x4000), (0x0900_0000, 0x1000)]


@cocotb.test()
async def hunt_long_bursts_w_first(dut):
    seed = hunt_seed(68)
    env, rules = await hunt_env(dut, seed, 1_500_000)
    for port, (base, span) in enumerate(LONG_REGIONS[:3]):
        await env.preload(base, span, port)
    for port in range(4):
        rng = random.Random(seed * 10 + port)
        env.ports[port].set_backpressure(rng, aw=0.3, w=0.1, b=0.5, ar=0.3,
                                         r=0.7)
    await random_ports(env, seed, LONG_REGIONS, 40, limit=6, ids=3,
                       max_beats=256, lead=0.6, bursts=(BURST_INCR,))
    await env.quiesce()
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Partial writes over uncorrectable words, ECC_POISON and ECC_UE with RMW
# -----------------------------------------------------------------------------
REG_ECC_POISON = 0x078


@cocotb.test()
async def hunt_ecc_poison_count(dut):
    from pdm_tb import secded

    seed = hunt_seed(69)
    env, rules = await hunt_env(dut, seed, 1_200_000, ecc=True)
    rng = random.Random(seed)
    base = 0x0900_0000
    lines = list(range(base, base + 0x800, 0x40))
    await env.preload(base, 0x800, 0)
    await env.preload(0x1234_0000, 0x1000, 2)
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_ECC_UE)
    damaged = rng.sample(lines, 12)
    for address in damaged:
        for word in rng.sample(range(8), rng.randint(1, 3)):
            env.inject_data(address, word, rng.sample(range(64), 2))

    # Clean traffic on ports 2 and 3 while ports 0 and 1 take turns with
    # partial writes and reads of the damaged lines
    background = [cocotb.start_soon(run_random(
        env, port, random.Random(seed * 100 + port), 150, 0x1234_0000, 0x1000,
        limit=8, ids=4, write_share=0.5, max_beats=16)) for port in (2, 3)]
    poison = [0, 0]
    for step in range(60):
        address = rng.choice(damaged)
        line = address // 64
        port = step % 2
        if rng.random() < 0.3:
            await env.ports[port].read(address, 3, arid=port)
            continue
        offset = rng.randrange(0, 64, 16)
        strobe = rng.getrandbits(16) | 1
        if strobe == 0xFFFF:
            strobe = 0x7FFF
        mask = strobe << offset
        kinds = env.model._damaged(line)
        for word, (kind, _) in kinds.items():
            if kind == secded.UNCORRECTABLE and (mask >> (8 * word)) & 0xFF != 0xFF:
                poison[(address >> 6) & 1] += 1
        await env.ports[port].write(address + offset,
                                    [(rng.getrandbits(128), strobe)],
                                    awid=port)
    for task in background:
        await task
    await env.quiesce()
    value = await env.read_reg(REG_ECC_POISON)
    got = [value & 0xFFFF, value >> 16]
    env.log.info("ECC_POISON %s, expected %s", got, poison)
    assert got == poison, f"ECC_POISON per channel {got}, expected {poison}"
    await env.check_ecc()
    status = await check_irq_pin(env)
    assert status & tb.IRQ_ECC_UE, f"IRQ_STATUS {status:#x} without ECC_UE"
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Row misses on one bank across the first derated MR4 read
# -----------------------------------------------------------------------------
@cocotb.test()
async def hunt_derate_rise_row_misses(dut):
    seed = hunt_seed(70)
    env, rules = await hunt_env(dut, seed, 400_000, sp=0)
    start_trace(env)
    interval = spec.timing_registers(env.sp)["MR4_INTERVAL"]
    env.set_temperature(DERATE_CODE)

    # Reads that alternate two rows of bank 0, rank 0, channel 0, so an ACT
    # and its PRE at the tRAS minimum straddle the MR4 read that first
    # returns the derated rate
    rows = [refmodel.encode(0, 0, 0, row, 0) for row in (0x100, 0x101)]
    pending = []
    start = env.cycle()
    index = 0
    while env.cycle() - start < 2 * interval:
        pending.append(env.ports[0].read_nowait(rows[index % 2], 3,
                                                arid=index % 4))
        index += 1
        if len(pending) >= 4:
            await pending.pop(0).done.wait()
    for request in pending:
        await request.done.wait()
    status = await env.read_reg(tb.REG_MR4_STATUS)
    assert status & 0x7 == spec.decode_ref_rate(DERATE_CODE), (
        f"MR4_STATUS {status:#06x}: derated rate not read")
    dump_trace(env)
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# pytest entry
# -----------------------------------------------------------------------------
CASES = [
    "hunt_one_rank_rows14",
    "hunt_ecc_one_rank_bank_xor",
    "hunt_one_id_shared_lines",
    "hunt_sp0_derate_scrub_shared_ecc_lines",
    "hunt_switch_ecc_narrow_one_id",
    "hunt_ecc_errors_under_random_reads",
    "hunt_sched_register_corners",
    "hunt_long_bursts_w_first",
    "hunt_ecc_poison_count",
    "hunt_derate_rise_row_misses",
]

# Known design faults: case and its KnownFailure
KNOWN = {}

if not cocotb.is_simulation:
    import pytest

    from benchutil import run_case
    from test_top import BUILD, pinned, random_init, report_known, runner  # noqa: F401

    # PDM_HUNT_SEEDS (comma separated) reruns every case at those seeds, and
    # PDM_HUNT_PLUSARGS adds plusargs, such as +hunt_trace=LOW:HIGH in ns
    SEEDS = [int(s) for s in os.environ.get("PDM_HUNT_SEEDS", "").split(",")
             if s.strip()]

    def seeded_params(cases):
        """One parameter set per case and seed."""
        out = []
        for name in cases:
            for seed in SEEDS or [None]:
                case_name = name if seed is None else f"{name}-seed{seed}"
                out.append(pytest.param(name, seed, id=case_name))
        return out

    def run_seeded(runner, module, prefix, name, seed, extra=(), known=None):
        """Run one case, and a known failure only as far as its pin matches."""
        plusargs = [] if seed is None else [f"+hunt_seed={seed}"]
        plusargs += random_init(7 if seed is None else seed)
        plusargs += list(extra)
        folder = BUILD / "runs" / (prefix + name + ("" if seed is None
                                                    else f"-seed{seed}"))
        run_case(runner, name, folder / "results.xml", expect=pinned(known),
                 log=folder / "sim.log", test_module=module,
                 hdl_toplevel="pdm_top", test_dir=folder, plusargs=plusargs,
                 seed=1234 if seed is None else seed, timescale=("1ns", "1ps"))
        report_known(known)

    @pytest.mark.parametrize("name, seed", seeded_params(CASES))
    def test_hunt(runner, name, seed):  # noqa: F811
        run_seeded(runner, "test_hunt", "hunt-", name, seed,
                   os.environ.get("PDM_HUNT_PLUSARGS", "").split(),
                   known=KNOWN.get(name))
