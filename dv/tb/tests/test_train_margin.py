# =============================================================================
# test_train_margin.py : training under a margin the paydown cannot meet
# =============================================================================

from types import SimpleNamespace

import cocotb
from cocotb.triggers import ClockCycles

from pdm_tb import env as tb
from test_train import BOOT, INDICES, TrainBench, cfg_words

REG_CAT_FAIL_LOG = 0x0D4

# The paydown leaves a debt of -8, or -16 when escalated, so a point could
# start only at a debt of POSTPONE - MARGIN = 56 - 100 = -44.
POSTPONE = 56
MARGIN = 100
TARGET = 0

# An attempt fails as the next session's pattern run begins after four
# sessions without a completed point, and it is repeated once. Rank 1 is
# not trained after rank 0 has failed.
IDLE_SESSIONS = 4
ATTEMPTS = 2
SESSIONS = ATTEMPTS * IDLE_SESSIONS + 1

WATCHDOG = 400_000
TRAFFIC_AFTER = 4_000


def fail_log_fields(value):
    return {
        "sp":      value & 3,
        "chan":    (value >> 2) & 3,
        "rank":    (value >> 4) & 1,
        "retry":   (value >> 5) & 1,
        "count":   value >> 16,
    }


@cocotb.test()
async def training_margin_beyond_paydown(dut):
    bench = TrainBench(dut, "training_margin_beyond_paydown", seed=91,
                       margin=MARGIN)
    bench.random_eyes(TARGET)
    await bench.bring_up()
    env = bench.env
    cfg1 = await env.read_reg(tb.REG_CAT_CFG1)
    assert cfg1 >> tb.CAT_CFG1_MARGIN_LSB & 0x7F == MARGIN, (
        f"CAT_CFG1 {cfg1:#x} does not hold MARGIN {MARGIN}")
    ref_cfg = await env.read_reg(tb.REG_REF_CFG)
    assert ref_cfg & 0x7F == POSTPONE, f"REF_CFG {ref_cfg:#x}"
    bench.traffic.start()

    usable = await env.read_usable()
    assert usable == 0xF, f"USABLE {usable:#x} before the training"
    log_before = fail_log_fields(await env.read_reg(REG_CAT_FAIL_LOG))
    await bench.irq_bits(tb.IRQ_CAT_DONE | tb.IRQ_CAT_FAIL)
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_CAT_FAIL)
    if int(dut.irq.value):
        bench.problem("irq high with only CAT_FAIL enabled before the "
                      "training")
    mark = len(bench.commands)
    patterns = [device.counts["CA pattern"] for device in env.devices]

    # The training must end on its own
    start = env.cycle()
    await env.start_training(TARGET)
    try:
        status = await env.wait_training(limit=WATCHDOG)
    except AssertionError as error:
        sessions = sum(1 for c in bench.commands[mark:]
                       if c.channel == 0 and c.name == "CBTENTER")
        raise AssertionError(
            f"watchdog: training of SP{TARGET} with MARGIN {MARGIN} did not "
            f"end within {WATCHDOG} cycles, {sessions} sessions on channel 0 "
            f"({error})") from None
    cycles = env.cycle() - start
    where = f"training SP{TARGET} with MARGIN {MARGIN}"
    env.log.info("%s ended after %d cycles", where, cycles)
    if not status["seen_busy"]:
        bench.problem(f"{where}: CAT_STATUS.BUSY not seen after START")
    if status["target"] != TARGET:
        bench.problem(f"{where}: CAT_STATUS.TARGET {status['target']}")

    # Sessions, and no point ever started
    failed = [SimpleNamespace(failed=True) for _ in INDICES]
    sessions = bench.check_sessions(bench.commands[mark:], TARGET, BOOT,
                                    failed, where)
    if dict(sessions) != {0: SESSIONS, 1: 0}:
        bench.problem(f"{where}: CBTENTER per rank {dict(sessions)}, expected "
                      f"{SESSIONS} for rank 0 and none for rank 1")
    if status["sessions"] != min(SESSIONS, 15):
        bench.problem(f"{where}: CAT_STATUS.SESSIONS {status['sessions']}, "
                      f"expected {SESSIONS}")
    for channel, device in enumerate(env.devices):
        sent = device.counts["CA pattern"] - patterns[channel]
        if sent:
            bench.problem(f"{where}: channel {channel} sent {sent} patterns")

    # The set point is unusable and rank 0 failed on both channels
    usable = await env.read_usable()
    if usable != 0xF & ~(1 << TARGET):
        bench.problem(f"{where}: USABLE {usable:#x}, expected "
                      f"{0xF & ~(1 << TARGET):#x}")
    env.fsw_usable = usable
    results = await env.read_training(TARGET)
    for index, (channel, rank) in enumerate(INDICES):
        result = results[index]
        want_failed = rank == 0
        if result["trained"] or result["failed"] != want_failed:
            bench.problem(f"{where}: channel {channel} rank {rank} flags "
                          f"trained {result['trained']} failed "
                          f"{result['failed']}, expected failed "
                          f"{want_failed}")
    if not int(dut.irq.value):
        bench.problem(f"{where}: irq low with CAT_FAIL enabled")
    raised = await bench.irq_bits(tb.IRQ_CAT_DONE | tb.IRQ_CAT_FAIL)
    if raised != tb.IRQ_CAT_FAIL:
        bench.problem(f"{where}: training bits of IRQ_STATUS {raised:#x}, "
                      f"expected CAT_FAIL only")
    await env.write_reg(tb.REG_IRQ_ENABLE, 0)

    # One entry per failed attempt: the first attempts of both channels in
    # one or two entries, and the repeat in one entry naming both
    log = fail_log_fields(await env.read_reg(REG_CAT_FAIL_LOG))
    entries = log["count"] - log_before["count"]
    want_last = {"sp": TARGET, "chan": 3, "rank": 0, "retry": 1}
    got_last = {key: log[key] for key in want_last}
    if got_last != want_last:
        bench.problem(f"{where}: CAT_FAIL_LOG last entry {got_last}, "
                      f"expected {want_last}")
    if not ATTEMPTS <= entries <= ATTEMPTS + 1:
        bench.problem(f"{where}: {entries} failed attempts logged, expected "
                      f"{ATTEMPTS} or {ATTEMPTS + 1}")

    fsw = tb.fsw_status_fields(await env.read_reg(tb.REG_FSW_STATUS))
    if fsw["busy"] or fsw["done"] or fsw["aborted"] or fsw["fatal"]:
        bench.problem(f"{where}: FSW_STATUS {fsw}")
    if await bench.current_sp() != BOOT or env.freq.current_sp != BOOT:
        bench.problem(f"{where}: not at SP{BOOT} after the training")

    # A switch to the unusable set point is refused
    await bench.irq_bits(tb.IRQ_FSW_REFUSED)
    fsw = tb.fsw_status_fields(await env.switch(TARGET, rise=16))
    if not fsw["refused"] or fsw["done"]:
        bench.problem(f"switch to unusable SP{TARGET}: FSW_STATUS {fsw}")

    # Traffic issued after the failure completes at the running set point
    await bench.traffic.stop()
    bench.traffic.start()
    done = bench.traffic.completed()
    await ClockCycles(dut.clk, TRAFFIC_AFTER)
    if bench.traffic.completed() - done < 50:
        bench.problem(f"only {bench.traffic.completed() - done} requests "
                      f"completed in {TRAFFIC_AFTER} cycles after the failure")

    # The reset margin trains the same set point as before
    cfg0, cfg1 = cfg_words(bench.cfg)
    await env.set_cat_config(cfg0, cfg1)
    await env.set_usable(0xF)
    bench.expected.pop(TARGET, None)
    await bench.train(TARGET)
    await bench.switch(TARGET)
    await ClockCycles(dut.clk, 1000)
    await bench.finish()

