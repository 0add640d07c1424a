# =============================================================================
# test_dqrules.py : DQ register, limit and refusal rules at the top
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from pdm_tb import dqeye, spec
from pdm_tb import env as tb
from pdm_tb.env import run_random
from test_dqseq import short_bench, training_end
from test_dqtrain import (FIELD, INDICES, MPC_DATA, DqBench, training_budget,
                          wait_trained)
from test_train import REGIONS

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
IRQ_INIT_REFUSED = 1 << 13
SP_MR_RANK = (0x30, 0x34)

# A measurement every 512 cycles with a run of 128 and TPC -2, so a shift of
# d whole taps gives a correction of exactly d
SHORT_INTERVAL = 512
SHORT_RUN = 128
LIMIT_LOW = 2
LIMIT_HIGH = 127
RAMP = 512
ROOM = 8

# MR_RANKn VREF_DQ code below the bottom of every drawn write eye
MR_VREF_DQ = 0x02

# A WR accepted before the poll saw DRIFT leaves the PHY command port within
# this many cycles
ACCEPT_SLACK = 4

HOLD_CYCLES = 3000
RESUME_CYCLES = 3000
READ_BASE = 0x0D00_0000
READ_SPAN = 0x1000


def room_up(pair):
    return all(e.centre_delay + ROOM <= 62 for e in pair)


def tracking_bench(bench, limits):
    bench.run = SHORT_RUN
    bench.tpc = dqeye.tpc_for_run(SHORT_RUN)
    bench.interval = SHORT_INTERVAL
    bench.limit = list(limits)


def training_commands(stream):
    return [i for i, c in enumerate(stream) if c.name in MPC_DATA
            or (c.name == "MRW" and c.mrf == FIELD["WR_LEV"])]


def writes_within(bench, channel, first, last):
    return [c for c in bench.commands
            if c.channel == channel and c.name == "WR" and first < c.cycle < last]


def phy_cycles(bench):
    return [model.cycle for model in bench.env.phys]


async def restore_own_codes(bench, sp):
    """Result registers of sp from the rule with each channel on its own
    write eyes, so the two channels of a rank train to their own VREF(DQ)
    codes. Returns the codes per (channel, rank)."""
    env = bench.env
    codes = {}
    for channel, rank in INDICES:
        lanes = bench.lanes[sp, channel, rank]
        level = [edge.edge for edge in lanes["level"]]
        read = [dqeye.expected_read(bench.read_sweep, lane.passes) for lane in lanes["read"]]
        write = dqeye.expected_write(bench.write_sweep,
                                     [lane.passes for lane in lanes["write"]])
        baseline = dqeye.osc_count(dqeye.DELAY_NOMINAL, bench.run)
        bench.baselines[sp, channel, rank] = baseline
        codes[channel, rank] = write.vref
        await env.write_dq_results(sp, channel, rank, level, write.delays,
                                   [lane.delay for lane in read],
                                   [lane.vref for lane in read], write.vref, baseline)
    status = await env.read_dqt_status()
    await env.write_reg(tb.REG_DQT_STATUS, status["valid"] | 1 << sp)
    return codes


async def set_mr_vref_dq(env, sp, code):
    for offset in SP_MR_RANK:
        address = env.sp_register(sp, offset)
        word = await env.read_reg(address)
        await env.write_reg(address, word & ~(0x7F << 24) | code << 24)


def check_device_codes(bench, want, where):
    for (channel, rank), code in want.items():
        have = bench.env.devices[channel].vref_dq(rank)
        if have != code:
            bench.problem(f"{where}: channel {channel} rank {rank} VREF(DQ) "
                          f"{have:#x}, expected {code:#x}")


async def plain_switch(bench, target, where):
    """A switch that must end at its target, without the tracking checks
    of the DQ bench."""
    env = bench.env
    status = tb.fsw_status_fields(await env.switch(target, 2_000_000, rise=16))
    if not status["done"] or status["aborted"] or status["refused"]:
        bench.problem(f"{where}: FSW_STATUS {status}")
    current = await bench.current_sp()
    if current != target or env.freq.current_sp != target:
        bench.problem(f"{where}: CUR_SP {current}, PHY SP{env.freq.current_sp}")
    bench.sp = target
    return status


# -----------------------------------------------------------------------------
# Trained VREF(DQ) in every slot write, and switches with DQT_EN clear
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqrules_trained_vref_dq_in_slots(dut):
    bench = DqBench(dut, "dqrules_trained_vref_dq_in_slots", seed=71, boot=0)
    bench.drift_en = False
    bench.draw_lanes(0)
    env = bench.env
    await bench.start()
    await bench.program(dqt=False)
    trained = await restore_own_codes(bench, 0)
    await set_mr_vref_dq(env, 0, MR_VREF_DQ)
    bench.log.info("SP0 trained VREF(DQ) codes %s, MR_RANKn code %#x", trained, MR_VREF_DQ)

    # SP1 holds results that were never trained, and its eyes are open
    rng = random.Random(171)
    sp1 = {}
    for channel, rank in INDICES:
        wl = [rng.randrange(64) for _ in range(2)]
        wr = [rng.randrange(64) for _ in range(2)]
        rd = [rng.randrange(64) for _ in range(2)]
        vref = [rng.randrange(128) for _ in range(2)]
        code = rng.randrange(128)
        sp1[channel, rank] = code
        await env.write_dq_results(1, channel, rank, wl, wr, rd, vref, code, 0)
    mr_sp1 = {(channel, rank): spec.mr_values(1)["VREF_DQ"][rank] for channel, rank in INDICES}
    bench.log.info("SP1 DQ_VREF codes %s written with VALID clear", sp1)

    mark = bench.mark()
    await env.initialize(limit=400_000)
    check_device_codes(bench, trained, "after initialization with SP0 VALID")
    await bench.check_lane_ports(0, "after initialization with DQT_EN clear")
    await bench.traffic.preload()
    bench.traffic.start()
    await ClockCycles(dut.clk, 3000)

    await plain_switch(bench, 1, "switch SP0 to SP1 with DQT_EN clear")
    check_device_codes(bench, mr_sp1, "at SP1 with VALID clear")
    await bench.check_lane_ports(1, "at SP1 with DQT_EN clear")
    status = await env.read_dqt_status()
    if status["valid"] != 1 or status["stale"]:
        bench.problem(f"at SP1 with DQT_EN clear: DQT_STATUS {status}, SP0 valid only expected")
    await ClockCycles(dut.clk, 3000)

    await plain_switch(bench, 0, "switch SP1 to SP0 with DQT_EN clear")
    check_device_codes(bench, trained, "back at SP0 with VALID set")
    await bench.check_lane_ports(0, "back at SP0 with DQT_EN clear")
    for channel in range(2):
        found = training_commands(bench.stream(mark, channel))
        if found:
            first = bench.stream(mark, channel)[found[0]]
            bench.problem(f"channel {channel}: {len(found)} DQ training commands with "
                          f"DQT_EN clear, the first {first.name} at cycle {first.cycle}")
    await ClockCycles(dut.clk, 3000)
    await bench.finish()


# -----------------------------------------------------------------------------
# Writes held on both channels from a drift limit until STALE is cleared
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqrules_limit_holds_writes(dut):
    bench = DqBench(dut, "dqrules_limit_holds_writes", seed=72, boot=0)
    tracking_bench(bench, [LIMIT_LOW] * 4)
    bench.draw_lanes(0, fits=room_up)
    env = bench.env
    await bench.start()
    await bench.program(dqt=False)
    await bench.restore(0)
    await env.initialize(limit=400_000)
    await env.set_dqt(enable=True, drift=True)
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_DRIFT)
    await bench.traffic.preload()
    await env.preload(READ_BASE, READ_SPAN, port=3)

    # Ports 0 to 2 mix reads and writes; port 3 stays free for one read
    # inside the hold
    bench.traffic.tasks = [
        cocotb.start_soon(run_random(env, port, random.Random(720 + port), 1_000_000,
                                     base, span, limit=4))
        for port, (base, span) in enumerate(REGIONS[:3])]
    start = phy_cycles(bench)
    for channel, rank in INDICES:
        env.set_drift(channel, rank, RAMP)

    begin = env.cycle()
    while not await env.read_reg(tb.REG_IRQ_STATUS) & tb.IRQ_DRIFT:
        if env.cycle() - begin > 100_000:
            raise AssertionError(f"no DRIFT within 100000 cycles of a {RAMP} ramp "
                                 f"with LIMIT {LIMIT_LOW}")
        await ClockCycles(dut.clk, 32)
    seen = phy_cycles(bench)
    for channel, rank in INDICES:
        env.set_drift(channel, rank, 0)
    if not int(dut.irq.value):
        bench.problem("irq low with DRIFT raised and enabled")
    status = await env.read_dqt_status()
    if not status["stale"] & 1 or not status["valid"] & 1:
        bench.problem(f"DQT_STATUS {status} at DRIFT, SP0 valid and stale expected")
    corrections = [(await env.read_drift_status(channel, rank))["corr"]
                   for channel, rank in INDICES]
    if max(abs(corr) for corr in corrections) < LIMIT_LOW:
        bench.problem(f"DRIFT with corrections {corrections} below LIMIT {LIMIT_LOW}")
    for channel in range(2):
        if not writes_within(bench, channel, start[channel], seen[channel]):
            bench.problem(f"channel {channel}: no WR before the limit")

    # Reads go on while every write waits
    read = env.ports[3].read_nowait(READ_BASE, 15, arid=3)
    await ClockCycles(dut.clk, HOLD_CYCLES)
    if not read.done.is_set():
        bench.problem(f"a read was not returned within {HOLD_CYCLES} cycles of the hold")
    cleared = phy_cycles(bench)
    for channel in range(2):
        held = writes_within(bench, channel, seen[channel] + ACCEPT_SLACK, cleared[channel])
        if held:
            bench.problem(f"channel {channel}: {len(held)} WRs between DRIFT and the "
                          f"clear of STALE, the first at cycle {held[0].cycle}, DRIFT "
                          f"seen by cycle {seen[channel]}")
        reads = [c for c in bench.commands if c.channel == channel and c.name == "RD"
                 and seen[channel] < c.cycle < cleared[channel]]
        bench.log.info("channel %d: %d RDs inside the hold", channel, len(reads))

    # LIMIT is raised first, or the next measurement would stop writes again
    await env.write_reg(env.drift_register(0, tb.DRIFT_LIMIT), LIMIT_HIGH)
    await env.write_reg(tb.REG_DQT_STATUS, status["valid"])
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_DRIFT)
    await ClockCycles(dut.clk, RESUME_CYCLES)
    resumed = phy_cycles(bench)
    for channel in range(2):
        if not writes_within(bench, channel, cleared[channel], resumed[channel]):
            bench.problem(f"channel {channel}: no WR within {RESUME_CYCLES} cycles of "
                          "the clear of STALE")
    await bench.finish()


# -----------------------------------------------------------------------------
# A limit at the first measurement after a switch retrains the target
# -----------------------------------------------------------------------------
SHIFT = 4


@cocotb.test()
async def dqrules_limit_after_switch_retrains(dut):
    bench = short_bench(dut, "dqrules_limit_after_switch_retrains", seed=73, boot=0)
    tracking_bench(bench, [LIMIT_HIGH, LIMIT_HIGH, LIMIT_HIGH, LIMIT_LOW])
    bench.draw_lanes(0, fits=room_up)
    bench.draw_lanes(3, fits=room_up)
    env = bench.env
    await bench.start()
    await bench.program(dqt=False)
    await bench.restore(0)
    await bench.restore(3)
    await env.initialize(limit=400_000)
    await env.set_dqt(enable=True, drift=True)
    await bench.traffic.preload()
    bench.traffic.start()

    # Every rank drifts by SHIFT taps at SP0, which tracks it below its LIMIT
    for channel, rank in INDICES:
        env.set_drift(channel, rank, RAMP)
    begin = env.cycle()
    while min(env.devices[c].drift[r].shift(env.phys[c].cycle) for c, r in INDICES) < SHIFT:
        if env.cycle() - begin > 100_000:
            raise AssertionError("the drift ramp did not reach its shift")
        await ClockCycles(dut.clk, 64)
    for channel, rank in INDICES:
        env.set_drift(channel, rank, 0)
    shifts = {(c, r): env.devices[c].drift[r].shift(env.phys[c].cycle) for c, r in INDICES}
    await ClockCycles(dut.clk, 4 * SHORT_INTERVAL)
    if await bench.irq_bits(tb.IRQ_DRIFT | tb.IRQ_DQT_FAIL):
        bench.problem(f"DRIFT or DQT_FAIL at SP0 with shifts {shifts} and LIMIT {LIMIT_HIGH}")

    where = "switch SP0 to SP3 with SP3 drifted past its LIMIT"
    mark = bench.mark()
    budget = training_budget(bench)
    await plain_switch(bench, 3, where)
    start = env.cycle()
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        dqt = await env.read_dqt_status()
        trained = any(training_commands(bench.stream(mark, channel)) for channel in range(2))
        if trained and not status & tb.STATUS_DQT_BUSY and dqt["valid"] >> 3 & 1 \
                and not dqt["stale"] >> 3 & 1:
            break
        if env.cycle() - start > budget:
            raise AssertionError(f"{where}: no retraining of SP3 ended within {budget} "
                                 f"cycles, STATUS {status:#x}, DQT_STATUS {dqt}, "
                                 f"training commands seen {trained}")
        await ClockCycles(dut.clk, 256)
    bench.log.info("%s: retrained %d cycles after the switch", where, env.cycle() - start)
    raised = await bench.irq_bits(tb.IRQ_DRIFT | tb.IRQ_DQT_FAIL)
    if raised != tb.IRQ_DRIFT:
        bench.problem(f"{where}: IRQ_STATUS bits {raised:#x}, DRIFT alone expected")

    # Order at SP3: a measurement, the retraining, then the first WR
    for channel in range(2):
        stream = bench.stream(mark, channel)
        fsp = [i for i, c in enumerate(stream) if c.name == "MRW" and c.mrf == FIELD["FSP_OP"]]
        after = stream[fsp[-1] + 1:] if fsp else []
        found = training_commands(after)
        if not found:
            bench.problem(f"{where}: channel {channel} sent no training command")
            continue
        measured = [c for c in after[:found[0]]
                    if c.name == "MRR" and c.mrf == FIELD["OSC_HI"]]
        if not measured:
            bench.problem(f"{where}: channel {channel} retrained before any measurement")
        end = training_end(after)
        early = [c for c in after[:end] if c.name == "WR"] if end is not None else []
        if end is None:
            bench.problem(f"{where}: channel {channel} retraining without its baseline")
        elif early:
            bench.problem(f"{where}: channel {channel} WR at cycle {early[0].cycle} before "
                          f"the retraining ended at cycle {after[end].cycle}")

    # The rule's results on the write eyes as they have moved
    for (channel, rank), shift in shifts.items():
        lanes = bench.lanes[3, channel, rank]
        bench.lanes[3, channel, rank] = dict(
            lanes, write=tuple(eye.shifted(shift) for eye in lanes["write"]))
    await bench.check_training(3, mark, where)
    await bench.check_lane_ports(3, f"after the {where}")
    await ClockCycles(dut.clk, 5000)
    await bench.finish()


# -----------------------------------------------------------------------------
# Refused RETRAIN and INIT_START, switch outcomes through a retraining
# -----------------------------------------------------------------------------
async def refused_retrain(bench, where):
    """A RETRAIN write that must be refused: FSW_STATUS.REFUSED, the
    FSW_REFUSED interrupt and no DQ training."""
    env = bench.env
    await bench.irq_bits(tb.IRQ_FSW_REFUSED)
    await env.set_dqt(enable=True, drift=bench.drift_en, retrain=True)
    await ClockCycles(bench.dut.clk, 8)
    fsw = tb.fsw_status_fields(await env.read_reg(tb.REG_FSW_STATUS))
    if not fsw["refused"]:
        bench.problem(f"{where}: FSW_STATUS {fsw}, REFUSED expected")
    if not await bench.irq_bits(tb.IRQ_FSW_REFUSED):
        bench.problem(f"{where}: IRQ_STATUS.FSW_REFUSED not raised")
    return fsw


@cocotb.test()
async def dqrules_retrain_refusals(dut):
    bench = short_bench(dut, "dqrules_retrain_refusals", seed=74, boot=0)
    bench.drift_en = False
    bench.draw_lanes(0)
    env = bench.env
    await bench.start()
    await bench.program(dqt=False)
    await bench.restore(0)

    # Before the first INIT_START
    await bench.irq_bits(0xFFFF)
    await refused_retrain(bench, "RETRAIN before initialization")
    await env.set_dqt(enable=False)
    for _ in range(16):
        if await env.read_reg(tb.REG_STATUS) & tb.STATUS_DQT_BUSY:
            bench.problem("DQT_BUSY after a RETRAIN before initialization")
            break
        await ClockCycles(dut.clk, 16)
    if bench.commands:
        bench.problem(f"{len(bench.commands)} PHY commands before INIT_START, the first "
                      f"{bench.commands[0].name}")

    # While initialization runs, with DQT_EN clear again before it trains
    mark = bench.mark()
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    begin = env.cycle()
    while not await env.read_reg(tb.REG_STATUS) & tb.STATUS_INIT_BUSY:
        if env.cycle() - begin > 64:
            raise AssertionError("INIT_BUSY not seen after INIT_START")
        await ClockCycles(dut.clk, 2)
    await refused_retrain(bench, "RETRAIN during initialization")
    await env.set_dqt(enable=False)
    status = await env.read_reg(tb.REG_STATUS)
    if status & tb.STATUS_INIT_DONE or not status & tb.STATUS_INIT_BUSY:
        raise AssertionError(f"STATUS {status:#x}: initialization ended before the "
                             "RETRAIN write was checked")
    begin = env.cycle()
    while not await env.read_reg(tb.REG_STATUS) & tb.STATUS_INIT_DONE:
        if env.cycle() - begin > 400_000:
            raise AssertionError("INIT_DONE not set after 400000 cycles")
        await ClockCycles(dut.clk, 16)
    for channel in range(2):
        if training_commands(bench.stream(mark, channel)):
            bench.problem(f"channel {channel}: DQ training after a refused RETRAIN")
    await bench.check_lane_ports(0, "after initialization")

    # A request for the running set point sets DONE, which a retraining keeps
    await plain_switch(bench, 0, "request for the running SP0")
    before = tb.fsw_status_fields(await env.read_reg(tb.REG_FSW_STATUS))
    await env.set_dqt(enable=True, drift=False)
    await bench.traffic.preload()
    await bench.irq_bits(0xFFFF)

    mark = bench.mark()
    await env.set_dqt(enable=True, drift=False, retrain=True)
    status = await env.read_reg(tb.REG_STATUS)
    if not status & tb.STATUS_DQT_BUSY:
        bench.problem(f"STATUS {status:#x} at the first read after RETRAIN, DQT_BUSY expected")
    await refused_retrain(bench, "RETRAIN during a retraining")
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    await ClockCycles(dut.clk, 8)
    status = await env.read_reg(tb.REG_STATUS)
    if not await bench.irq_bits(IRQ_INIT_REFUSED):
        bench.problem("INIT_START during a retraining: IRQ_STATUS.INIT_REFUSED not raised")
    if status & tb.STATUS_INIT_BUSY or not status & tb.STATUS_INIT_DONE:
        bench.problem(f"INIT_START during a retraining: STATUS {status:#x}")
    if not status & tb.STATUS_DQT_BUSY:
        raise AssertionError(f"STATUS {status:#x}: the retraining ended before the "
                             "refusals were checked")

    took = await wait_trained(bench, mark, training_budget(bench), "retraining")
    bench.log.info("retraining done after %d cycles", took)
    await bench.check_training(0, mark, "retraining after the refusals")
    after = tb.fsw_status_fields(await env.read_reg(tb.REG_FSW_STATUS))
    if after != dict(before, refused=True):
        bench.problem(f"FSW_STATUS {after} after the retraining, {before} with REFUSED "
                      "expected")
    raised = await bench.irq_bits(tb.IRQ_FSW_DONE | tb.IRQ_FSW_ABORT | tb.IRQ_DQT_FAIL)
    if raised:
        bench.problem(f"IRQ_STATUS bits {raised:#x} after the retraining")

    # The refused RETRAIN is not kept for later
    count = len(bench.commands)
    await ClockCycles(dut.clk, 5000)
    for channel in range(2):
        later = [c for c in bench.commands[count:] if c.channel == channel]
        if training_commands(later):
            bench.problem(f"channel {channel}: a second retraining after the refused RETRAIN")
    bench.traffic.start()
    await ClockCycles(dut.clk, 5000)
    await bench.finish()
