# =============================================================================
# test_dqseq.py : refresh and ZQ around the ends of DQ training
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from pdm_tb import dqeye, spec
from pdm_tb import env as tb
from pdm_tb.dqeye import ClosedLaneEye
from pdm_tb.lpddr4x import FIELD_NAMES
from pdm_tb.phy import FreqBehaviour
from test_dqtrain import (INDICES, SHORT_CFG1, SHORT_CFG2, DqBench, training_budget,
                          wait_trained)

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
FIELD = {name: code for code, name in enumerate(FIELD_NAMES)}
TRAFFIC = ("ACT", "RD", "WR")

REG_REF_DEBT = 0x0E0
REG_REF_DEBT_MAX = 0x0E4
SP_ZQ_INTERVAL = 0x24

# POSTPONE of the REF_CFG reset value
POSTPONE = 56

ABORT_STEP_DQT = 7
ABORT_CAUSE_DQT = 3

# Calibrations every 4 us, so that one is in progress for about half the time
# with both ranks served in turn
ZQ_INTERVAL_NS = 4000
RETRAINS = 2

# Lane whose read eye is closed: channel 0, rank 1, lane 1
CLOSED = (0, 1, 1)

# Both requests of the return through the recovery set point are answered
# after 2 us on the 20 ns clock, which refresh counts at its own period. The
# return of about 4.5 us then adds about 37 quarter-rate intervals, so the
# debt stays within POSTPONE only if the ranks enter it well below URGENT,
# wherever in the all-bank sawtooth the training fails.
RETURN_HANDSHAKE_NS = 2000

INIT_FAIL_WAIT_NS = 20_000


def short_bench(dut, case, seed, boot):
    bench = DqBench(dut, case, seed=seed, boot=boot)
    bench.cfg[1] = SHORT_CFG1
    bench.cfg[2] = SHORT_CFG2
    return bench


def close_lane(bench, sp):
    """Close one read lane at sp and return the lanes to open it again."""
    channel, rank, lane = CLOSED
    lanes = bench.lanes[sp, channel, rank]
    read = list(lanes["read"])
    read[lane] = ClosedLaneEye()
    bench.set_lanes(sp, channel, rank, tuple(read), lanes["write"], lanes["level"])
    return lanes


def open_lane(bench, sp, lanes):
    channel, rank, _ = CLOSED
    bench.set_lanes(sp, channel, rank, lanes["read"], lanes["write"], lanes["level"])


def check_fail_log(bench, log, sp, where):
    channel, rank, lane = CLOSED
    want = {"valid": True, "sp": sp, "channel": channel, "rank": rank,
            "step": dqeye.STEP_READ, "lane": lane, "retry": 1}
    if log != want:
        bench.problem(f"{where}: DQT_FAIL_LOG {log}, expected {want}")


async def check_debt_max(bench, where):
    """Highest counted debt of every rank since the last clear, against
    POSTPONE, then a clear."""
    env = bench.env
    word = await env.read_reg(REG_REF_DEBT_MAX)
    for index, (channel, rank) in enumerate(INDICES):
        debt = (word >> (8 * index)) & 0xFF
        if debt > POSTPONE:
            bench.problem(f"{where}: channel {channel} rank {rank} REF_DEBT_MAX "
                          f"{debt}, POSTPONE {POSTPONE}")
    await env.write_reg(REG_REF_DEBT_MAX, 0)
    return word


async def start_traffic(bench):
    await bench.traffic.preload()
    bench.traffic.start()


async def run_then_finish(bench, cycles):
    await ClockCycles(bench.dut.clk, cycles)
    await bench.finish()


async def restored_bring_up(bench, zq_interval=None):
    """Initialization from restored DQ results of the boot set point with
    DQT_EN clear, DQT_EN set after it, then preloaded traffic on every port."""
    env = bench.env
    boot = bench.boot
    await bench.start()
    await bench.program(dqt=False)
    await bench.restore(boot)
    if zq_interval is not None:
        await env.write_reg(env.sp_register(boot, SP_ZQ_INTERVAL), zq_interval)
    await env.initialize(limit=400_000)
    await bench.check_lane_ports(boot, "after initialization from restored results")
    await env.set_dqt(enable=True, drift=bench.drift_en)
    await start_traffic(bench)


# -----------------------------------------------------------------------------
# tZQLAT at the timing load that ends a retraining
# -----------------------------------------------------------------------------
def zqlat_violations(bench, channel):
    """Commands of a rank within tZQLAT of its ZQLATCH, from the register
    value of the set point clocked at the ZQLATCH."""
    stream = [c for c in bench.commands if c.channel == channel]
    found = []
    for index, latch in enumerate(stream):
        if latch.name != "ZQLATCH":
            continue
        limit = spec.timing_registers(latch.clock)["tZQLAT"]
        for later in stream[index + 1:]:
            gap = later.cycle - latch.cycle
            if gap >= limit:
                break
            if later.rank == latch.rank:
                found.append(f"channel {channel} rank {later.rank}: {later.name} "
                             f"{gap} cycles after ZQLATCH at cycle {latch.cycle}, "
                             f"tZQLAT {limit}")
    return found


def training_end(stream):
    """Index of the last baseline read of a training, the first OSC_HI read
    of each rank after its last RD_FIFO, or None."""
    end = None
    for rank in range(2):
        fifo = [i for i, c in enumerate(stream) if c.name == "RD_FIFO" and c.rank == rank]
        if not fifo:
            continue
        read = next((i for i in range(fifo[-1] + 1, len(stream))
                     if stream[i].name == "MRR" and stream[i].mrf == FIELD["OSC_HI"]
                     and stream[i].rank == rank), None)
        if read is None:
            return None
        end = read if end is None else max(end, read)
    return end


def zq_at_end(bench, mark):
    """Channels on which a ZQLATCH falls between tZQLAT before the baseline
    read that ends a retraining and the first traffic command after it."""
    channels = []
    limit = spec.timing_registers(0)["tZQLAT"]
    for channel in range(2):
        stream = bench.stream(mark, channel)
        end = training_end(stream)
        if end is None:
            continue
        first = next((c.cycle for c in stream[end + 1:] if c.name in TRAFFIC), None)
        if first is None:
            continue
        if any(c.name == "ZQLATCH" and stream[end].cycle - limit <= c.cycle <= first
               for c in stream):
            channels.append(channel)
    return channels


@cocotb.test()
async def dqseq_zqlat_at_retrain_end(dut):
    bench = short_bench(dut, "dqseq_zqlat_at_retrain_end", seed=61, boot=0)
    bench.draw_lanes(0)
    env = bench.env
    period = spec.SET_POINTS[0]["period_ns"]
    await restored_bring_up(bench, zq_interval=int(ZQ_INTERVAL_NS / period))
    budget = training_budget(bench)

    meetings = 0
    for index in range(RETRAINS):
        await ClockCycles(dut.clk, bench.rng.randint(500, 5000))
        where = f"retraining {index + 1}"
        mark = bench.mark()
        await env.set_dqt(enable=True, drift=bench.drift_en, retrain=True)
        await ClockCycles(dut.clk, 4)
        took = await wait_trained(bench, mark, budget, where)
        await ClockCycles(dut.clk, 200)
        channels = zq_at_end(bench, mark)
        meetings += len(channels)
        bench.log.info("%s done after %d cycles, ZQLATCH at its end on channels %s",
                       where, took, channels)
        await bench.check_training(0, mark, where)
        await bench.check_lane_ports(0, f"after {where}")

    if not meetings:
        bench.problem(f"no ZQ calibration fell at the end of any of {RETRAINS} "
                      "retrainings, so the hold before the timing load went untested")
    for channel in range(2):
        for text in zqlat_violations(bench, channel)[:4]:
            bench.problem(text)
    await run_then_finish(bench, 2000)


# -----------------------------------------------------------------------------
# Refresh debt through a failed training of an all-bank switch target
# -----------------------------------------------------------------------------
def debt_bytes(word):
    return [((word >> (8 * index)) & 0xFF) - (256 if word >> (8 * index + 7) & 1 else 0)
            for index in range(4)]


async def read_debts(env):
    return debt_bytes(await env.read_reg(REG_REF_DEBT))


async def switch_sampling_debt(bench, target, where, limit=8_000_000):
    """Request a switch and poll FSW_STATUS and REF_DEBT in turn until the
    switch ends. Every sample of every rank must be within POSTPONE."""
    env = bench.env
    await env.request_switch(target)
    start = env.cycle()
    seen = False
    peak = [None] * 4
    clock = env.freq.current_sp
    while True:
        status = await env.read_reg(tb.REG_FSW_STATUS)
        seen = seen or bool(status & tb.FSW_BUSY)
        if not status & tb.FSW_BUSY and (seen or env.cycle() - start > 16):
            break
        if env.cycle() - start > limit:
            raise AssertionError(f"{where}: FSW_STATUS {status:#x} after {limit} cycles")
        debts = await read_debts(env)
        if env.freq.current_sp != clock:
            clock = env.freq.current_sp
            bench.log.info("%s: SP%d clocked at cycle %d, REF_DEBT %s", where, clock,
                           env.cycle(), debts)
        for index, debt in enumerate(debts):
            if peak[index] is None or debt > peak[index]:
                peak[index] = debt
                if debt > POSTPONE:
                    channel, rank = INDICES[index]
                    bench.problem(f"{where}: channel {channel} rank {rank} REF_DEBT "
                                  f"{debt} at cycle {env.cycle()}, POSTPONE {POSTPONE}")
        await ClockCycles(bench.dut.clk, 16)
    bench.log.info("%s: highest REF_DEBT sampled per rank %s", where, peak)
    return status


@cocotb.test()
async def dqseq_debt_failed_all_bank_target(dut):
    bench = short_bench(dut, "dqseq_debt_failed_all_bank_target", seed=62, boot=0)
    bench.draw_lanes(0)
    bench.draw_lanes(1)
    close_lane(bench, 1)
    env = bench.env
    if not spec.timing_registers(1)["ALL_BANK"]:
        raise AssertionError("SP1 of the test configuration is not all-bank")
    await restored_bring_up(bench)
    await bench.irq_bits(tb.IRQ_DQT_FAIL | tb.IRQ_FSW_ABORT | tb.IRQ_FSW_DONE)
    await ClockCycles(dut.clk, 3000)
    await check_debt_max(bench, "before the switch")

    env.freq.plan(FreqBehaviour(),
                  FreqBehaviour(change_delay_ns=0, ready_delay_ns=RETURN_HANDSHAKE_NS),
                  FreqBehaviour(change_delay_ns=RETURN_HANDSHAKE_NS, ready_delay_ns=20))
    where = "switch SP0 to SP1 with a closed read lane at SP1"
    status = tb.fsw_status_fields(await switch_sampling_debt(bench, 1, where))
    if env.freq.queue:
        bench.problem(f"{where}: {len(env.freq.queue)} planned PHY answers not used")
    if status["done"] or not status["aborted"] or \
            (status["abort_step"], status["abort_cause"]) != (ABORT_STEP_DQT, ABORT_CAUSE_DQT):
        bench.problem(f"{where}: FSW_STATUS {status}")
    raised = await bench.irq_bits(tb.IRQ_DQT_FAIL | tb.IRQ_FSW_ABORT | tb.IRQ_FSW_DONE)
    if raised != tb.IRQ_DQT_FAIL | tb.IRQ_FSW_ABORT:
        bench.problem(f"{where}: IRQ_STATUS bits {raised:#x}")
    if await bench.current_sp() != 0 or env.freq.current_sp != 0:
        bench.problem(f"{where}: CUR_SP {await bench.current_sp()}, "
                      f"PHY SP{env.freq.current_sp}, SP0 expected")
    if await env.read_usable() & 1 << 1:
        bench.problem(f"{where}: USABLE still set for SP1")
    check_fail_log(bench, await env.read_dqt_fail_log(), 1, where)
    if (await env.read_dqt_status())["valid"] & 1 << 1:
        bench.problem(f"{where}: DQT_STATUS.VALID set for SP1")
    await check_debt_max(bench, where)

    # Traffic and refresh at SP0 again
    done = bench.traffic.completed()
    await ClockCycles(dut.clk, 20_000)
    if bench.traffic.completed() - done < 100:
        bench.problem(f"after the {where}: {bench.traffic.completed() - done} "
                      "requests in 20000 cycles")
    await check_debt_max(bench, f"after the {where}")
    await bench.finish()


# -----------------------------------------------------------------------------
# Initialization again after INIT_FAIL
# -----------------------------------------------------------------------------
async def wait_init_fail(bench, budget):
    env = bench.env
    start = env.cycle()
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        if status & tb.STATUS_INIT_FAIL and not status & tb.STATUS_DQT_BUSY:
            return status
        if status & tb.STATUS_INIT_DONE:
            raise AssertionError(f"STATUS {status:#x}: INIT_DONE with a closed read lane")
        if env.cycle() - start > budget:
            raise AssertionError(f"STATUS {status:#x}: no INIT_FAIL within the budget "
                                 f"of {budget} cycles")
        await ClockCycles(bench.dut.clk, 16)


async def init_after_fail(dut, case, seed, boot):
    bench = short_bench(dut, case, seed=seed, boot=boot)
    bench.draw_lanes(boot)
    lanes = close_lane(bench, boot)
    env = bench.env
    budget = training_budget(bench)
    await bench.start()
    await bench.program(dqt=True)
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_DQT_FAIL)
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    status = await wait_init_fail(bench, budget)
    where = f"initialization at SP{boot} with a closed read lane"
    if status & (tb.STATUS_INIT_DONE | tb.STATUS_INIT_BUSY):
        bench.problem(f"{where}: STATUS {status:#x} at INIT_FAIL")
    if not await bench.irq_bits(tb.IRQ_DQT_FAIL):
        bench.problem(f"{where}: IRQ_STATUS.DQT_FAIL not raised")
    check_fail_log(bench, await env.read_dqt_fail_log(), boot, where)

    # Refresh, MR4 polling and ZQ calibration stop at INIT_FAIL, and the debt
    # reached there is kept. A command formed before the stop may still leave
    # within a few cycles, so the command check starts eight cycles on.
    await ClockCycles(dut.clk, 8)
    debt = await read_debts(env)
    fail_mark = len(bench.commands)
    bench.log.info("%s: INIT_FAIL by cycle %d, REF_DEBT %s", where, env.cycle(), debt)

    # The lane opens while software waits
    period = spec.SET_POINTS[boot]["period_ns"]
    await ClockCycles(dut.clk, int(INIT_FAIL_WAIT_NS / period))
    kept = await read_debts(env)
    if kept != debt:
        bench.problem(f"after INIT_FAIL: REF_DEBT {kept} after {INIT_FAIL_WAIT_NS} ns, "
                      f"{debt} at the failure")
    maintenance = [c for c in bench.commands[fail_mark:]
                   if c.name in ("REFPB", "REFAB", "MRR", "ZQSTART", "ZQLATCH")]
    if maintenance:
        first = maintenance[0]
        bench.problem(f"after INIT_FAIL: {len(maintenance)} refresh, MRR and ZQ commands, "
                      f"the first {first.name} to channel {first.channel} rank "
                      f"{first.rank} at cycle {first.cycle}")
    open_lane(bench, boot, lanes)

    mark = bench.mark()
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    took = await wait_trained(bench, mark, budget, "initialization after INIT_FAIL")
    bench.log.info("initialization after INIT_FAIL done after %d cycles", took)
    await bench.check_training(boot, mark, "initialization after INIT_FAIL")
    await bench.check_lane_ports(boot, "after the initialization after INIT_FAIL")
    await start_traffic(bench)
    await run_then_finish(bench, 10_000)


@cocotb.test()
async def dqseq_init_after_init_fail(dut):
    await init_after_fail(dut, "dqseq_init_after_init_fail", 63, 0)


@cocotb.test()
async def dqseq_init_after_init_fail_sp1(dut):
    await init_after_fail(dut, "dqseq_init_after_init_fail_sp1", 64, 1)
