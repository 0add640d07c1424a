# =============================================================================
# test_irq.py : interrupt sources and their logs at the top
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from pdm_tb import env as tb
from pdm_tb import eye, spec
from pdm_tb.env import TopEnv, run_random
from pdm_tb.phy import FreqBehaviour
from pdm_tb.refmodel import RESP_DECERR, RESP_OKAY, device_size, encode

from test_regmap import ALL, Problems, by_name, parse_header, register_map

HEADER = parse_header()
REGS = by_name(register_map(HEADER))
IRQ_W = HEADER["PDM_IRQ_W"]
IRQ_ALL = (1 << IRQ_W) - 1


def irq_bit(name):
    return 1 << HEADER[f"PDM_IRQ_{name}"]


def reg(name):
    return REGS[name].offset


def field(value, name):
    """Field of a register value by its header name, shifted down."""
    mask = HEADER[f"PDM_{name}_MASK"]
    return (value & mask) >> HEADER[f"PDM_{name}"]


def signed8(value):
    value &= 0xFF
    return value - 0x100 if value & 0x80 else value


def rank_bytes(word):
    return [word >> (8 * index) & 0xFF for index in range(4)]


# Short sweep of the training engine and switch time-outs of three ticks
SHORT_CFG0 = 4 | 124 << 8 | 15 << 16 | 15 << 20 | 4 << 24
SHORT_CFG1 = 4 | 2 << 8 | 2 << 16 | 16 << 24
SHORT = 3


# -----------------------------------------------------------------------------
# Raise, mask and clear
# -----------------------------------------------------------------------------
class IrqCheck:
    def __init__(self, env, problems):
        self.env = env
        self.problems = problems

    async def arm(self, bit, enabled):
        """Clear every status bit and enable only bit, or every bit but bit."""
        env = self.env
        await env.write_reg(reg("IRQ_STATUS"), ALL)
        enable = bit if enabled else IRQ_ALL & ~bit
        await env.write_reg(reg("IRQ_ENABLE"), enable)
        return enable

    async def pin(self):
        await ClockCycles(self.env.dut.clk, 2)
        return int(self.env.dut.irq.value)

    async def raised(self, bit, enabled, where, wait=None, limit=400_000):
        """Status bit set by its event, irq as enable and status give it,
        and a W1C write that clears the bit."""
        env = self.env
        start = env.cycle()
        status = await env.read_reg(reg("IRQ_STATUS"))
        while wait is not None and not status & bit:
            if env.cycle() - start > limit:
                break
            await ClockCycles(env.dut.clk, wait)
            status = await env.read_reg(reg("IRQ_STATUS"))
        if not self.problems.check(status & bit, f"{where}: IRQ_STATUS "
                                   f"{status:#x} without {bit:#x}"):
            return False
        enable = await env.read_reg(reg("IRQ_ENABLE"))
        level = await self.pin()
        status = await env.read_reg(reg("IRQ_STATUS"))
        want = int(bool(status & enable))
        if enabled:
            self.problems.check(level == 1, f"{where}: irq low with {bit:#x} "
                                f"raised and enabled")
        else:
            self.problems.check(level == want, f"{where}: irq {level} with "
                                f"{bit:#x} masked, IRQ_STATUS {status:#x} "
                                f"IRQ_ENABLE {enable:#x}")

            # Other bits raised by the same event are masked as well, so irq
            # must be low, and enabling the bit alone must raise it
            others = IRQ_ALL & ~status
            await env.write_reg(reg("IRQ_ENABLE"), others)
            level = await self.pin()
            self.problems.check(level == 0, f"{where}: irq high with IRQ_STATUS "
                                f"{status:#x} and IRQ_ENABLE {others:#x}")
            await env.write_reg(reg("IRQ_ENABLE"), others | bit)
            level = await self.pin()
            self.problems.check(level == 1, f"{where}: irq low once {bit:#x} "
                                "is enabled")
            await env.write_reg(reg("IRQ_ENABLE"), enable)
        await env.write_reg(reg("IRQ_STATUS"), bit)
        status = await env.read_reg(reg("IRQ_STATUS"))
        self.problems.check(not status & bit, f"{where}: IRQ_STATUS {status:#x} "
                            f"keeps {bit:#x} after W1C")
        level = await self.pin()
        self.problems.check(level == int(bool(status & enable)),
                            f"{where}: irq {level} after W1C, IRQ_STATUS "
                            f"{status:#x}")
        return True

    async def quiet(self, bit, where):
        status = await self.env.read_reg(reg("IRQ_STATUS"))
        self.problems.check(not status & bit, f"{where}: IRQ_STATUS "
                            f"{status:#x} raised {bit:#x}")
        return not status & bit


async def irq_env(dut, seed=1, watchdog=2_000_000, **options):
    env = TopEnv(dut, seed=seed, **options)
    await env.bring_up(watchdog=watchdog)
    problems = Problems()
    return env, problems, IrqCheck(env, problems)


# -----------------------------------------------------------------------------
# INIT_DONE
# -----------------------------------------------------------------------------
@cocotb.test()
async def irq_init_done(dut):
    env = TopEnv(dut)
    await env.start(watchdog=1_000_000)
    problems = Problems()
    check = IrqCheck(env, problems)
    bit = irq_bit("INIT_DONE")

    await env.program()
    await check.arm(bit, True)
    level = await check.pin()
    problems.check(level == 0, "irq high before initialization")

    # A second INIT_START right behind the first finds the sequence busy
    mrws = [phy.commands["MRW"] for phy in env.phys]
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    await check.raised(bit, True, "first initialization", wait=64)
    first = [phy.commands["MRW"] - count for phy, count in zip(env.phys, mrws)]
    status = await env.read_reg(reg("IRQ_STATUS"))
    problems.check(status & irq_bit("INIT_REFUSED"), f"IRQ_STATUS {status:#x}: "
                   "INIT_START written twice back to back, no INIT_REFUSED")

    # A second initialization with every port and channel idle
    await env.quiesce()
    await check.arm(bit, False)
    mrws = [phy.commands["MRW"] for phy in env.phys]
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    await check.raised(bit, False, "second initialization", wait=64)
    second = [phy.commands["MRW"] - count for phy, count in zip(env.phys, mrws)]
    status = await env.read_reg(tb.REG_STATUS)
    problems.check(status & tb.STATUS_INIT_DONE and
                   not status & tb.STATUS_INIT_BUSY,
                   f"STATUS {status:#x} after the second initialization")
    await check.quiet(irq_bit("INIT_REFUSED"), "second initialization")
    problems.check(first == second and min(second) > 0,
                   f"MRWs per channel {first} for the first initialization, "
                   f"{second} for the second")

    await env.ports[0].write(0x40, [(0x1234, 0xFFFF)] * 4)
    await env.ports[1].read(0x40, 3)
    await env.finish()
    problems.finish("INIT_DONE")


# -----------------------------------------------------------------------------
# DECERR
# -----------------------------------------------------------------------------
@cocotb.test()
async def irq_decerr(dut):
    env, problems, check = await irq_env(dut, row_bits=14, two_ranks=False)
    bit = irq_bit("DECERR")
    size = device_size(14, False)
    cases = [(True, 2, True, size + 0x1040), (False, 1, False, 0xFFFF_FF80)]
    count = 0
    for enabled, port, write, address in cases:
        where = f"{'write' if write else 'read'} {address:#x} port {port}"
        await check.arm(bit, enabled)
        if write:
            request = await env.ports[port].write(
                address, [(env.rng.getrandbits(128), 0xFFFF)] * 4, awid=3)
            problems.check(request.resp == RESP_DECERR, f"{where}: BRESP "
                           f"{request.resp}")
        else:
            request = await env.ports[port].read(address, 3, arid=3)
            problems.check(request.resp == [RESP_DECERR] * 4, f"{where}: RRESP "
                           f"{request.resp}")
        count += 1
        await check.raised(bit, enabled, where)
        logged = await env.read_reg(reg("DECERR_ADDR"))
        info = await env.read_reg(reg("DECERR_INFO"))
        got = (field(info, "DECERR_PORT"), field(info, "DECERR_WRITE"),
               field(info, "DECERR_COUNT"))
        problems.check(logged == address, f"{where}: DECERR_ADDR {logged:#x}")
        problems.check(got == (port, int(write), count),
                       f"{where}: DECERR_INFO {info:#x}, expected port {port} "
                       f"write {int(write)} count {count}")

    # A line below the size raises nothing
    await check.arm(bit, True)
    request = await env.ports[0].read(size - 0x40, 3)
    problems.check(request.resp == [RESP_OKAY] * 4, "last line below the size")
    await check.quiet(bit, "read below the size")
    await env.finish()
    problems.finish("DECERR")


# -----------------------------------------------------------------------------
# MR4
# -----------------------------------------------------------------------------
def mr4_word(codes):
    return sum(spec.decode_ref_rate(code) << (4 * index)
               for index, code in enumerate(codes))


@cocotb.test()
async def irq_mr4(dut):
    env, problems, check = await irq_env(dut)
    bit = irq_bit("MR4")
    interval = spec.timing_registers(env.sp)["MR4_INTERVAL"]
    settle = 3 * interval + 200
    await ClockCycles(dut.clk, settle)

    steps = [(True, [5, 3, 3, 3]), (False, [5, 3, 3, 6]), (True, [3, 3, 3, 3])]
    for enabled, codes in steps:
        where = f"device codes {codes}"
        await check.arm(bit, enabled)
        for channel, device in enumerate(env.devices):
            for rank in range(2):
                device.set_temperature(codes[2 * channel + rank], rank=rank)
        await ClockCycles(dut.clk, settle)
        status = await env.read_reg(tb.REG_MR4_STATUS)
        problems.check(status == mr4_word(codes), f"{where}: MR4_STATUS "
                       f"{status:#06x}, expected {mr4_word(codes):#06x}")
        await check.raised(bit, enabled, where)

    # Unchanged rates raise nothing
    await ClockCycles(dut.clk, settle)
    await check.quiet(bit, "rates unchanged")
    await env.finish()
    problems.finish("MR4")


# -----------------------------------------------------------------------------
# ECC_CE, ECC_UE and their logs
# -----------------------------------------------------------------------------
async def ecc_env(dut, seed):
    env, problems, check = await irq_env(dut, seed=seed)
    await env.set_ecc(True)
    return env, problems, check


async def ecc_logs(env, channel):
    return {
        "count": await env.read_reg(reg(f"ECC_COUNT{channel}")),
        "first": (await env.read_reg(reg(f"ECC_FIRST_ADDR{channel}")),
                  await env.read_reg(reg(f"ECC_FIRST_INFO{channel}"))),
        "ce": (await env.read_reg(tb.REG_ECC_CE_ADDR[channel]),
               await env.read_reg(tb.REG_ECC_CE_INFO[channel])),
        "ue": (await env.read_reg(tb.REG_ECC_UE_ADDR[channel]),
               await env.read_reg(tb.REG_ECC_UE_INFO[channel])),
    }


def line_field(channel, rank, bank, row, column):
    return column | row << 5 | bank << 21 | rank << 24


@cocotb.test()
async def irq_ecc_ce_ue(dut):
    env, problems, check = await ecc_env(dut, seed=31)
    rng = env.rng
    valid = 1 << HEADER["PDM_ECC_INFO_VALID"]
    ue_flag = 1 << HEADER["PDM_ECC_INFO_UE"]
    places = [(1, 0, 3, 0x0456, 9), (0, 1, 6, 0x0789, 30),
              (1, 1, 2, 0x0ABC, 3), (0, 0, 7, 0x0DEF, 17)]
    lines = [encode(*place) for place in places]
    for address in lines:
        await env.ports[0].write(address, [(rng.getrandbits(128), 0xFFFF)
                                           for _ in range(4)])
    await env.quiesce()

    # Corrected word, enabled then masked
    first = {}
    for enabled, index, word, bit_index in ((True, 0, 5, 13), (False, 1, 2, 60)):
        address = lines[index]
        channel = places[index][0]
        where = f"corrected word {word} of line {address:#x}"
        await check.arm(irq_bit("ECC_CE"), enabled)
        env.model.clear_ecc_irq()
        env.inject_data(address, word, [bit_index])
        read = await env.ports[1].read(address, 3)
        problems.check(read.resp == [RESP_OKAY] * 4, f"{where}: RRESP {read.resp}")
        await env.quiesce()
        await env.check_ecc(channels=(channel,))
        await check.raised(irq_bit("ECC_CE"), enabled, where)
        await check.quiet(irq_bit("ECC_UE"), where)
        logs = await ecc_logs(env, channel)
        problems.check(logs["ce"][0] == line_field(*places[index]),
                       f"{where}: ECC_CE_ADDR{channel} {logs['ce'][0]:#x}")
        problems.check(field(logs["ce"][1], "ECC_INFO_WORD") == word,
                       f"{where}: ECC_CE_INFO{channel} {logs['ce'][1]:#x}")
        problems.check(logs["first"] == (logs["ce"][0], logs["ce"][1] | valid),
                       f"{where}: ECC_FIRST{channel} ({logs['first'][0]:#x}, "
                       f"{logs['first'][1]:#x}), expected the corrected word")
        first[channel] = logs["first"]

    # Uncorrectable word, enabled then masked, leaves the first log alone
    for enabled, index, word in ((True, 2, 4), (False, 3, 7)):
        address = lines[index]
        channel = places[index][0]
        where = f"uncorrectable word {word} of line {address:#x}"
        await check.arm(irq_bit("ECC_UE"), enabled)
        env.model.clear_ecc_irq()
        env.inject_data(address, word, [0, 33])
        read = await env.ports[2].read(address, 3)
        await env.quiesce()
        await env.check_ecc(channels=(channel,))
        await check.raised(irq_bit("ECC_UE"), enabled, where)
        await check.quiet(irq_bit("ECC_CE"), where)
        logs = await ecc_logs(env, channel)
        problems.check(logs["ue"][0] == line_field(*places[index]),
                       f"{where}: ECC_UE_ADDR{channel} {logs['ue'][0]:#x}")
        problems.check(field(logs["ue"][1], "ECC_INFO_WORD") == word,
                       f"{where}: ECC_UE_INFO{channel} {logs['ue'][1]:#x}")
        problems.check(logs["first"] == first[channel],
                       f"{where}: ECC_FIRST{channel} changed to "
                       f"({logs['first'][0]:#x}, {logs['first'][1]:#x})")

        # After a clear of the counts the same error is the first one
        await env.write_reg(reg(f"ECC_COUNT{channel}"), 0)
        env.model.clear_ecc_irq()
        read = await env.ports[3].read(address, 3)
        await env.quiesce()
        logs = await ecc_logs(env, channel)
        problems.check(logs["count"] == 1 << 16, f"{where}: ECC_COUNT{channel} "
                       f"{logs['count']:#x} after a clear and one more read")
        problems.check(logs["first"] == (logs["ue"][0], logs["ue"][1] | valid
                                         | ue_flag),
                       f"{where}: ECC_FIRST{channel} ({logs['first'][0]:#x}, "
                       f"{logs['first'][1]:#x}) after a clear, expected the "
                       "uncorrectable word")
    await env.finish()
    problems.finish("ECC_CE and ECC_UE")


# -----------------------------------------------------------------------------
# ECC_LIMIT
# -----------------------------------------------------------------------------
@cocotb.test()
async def irq_ecc_limit(dut):
    env, problems, check = await ecc_env(dut, seed=32)
    rng = env.rng
    bit = irq_bit("ECC_LIMIT")
    address = encode(0, 0, 4, 0x0333, 12)
    await env.ports[0].write(address, [(rng.getrandbits(128), 0xFFFF)
                                       for _ in range(4)])
    await env.quiesce()

    # A full write before every injection repairs the line, so each read
    # reports only the words injected for it
    async def corrected(words):
        await env.ports[0].write(address, [(rng.getrandbits(128), 0xFFFF)
                                           for _ in range(4)])
        await env.quiesce()
        for word in words:
            env.inject_data(address, word, [rng.randrange(64)])
        await env.ports[1].read(address, 3)
        await env.quiesce()
        return await env.read_reg(reg("ECC_COUNT0")) & 0xFFFF

    # LIMIT 0 never raises it
    await check.arm(bit, True)
    await env.write_reg(reg("ECC_CE_LIMIT"), 0)
    count = await corrected([1])
    count = await corrected([6])
    problems.check(count == 2, f"ECC_COUNT0 CE {count} after two corrected words")
    await check.quiet(bit, "LIMIT 0")

    # Below the limit nothing, at the limit raised
    await env.write_reg(reg("ECC_CE_LIMIT"), 4)
    count = await corrected([3])
    await check.quiet(bit, f"count {count} below LIMIT 4")
    count = await corrected([0])
    problems.check(count == 4, f"ECC_COUNT0 CE {count}, expected 4")
    await check.raised(bit, True, "count reaches LIMIT 4")

    # Masked, and passed in one beat that carries two corrected words
    await env.write_reg(reg("ECC_COUNT0"), 0)
    await check.arm(bit, False)
    await env.write_reg(reg("ECC_CE_LIMIT"), 2)
    count = await corrected([7])
    await check.quiet(bit, f"count {count} below LIMIT 2")
    count = await corrected([2, 3])
    problems.check(count == 3, f"ECC_COUNT0 CE {count}, expected 3")
    await check.raised(bit, False, "count passes LIMIT 2 by two")

    # Channel 1 has its own count
    await check.arm(bit, True)
    await env.write_reg(reg("ECC_CE_LIMIT"), 1)
    other = encode(1, 1, 1, 0x0222, 5)
    await env.ports[0].write(other, [(rng.getrandbits(128), 0xFFFF)
                                     for _ in range(4)])
    await env.quiesce()
    env.inject_data(other, 4, [9])
    await env.ports[2].read(other, 3)
    await env.quiesce()
    await check.raised(bit, True, "channel 1 count reaches LIMIT 1")
    await env.finish()
    problems.finish("ECC_LIMIT")


# -----------------------------------------------------------------------------
# Switch outcomes
# -----------------------------------------------------------------------------
async def switch_outcome(env, target, behaviours=(), limit=400_000):
    if behaviours:
        env.freq.plan(*behaviours)
    await env.request_switch(target)
    return tb.fsw_status_fields(await env.wait_switch(limit=limit, rise=16))


def abort_log(value):
    return (field(value, "FSW_ABORT_STEP"), field(value, "FSW_ABORT_TARGET"),
            field(value, "FSW_ABORT_CAUSE"), field(value, "FSW_ABORT_COUNT"))


@cocotb.test()
async def irq_fsw_done_abort_refused(dut):
    env, problems, check = await irq_env(dut, seed=41)
    await env.set_switch_timeouts(ack=SHORT, ready=SHORT, withdraw=SHORT)

    # FSW_DONE
    for enabled, target in ((True, 1), (False, 3)):
        where = f"switch to SP{target}"
        await check.arm(irq_bit("FSW_DONE"), enabled)
        fields = await switch_outcome(env, target)
        problems.check(fields["done"] and fields["last_target"] == target,
                       f"{where}: FSW_STATUS {fields}")
        await check.raised(irq_bit("FSW_DONE"), enabled, where)

    # FSW_ABORT with no PHY ready, and its log
    aborts = 0
    for enabled, target in ((True, 0), (False, 2)):
        where = f"switch to SP{target} without ready"
        await check.arm(irq_bit("FSW_ABORT"), enabled)
        fields = await switch_outcome(env, target, [FreqBehaviour(ready=False)])
        aborts += 1
        problems.check(fields["aborted"] and fields["abort_step"]
                       == tb.ABORT_STEP_READY, f"{where}: FSW_STATUS {fields}")
        await check.raised(irq_bit("FSW_ABORT"), enabled, where)
        await check.quiet(irq_bit("FSW_DONE") | irq_bit("FSW_FATAL"), where)
        log = abort_log(await env.read_reg(reg("FSW_ABORT_LOG")))
        want = (tb.ABORT_STEP_READY, target, tb.ABORT_CAUSE_TIMEOUT, aborts)
        problems.check(log == want, f"{where}: FSW_ABORT_LOG (step, target, "
                       f"cause, count) {log}, expected {want}")
        status = await env.read_reg(tb.REG_STATUS)
        problems.check((status >> tb.STATUS_CUR_SP_LSB) & 3 == 3,
                       f"{where}: STATUS {status:#x} not back at SP3")

    # A switch that completes keeps the abort log
    fields = await switch_outcome(env, 1)
    problems.check(fields["done"], f"switch to SP1 after the aborts: {fields}")
    log = abort_log(await env.read_reg(reg("FSW_ABORT_LOG")))
    problems.check(log[3] == aborts, f"FSW_ABORT_LOG {log} after a good switch")

    # FSW_REFUSED for a target whose USABLE bit is clear
    await env.set_usable(0xF & ~(1 << 2))
    for enabled in (True, False):
        where = "switch to SP2 with USABLE clear"
        await check.arm(irq_bit("FSW_REFUSED"), enabled)
        requests = len(env.freq.records)
        fields = await switch_outcome(env, 2)
        problems.check(fields["refused"] and not fields["busy"],
                       f"{where}: FSW_STATUS {fields}")
        problems.check(len(env.freq.records) == requests,
                       f"{where}: request reached the PHY")
        await check.raised(irq_bit("FSW_REFUSED"), enabled, where)
        await check.quiet(irq_bit("FSW_DONE") | irq_bit("FSW_ABORT"), where)
    await env.set_usable(0xF)
    await env.finish()
    problems.finish("FSW_DONE, FSW_ABORT and FSW_REFUSED")


@cocotb.test()
async def irq_fsw_fatal(dut):
    env, problems, check = await irq_env(dut, seed=42)
    bit = irq_bit("FSW_FATAL")
    for enabled in (True, False):
        where = f"no ready on the way to SP0 nor on the return ({enabled=})"
        await env.set_switch_timeouts(ack=SHORT, ready=SHORT, withdraw=SHORT)
        await check.arm(bit, enabled)
        fields = await switch_outcome(env, 0, [FreqBehaviour(ready=False),
                                               FreqBehaviour(ready=False)])
        problems.check(fields["fatal"] and fields["fatal_step"]
                       == tb.FATAL_STEP_READY, f"{where}: FSW_STATUS {fields}")
        await check.raised(bit, enabled, where)
        log = await env.read_reg(reg("FSW_FATAL_LOG"))
        got = (field(log, "FSW_FATAL_STEP"), field(log, "FSW_FATAL_SP"),
               field(log, "FSW_FATAL_ABORT_STEP"), field(log, "FSW_FATAL_VALID"))
        want = (tb.FATAL_STEP_READY, env.freq.current_sp, tb.ABORT_STEP_READY, 1)
        problems.check(got == want, f"{where}: FSW_FATAL_LOG (step, sp, abort "
                       f"step, valid) {got}, expected {want}")

        # Reset recovers and clears the logs
        await env.reset()
        for name in ("FSW_FATAL_LOG", "FSW_ABORT_LOG"):
            value = await env.read_reg(reg(name))
            problems.check(value == 0, f"{name} {value:#x} after reset")
        await env.program()
        await env.initialize()
    await env.finish()
    problems.finish("FSW_FATAL")


# -----------------------------------------------------------------------------
# CAT_DONE and CAT_FAIL
# -----------------------------------------------------------------------------
def fail_log(value):
    return {"sp": field(value, "CAT_FAIL_SP"), "chan": field(value, "CAT_FAIL_CHAN"),
            "rank": field(value, "CAT_FAIL_RANK"),
            "retry": field(value, "CAT_FAIL_RETRY"),
            "count": field(value, "CAT_FAIL_COUNT")}


@cocotb.test()
async def irq_cat_done_fail(dut):
    env = TopEnv(dut, seed=51)
    for rank in range(2):
        env.set_eye(2, 0, rank, eye.ClosedEye())
    await env.bring_up(watchdog=8_000_000)
    problems = Problems()
    check = IrqCheck(env, problems)
    await env.set_cat_config(SHORT_CFG0, SHORT_CFG1)

    # CAT_DONE with open eyes
    for enabled, target in ((True, 0), (False, 1)):
        where = f"training SP{target}"
        await check.arm(irq_bit("CAT_DONE"), enabled)
        await env.start_training(target)
        status = await env.wait_training()
        problems.check(status["seen_busy"], f"{where}: BUSY never seen")
        results = await env.read_training(target)
        problems.check(all(r["trained"] for r in results),
                       f"{where}: results {results}")
        await check.raised(irq_bit("CAT_DONE"), enabled, where)
        await check.quiet(irq_bit("CAT_FAIL"), where)
    log = await env.read_reg(reg("CAT_FAIL_LOG"))
    problems.check(log == 0, f"CAT_FAIL_LOG {log:#x} with no failed attempt")

    # CAT_FAIL with the eyes of channel 0 closed at SP2. Each failed rank
    # takes two attempts, and the log holds the last one.
    attempts = 0
    for enabled in (True, False):
        where = f"training SP2 with channel 0 closed ({enabled=})"
        await check.arm(irq_bit("CAT_FAIL"), enabled)
        await env.start_training(2)
        await env.wait_training()
        results = await env.read_training(2)
        failed = [index for index, r in enumerate(results) if r["failed"]]
        problems.check(0 in failed and all(index < 2 for index in failed),
                       f"{where}: FAILED per index {failed}")
        trained = [2] + ([3] if 1 in failed else [])
        problems.check(all(results[index]["trained"] for index in trained),
                       f"{where}: channel 1 results {results[2:]}")
        await check.raised(irq_bit("CAT_FAIL"), enabled, where)
        await check.quiet(irq_bit("CAT_DONE"), where)
        attempts += 2 * len(failed)
        got = fail_log(await env.read_reg(reg("CAT_FAIL_LOG")))
        want = {"sp": 2, "chan": 0b01, "rank": max(failed, default=0),
                "retry": 1, "count": attempts}
        problems.check(got == want, f"{where}: CAT_FAIL_LOG {got}, expected {want}")
        usable = await env.read_usable()
        problems.check(not usable >> 2 & 1, f"{where}: USABLE {usable:#x}")
        env.fsw_usable = usable
    await env.finish()
    problems.finish("CAT_DONE and CAT_FAIL")


# -----------------------------------------------------------------------------
# REF_NEAR and the debt registers
# -----------------------------------------------------------------------------
class DebtWatch:
    """REF_DEBT sampled while traffic runs, per rank."""

    def __init__(self, env, problems, postpone):
        self.env = env
        self.problems = problems
        self.postpone = postpone
        self.peak = [None] * 4
        self.samples = 0

    async def sample(self, cycles, step=48):
        env = self.env
        end = env.cycle() + cycles
        while env.cycle() < end:
            word = await env.read_reg(reg("REF_DEBT"))
            self.samples += 1
            for index, value in enumerate(rank_bytes(word)):
                debt = signed8(value)
                self.problems.check(debt <= self.postpone,
                                    f"REF_DEBT {word:#010x}: index {index} "
                                    f"debt {debt} above POSTPONE {self.postpone}")
                if self.peak[index] is None or debt > self.peak[index]:
                    self.peak[index] = debt
            await ClockCycles(env.dut.clk, step)

    async def check_max(self, where):
        word = await self.env.read_reg(reg("REF_DEBT_MAX"))
        for index, value in enumerate(rank_bytes(word)):
            seen = self.peak[index]
            self.problems.check(value < 0x80 and value >= max(seen or 0, 0),
                                f"{where}: REF_DEBT_MAX {word:#010x} index "
                                f"{index} {value}, a debt of {seen} was seen")
        return rank_bytes(word)


def one_rank_traffic(env, rng, count):
    """Row misses on every bank of channel 0 rank 0 from all four ports."""
    tasks = []
    for port in range(4):
        lines = [encode(0, 0, bank, rng.randrange(0x4000), rng.randrange(32))
                 for bank in range(8) for _ in range(count)]
        rng.shuffle(lines)

        async def feed(port=port, lines=lines):
            driver = env.ports[port]
            pending = []
            for address in lines:
                if rng.random() < 0.5:
                    pending.append(driver.write_nowait(
                        address, [(rng.getrandbits(128), 0xFFFF)] * 4,
                        awid=port))
                else:
                    pending.append(driver.read_nowait(address, 3, arid=port))
                while len(pending) > 8:
                    await pending.pop(0).done.wait()
            for request in pending:
                await request.done.wait()
        tasks.append(cocotb.start_soon(feed()))
    return tasks


@cocotb.test()
async def irq_ref_near(dut):
    env, problems, check = await irq_env(dut, seed=61, watchdog=4_000_000)
    rng = random.Random(61)
    bit = irq_bit("REF_NEAR")
    postpone = (await env.read_reg(tb.REG_REF_CFG)) & 0x7F
    watch = DebtWatch(env, problems, postpone)
    await env.preload(0x0100_0000, 0x1000)

    # LEVEL 0 never raises it, nor a level above POSTPONE
    for level in (0, postpone + 8):
        where = f"LEVEL {level}"
        await env.write_reg(reg("REF_ALARM"), level)
        await check.arm(bit, True)
        tasks = one_rank_traffic(env, rng, 12)
        await watch.sample(12_000)
        for task in tasks:
            await task
        await check.quiet(bit, where)
    peaks = await watch.check_max("after the quiet levels")
    env.log.info("REF_DEBT peaks %s, REF_DEBT_MAX %s over %d samples",
                 watch.peak, peaks, watch.samples)

    # A level of twelve under traffic on one rank, then a level of thirteen
    # at the hot rate, masked. The boot set point refreshes all banks, so a
    # rank's debt climbs from below eight, where each burst of REFABs leaves
    # it, to URGENT, and only a level above eight is crossed from below.
    for enabled, level, code in ((True, 12, None), (False, 13, 7)):
        where = f"LEVEL {level}" + (f" at device code {code}" if code else "")
        await env.write_reg(reg("REF_ALARM"), 0)
        await env.write_reg(reg("REF_DEBT_MAX"), 0)
        watch.peak = [None] * 4
        if code is not None:
            env.set_temperature(code)
            interval = spec.timing_registers(env.sp)["MR4_INTERVAL"]
            await ClockCycles(dut.clk, 3 * interval + 200)
        await check.arm(bit, enabled)
        await env.write_reg(reg("REF_ALARM"), level)
        tasks = one_rank_traffic(env, rng, 16)
        await watch.sample(20_000)
        for task in tasks:
            await task
        peaks = await watch.check_max(where)
        reached = any(value >= level for value in peaks)
        if enabled:
            problems.check(reached, f"{where}: the traffic never took a debt "
                           f"to the level, REF_DEBT_MAX {peaks}")
        status = await env.read_reg(reg("IRQ_STATUS"))
        problems.check(bool(status & bit) == reached,
                       f"{where}: IRQ_STATUS {status:#x}, REF_DEBT_MAX "
                       f"{peaks} {'reaches' if reached else 'stays below'} "
                       f"the level")
        await env.write_reg(reg("REF_ALARM"), 0)
        if reached:
            await check.raised(bit, enabled, where)
        env.log.info("%s: REF_DEBT peaks %s, REF_DEBT_MAX %s", where,
                     watch.peak, peaks)
    await env.finish()
    problems.finish("REF_NEAR")


# -----------------------------------------------------------------------------
# INIT_REFUSED
# -----------------------------------------------------------------------------
@cocotb.test()
async def irq_init_refused(dut):
    env, problems, check = await irq_env(dut, seed=71, watchdog=4_000_000)
    bit = irq_bit("INIT_REFUSED")
    base, span = 0x0200_0000, 0x4000
    await env.preload(base, span)

    async def refused(where, enabled):
        mrws = [phy.commands["MRW"] for phy in env.phys]
        await check.arm(bit, enabled)
        await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
        status = await env.read_reg(tb.REG_STATUS)
        problems.check(not status & tb.STATUS_INIT_BUSY,
                       f"{where}: STATUS {status:#x} INIT_BUSY after a refusal")
        problems.check(status & tb.STATUS_INIT_DONE,
                       f"{where}: STATUS {status:#x} lost INIT_DONE")
        await check.raised(bit, enabled, where)
        await check.quiet(irq_bit("INIT_DONE"), where)
        for channel in range(2):
            problems.check(int(getattr(dut, f"phy{channel}_reset_n").value) == 1,
                           f"{where}: phy{channel}_reset_n low")
        return mrws

    # AXI traffic in flight on every port
    for enabled in (True, False):
        where = f"INIT_START under traffic ({enabled=})"
        tasks = [cocotb.start_soon(run_random(
            env, port, random.Random(700 + port + 10 * enabled), 150, base, span,
            limit=8)) for port in range(4)]
        await ClockCycles(dut.clk, 300)
        busy = [not port.idle() for port in env.ports]
        problems.check(any(busy), f"{where}: no request in flight")
        mrws = await refused(where, enabled)
        for task in tasks:
            await task
        await env.quiesce()
        now = [phy.commands["MRW"] for phy in env.phys]
        problems.check(now == mrws, f"{where}: MRW counts {mrws} became {now}, "
                       "something restarted")

    # A switch in progress
    await env.set_switch_timeouts()
    for enabled, target in ((True, 1), (False, 3)):
        where = f"INIT_START during a switch to SP{target} ({enabled=})"
        await env.request_switch(target)
        await ClockCycles(dut.clk, 4)
        fsw = await env.read_reg(tb.REG_FSW_STATUS)
        problems.check(fsw & tb.FSW_BUSY, f"{where}: FSW_STATUS {fsw:#x} not busy")
        await refused(where, enabled)
        fields = tb.fsw_status_fields(await env.wait_switch())
        problems.check(fields["done"] and fields["last_target"] == target,
                       f"{where}: switch outcome {fields}")
        status = await env.read_reg(tb.REG_STATUS)
        problems.check((status >> tb.STATUS_CUR_SP_LSB) & 3 == target,
                       f"{where}: STATUS {status:#x}")

    # Traffic after the refusals still completes against the model
    tasks = [cocotb.start_soon(run_random(env, port, random.Random(790 + port),
                                          60, base, span)) for port in range(4)]
    for task in tasks:
        await task
    await env.finish()
    problems.finish("INIT_REFUSED")
