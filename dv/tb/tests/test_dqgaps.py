# =============================================================================
# test_dqgaps.py : retraining, switch and drift-limit corners at the top
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from pdm_tb import env as tb
from test_dqrules import (ACCEPT_SLACK, LIMIT_HIGH, LIMIT_LOW, plain_switch, room_up,
                          tracking_bench, training_commands, writes_within)
from test_dqseq import check_debt_max, short_bench
from test_dqtrain import FIELD, INDICES, training_budget, wait_command, wait_trained
from test_train import HOT_SWEEP, cfg_words

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
DQT_EN_ONLY = tb.DQT_EN
RETRAIN_ONLY = tb.DQT_RETRAIN

# Cycles in which a RETRAIN left alone must show no training
IDLE_WATCH = 20_000

# Shift of every rank's write path at SP0, tracked below LIMIT_HIGH, and the
# ramp that moves it
SHIFT = 4
RAMP = 512

RESUME_CYCLES = 4000
HOLD_CYCLES = 3000
REFUSE_WAIT = 8

# Two short intervals and the reads of one measurement
MEASURE_CYCLES = 2 * 512 + 1000

# Service form of the scheduler checker's starvation limit, SCHED_STARVE plus
# the queue depth times its STARVE_SERVICE, and the multiple of it that a
# drift-limit WR hold lasts
QUEUE = 32
STARVE_SERVICE = 960
BOUND_MULTIPLE = 2.25


# -----------------------------------------------------------------------------
# Bench helpers
# -----------------------------------------------------------------------------
def phy_cycles(bench):
    return [model.cycle for model in bench.env.phys]


def is_osc_stop(rank):
    return lambda c: c.channel == 0 and c.name == "OSC_STOP" and c.rank == rank


def is_osc_start(rank):
    return lambda c: c.channel == 0 and c.name == "OSC_START" and c.rank == rank


def is_sweep(c):
    return c.name in ("RDDQ_CAL", "WR_FIFO", "RD_FIFO")


def fsp_op_cycles(bench, mark):
    """PHY cycle of the last FSP_OP write on each channel since mark, or None."""
    found = []
    for channel in range(2):
        writes = [c.cycle for c in bench.stream(mark, channel)
                  if c.name == "MRW" and c.mrf == FIELD["FSP_OP"]]
        found.append(writes[-1] if writes else None)
    return found


async def back_to_back(env, writes):
    """APB writes in consecutive transfers, two cycles apart, the closest
    that one APB requester can place them."""
    for offset, value in writes:
        env.apb.write_nowait(offset, value)
    await env.apb.wait()


class IrqWatch:
    """PHY cycles of every rise of irq, with one interrupt enabled."""

    def __init__(self, bench):
        self.bench = bench
        self.rises = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.bench.dut.irq)
            self.rises.append(phy_cycles(self.bench))

    def stop(self):
        self.task.cancel()


async def bring_up(bench, sps, drift):
    """Restored results of every listed set point, initialization at the
    boot set point with DQT_EN clear, then DQT_CTRL and preloaded traffic on
    every port."""
    env = bench.env
    await bench.start()
    await bench.program(dqt=False)
    for sp in sps:
        await bench.restore(sp)
    await env.initialize(limit=400_000)
    await bench.check_lane_ports(bench.boot, "after initialization from restored results")
    await env.set_dqt(enable=True, drift=drift)
    await bench.traffic.preload()
    bench.traffic.start()


async def fsw_fields(env):
    return tb.fsw_status_fields(await env.read_reg(tb.REG_FSW_STATUS))


async def check_refused(bench, where):
    """FSW_STATUS.REFUSED and the FSW_REFUSED interrupt, then W1C."""
    env = bench.env
    await ClockCycles(bench.dut.clk, REFUSE_WAIT)
    fields = await fsw_fields(env)
    if not fields["refused"]:
        bench.problem(f"{where}: FSW_STATUS {fields}, REFUSED expected")
    if not await bench.irq_bits(tb.IRQ_FSW_REFUSED):
        bench.problem(f"{where}: IRQ_STATUS.FSW_REFUSED not raised")
    return fields


async def check_quiet_status(bench, sp, where):
    """STATUS with no switch or training running at sp."""
    status = await bench.env.read_reg(tb.REG_STATUS)
    want = tb.STATUS_INIT_DONE
    busy = tb.STATUS_DQT_BUSY | tb.STATUS_FSW_BUSY | tb.STATUS_INIT_BUSY | tb.STATUS_INIT_FAIL
    if not status & want or status & busy or (status >> tb.STATUS_CUR_SP_LSB) & 3 != sp:
        bench.problem(f"{where}: STATUS {status:#x}, INIT_DONE at SP{sp} with no busy "
                      "bit expected")


async def drift_to_shift(bench, where):
    """Move every rank's write path by SHIFT taps and let tracking follow
    below LIMIT_HIGH. Returns the shifts per (channel, rank)."""
    env = bench.env
    for channel, rank in INDICES:
        env.set_drift(channel, rank, RAMP)
    begin = env.cycle()
    while min(env.devices[c].drift[r].shift(env.phys[c].cycle) for c, r in INDICES) < SHIFT:
        if env.cycle() - begin > 100_000:
            raise AssertionError(f"{where}: the drift ramp did not reach its shift")
        await ClockCycles(bench.dut.clk, 64)
    for channel, rank in INDICES:
        env.set_drift(channel, rank, 0)
    shifts = {(c, r): env.devices[c].drift[r].shift(env.phys[c].cycle) for c, r in INDICES}
    await ClockCycles(bench.dut.clk, 4 * bench.interval)
    if await bench.irq_bits(tb.IRQ_DRIFT | tb.IRQ_DQT_FAIL):
        bench.problem(f"{where}: DRIFT or DQT_FAIL with shifts {shifts} and LIMIT "
                      f"{LIMIT_HIGH}")
    return shifts


def shift_write_eyes(bench, sp, shifts):
    """Expected write eyes of sp after the device moved, for check_training."""
    for (channel, rank), shift in shifts.items():
        lanes = bench.lanes[sp, channel, rank]
        bench.lanes[sp, channel, rank] = dict(
            lanes, write=tuple(eye.shifted(shift) for eye in lanes["write"]))


async def corrections(env):
    found = [[0, 0], [0, 0]]
    for channel, rank in INDICES:
        found[channel][rank] = (await env.read_drift_status(channel, rank))["corr"]
    return found


def check_writes_resume(bench, since, where, least=1):
    now = phy_cycles(bench)
    for channel in range(2):
        writes = writes_within(bench, channel, since[channel], now[channel])
        if len(writes) < least:
            bench.problem(f"{where}: channel {channel} {len(writes)} WRs in "
                          f"{now[channel] - since[channel]} cycles")


async def retrain_then_check(bench, sp, mark, where):
    took = await wait_trained(bench, mark, training_budget(bench), where)
    bench.log.info("%s: retraining done after %d cycles", where, took)
    await bench.check_training(sp, mark, where)
    await check_quiet_status(bench, sp, where)
    if bench.env.freq.current_sp != sp:
        bench.problem(f"{where}: PHY at SP{bench.env.freq.current_sp} after the retraining")


async def check_no_irq(bench, mask, where):
    raised = await bench.irq_bits(mask)
    if raised:
        bench.problem(f"{where}: IRQ_STATUS bits {raised:#x}")


async def check_retrain_alone(bench, mark, where, requests=None, status=(), quiet=0):
    """The retraining of SP0 since mark, then no frequency request since
    requests were counted, FSW_STATUS equal to each entry of status, no
    interrupt of quiet and the highest refresh debt."""
    env = bench.env
    await retrain_then_check(bench, 0, mark, where)
    if requests is not None and len(env.freq.records) != requests:
        bench.problem(f"{where}: {len(env.freq.records) - requests} frequency requests")
    if status:
        after = await fsw_fields(env)
        if any(after != fields for fields in status):
            expected = " and ".join(str(fields) for fields in status)
            bench.problem(f"{where}: FSW_STATUS {after} after the retraining, {expected} "
                          "expected")
    if quiet:
        await check_no_irq(bench, quiet, where)
    await check_debt_max(bench, where)


def check_no_training(bench, mark, where):
    for channel in range(2):
        found = training_commands(bench.stream(mark, channel))
        if found:
            first = bench.stream(mark, channel)[found[0]]
            bench.problem(f"{where}: channel {channel} {len(found)} DQ training "
                          f"commands, the first {first.name} at cycle {first.cycle}")


def check_measurement_ends(bench, mark, where):
    """Every oscillator run started since mark has its stop, and every run
    stopped on time its OSC_HI read. A run in progress at mark is left out."""
    for channel, rank in INDICES:
        stream = [c for c in bench.stream(mark, channel) if c.rank == rank]
        first = next((i for i, c in enumerate(stream) if c.name == "OSC_START"), len(stream))
        stream = stream[first:]
        starts = [c.cycle for c in stream if c.name == "OSC_START"]
        stops = [c.cycle for c in stream if c.name == "OSC_STOP"]
        reads = [c for c in stream if c.name == "MRR" and c.mrf == FIELD["OSC_HI"]]
        if len(stops) != len(starts):
            bench.problem(f"{where}: channel {channel} rank {rank} OSC_START at {starts}, "
                          f"OSC_STOP at {stops}")
            continue
        whole = sum(1 for begin, end in zip(starts, stops) if end - begin == bench.run)
        if len(reads) != whole:
            bench.problem(f"{where}: channel {channel} rank {rank} {len(reads)} OSC_HI reads "
                          f"for {whole} runs of RUN {bench.run}")


# -----------------------------------------------------------------------------
# RETRAIN with DQT_EN clear
# -----------------------------------------------------------------------------
async def refused_retrain(bench, value, where):
    """A RETRAIN write that must be refused: REFUSED, FSW_REFUSED, no DQT_BUSY
    after the cycle of the write, no training, DQT_STATUS and the results
    unchanged."""
    env = bench.env
    results = await env.read_dq_results(bench.sp)
    dqt = await env.read_dqt_status()
    await bench.irq_bits(0xFFFF)
    mark = bench.mark()
    await env.write_reg(tb.REG_DQT_CTRL, value)
    # The first read is set up in the cycle after the write, the one cycle in
    # which a refused RETRAIN shows DQT_BUSY.
    if not await env.read_reg(tb.REG_STATUS) & tb.STATUS_DQT_BUSY:
        bench.problem(f"{where}: DQT_BUSY low at the first read")
    busy = 0
    for _ in range(32):
        await ClockCycles(bench.dut.clk, 16)
        busy |= await env.read_reg(tb.REG_STATUS) & tb.STATUS_DQT_BUSY
    if busy:
        bench.problem(f"{where}: DQT_BUSY seen after the cycle of the write")
    await check_refused(bench, where)
    start = phy_cycles(bench)
    await ClockCycles(bench.dut.clk, IDLE_WATCH)
    check_no_training(bench, mark, where)
    check_writes_resume(bench, start, where, least=20)
    await check_quiet_status(bench, bench.sp, where)
    if await env.read_dq_results(bench.sp) != results:
        bench.problem(f"{where}: result registers of SP{bench.sp} changed")
    if await env.read_dqt_status() != dqt:
        bench.problem(f"{where}: DQT_STATUS {await env.read_dqt_status()}, {dqt} before")
    await check_no_irq(bench, tb.IRQ_DQT_FAIL | tb.IRQ_FSW_DONE | tb.IRQ_FSW_ABORT, where)
    await bench.check_lane_ports(bench.sp, f"after the {where}")


async def untracked_bench(dut, case, seed, sps):
    """Restored results of sps without drift tracking, and traffic at SP0."""
    bench = short_bench(dut, case, seed=seed, boot=0)
    bench.drift_en = False
    for sp in sps:
        bench.draw_lanes(sp)
    await bring_up(bench, sps, drift=False)
    await ClockCycles(dut.clk, 2000)
    return bench


async def dqt_off_bench(dut, case, seed):
    """Restored SP0 with DQT_EN clear after a request for the running set
    point, which clears REFUSED."""
    bench = short_bench(dut, case, seed=seed, boot=0)
    bench.drift_en = False
    bench.draw_lanes(0)
    await bring_up(bench, [0], drift=False)
    await bench.env.set_dqt(enable=False)
    await ClockCycles(dut.clk, 2000)
    await plain_switch(bench, 0, "request for the running SP0")
    return bench


@cocotb.test()
async def dqgaps_retrain_with_dqt_off(dut):
    bench = await dqt_off_bench(dut, "dqgaps_retrain_with_dqt_off", 81)
    await refused_retrain(bench, RETRAIN_ONLY, "RETRAIN with DQT_EN clear")

    # The refused RETRAIN is not kept for a later DQT_EN
    mark = bench.mark()
    await bench.env.set_dqt(enable=True, drift=False)
    await ClockCycles(dut.clk, IDLE_WATCH)
    check_no_training(bench, mark, "DQT_EN set after a refused RETRAIN")
    await check_debt_max(bench, "after the refused RETRAIN")
    await bench.finish()


@cocotb.test()
async def dqgaps_retrain_clearing_dqt_en(dut):
    bench = await dqt_off_bench(dut, "dqgaps_retrain_clearing_dqt_en", 80)
    await bench.env.set_dqt(enable=True, drift=False)
    await ClockCycles(dut.clk, 2000)
    await refused_retrain(bench, RETRAIN_ONLY, "RETRAIN in the write that clears DQT_EN")
    await check_debt_max(bench, "after the refused RETRAIN")
    await bench.finish()


@cocotb.test()
async def dqgaps_retrain_setting_dqt_en(dut):
    bench = await dqt_off_bench(dut, "dqgaps_retrain_setting_dqt_en", 79)
    env = bench.env
    where = "RETRAIN in the write that sets DQT_EN"
    before = await fsw_fields(env)
    await bench.irq_bits(0xFFFF)
    mark = bench.mark()
    await env.write_reg(tb.REG_DQT_CTRL, DQT_EN_ONLY | RETRAIN_ONLY)
    if not await env.read_reg(tb.REG_STATUS) & tb.STATUS_DQT_BUSY:
        bench.problem(f"{where}: DQT_BUSY low at the first read")
    await check_retrain_alone(bench, mark, where, status=[before],
                              quiet=tb.IRQ_FSW_REFUSED | tb.IRQ_FSW_DONE | tb.IRQ_DQT_FAIL)
    await ClockCycles(dut.clk, 3000)
    await bench.finish()


# -----------------------------------------------------------------------------
# Switch requests against a retraining
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqgaps_switch_in_retrain(dut):
    bench = await untracked_bench(dut, "dqgaps_switch_in_retrain", 82, [0, 1])
    env = bench.env
    await plain_switch(bench, 0, "request for the running SP0")

    # A request inside the sweep of a retraining
    where = "switch request in the sweep of a retraining"
    before = await fsw_fields(env)
    await bench.irq_bits(0xFFFF)
    mark = bench.mark()
    requests = len(env.freq.records)
    await env.set_dqt(enable=True, drift=False, retrain=True)
    await wait_command(bench, is_sweep, training_budget(bench))
    if not await env.read_reg(tb.REG_STATUS) & tb.STATUS_DQT_BUSY:
        bench.problem(f"{where}: DQT_BUSY low in the sweep")
    await env.request_switch(1)
    refused = await check_refused(bench, where)

    # One for the running set point is refused too, without DONE
    await env.request_switch(0)
    await check_refused(bench, f"{where}, for the running SP0")
    if await bench.irq_bits(tb.IRQ_FSW_DONE):
        bench.problem(f"{where}: FSW_DONE for the running SP0")
    await check_retrain_alone(bench, mark, where, requests=requests,
                              status=[refused, dict(before, refused=True)],
                              quiet=tb.IRQ_FSW_DONE | tb.IRQ_FSW_ABORT | tb.IRQ_DQT_FAIL)

    # A request in the transfer after the RETRAIN write, with REFUSED cleared
    # first by a request for the running set point
    where = "switch request in the transfer after the RETRAIN write"
    await ClockCycles(dut.clk, 3000)
    await plain_switch(bench, 0, "second request for the running SP0")
    if (await fsw_fields(env))["refused"]:
        bench.problem(f"{where}: REFUSED still set after an accepted request")
    await bench.irq_bits(0xFFFF)
    mark = bench.mark()
    requests = len(env.freq.records)
    env.fsw_target = 1
    await back_to_back(env, [(tb.REG_DQT_CTRL, DQT_EN_ONLY | RETRAIN_ONLY),
                             (tb.REG_FSW_CTRL, env.fsw_ctrl_value(request=True))])
    if not await env.read_reg(tb.REG_STATUS) & tb.STATUS_DQT_BUSY:
        bench.problem(f"{where}: DQT_BUSY low at the first read")
    await check_refused(bench, where)
    await check_retrain_alone(bench, mark, where, requests=requests)

    # The refused requests are not kept, and a new one is served
    start = phy_cycles(bench)
    await ClockCycles(dut.clk, 5000)
    if len(env.freq.records) != requests:
        bench.problem(f"after the {where}: a refused request was served later")
    check_writes_resume(bench, start, f"after the {where}", least=20)
    await plain_switch(bench, 1, "switch SP0 to SP1 after the retrainings")
    await bench.check_lane_ports(1, "at SP1 after the retrainings")
    await ClockCycles(dut.clk, 3000)
    await bench.finish()


@cocotb.test()
async def dqgaps_retrain_in_switch(dut):
    bench = await untracked_bench(dut, "dqgaps_retrain_in_switch", 83, [0, 1])
    env = bench.env

    where = "RETRAIN in the transfer after a switch request"
    await bench.irq_bits(0xFFFF)
    mark = bench.mark()
    env.fsw_target = 1
    await back_to_back(env, [(tb.REG_FSW_CTRL, env.fsw_ctrl_value(request=True)),
                             (tb.REG_DQT_CTRL, DQT_EN_ONLY | RETRAIN_ONLY)])
    status = await env.read_reg(tb.REG_STATUS)
    if not status & tb.STATUS_FSW_BUSY:
        bench.problem(f"{where}: STATUS {status:#x}, FSW_BUSY expected")
    await check_refused(bench, where)
    fields = tb.fsw_status_fields(await env.wait_switch(2_000_000))
    if not fields["done"] or fields["aborted"] or not fields["refused"] or \
            fields["last_target"] != 1:
        bench.problem(f"{where}: FSW_STATUS {fields} at the end of the switch, DONE and "
                      "REFUSED for SP1 expected")
    if await bench.irq_bits(tb.IRQ_FSW_DONE | tb.IRQ_DQT_FAIL) != tb.IRQ_FSW_DONE:
        bench.problem(f"{where}: FSW_DONE alone expected in IRQ_STATUS")
    bench.sp = 1
    await ClockCycles(dut.clk, 16)
    check_no_training(bench, mark, where)
    await check_quiet_status(bench, 1, where)
    await bench.check_lane_ports(1, f"after the {where}")
    dqt = await env.read_dqt_status()
    if dqt != {"valid": 0b11, "stale": 0}:
        bench.problem(f"{where}: DQT_STATUS {dqt}, SP0 and SP1 valid expected")
    await check_debt_max(bench, where)

    # The refused RETRAIN is not kept for later
    mark = bench.mark()
    start = phy_cycles(bench)
    await ClockCycles(dut.clk, IDLE_WATCH)
    check_no_training(bench, mark, f"after the {where}")
    check_writes_resume(bench, start, f"after the {where}", least=20)

    # A RETRAIN in the slot write of a switch
    where = "RETRAIN in the slot write of a switch"
    mark = bench.mark()
    await env.request_switch(0)
    await wait_command(bench, lambda c: c.name == "MRW" and c.mrf == FIELD["FSP_WR"], 100_000)
    if (await fsw_fields(env))["refused"]:
        bench.problem(f"{where}: REFUSED still set after the switch was accepted")
    await env.set_dqt(enable=True, drift=False, retrain=True)
    await check_refused(bench, where)
    fields = tb.fsw_status_fields(await env.wait_switch(2_000_000))
    if not fields["done"] or fields["last_target"] != 0:
        bench.problem(f"{where}: FSW_STATUS {fields}")
    bench.sp = 0
    await ClockCycles(dut.clk, IDLE_WATCH)
    check_no_training(bench, mark, where)
    await check_quiet_status(bench, 0, where)
    await bench.finish()


# -----------------------------------------------------------------------------
# A drift limit inside a switch, a CA training and a retraining
# -----------------------------------------------------------------------------
def wide_room_up(pair):
    """Room for the shift, and wide enough to take it uncorrected."""
    return room_up(pair) and all(e.half_width >= SHIFT + 8 for e in pair)


async def limit_bench(dut, case, seed, sps, fits=room_up):
    bench = short_bench(dut, case, seed=seed, boot=0)
    tracking_bench(bench, [LIMIT_HIGH] * 4)
    for sp in sps:
        bench.draw_lanes(sp, fits=fits)
    await bring_up(bench, sps, drift=True)
    await bench.env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_DRIFT)
    return bench


async def lower_limit_with(bench, write):
    """At the stop of rank 0 in a measurement at SP0, lower LIMIT below the
    tracked correction and make the given write in the next transfer, so the
    counts of that measurement are read after it. Returns the PHY cycles of
    the second write."""
    env = bench.env
    await wait_command(bench, is_osc_stop(0), 4 * bench.interval)
    await back_to_back(env, [(env.drift_register(0, tb.DRIFT_LIMIT), LIMIT_LOW), write])
    return phy_cycles(bench)


def limit_inside(bench, watch, begin, end, where):
    """The first DRIFT rise, which must fall between begin and end."""
    if not watch.rises:
        bench.problem(f"{where}: DRIFT never raised")
        return None
    seen = watch.rises[0]
    if not all(begin[c] <= seen[c] and (end[c] is None or seen[c] <= end[c])
               for c in range(2)):
        raise AssertionError(f"{where}: DRIFT rose at PHY cycles {seen}, outside "
                             f"{begin} to {end}, so the corner was not reached")
    return seen


async def check_limit_status(bench, sp, where, stale=True):
    dqt = await bench.env.read_dqt_status()
    if not dqt["valid"] >> sp & 1 or bool(dqt["stale"] >> sp & 1) != stale:
        bench.problem(f"{where}: DQT_STATUS {dqt}, SP{sp} valid "
                      f"{'and stale' if stale else 'and not stale'} expected")
    return dqt


def check_hold(bench, seen, until, where):
    for channel in range(2):
        held = writes_within(bench, channel, seen[channel] + ACCEPT_SLACK, until[channel])
        if held:
            bench.problem(f"{where}: channel {channel} {len(held)} WRs from the limit at "
                          f"cycle {seen[channel]} to cycle {until[channel]}, the first at "
                          f"cycle {held[0].cycle}")


@cocotb.test()
async def dqgaps_limit_in_switch(dut):
    bench = await limit_bench(dut, "dqgaps_limit_in_switch", 84, [0, 1])
    env = bench.env
    shifts = await drift_to_shift(bench, "SP0")
    watch = IrqWatch(bench)

    where = "drift limit inside a switch SP0 to SP1"
    mark = bench.mark()
    env.fsw_target = 1
    begin = await lower_limit_with(bench, (tb.REG_FSW_CTRL, env.fsw_ctrl_value(request=True)))
    fields = tb.fsw_status_fields(await env.wait_switch(2_000_000))
    bench.sp = 1
    fsp = fsp_op_cycles(bench, mark)
    seen = limit_inside(bench, watch, begin, fsp, where)
    watch.stop()
    if not fields["done"] or fields["aborted"] or fields["refused"]:
        bench.problem(f"{where}: FSW_STATUS {fields}")
    if await bench.current_sp() != 1 or env.freq.current_sp != 1:
        bench.problem(f"{where}: not at SP1")
    if seen is not None and None not in fsp:
        check_hold(bench, seen, fsp, where)
    raised = await bench.irq_bits(tb.IRQ_DRIFT | tb.IRQ_FSW_DONE | tb.IRQ_DQT_FAIL)
    if raised != tb.IRQ_DRIFT | tb.IRQ_FSW_DONE:
        bench.problem(f"{where}: IRQ_STATUS bits {raised:#x}, DRIFT and FSW_DONE expected")
    await check_limit_status(bench, 0, where, stale=True)
    await check_limit_status(bench, 1, where, stale=False)

    # WRs at SP1 after its first measurement, with its correction
    after = phy_cycles(bench)
    await ClockCycles(dut.clk, MEASURE_CYCLES + RESUME_CYCLES)
    bench.check_writes_held(mark, where)
    check_writes_resume(bench, after, f"at SP1 after the {where}", least=20)
    await bench.check_lane_ports(1, f"at SP1 after the {where}", await corrections(env))
    await check_debt_max(bench, where)

    # SP0 is stale, so the switch back retrains it on the moved write eyes
    where = "switch back to the stale SP0"
    mark = bench.mark()
    await env.write_reg(env.drift_register(0, tb.DRIFT_LIMIT), LIMIT_HIGH)
    await plain_switch(bench, 0, where)
    if not training_commands(bench.stream(mark, 0)):
        bench.problem(f"{where}: no DQ training")
    shift_write_eyes(bench, 0, shifts)
    await bench.check_training(0, mark, where)
    await ClockCycles(dut.clk, 3000)
    await bench.finish()


@cocotb.test()
async def dqgaps_limit_after_switch_dqt_off(dut):
    bench = await limit_bench(dut, "dqgaps_limit_after_switch_dqt_off", 90, [0, 1],
                              fits=wide_room_up)
    env = bench.env
    await env.write_reg(env.drift_register(1, tb.DRIFT_LIMIT), LIMIT_LOW)
    await drift_to_shift(bench, "SP0")

    # The limit at the first measurement at SP1 opens the watch of the switch
    # outcome, but DQT_EN is clear
    where = "drift limit after a switch to SP1 with DQT_EN clear"
    await env.write_reg(tb.REG_DQT_CTRL, tb.DQT_DRIFT_EN)
    watch = IrqWatch(bench)
    mark = bench.mark()
    await plain_switch(bench, 1, where)
    fsp = fsp_op_cycles(bench, mark)
    await ClockCycles(dut.clk, MEASURE_CYCLES)
    if not watch.rises:
        raise AssertionError(f"{where}: DRIFT not raised at SP1, the corner was not reached")
    watch.stop()
    await check_limit_status(bench, 1, where, stale=True)
    await ClockCycles(dut.clk, HOLD_CYCLES)
    cleared = phy_cycles(bench)
    check_no_training(bench, mark, where)
    await check_quiet_status(bench, 1, where)
    if None not in fsp:
        check_hold(bench, [cycle - ACCEPT_SLACK for cycle in fsp], cleared,
                   f"{where}, from the FSP_OP write to the clear of STALE")
    await check_limit_status(bench, 1, f"{HOLD_CYCLES} cycles after the {where}", stale=True)

    # LIMIT is raised first, or the next measurement would stop writes again
    await env.write_reg(env.drift_register(1, tb.DRIFT_LIMIT), LIMIT_HIGH)
    dqt = await env.read_dqt_status()
    await env.write_reg(tb.REG_DQT_STATUS, dqt["valid"])
    await ClockCycles(dut.clk, RESUME_CYCLES)
    check_writes_resume(bench, cleared, f"after the {where} and the clear of STALE", least=20)
    check_no_training(bench, mark, f"after the {where}")
    await check_debt_max(bench, where)
    await bench.finish()


@cocotb.test()
async def dqgaps_limit_in_retrain(dut):
    bench = await limit_bench(dut, "dqgaps_limit_in_retrain", 85, [0])
    env = bench.env
    shifts = await drift_to_shift(bench, "SP0")
    watch = IrqWatch(bench)

    where = "drift limit in the stop of traffic ahead of a retraining"
    mark = bench.mark()
    begin = await lower_limit_with(bench, (tb.REG_DQT_CTRL, tb.DQT_EN | tb.DQT_DRIFT_EN
                                           | tb.DQT_RETRAIN))
    await wait_command(bench, is_sweep, training_budget(bench))
    sweep = [[c.cycle for c in bench.stream(mark, channel) if is_sweep(c)][:1] or [None]
             for channel in range(2)]
    seen = limit_inside(bench, watch, begin, [s[0] for s in sweep], where)
    watch.stop()
    if not await env.read_reg(tb.REG_STATUS) & tb.STATUS_DQT_BUSY:
        bench.problem(f"{where}: DQT_BUSY low in the sweep")
    await check_limit_status(bench, 0, f"{where}, in the sweep", stale=True)
    took = await wait_trained(bench, mark, training_budget(bench), where)
    bench.log.info("%s: retraining done after %d cycles, DRIFT at %s", where, took, seen)

    # The retraining ends with a timing load and clears STALE
    shift_write_eyes(bench, 0, shifts)
    await bench.check_training(0, mark, where)
    await check_limit_status(bench, 0, f"{where}, after the retraining", stale=False)
    raised = await bench.irq_bits(tb.IRQ_DRIFT | tb.IRQ_DQT_FAIL | tb.IRQ_FSW_DONE)
    if raised != tb.IRQ_DRIFT:
        bench.problem(f"{where}: IRQ_STATUS bits {raised:#x}, DRIFT alone expected")
    after = phy_cycles(bench)
    ended = bench.mark()
    await ClockCycles(dut.clk, MEASURE_CYCLES + RESUME_CYCLES)
    check_writes_resume(bench, after, f"after the {where}", least=20)
    check_no_training(bench, ended, f"after the {where}")
    if await bench.irq_bits(tb.IRQ_DRIFT):
        bench.problem(f"after the {where}: DRIFT again on the retrained baseline")
    await bench.check_lane_ports(0, f"after the {where}", await corrections(env))
    await check_debt_max(bench, where)
    await bench.finish()


@cocotb.test()
async def dqgaps_limit_in_ca_training(dut):
    bench = await limit_bench(dut, "dqgaps_limit_in_ca_training", 86, [0])
    env = bench.env
    cfg0, cfg1 = cfg_words(HOT_SWEEP)
    await env.set_cat_config(cfg0, cfg1)
    await drift_to_shift(bench, "SP0")
    watch = IrqWatch(bench)

    where = "drift limit inside a CA training of SP1"
    mark = bench.mark()
    await bench.irq_bits(tb.IRQ_CAT_DONE | tb.IRQ_CAT_FAIL)
    begin = await lower_limit_with(bench, (tb.REG_CAT_CTRL, env.cat_ctrl_value(1, True)))

    # LIMIT is raised again once DRIFT is seen, or the first measurement
    # after a session load would stop writes again
    raised_limit = False
    seen_busy = False
    start = env.cycle()
    while True:
        if watch.rises and not raised_limit:
            await env.write_reg(env.drift_register(0, tb.DRIFT_LIMIT), LIMIT_HIGH)
            raised_limit = True
        status = tb.cat_status_fields(await env.read_reg(tb.REG_CAT_STATUS))
        seen_busy = seen_busy or status["busy"]
        if not status["busy"] and (seen_busy or env.cycle() - start > 64):
            break
        if env.cycle() - start > 4_000_000:
            raise AssertionError(f"{where}: CAT_STATUS {status} after 4000000 cycles")
        await ClockCycles(dut.clk, 16)
    status["seen_busy"] = seen_busy
    end = phy_cycles(bench)
    seen = limit_inside(bench, watch, begin, end, where)
    watch.stop()
    if not status["seen_busy"]:
        bench.problem(f"{where}: CAT_STATUS.BUSY not seen")
    raised = await bench.irq_bits(tb.IRQ_CAT_DONE | tb.IRQ_CAT_FAIL | tb.IRQ_DRIFT
                                  | tb.IRQ_FSW_DONE)
    if raised != tb.IRQ_CAT_DONE | tb.IRQ_DRIFT:
        bench.problem(f"{where}: IRQ_STATUS bits {raised:#x}, CAT_DONE and DRIFT expected")
    results = await env.read_training(1)
    if not all(result["trained"] for result in results):
        bench.problem(f"{where}: SP1 CA results {results}")
    if await bench.current_sp() != 0 or env.freq.current_sp != 0:
        bench.problem(f"{where}: not back at SP0")
    await check_limit_status(bench, 0, where, stale=True)
    check_no_training(bench, mark, where)
    await check_debt_max(bench, where)

    # No WR from the limit to the first session, and WRs after the training
    # with STALE still set, because the load of a session ends the hold
    enter = []
    for channel in range(2):
        found = [c.cycle for c in bench.stream(mark, channel) if c.name == "CBTENTER"]
        enter.append(found[0] if found else None)
    if None in enter:
        bench.problem(f"{where}: no CBTENTER on a channel, {enter}")
    elif seen is not None:
        check_hold(bench, seen, enter, f"{where}, up to its first session")
    sessions = [(c.name, c.rank, c.cycle) for c in bench.stream(mark, 0)
                if c.name in ("CBTENTER", "CBTEXIT")]
    bench.log.info("%s: DRIFT at PHY cycles %s, channel 0 sessions %s, training ended by "
                   "cycles %s", where, seen, sessions, end)
    after = phy_cycles(bench)
    await ClockCycles(dut.clk, MEASURE_CYCLES + RESUME_CYCLES)
    check_writes_resume(bench, after, f"after the {where}", least=20)
    await check_limit_status(bench, 0, f"after the {where}", stale=True)
    check_no_training(bench, mark, f"after the {where}")

    # Software answers the interrupt
    dqt = await env.read_dqt_status()
    await env.write_reg(tb.REG_DQT_STATUS, dqt["valid"])
    cleared = phy_cycles(bench)
    await ClockCycles(dut.clk, RESUME_CYCLES)
    check_writes_resume(bench, cleared, f"after the {where} and the clear of STALE", least=20)
    await bench.finish()


@cocotb.test()
async def dqgaps_limit_hold_past_starvation_bound(dut):
    bench = await limit_bench(dut, "dqgaps_limit_hold_past_starvation_bound", 89, [0])
    env = bench.env
    await drift_to_shift(bench, "SP0")
    starve = await env.read_reg(tb.REG_SCHED_STARVE) & 0xFFFF
    hold = int(BOUND_MULTIPLE * (starve + QUEUE * STARVE_SERVICE))

    # The next measurement reaches LIMIT and holds every WR
    where = "drift-limit WR hold past the starvation bound"
    watch = IrqWatch(bench)
    mark = bench.mark()
    await env.write_reg(env.drift_register(0, tb.DRIFT_LIMIT), LIMIT_LOW)
    start = env.cycle()
    while not watch.rises:
        if env.cycle() - start > 4 * bench.interval + MEASURE_CYCLES:
            raise AssertionError(f"{where}: DRIFT not raised, the corner was not reached")
        await ClockCycles(dut.clk, 16)
    seen = watch.rises[0]
    watch.stop()
    bench.log.info("%s: DRIFT at PHY cycles %s, held for %d cycles from here", where, seen,
                   RESUME_CYCLES + hold)
    await env.write_reg(env.drift_register(0, tb.DRIFT_LIMIT), LIMIT_HIGH)
    await check_limit_status(bench, 0, where, stale=True)

    # Reads and writes stay queued on every port through the hold
    await ClockCycles(dut.clk, RESUME_CYCLES)
    written = [port.completed_writes for port in env.ports]
    await ClockCycles(dut.clk, hold)
    cleared = phy_cycles(bench)
    check_hold(bench, seen, cleared, f"{where}, {hold} cycles")
    if [port.completed_writes for port in env.ports] != written:
        bench.problem(f"{where}: writes completed inside the hold, {written} before")
    queued = [port.outstanding() for port in env.ports]
    if not all(writes for writes, _ in queued):
        bench.problem(f"{where}: outstanding writes and reads per port {queued}, a write "
                      "queued on every port expected")
    check_no_training(bench, mark, where)
    await check_quiet_status(bench, 0, where)
    bench.log.info("%s: outstanding writes and reads per port %s at the clear", where, queued)

    # Software answers the interrupt with a clear of STALE
    dqt = await env.read_dqt_status()
    await env.write_reg(tb.REG_DQT_STATUS, dqt["valid"])
    await bench.irq_bits(tb.IRQ_DRIFT)
    await ClockCycles(dut.clk, RESUME_CYCLES)
    check_writes_resume(bench, cleared, f"after the {where} and the clear of STALE", least=20)
    await check_limit_status(bench, 0, f"after the {where}", stale=False)
    await check_debt_max(bench, where)
    await bench.finish()


# -----------------------------------------------------------------------------
# DQT_EN and DRIFT_EN cleared inside a retraining and a measurement
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqgaps_dqt_off_in_retrain(dut):
    bench = await untracked_bench(dut, "dqgaps_dqt_off_in_retrain", 87, [0])
    env = bench.env

    where = "DQT_EN cleared in the sweep of a retraining"
    await bench.irq_bits(0xFFFF)
    mark = bench.mark()
    await env.set_dqt(enable=True, drift=False, retrain=True)
    await wait_command(bench, is_sweep, training_budget(bench))
    await env.set_dqt(enable=False)
    await retrain_then_check(bench, 0, mark, where)
    await bench.check_lane_ports(0, f"after the {where}")
    await check_no_irq(bench, tb.IRQ_FSW_DONE | tb.IRQ_FSW_ABORT | tb.IRQ_DQT_FAIL, where)
    start = phy_cycles(bench)
    await ClockCycles(dut.clk, RESUME_CYCLES)
    check_writes_resume(bench, start, f"after the {where}", least=20)
    await check_debt_max(bench, where)

    # SP1 has no results and open eyes. DQT_EN set in the transfer after the
    # request does not make the switch train.
    where = "DQT_EN set after the accept of a switch to the untrained SP1"
    mark = bench.mark()
    env.fsw_target = 1
    await back_to_back(env, [(tb.REG_FSW_CTRL, env.fsw_ctrl_value(request=True)),
                             (tb.REG_DQT_CTRL, DQT_EN_ONLY)])
    fields = tb.fsw_status_fields(await env.wait_switch(2_000_000))
    bench.sp = 1
    if not fields["done"] or fields["aborted"] or fields["refused"]:
        bench.problem(f"{where}: FSW_STATUS {fields}")
    check_no_training(bench, mark, where)
    await check_quiet_status(bench, 1, where)
    dqt = await env.read_dqt_status()
    if dqt["valid"] >> 1 & 1:
        bench.problem(f"{where}: DQT_STATUS {dqt}, SP1 not valid expected")
    await bench.check_lane_ports(1, f"after the {where}")
    await ClockCycles(dut.clk, 3000)
    await bench.finish()


@cocotb.test()
async def dqgaps_drift_off_in_measurement(dut):
    bench = await limit_bench(dut, "dqgaps_drift_off_in_measurement", 88, [0, 1],
                              fits=wide_room_up)
    env = bench.env
    await drift_to_shift(bench, "SP0")
    base = await corrections(env)

    # DRIFT_EN cleared in the run, and in the reads after the last stop. The
    # measurement that has begun runs to its end, and none starts after it.
    for name, test in (("run", is_osc_start(0)), ("reads", is_osc_stop(1))):
        where = f"DRIFT_EN cleared in the {name} of a measurement"
        begun = bench.mark()
        await wait_command(bench, test, 4 * bench.interval)
        await env.set_dqt(enable=True, drift=False)
        await ClockCycles(dut.clk, 200)
        check_measurement_ends(bench, begun, where)
        mark = bench.mark()
        start = phy_cycles(bench)
        await ClockCycles(dut.clk, MEASURE_CYCLES + RESUME_CYCLES)
        starts = [c for c in bench.commands[mark[0]:] if c.name == "OSC_START"]
        if starts:
            bench.problem(f"{where}: OSC_START at cycle {starts[0].cycle} with DRIFT_EN clear")
        check_writes_resume(bench, start, where, least=20)
        await bench.check_lane_ports(0, f"{where}, last corrections kept",
                                     await corrections(env))
        await env.set_dqt(enable=True, drift=True)
        await ClockCycles(dut.clk, MEASURE_CYCLES)
        if await corrections(env) != base:
            bench.problem(f"{where}: corrections {await corrections(env)} after DRIFT_EN "
                          f"again, {base} before")

    # DQT_EN cleared in the run
    where = "DQT_EN cleared in the run of a measurement"
    await wait_command(bench, is_osc_start(0), 4 * bench.interval)
    await env.write_reg(tb.REG_DQT_CTRL, tb.DQT_DRIFT_EN)
    await ClockCycles(dut.clk, 200)
    start = phy_cycles(bench)
    await ClockCycles(dut.clk, MEASURE_CYCLES + RESUME_CYCLES)
    check_writes_resume(bench, start, where, least=20)
    await check_quiet_status(bench, 0, where)
    if await bench.irq_bits(tb.IRQ_DRIFT | tb.IRQ_DQT_FAIL):
        bench.problem("DRIFT or DQT_FAIL with DRIFT_EN and DQT_EN toggled")
    await check_debt_max(bench, "DRIFT_EN and DQT_EN toggled")

    # The load of a switch with DRIFT_EN clear takes the trained delays, and
    # no WR waits for a measurement after it
    where = "switch SP0 to SP1 with DRIFT_EN clear"
    await env.set_dqt(enable=True, drift=False)
    await ClockCycles(dut.clk, 200)
    mark = bench.mark()
    await plain_switch(bench, 1, where)
    start = phy_cycles(bench)
    await ClockCycles(dut.clk, RESUME_CYCLES)
    check_writes_resume(bench, start, f"after the {where}", least=20)
    measured = [c for c in bench.commands[mark[0]:] if c.name == "OSC_START"]
    if measured:
        bench.problem(f"{where}: OSC_START at cycle {measured[0].cycle}")
    await bench.check_lane_ports(1, f"after the {where}")

    # DRIFT_EN cleared inside the hold after the load of a switch back to SP0
    # releases the WRs at once, before the first measurement has ended
    where = "DRIFT_EN cleared in the WR hold after a switch to SP0"
    await env.set_dqt(enable=True, drift=True)
    await ClockCycles(dut.clk, MEASURE_CYCLES)
    mark = bench.mark()
    await env.request_switch(0)
    await wait_command(bench, lambda c: c.clock == 0 and c.name in ("ACT", "RD", "OSC_START"),
                       200_000)
    await env.set_dqt(enable=True, drift=False)
    cleared = phy_cycles(bench)
    fields = tb.fsw_status_fields(await env.wait_switch(200_000))
    bench.sp = 0
    if not fields["done"]:
        bench.problem(f"{where}: FSW_STATUS {fields}")
    await ClockCycles(dut.clk, RESUME_CYCLES)
    for channel in range(2):
        stream = bench.stream(mark, channel)
        reads = [c.cycle for c in stream if c.name == "MRR" and c.mrf == FIELD["OSC_HI"]
                 and c.cycle > cleared[channel]]
        writes = [c.cycle for c in stream if c.name == "WR" and c.clock == 0]
        first = writes[0] if writes else None
        if first is None or (reads and first > reads[-1]):
            bench.problem(f"{where}: channel {channel} first WR at cycle {first}, DRIFT_EN "
                          f"cleared by cycle {cleared[channel]}, OSC_HI reads at {reads}")
        bench.log.info("%s: channel %d cleared by cycle %d, first WR %s, OSC_HI reads %s",
                       where, channel, cleared[channel], first, reads)
    await bench.finish()
