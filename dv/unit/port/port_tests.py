# =============================================================================
# port_tests.py : cocotb tests of the AXI4 host port
# =============================================================================

import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiMaster, AxiResp

from port_env import BurstGen, PortEnv, pause_gen
from port_model import (
    BURST_FIXED,
    BURST_INCR,
    BURST_WRAP,
    AddressMap,
    ModelError,
    beat_addresses,
    beat_lanes,
)

SEED = int(os.environ.get("PORT_SEED", "1"))


def report(env, name, need=()):
    model = env.model
    env.dut._log.info(f"{name}: {model.writes_done} writes, {model.reads_done} reads, "
                      f"{model.beats_checked} R beats checked, {len(env.decerr_seen)} DECERR "
                      f"reports, {env.cycle} cycles")
    env.dut._log.info(f"{name} coverage: {dict(sorted(model.cover.items()))}")
    if model.writes_done == 0 or model.reads_done == 0:
        raise ModelError("no traffic completed")
    missing = [item for item in need if model.cover[item] == 0]
    if missing:
        raise ModelError(f"{name} never produced {missing}")


# Every burst type and size, on both directions
ALL_BURSTS = [f"{kind}_burst{burst}_size{size}" for kind in ("aw", "ar") for burst in range(3)
              for size in range(5)]


# -----------------------------------------------------------------------------
# Random bursts through raw channel drivers
# -----------------------------------------------------------------------------
async def run_raw(dut, seed, count, cfg, gen_args, channel_args=None, poison=False, env=None):
    if env is None:
        env = PortEnv(dut, seed, *cfg, poison=poison, channel_args=channel_args)
        await env.start()
        env.raw_drivers()
    gen = BurstGen(env, **gen_args)
    writer = cocotb.start_soon(gen.writer(count))
    reader = cocotb.start_soon(gen.reader(count))
    await writer
    await reader
    await env.wait_done()
    return env


@cocotb.test()
async def raw_mixed(dut):
    """INCR, WRAP and FIXED of every size, sparse strobes, W before AW, SLVERR beats."""
    env = await run_raw(dut, SEED, 300, (1, 1, 1),
                        dict(ids=16, bursts=(0.5, 0.25, 0.25), max_len=40), poison=True)
    report(env, "raw_mixed", ALL_BURSTS + ["w_before_aw", "line_zero", "line_full",
                                           "line_partial", "r_resp2", "ar_unaligned"])


@cocotb.test()
async def raw_decerr(dut):
    """One rank and 14 row bits: bursts above 512 MB answer DECERR."""
    env = await run_raw(dut, SEED + 1, 250, (0, 0, 0),
                        dict(ids=8, above=0.3, far=0.2, max_len=24))
    if not env.decerr_seen:
        raise ModelError("no DECERR line was produced")
    report(env, "raw_decerr", ["b_resp3", "r_resp3", "b_resp0", "r_resp0"])


@cocotb.test()
async def raw_ordering(dut):
    """Two IDs, long bursts beyond the reorder buffer, heavy R back-pressure."""
    env = await run_raw(dut, SEED + 2, 80, (1, 2, 0),
                        dict(ids=2, bursts=(0.9, 0.05, 0.05), max_len=256, max_out=8),
                        channel_args=dict(rd_ready=0.4, wr_ready=0.4, ret_rate=0.5,
                                          latency=(2, 80)))
    report(env, "raw_ordering")


# -----------------------------------------------------------------------------
# Directed bursts through raw channel drivers
# -----------------------------------------------------------------------------
async def send_write(env, awid, addr, length, size, burst):
    aw = env.aw_src._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, addr, length, size, burst
    await env.aw_src.send(aw)
    for index in range(length + 1):
        w = env.w_src._transaction_obj()
        w.wdata, w.wstrb, w.wlast = env.rng.getrandbits(128), 0xFFFF, int(index == length)
        await env.w_src.send(w)


async def send_read(env, arid, addr, length, size, burst):
    ar = env.ar_src._transaction_obj()
    ar.arid, ar.araddr, ar.arlen, ar.arsize, ar.arburst = arid, addr, length, size, burst
    await env.ar_src.send(ar)


async def directed(env, bursts):
    """Every burst written, then every burst read back, in list order."""
    for ident, burst in enumerate(bursts):
        await send_write(env, ident % 4, *burst)
    await env.wait_done()
    for ident, burst in enumerate(bursts):
        await send_read(env, ident % 4, *burst)
    await env.wait_done()


# -----------------------------------------------------------------------------
# ECC carve-out
# -----------------------------------------------------------------------------
def carve_bursts(amap):
    """Bursts at the carve-out boundary, at the device end and above it. An
    AXI burst stays inside 4 KB and the row starts above bit 14, so a legal
    burst never crosses the boundary; same-ID neighbours meet at it instead."""
    edge = amap.row_addr(amap.carve_row)
    row_bytes = amap.row_addr(1)
    return [
        (edge - 0x1000, 255, 4, BURST_INCR),
        (edge - 0x100, 15, 4, BURST_INCR),
        (edge, 15, 4, BURST_INCR),
        (edge - 0x40, 3, 4, BURST_INCR),
        (edge, 3, 4, BURST_INCR),
        (edge + 0x20, 7, 2, BURST_WRAP),
        (edge - 0x30, 11, 2, BURST_INCR),
        (edge + 0x5040, 3, 4, BURST_FIXED),
        (edge + 3 * row_bytes + 0x2080, 3, 4, BURST_INCR),
        (edge - row_bytes + 0x3000, 63, 4, BURST_INCR),
        (amap.size - 0x40, 3, 4, BURST_INCR),
        (amap.size - 0x1000, 7, 3, BURST_INCR),
        (amap.size, 3, 4, BURST_INCR),
    ]


async def run_carve(dut, seed, cfg, ecc_on):
    env = PortEnv(dut, seed, *cfg, ecc_on=ecc_on)
    await env.start()
    env.raw_drivers()
    await directed(env, carve_bursts(env.amap))
    edge = env.amap.row_addr(env.amap.carve_row)
    await run_raw(dut, seed, 150, cfg, dict(ids=8, base=edge - 0x8000, window=0x10000,
                                            far=0.2, above=0.05, max_len=32), env=env)
    return env


@cocotb.test()
async def carve_ecc_on(dut):
    """ECC on, two ranks, 14 row bits: rows 0x3800 and up answer DECERR."""
    env = await run_carve(dut, SEED + 5, (1, 0, 1), 1)
    report(env, "carve_ecc_on", ["ar_carved", "aw_carved", "b_resp3", "r_resp3",
                                 "b_resp0", "r_resp0"])


@cocotb.test()
async def carve_ecc_on_rows16(dut):
    """ECC on, one rank, 16 row bits: rows 0xE000 and up answer DECERR."""
    env = await run_carve(dut, SEED + 6, (0, 2, 1), 1)
    report(env, "carve_ecc_on_rows16", ["ar_carved", "aw_carved", "b_resp3", "r_resp3"])


@cocotb.test()
async def carve_ecc_off(dut):
    """ECC off, two ranks, 15 row bits: the top eighth of the rows is ordinary memory."""
    env = await run_carve(dut, SEED + 7, (1, 1, 0), 0)
    edge = env.amap.row_addr(7 << (env.amap.rows - 3))
    carved = [(addr, write) for addr, write in env.decerr_seen if edge <= addr < env.amap.size]
    if carved:
        raise ModelError(f"DECERR below the device size with ECC off: {carved[:4]}")
    report(env, "carve_ecc_off", ["b_resp3", "r_resp3", "b_resp0", "r_resp0"])


# -----------------------------------------------------------------------------
# SLVERR on a whole line
# -----------------------------------------------------------------------------
@cocotb.test()
async def slverr_lines(dut):
    """A flagged beat answers SLVERR on every R beat of its line, for full,
    narrow, wrapping and fixed bursts, with the flagged beat early or late."""
    base = 0x0020_0000
    lines = [base + 0x40 * index for index in range(16)]
    # Line index, flagged beats, burst
    plan = [
        (0, {0}, (lines[0], 3, 4, BURST_INCR)),
        (1, {3}, (lines[1], 3, 4, BURST_INCR)),
        (2, {3}, (lines[2] + 0x14, 3, 2, BURST_INCR)),
        (3, {0}, (lines[3] + 0x30, 1, 4, BURST_WRAP)),
        (4, {1, 2}, (lines[4] + 0x08, 15, 2, BURST_WRAP)),
        (6, {2}, (lines[5] + 0x20, 3, 4, BURST_INCR)),
        (7, {3}, (lines[7] + 0x05, 0, 0, BURST_INCR)),
        (8, {0}, (lines[8] + 0x20, 3, 4, BURST_FIXED)),
        (9, {3}, (lines[9] + 0x02, 6, 1, BURST_INCR)),
        (10, {0}, (lines[10] + 0x3C, 0, 2, BURST_INCR)),
        (12, {1}, (lines[11], 11, 4, BURST_INCR)),
    ]
    amap = AddressMap(1, 2, 1)
    poison_lines = {amap.decode(lines[index]): beats for index, beats, _ in plan}
    env = PortEnv(dut, SEED + 8, 1, 2, 1, poison_lines=poison_lines,
                  channel_args=dict(ret_rate=0.3, latency=(2, 30), foreign=0.2))
    await env.start()
    env.raw_drivers()
    for rounds in range(3):
        for ident, (_, _, burst) in enumerate(plan):
            await send_read(env, ident % 3, *burst)
        await env.wait_done()
    model = env.model
    want = {"r_resp2", "r_resp0", "r_slverr_other_beat"}
    missing = [item for item in want if model.cover[item] == 0]
    if missing:
        raise ModelError(f"slverr_lines never produced {missing}")
    # Every beat of the flagged lines, bursts on lines 5 and 11 carry clean beats too
    beats = sum(burst[1] + 1 for _, _, burst in plan) * 3
    if model.beats_checked != beats:
        raise ModelError(f"{model.beats_checked} R beats checked, expected {beats}")
    dut._log.info(f"slverr_lines: {model.cover['r_resp2']} SLVERR and "
                  f"{model.cover['r_resp0']} OKAY beats")


# -----------------------------------------------------------------------------
# cocotbext-axi AxiMaster traffic
# -----------------------------------------------------------------------------
@cocotb.test()
async def master_incr(dut):
    """AxiMaster reads and writes: INCR, narrow, unaligned, many IDs, back-pressure."""
    env = PortEnv(dut, SEED + 3, 1, 2, 1)
    await env.start()
    master = AxiMaster(env.bus, dut.clk, dut.rst_n, reset_active_level=False)
    rng = random.Random(SEED + 3)
    for channel in (master.write_if.aw_channel, master.write_if.w_channel,
                    master.read_if.ar_channel):
        channel.set_pause_generator(pause_gen(random.Random(rng.random()), 0.2))
    for channel in (master.write_if.b_channel, master.read_if.r_channel):
        channel.set_pause_generator(pause_gen(random.Random(rng.random()), 0.3))
    busy = Counter()
    errors = []

    async def worker(ident, count):
        wrng = random.Random(rng.random())
        for _ in range(count):
            size = wrng.randrange(5)
            length = wrng.choice([1, 2, 7, 16, 33, 64, 100, 257])
            addr = 0x0040_0000 + wrng.randrange(0x8000)
            lines = set(range(addr >> 6, ((addr + length - 1) >> 6) + 1))
            while any(busy[line] for line in lines):
                await RisingEdge(dut.clk)
            busy.update(lines)
            if wrng.random() < 0.5:
                data = bytes(wrng.getrandbits(8) for _ in range(length))
                resp = await master.write(addr, data, awid=ident, size=size,
                                          qos=wrng.randrange(16))
                if resp.resp != AxiResp.OKAY:
                    errors.append(f"write {addr:#x} resp {resp.resp}")
            else:
                want = bytes(env.model.read_byte(addr + i) for i in range(length))
                resp = await master.read(addr, length, arid=ident, size=size)
                if resp.resp != AxiResp.OKAY or resp.data != want:
                    errors.append(f"read {addr:#x} len {length} size {size} mismatch")
            # The scoreboard applies the B on the same edge, then the lines open
            for _ in range(2):
                await RisingEdge(dut.clk)
            busy.subtract(lines)

    workers = [cocotb.start_soon(worker(ident, 30)) for ident in range(12)]
    for task in workers:
        await task
    await env.wait_done()
    if errors:
        raise ModelError("; ".join(errors[:5]))
    report(env, "master_incr", [f"{kind}_burst1_size{size}" for kind in ("aw", "ar")
                                for size in range(5)] + ["ar_unaligned", "line_partial"])


# -----------------------------------------------------------------------------
# Throughput with no back-pressure
# -----------------------------------------------------------------------------
def span(trace):
    beats = [index for index, value in enumerate(trace) if value]
    return len(beats), (beats[-1] - beats[0] + 1) if beats else 0


@cocotb.test()
async def throughput(dut):
    """One W beat and one R beat per cycle on long bursts and on back-to-back lines."""
    env = PortEnv(dut, SEED + 4, 1, 2, 0,
                  channel_args=dict(rd_ready=1.0, wr_ready=1.0, ret_rate=1.0, latency=(2, 4),
                                    foreign=0.0, in_order=True))
    await env.start()
    env.raw_drivers(0, 0, 0, 0, 0)

    # 256-beat write, then its read
    aw = env.aw_src._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = 1, 0x0010_0000, 255, 4, BURST_INCR
    await env.aw_src.send(aw)
    for index in range(256):
        w = env.w_src._transaction_obj()
        w.wdata, w.wstrb, w.wlast = random.getrandbits(128), 0xFFFF, int(index == 255)
        await env.w_src.send(w)
    await env.wait_done()
    beats, cycles = span(env.w_rate)
    dut._log.info(f"W: {beats} beats in {cycles} cycles")
    if beats != 256 or cycles > 256 + 4:
        raise ModelError(f"W throughput: {beats} beats in {cycles} cycles")

    env.r_rate.clear()
    ar = env.ar_src._transaction_obj()
    ar.arid, ar.araddr, ar.arlen, ar.arsize, ar.arburst = 1, 0x0010_0000, 255, 4, BURST_INCR
    await env.ar_src.send(ar)
    await env.wait_done()
    beats, cycles = span(env.r_rate)
    dut._log.info(f"R long burst: {beats} beats in {cycles} cycles")
    if beats != 256 or cycles > 256 + 4:
        raise ModelError(f"R throughput, long burst: {beats} beats in {cycles} cycles")

    # Latency of one line read, logged for reference
    env.r_rate.clear()
    env.ar_rate.clear()
    await send_read(env, 2, 0x0010_0400, 3, 4, BURST_INCR)
    await env.wait_done()
    start = env.ar_rate.index(1)
    first = env.r_rate.index(1)
    dut._log.info(f"R one line: first beat {first - start} cycles and last beat "
                  f"{first - start + span(env.r_rate)[1] - 1} cycles after AR")

    # 64 one-line reads, alternating IDs
    env.r_rate.clear()
    for index in range(64):
        ar = env.ar_src._transaction_obj()
        ar.arid, ar.araddr, ar.arlen = index % 4, 0x0010_0000 + 64 * index, 3
        ar.arsize, ar.arburst = 4, BURST_INCR
        await env.ar_src.send(ar)
    await env.wait_done()
    beats, cycles = span(env.r_rate)
    dut._log.info(f"R line bursts: {beats} beats in {cycles} cycles")
    if beats != 256 or cycles > 256 + 16:
        raise ModelError(f"R throughput, line bursts: {beats} beats in {cycles} cycles")

    # Same line bursts with lines returned out of order, logged for reference
    for chan in env.channels:
        chan.in_order = False
        chan.latency = (2, 40)
    env.r_rate.clear()
    for index in range(64):
        ar = env.ar_src._transaction_obj()
        ar.arid, ar.araddr, ar.arlen = index % 8, 0x0010_0000 + 64 * index, 3
        ar.arsize, ar.arburst = 4, BURST_INCR
        await env.ar_src.send(ar)
    await env.wait_done()
    beats, cycles = span(env.r_rate)
    dut._log.info(f"R line bursts, out-of-order return: {beats} beats in {cycles} cycles")
    if beats != 256:
        raise ModelError(f"R line bursts, out-of-order return: {beats} beats")
    report(env, "throughput")


# -----------------------------------------------------------------------------
# W beats ahead of their AW while acceptance is held
# -----------------------------------------------------------------------------
W_BUFFER = 4


async def held_w_beats(env, count, cycles):
    """Offers count W beats with acceptance held low and returns how many
    were taken in the given cycles. The port must stay idle and refuse AW."""
    dut = env.dut
    for index in range(count):
        w = env.w_src._transaction_obj()
        w.wdata, w.wstrb, w.wlast = env.rng.getrandbits(128), 0xFFFF, int(index == count - 1)
        env.w_src.send_nowait(w)
    taken = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        taken += int(dut.s_axi_wvalid.value) & int(dut.s_axi_wready.value)
        if not int(dut.port_idle.value):
            raise ModelError("W beats without their AW made the port busy")
        if int(dut.s_axi_awready.value) or int(dut.s_axi_arready.value):
            raise ModelError("AW or AR ready while acceptance is held")
    return taken


async def send_aw(env, awid, addr, length):
    aw = env.aw_src._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, addr, length, 4, BURST_INCR
    await env.aw_src.send(aw)


@cocotb.test()
async def w_ahead_of_held_aw(dut):
    """Acceptance held as in an ECC mode change: W beats are taken up to the
    W buffer, the port stays idle, and the line takes the mode in force when
    its AW is accepted."""
    env = PortEnv(dut, SEED + 11, 1, 0, 1, ecc_on=0)
    await env.start()
    env.raw_drivers(0, 0, 0, 0, 0)
    edge = env.amap.row_addr(env.amap.carve_row)

    # One line into the carve-out, its W beats taken with ECC off
    dut.fsw_init_done.value = 0
    taken = await held_w_beats(env, 4, 40)
    if taken != 4:
        raise ModelError(f"{taken} of 4 W beats taken while held")

    # ECC turns on while the port is idle, then the AW answers DECERR
    dut.cfg_ecc_on.value = 1
    env.amap.ecc_on = 1
    await RisingEdge(dut.clk)
    dut.fsw_init_done.value = 1
    await send_aw(env, 1, edge + 0x40, 3)
    await env.wait_done()
    if not env.decerr_seen:
        raise ModelError("the carve-out line written ahead of its AW was not refused")

    # A burst longer than the buffer: W waits for its AW past the fourth beat
    dut.fsw_init_done.value = 0
    taken = await held_w_beats(env, 8, 40)
    if taken != W_BUFFER:
        raise ModelError(f"{taken} of 8 W beats taken while held, buffer is {W_BUFFER}")
    dut.fsw_init_done.value = 1
    await send_aw(env, 2, edge - 0x1000, 7)
    await env.wait_done()

    # Both lines read back with ECC on
    await send_read(env, 3, edge - 0x1000, 7, 4, BURST_INCR)
    await send_read(env, 3, edge + 0x40, 3, 4, BURST_INCR)
    await env.wait_done()
    report(env, "w_ahead_of_held_aw", ["w_before_aw", "b_resp3", "b_resp0", "r_resp3"])


# -----------------------------------------------------------------------------
# WRAP bursts that end in the line they start in
# -----------------------------------------------------------------------------
WRAP_BASE = 0x0030_0000


def wrap_plan():
    """Every WRAP length at every size of the bus, from every start in its
    window. A window below a line is placed at each step inside the line."""
    plan = []
    for size in range(5):
        for length in (1, 3, 7, 15):
            window = (length + 1) << size
            for start in range(0, window, 1 << size):
                place = 0x100 * len(plan)
                if window < 64:
                    place += window * (len(plan) % (64 // window))
                plan.append((WRAP_BASE + place + start, length, size))
    return plan


def burst_line_keys(amap, addr, length, size, burst):
    return Counter(amap.decode(line << 6) for line in
                   {beat >> 6 for beat in beat_addresses(addr, length, size, burst)})


def channel_line_keys(env, kind):
    keys = Counter()
    for chan in env.channels:
        for key, count in getattr(chan, f"{kind}_lines").items():
            keys[(key[0], key[1])] += count
    return keys


async def send_write_strobes(env, awid, addr, length, size, burst, sparse, w_first):
    """A write whose every beat carries at least one byte of its lanes."""
    beats = []
    for index, beat_addr in enumerate(beat_addresses(addr, length, size, burst)):
        lanes = list(beat_lanes(beat_addr, size, index == 0))
        if sparse:
            lanes = env.rng.sample(lanes, env.rng.randint(1, len(lanes)))
        w = env.w_src._transaction_obj()
        w.wdata = env.rng.getrandbits(128)
        w.wstrb = sum(1 << lane for lane in lanes)
        w.wlast = int(index == length)
        beats.append(w)
    aw = env.aw_src._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, addr, length, size, burst
    if w_first:
        for w in beats:
            await env.w_src.send(w)
        while env.w_src.count() >= len(beats):
            await env.tick()
        await env.aw_src.send(aw)
    else:
        await env.aw_src.send(aw)
        for w in beats:
            await env.w_src.send(w)


async def wrap_burst_once(env, kind, burst, send):
    """Runs one burst alone and checks that it entered each of its lines once."""
    before = channel_line_keys(env, kind)
    await send
    await env.wait_done()
    seen = channel_line_keys(env, kind) - before
    want = burst_line_keys(env.amap, *burst, BURST_WRAP)
    if seen != want:
        addr, length, size = burst
        raise ModelError(f"{kind} WRAP {addr:#x} len {length} size {size}: lines "
                         f"{dict(seen)}, expected each of {sorted(want)} once")


@cocotb.test()
async def wrap_lines(dut):
    """A WRAP burst enters each line of its window once, with the bytes of
    the first and the wrapped-around beats in one access, at every start."""
    env = PortEnv(dut, SEED + 12, 1, 2, 1)
    await env.start()
    env.raw_drivers()
    plan = wrap_plan()
    rejoined = 0
    for index, burst in enumerate(plan):
        addr, length, size = burst
        if len(burst_line_keys(env.amap, *burst, BURST_WRAP)) > 1 and addr % 64:
            rejoined += 1
        await wrap_burst_once(env, "write", burst, send_write_strobes(
            env, index % 4, *burst, BURST_WRAP, sparse=bool(index & 1), w_first=bool(index & 2)))
        await wrap_burst_once(env, "read", burst, send_read(env, index % 4, *burst, BURST_WRAP))
    dut._log.info(f"wrap_lines: {len(plan)} bursts each way, {rejoined} ending in their "
                  "first line")
    if rejoined != 32:
        raise ModelError(f"{rejoined} bursts end in their first line, the plan has 32")

    # Overlapping bursts, mostly WRAP, against the model
    await run_raw(dut, SEED + 12, 200, (1, 2, 1),
                  dict(ids=8, bursts=(0.2, 0.7, 0.1), max_len=32, window=0x2000), env=env)
    report(env, "wrap_lines", [f"{kind}_burst2_size{size}" for kind in ("aw", "ar")
                               for size in range(5)] + ["w_before_aw", "line_partial"])


@cocotb.test()
async def wrap_throughput(dut):
    """One W beat and one R beat per cycle on back-to-back WRAP bursts that
    end in their first line."""
    env = PortEnv(dut, SEED + 13, 1, 2, 0,
                  channel_args=dict(rd_ready=1.0, wr_ready=1.0, ret_rate=1.0, latency=(2, 4),
                                    foreign=0.0, in_order=True))
    await env.start()
    env.raw_drivers(0, 0, 0, 0, 0)
    bursts = [(WRAP_BASE + 0x100 * index + 16 * (1 + index % 3), 15, 4) for index in range(32)]
    for index, burst in enumerate(bursts):
        await send_write_strobes(env, index % 4, *burst, BURST_WRAP, sparse=False, w_first=False)
    await env.wait_done()
    beats, cycles = span(env.w_rate)
    dut._log.info(f"W WRAP bursts: {beats} beats in {cycles} cycles")
    if beats != 512 or cycles > 512 + 4:
        raise ModelError(f"W throughput, WRAP bursts: {beats} beats in {cycles} cycles")

    env.r_rate.clear()
    for index, burst in enumerate(bursts):
        await send_read(env, index % 4, *burst, BURST_WRAP)
    await env.wait_done()
    beats, cycles = span(env.r_rate)
    dut._log.info(f"R WRAP bursts: {beats} beats in {cycles} cycles")
    if beats != 512 or cycles > 512 + 16:
        raise ModelError(f"R throughput, WRAP bursts: {beats} beats in {cycles} cycles")
    report(env, "wrap_throughput")


async def send_write_lanes(env, awid, addr, length, size, burst, strobes):
    """A write with the given strobe on each beat and random data."""
    aw = env.aw_src._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, addr, length, size, burst
    await env.aw_src.send(aw)
    for index, strobe in enumerate(strobes):
        w = env.w_src._transaction_obj()
        w.wdata = env.rng.getrandbits(128)
        w.wstrb = strobe
        w.wlast = int(index == length)
        await env.w_src.send(w)


@cocotb.test()
async def wrap_park_after_other_start(dut):
    """A WRAP burst whose first line end leads into the start line of the
    burst before it writes only its own bytes there."""
    env = PortEnv(dut, SEED + 14, 1, 2, 0)
    await env.start()
    env.raw_drivers(0, 0, 0, 0, 0)
    base = WRAP_BASE + 0x4_0000

    # Parks bytes 8 to 15 of line base
    await send_write_lanes(env, 0, base + 0x08, 15, 3, BURST_WRAP, [0xFF00] + [0xFFFF] * 15)

    # Starts in line base + 0x100
    await send_write_lanes(env, 0, base + 0x110, 0, 4, BURST_INCR, [0xFFFF])

    # Leaves line base + 0x140 for line base + 0x100 after its first beat,
    # and leaves bytes 8 to 15 of line base + 0x100 without strobes
    await send_write_lanes(env, 0, base + 0x170, 7, 4, BURST_WRAP,
                           [0xFFFF, 0x00FF] + [0xFFFF] * 6)
    await env.wait_done()
    await send_read(env, 0, base + 0x100, 3, 4, BURST_INCR)
    await env.wait_done()
    report(env, "wrap_park_after_other_start")
