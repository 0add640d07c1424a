# =============================================================================
# test_hunt_release.py : customer sequences beside the top-level lists
# =============================================================================

import random
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.triggers import (
    ClockCycles,
    Combine,
    FallingEdge,
    RisingEdge,
    Timer,
)

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE / "tests", HERE.parent):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from pdm_tb import env as tb  # noqa: E402
from pdm_tb import refmodel, spec  # noqa: E402
from pdm_tb.env import TopEnv, run_random  # noqa: E402
from pdm_tb.refmodel import BURST_FIXED, BURST_INCR, BURST_WRAP  # noqa: E402
from test_hunt import (  # noqa: E402
    ResponseRules,
    check_irq_pin,
    hunt_seed,
    random_ports,
    set_pauses,
)

REG_SCRUB_CTRL = 0x0A0
REG_SCRUB_INTERVAL = 0x0A4
REG_SCRUB_START = 0x0A8
REG_SCRUB_END = 0x0AC
REG_SCRUB_PASSES = 0x0B8
STATUS_SCRUB_ON = 1 << 9
IRQ_INIT_REFUSED = 1 << 13
IRQ_ECC_LIMIT = 1 << 11
REG_ECC_CE_LIMIT = 0x04C
REG_REF_DEBT = 0x0E0
REG_REF_DEBT_MAX = 0x0E4


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
class Feeder:
    """Requests of one port with at most limit in flight."""

    def __init__(self, env, port, limit=8):
        self.driver = env.ports[port]
        self.limit = limit
        self.pending = deque()

    async def room(self):
        while len(self.pending) >= self.limit:
            await self.pending.popleft().done.wait()

    async def write(self, address, beats, **options):
        await self.room()
        self.pending.append(self.driver.write_nowait(address, beats, **options))

    async def read(self, address, length, **options):
        await self.room()
        self.pending.append(self.driver.read_nowait(address, length, **options))

    async def done(self):
        while self.pending:
            await self.pending.popleft().done.wait()


async def read_back(env, regions, port=0):
    """Whole-line reads of every line of the regions, checked by the model."""
    feeder = Feeder(env, port)
    for base, span in regions:
        for address in range(base & ~0x3F, base + span, 0x40):
            await feeder.read(address, 3, arid=port)
    await feeder.done()


async def wait_status(env, mask, want, limit, label):
    start = env.cycle()
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        if status & mask == want:
            return status
        assert env.cycle() - start < limit, (
            f"{label}: STATUS {status:#x} after {limit} cycles")
        await ClockCycles(env.dut.clk, 8)


async def wait_rates(env, code, limit):
    want = 0
    for index in range(4):
        want |= spec.decode_ref_rate(code) << (4 * index)
    start = env.cycle()
    while True:
        status = await env.read_reg(tb.REG_MR4_STATUS)
        if status == want:
            return env.cycle() - start
        assert env.cycle() - start < limit, (
            f"MR4_STATUS {status:#06x}, expected {want:#06x} for code {code}")
        await ClockCycles(env.dut.clk, 32)


def check_switch(status, target, label):
    fields = tb.fsw_status_fields(status)
    assert fields["done"] and not fields["aborted"] and not fields["fatal"], (
        f"{label}: FSW_STATUS {status:#010x} {fields}")
    assert fields["last_target"] == target, f"{label}: {fields}"


# -----------------------------------------------------------------------------
# WRAP and FIXED at every size, sparse strobes across ECC words, ECC on
# -----------------------------------------------------------------------------
# Sixteen lines shared by every port, so that the words of one ECC line are
# merged from several ports at once
WRAP_BASE = 0x0900_0000
WRAP_SPAN = 0x400


async def start_again(env, dut, tries, gap):
    """Write INIT_START until it is accepted, as software would."""
    refusals = 0
    while True:
        start = env.cycle()
        await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
        status = await env.read_reg(tb.REG_STATUS)
        if status & tb.STATUS_INIT_BUSY:
            return start, refusals
        irq_status = await env.read_reg(tb.REG_IRQ_STATUS)
        assert irq_status & IRQ_INIT_REFUSED, (
            f"STATUS {status:#x}, IRQ_STATUS {irq_status:#x}: INIT_START "
            "neither accepted nor refused")
        await env.write_reg(tb.REG_IRQ_STATUS, IRQ_INIT_REFUSED)
        refusals += 1
        assert refusals < tries, (
            f"INIT_START with every port idle refused {refusals} times, "
            f"last STATUS {status:#x}")
        await ClockCycles(dut.clk, env.rng.randint(1, gap))


async def wrap_fixed_port(env, port, rng):
    feeder = Feeder(env, port, limit=6)
    bursts = []
    for size in range(5):
        nbytes = 1 << size
        for count in (2, 4, 8, 16):
            total = count * nbytes
            block = WRAP_BASE + rng.randrange(WRAP_SPAN // total) * total
            bursts.append((block + rng.randrange(count) * nbytes, count - 1,
                           size, BURST_WRAP))
        for _ in range(3):
            count = rng.randint(1, 16)
            address = WRAP_BASE + rng.randrange(WRAP_SPAN - 16)
            if rng.random() < 0.5:
                address &= ~(nbytes - 1)
            bursts.append((address, count - 1, size, BURST_FIXED))
    rng.shuffle(bursts)
    for index, (address, length, size, burst) in enumerate(bursts):
        beats = tb.random_beats(rng, address, length, size, burst, sparse=0.7,
                                empty=0.1)
        await feeder.write(address, beats, awid=index % 4, burst=burst,
                           size=size)
        # A read of the same bytes on another ID, in flight with the write
        await feeder.read(address, length, arid=(index + 1) % 4, burst=burst,
                          size=size)
    await feeder.done()


@cocotb.test()
async def release_wrap_fixed_sizes_ecc_sparse(dut):
    seed = hunt_seed(81)
    env = TopEnv(dut, seed=seed, sp=1)
    await env.bring_up(watchdog=1_200_000)
    await env.set_ecc(True)
    rules = ResponseRules(env)
    await env.preload(WRAP_BASE, WRAP_SPAN, 0)
    set_pauses(env, seed, 0.2)
    for phase in range(2):
        await Combine(*[cocotb.start_soon(wrap_fixed_port(
            env, port, random.Random(seed * 100 + 10 * phase + port)))
            for port in range(4)])
    await env.quiesce()
    await read_back(env, [(WRAP_BASE, WRAP_SPAN)])
    await env.check_ecc()
    status = await check_irq_pin(env)
    assert not status & (tb.IRQ_ECC_CE | tb.IRQ_ECC_UE), (
        f"IRQ_STATUS {status:#x}: ECC error raised with no error injected")
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Bursts ending at 4 KB edges, one ID on every port, reads between writes
# -----------------------------------------------------------------------------
EDGE_PAGES = [0x0900_0000, 0x0900_3000, 0x1357_F000, 0x2468_1000]


async def edge_port(env, port, rng):
    feeder = Feeder(env, port, limit=8)
    shared_id = 0x2A
    for step in range(40):
        page = rng.choice(EDGE_PAGES) + 0x1000
        size = rng.choice((0, 2, 3, 4, 4))
        nbytes = 1 << size
        room = min(256, 0x1000 // nbytes)
        count = rng.choice((1, 2, room, rng.randint(1, room)))
        address = page - count * nbytes
        if size and rng.random() < 0.3:
            address += rng.randrange(1, nbytes)
        length = count - 1
        if rng.random() < 0.5:
            beats = tb.random_beats(rng, address, length, size, BURST_INCR,
                                    sparse=0.3, empty=0.05)
            await feeder.write(address, beats, awid=shared_id, size=size)
        else:
            await feeder.read(address, length, arid=shared_id, size=size)

        # One line written and read on two IDs back to back, both in flight
        line = rng.choice(EDGE_PAGES) + 0x1000 - 0x40 * rng.randint(1, 4)
        beats = [(rng.getrandbits(128), rng.choice((tb.FULL_STROBE,
                                                    rng.getrandbits(16))))
                 for _ in range(4)]
        await feeder.write(line, beats, awid=step % 3)
        await feeder.read(line, 3, arid=3 + step % 3)
        await feeder.write(line + 0x10 * (step % 4), beats[:1],
                           awid=3 + step % 3)
        await feeder.read(line, 3, arid=step % 3)
    await feeder.done()


@cocotb.test()
async def release_4k_edges_shared_id_sp0_xor(dut):
    seed = hunt_seed(82)
    env = TopEnv(dut, seed=seed, sp=0, bank_xor=True)
    await env.bring_up(watchdog=1_500_000)
    rules = ResponseRules(env)
    for port, page in enumerate(EDGE_PAGES):
        await env.preload(page, 0x1000, port)
    set_pauses(env, seed, 0.3)
    await Combine(*[cocotb.start_soon(edge_port(
        env, port, random.Random(seed * 100 + port))) for port in range(4)])
    await env.quiesce()
    await read_back(env, [(page + 0xC00, 0x400) for page in EDGE_PAGES])
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Requests queued before INIT_START, a second INIT_START while busy
# -----------------------------------------------------------------------------
INIT_REGION = (0x0900_0000, 0x800)


@cocotb.test()
async def release_init_queued_second_start(dut):
    seed = hunt_seed(83)
    env = TopEnv(dut, seed=seed)
    await env.start(watchdog=900_000)
    await env.program()
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_INIT_DONE | IRQ_INIT_REFUSED)
    rules = ResponseRules(env)
    rng = random.Random(seed)

    # Writes and reads of every port wait in the ports for initialization
    base, span = INIT_REGION
    queued = []
    for port in range(4):
        for index in range(6):
            address = base + 0x40 * (4 * index + port)
            beats = [(rng.getrandbits(128), tb.FULL_STROBE) for _ in range(4)]
            queued.append(env.ports[port].write_nowait(address, beats,
                                                       awid=index % 2))
            queued.append(env.ports[port].read_nowait(address, 3,
                                                      arid=index % 2))
    await ClockCycles(dut.clk, 200)
    early = [r for r in queued if getattr(r, "aw_cycle", None) is not None or
             getattr(r, "ar_cycle", None) is not None]
    assert not early, f"{len(early)} requests accepted before INIT_START"

    # INIT_START, then two more while INIT_BUSY is high
    start = env.cycle()
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    status = await env.read_reg(tb.REG_STATUS)
    assert status & tb.STATUS_INIT_BUSY, f"STATUS {status:#x} without INIT_BUSY"
    await ClockCycles(dut.clk, env.init_reset + env.init_cke // 2)
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    status = await env.read_reg(tb.REG_IRQ_STATUS)
    assert status & IRQ_INIT_REFUSED, (
        f"IRQ_STATUS {status:#x}: INIT_START while INIT_BUSY not refused")
    assert int(dut.irq.value) == 1, "irq low with INIT_REFUSED enabled"
    await env.write_reg(tb.REG_IRQ_STATUS, IRQ_INIT_REFUSED)
    await wait_status(env, tb.STATUS_INIT_DONE | tb.STATUS_INIT_BUSY,
                      tb.STATUS_INIT_DONE, 400_000, "initialization")
    done = env.cycle()
    for request in queued:
        await request.done.wait()
    earliest = start + env.init_reset + env.init_cke + env.init_cmd
    first = min(getattr(r, "aw_cycle", None) or r.ar_cycle for r in queued)
    assert first >= earliest, (
        f"a queued request was accepted at cycle {first}, before the DRAM "
        f"could be ready at {earliest} (INIT_DONE seen at {done})")
    status = await check_irq_pin(env)
    assert status == tb.IRQ_INIT_DONE, f"IRQ_STATUS {status:#x}"
    env.log.info("first initialization: REF_DEBT %#010x, REF_DEBT_MAX %#010x",
                 await env.read_reg(REG_REF_DEBT),
                 await env.read_reg(REG_REF_DEBT_MAX))

    set_pauses(env, seed, 0.2)
    await random_ports(env, seed, [INIT_REGION] * 4, 80)
    await env.quiesce()

    # A second initialization with the ports and channels idle is accepted.
    # ECC stays on across it, and full-line writes presented right after the
    # start wait for it like the first ones.
    await env.zero_with_check_bytes(base, span)
    await env.set_ecc(True)
    await random_ports(env, seed + 1, [INIT_REGION] * 4, 40)
    await env.quiesce()
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_INIT_DONE)
    await env.write_reg(REG_REF_DEBT_MAX, 0)

    # Twice the CKE wait, as a longer wait than the minimum is legal. The
    # DRAM is in reset and takes no refresh, so the debt must start again
    # from the end of the sequence as after the first initialization.
    await env.write_reg(tb.REG_INIT_CKE, 2 * env.init_cke)

    # A refresh, ZQ or MR4 command in flight leaves a channel busy, which
    # refuses the start, so it is tried again as software would
    start, refusals = await start_again(env, dut, tries=20, gap=40)
    env.log.info("second INIT_START accepted at cycle %d after %d refusals",
                 start, refusals)
    queued = []
    for port in range(4):
        for index in range(4):
            address = base + 0x40 * (4 * index + port)
            beats = [(rng.getrandbits(128), tb.FULL_STROBE) for _ in range(4)]
            queued.append(env.ports[port].write_nowait(address, beats,
                                                       awid=index % 2))
    await wait_status(env, tb.STATUS_INIT_DONE | tb.STATUS_INIT_BUSY |
                      tb.STATUS_ECC_ON, tb.STATUS_INIT_DONE | tb.STATUS_ECC_ON,
                      400_000, "second initialization")
    for request in queued:
        await request.done.wait()
    first = min(r.aw_cycle for r in queued)
    ready = start + env.init_reset + 2 * env.init_cke + env.init_cmd
    assert first >= ready, (
        f"a write was accepted at cycle {first}, during the second "
        f"initialization started at {start}")
    debt = await env.read_reg(REG_REF_DEBT)
    worst = await env.read_reg(REG_REF_DEBT_MAX)
    postpone = (await env.read_reg(tb.REG_REF_CFG)) & 0x7F
    env.log.info("second initialization: REF_DEBT %#010x, REF_DEBT_MAX "
                 "%#010x", debt, worst)
    problems = []
    for rank in range(4):
        value = (worst >> (8 * rank)) & 0xFF
        if value > postpone:
            problems.append(f"REF_DEBT_MAX {worst:#010x} after the second "
                            f"initialization: rank {rank} at {value}, above "
                            f"POSTPONE {postpone}")
    status = await check_irq_pin(env)
    if status != tb.IRQ_INIT_DONE:
        problems.append(f"IRQ_STATUS {status:#x} after the second "
                        "initialization, expected INIT_DONE alone")
    await env.write_reg(tb.REG_INIT_CKE, env.init_cke)

    # Register problems are reported after this traffic has been checked. A
    # bound checker that fires during the sequence stops the run earlier.
    await env.preload(base, span, 1)
    await random_ports(env, seed + 2, [INIT_REGION] * 4, 60)
    await env.quiesce()
    await read_back(env, [INIT_REGION])
    await env.check_ecc()
    rules.check()
    await env.finish()
    assert not problems, "; ".join(problems)


# -----------------------------------------------------------------------------
# Rows left open across a second initialization
# -----------------------------------------------------------------------------
OPEN_ROW_COLUMNS = 4


def open_row_lines():
    """Lines of one row in every bank of both ranks of both channels."""
    lines = []
    for channel in range(2):
        for rank in range(2):
            for bank in range(8):
                row = 0x0123 + 0x111 * bank + 0x40 * rank
                for column in range(OPEN_ROW_COLUMNS):
                    lines.append(refmodel.encode(channel, rank, bank, row,
                                                 column))
    return lines


async def open_rows_pass(env, lines, rng, write, read):
    feeders = [Feeder(env, port) for port in range(4)]
    for index, address in enumerate(lines):
        feeder = feeders[index % 4]
        if write:
            beats = [(rng.getrandbits(128), tb.FULL_STROBE) for _ in range(4)]
            await feeder.write(address, beats, awid=index % 2)
        if read:
            await feeder.read(address, 3, arid=index % 2)
    for feeder in feeders:
        await feeder.done()


class OpenBanks:
    """Banks the device models hold open, sampled until RESET_n falls."""

    def __init__(self, env):
        self.env = env
        self.banks = []
        self.cycle = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        pins = (dut.phy0_reset_n, dut.phy1_reset_n)
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            if not all(int(pin.value) for pin in pins):
                return
            self.cycle = self.env.cycle()
            self.banks = [(channel, rank.index, index, bank.row)
                          for channel, device in enumerate(self.env.devices)
                          for rank in device.ranks
                          for index, bank in enumerate(rank.banks)
                          if bank.open]


@cocotb.test()
async def release_second_init_open_rows(dut):
    seed = hunt_seed(89)
    env = TopEnv(dut, seed=seed)
    await env.bring_up(watchdog=900_000)
    rules = ResponseRules(env)
    rng = random.Random(seed)
    lines = open_row_lines()

    # Write every line and read it back. A short last pass of one line per
    # bank reopens the rows, and the start follows its last response at once,
    # before refresh can close the banks. It is retried while a channel is
    # still busy.
    await open_rows_pass(env, lines, rng, write=True, read=False)
    await open_rows_pass(env, lines, rng, write=False, read=True)
    await open_rows_pass(env, lines[::OPEN_ROW_COLUMNS], rng, write=False,
                         read=True)
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_INIT_DONE)
    sampler = OpenBanks(env)
    start, refusals = await start_again(env, dut, tries=40, gap=8)
    await sampler.task
    before = [len(device.violations) for device in env.devices]
    assert sampler.banks, (
        f"no bank was open when RESET_n fell after the start at cycle {start}, "
        "so the case did not reach its condition")
    env.log.info("second INIT_START accepted at cycle %d after %d refusals, "
                 "%d banks open at cycle %d: %s", start, refusals,
                 len(sampler.banks), sampler.cycle, sampler.banks)

    # The DRAM reset closed every bank and left the data undefined, so the
    # same rows are written before they are read. The writes are presented
    # during the sequence and wait for INIT_DONE, so they reach the scheduler
    # at once. A RD, WR or PRE sent to a bank the reset closed is a bank state
    # error of the device model, which is counted from the fall of RESET_n.
    writes = cocotb.start_soon(open_rows_pass(env, lines, rng, write=True,
                                              read=False))
    await wait_status(env, tb.STATUS_INIT_DONE | tb.STATUS_INIT_BUSY,
                      tb.STATUS_INIT_DONE, 400_000, "second initialization")
    done = env.cycle()
    await writes
    await open_rows_pass(env, lines, rng, write=False, read=True)
    await env.drain()
    period = env.clock_period_ns()
    found = []
    kinds = Counter()
    for channel, device in enumerate(env.devices):
        for time, rule, text in device.violations[before[channel]:]:
            found.append(f"channel {channel} cycle {time / period:.0f}: "
                         f"{rule}: {text}")
            kinds[f"{rule}: {text.split()[0]}"] += 1
    assert not found, (
        f"second initialization started at cycle {start}, INIT_DONE seen at "
        f"{done}: {len(found)} device errors {dict(kinds)}, first {found[:4]}")
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Interrupt events while masked, then unmasked one at a time
# -----------------------------------------------------------------------------
class MaskedPin:
    """irq must stay low while IRQ_ENABLE is zero."""

    def __init__(self, env):
        self.env = env
        self.masked = True
        self.errors = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            if self.masked and int(self.env.dut.irq.value):
                if len(self.errors) < 4:
                    self.errors.append(f"cycle {self.env.cycle()}: irq high "
                                       "with IRQ_ENABLE zero")

    def check(self):
        self.task.cancel()
        assert not self.errors, "; ".join(self.errors)


@cocotb.test()
async def release_irq_masked_then_unmasked(dut):
    seed = hunt_seed(84)
    env = TopEnv(dut, seed=seed)
    await env.bring_up(watchdog=1_500_000)
    rules = ResponseRules(env)
    pin = MaskedPin(env)
    rng = random.Random(seed)
    await env.set_ecc(True)
    base, span = 0x0900_0000, 0x800
    await env.preload(base, span, 0)
    set_pauses(env, seed, 0.2)
    background = [cocotb.start_soon(run_random(
        env, port, random.Random(seed * 100 + port), 120, 0x2345_0000, 0x1000,
        limit=6)) for port in (2, 3)]

    # ECC_CE and ECC_UE
    env.inject_data(base + 0x40, 1, [rng.randrange(64)])
    env.inject_data(base + 0x80, 2, rng.sample(range(64), 2))
    for address in (base + 0x40, base + 0x80):
        await env.ports[0].read(address, 3, arid=1)

    # DECERR from the carve-out
    carve = refmodel.encode(1, 0, 2, 0xE000, 3)
    assert refmodel.in_carveout(carve)
    await env.ports[1].read(carve, 3, arid=2)

    # MR4, a switch done and a refused switch
    env.set_temperature(1)
    await wait_rates(env, 1, 60_000)
    check_switch(await env.switch(2), 2, "switch to SP2")
    await env.set_usable(0b0111)
    await env.request_switch(3)
    status = await env.wait_switch(rise=64)
    assert tb.fsw_status_fields(status)["refused"], f"FSW_STATUS {status:#x}"
    await env.set_usable(0xF)

    # INIT_START with a read held on R, so the port is not idle
    env.ports[0].r.set_pause_generator(iter(lambda: True, False))
    held = env.ports[0].read_nowait(base, 3, arid=3)
    while held.ar_cycle is None:
        await ClockCycles(dut.clk, 4)
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    await ClockCycles(dut.clk, 16)
    env.ports[0].r.clear_pause_generator()
    env.ports[0].r.pause = False
    await held.done.wait()
    for task in background:
        await task
    await env.quiesce()

    expected = (tb.IRQ_INIT_DONE | tb.IRQ_DECERR | tb.IRQ_MR4 | tb.IRQ_ECC_CE |
                tb.IRQ_ECC_UE | tb.IRQ_FSW_DONE | tb.IRQ_FSW_REFUSED |
                IRQ_INIT_REFUSED)
    status = await env.read_reg(tb.REG_IRQ_STATUS)
    assert status == expected, (
        f"IRQ_STATUS {status:#x} with every source masked, expected "
        f"{expected:#x}")
    assert (await env.read_reg(tb.REG_STATUS)) & tb.STATUS_INIT_DONE
    pin.check()
    await env.check_ecc()

    # One source at a time: the pin follows the enable, W1C clears it
    pending = status
    for bit in range(14):
        mask = 1 << bit
        if not pending & mask:
            continue
        await env.write_reg(tb.REG_IRQ_ENABLE, mask)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 1, (
            f"irq low with bit {bit} pending and enabled")
        await env.write_reg(tb.REG_IRQ_STATUS, mask)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 0, f"irq high after bit {bit} was cleared"
        pending &= ~mask
        status = await check_irq_pin(env)
        assert status == pending, (
            f"IRQ_STATUS {status:#x} after clearing bit {bit}, expected "
            f"{pending:#x}")

    # ECC_LIMIT rises only when a count crosses it, never on a write of the
    # limit at or below the count
    damaged = base + 0x40
    channel = (damaged >> 6) & 1
    await env.write_reg(tb.REG_IRQ_ENABLE, IRQ_ECC_LIMIT)
    for raise_limit in (0, 1, 2):
        count = (await env.read_reg(tb.REG_ECC_COUNT[channel])) & 0xFFFF
        await env.write_reg(REG_ECC_CE_LIMIT, count + raise_limit)
        await ClockCycles(dut.clk, 4)
        status = await check_irq_pin(env)
        assert not status & IRQ_ECC_LIMIT, (
            f"IRQ_STATUS {status:#x}: ECC_LIMIT raised by a write of "
            f"{count + raise_limit} with {count} corrected")
        for _ in range(raise_limit or 1):
            await env.ports[0].read(damaged, 3, arid=1)
        after = (await env.read_reg(tb.REG_ECC_COUNT[channel])) & 0xFFFF
        assert after == count + (raise_limit or 1), (
            f"ECC_COUNT{channel} corrected {after}, expected "
            f"{count + (raise_limit or 1)}")
        status = await check_irq_pin(env)
        crossed = raise_limit > 0
        assert bool(status & IRQ_ECC_LIMIT) == crossed, (
            f"IRQ_STATUS {status:#x}: count {count} to {after} with LIMIT "
            f"{count + raise_limit}, ECC_LIMIT expected {int(crossed)}")
        await env.write_reg(tb.REG_IRQ_STATUS, IRQ_ECC_LIMIT)
    await env.write_reg(REG_ECC_CE_LIMIT, 0)
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_ECC_CE)

    # The same events again, with everything enabled
    await env.write_reg(tb.REG_IRQ_ENABLE, expected)
    check_switch(await env.switch(3), 3, "switch back to SP3")
    status = await check_irq_pin(env)
    assert status == tb.IRQ_FSW_DONE, f"IRQ_STATUS {status:#x}"
    await env.write_reg(tb.REG_IRQ_STATUS, status)
    status = await check_irq_pin(env)
    assert status == 0, f"IRQ_STATUS {status:#x} after W1C of every bit"
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Timing registers of the running set point written under traffic
# -----------------------------------------------------------------------------
# Every spacing at one cycle and WL at its minimum of 2 would break the device
# rules and the write data timing at SP0 if they were taken while running.
FAST_WORDS = {0x00: 0x0101_0101, 0x04: 0x0101_0101, 0x08: 0x0101_0101,
              0x0C: 0x0101_0101, 0x10: 0x0101_0101, 0x14: 0x0001_0201,
              0x18: 0x0001}
CMD_MRW = 8
RUN_REGIONS = [(0x0900_0000, 0x2000), (0x0900_0000, 0x800),
               (0x3456_0000, 0x4000), (0x0900_1000, 0x1000)]


@cocotb.test()
async def release_running_sp_timing_writes(dut):
    seed = hunt_seed(85)
    env = TopEnv(dut, seed=seed, sp=0)
    await env.bring_up(watchdog=1_500_000)
    rules = ResponseRules(env)
    for port, (base, span) in enumerate(RUN_REGIONS):
        await env.preload(base, span, port)
    set_pauses(env, seed, 0.2)
    traffic = cocotb.start_soon(random_ports(env, seed, RUN_REGIONS, 150))
    await ClockCycles(dut.clk, 1000)
    block = tb.REG_SP_BASE
    original = {address - block: value for address, value in
                env.set_point_writes(0) if block <= address < block + 0x1C}
    for offset, value in FAST_WORDS.items():
        await env.write_reg(block + offset, value)
    for offset, value in FAST_WORDS.items():
        got = await env.read_reg(block + offset)
        assert got == value, f"SP0 word {offset:#x} reads {got:#x}"

    # A request for the running set point completes at once and sends no
    # command, so it must not load the words written above either
    env.watch_commands()
    mark = env.cycle()
    status = await env.switch(0, rise=64)
    check_switch(status, 0, "switch to the running SP0")
    writes = [c for c in env.commands if c[0] >= mark and c[2] == CMD_MRW]
    assert not writes, (f"{len(writes)} MRW sent for a request of the running "
                        f"set point, first at cycle {writes[0][0]}")
    env.command_task.cancel()
    await traffic
    await random_ports(env, seed + 2, RUN_REGIONS, 60)
    await env.quiesce()

    # Restored values are taken by the next switch into SP0
    for offset, value in original.items():
        await env.write_reg(block + offset, value)
    traffic = cocotb.start_soon(random_ports(env, seed + 1, RUN_REGIONS, 150))
    check_switch(await env.switch(2), 2, "switch to SP2")
    await ClockCycles(dut.clk, 2000)
    check_switch(await env.switch(0), 0, "switch back to SP0")
    await traffic
    await env.quiesce()
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Frequency switches requested during ECC mode changes, scrubber running
# -----------------------------------------------------------------------------
SCRUB_START = (3 << 21) | (0x0777 << 5)
SCRUB_END = (3 << 21) | (0x0778 << 5) | 31
MODE_REGIONS = [(0x0900_0000, 0x1000), (0x0900_0000, 0x400),
                (0x2345_0000, 0x1000), (0x0900_0800, 0x800)]


async def mode_change_with_switch(env, on, target, switch_first, seed):
    """ECC_CTRL.EN and a switch request back to back, traffic queued behind."""
    if switch_first:
        await env.request_switch(target)
        await env.write_reg(tb.REG_ECC_CTRL, int(on))
    else:
        await env.write_reg(tb.REG_ECC_CTRL, int(on))
        await env.request_switch(target)

    # The ports take no request while ECC_BUSY is high, so the traffic below
    # runs in the new mode
    env.model.set_ecc(on, env.cycle())
    status = await env.read_reg(tb.REG_STATUS)
    env.log.info("ECC %d and switch to SP%d requested, STATUS %#x", on, target,
                 status)
    traffic = cocotb.start_soon(random_ports(env, seed, MODE_REGIONS, 60))
    check_switch(await env.wait_switch(limit=300_000), target,
                 f"switch to SP{target}")
    await wait_status(env, tb.STATUS_ECC_ON | tb.STATUS_ECC_BUSY,
                      tb.STATUS_ECC_ON if on else 0, 300_000,
                      f"ECC {int(on)}")
    await traffic
    await env.quiesce()


@cocotb.test()
async def release_switch_during_ecc_change_scrub(dut):
    seed = hunt_seed(86)
    env = TopEnv(dut, seed=seed)
    await env.bring_up(watchdog=2_000_000)
    await env.set_ecc(True)
    rules = ResponseRules(env)
    for port, (base, span) in enumerate(MODE_REGIONS):
        await env.preload(base, span, port)
    await env.write_reg(REG_SCRUB_INTERVAL, 8)
    await env.write_reg(REG_SCRUB_START, SCRUB_START)
    await env.write_reg(REG_SCRUB_END, SCRUB_END)
    await env.write_reg(REG_SCRUB_CTRL, 1)
    set_pauses(env, seed, 0.2)

    # Dirty ECC lines, then ECC off with a switch requested during the flush
    await random_ports(env, seed, MODE_REGIONS, 60)
    await env.quiesce()
    status = await env.read_reg(tb.REG_STATUS)
    assert status & STATUS_SCRUB_ON, f"STATUS {status:#x} without SCRUB_ON"
    await mode_change_with_switch(env, False, 1, False, seed + 1)

    # Zero the regions and their check bytes, then ECC on requested during
    # a switch
    for base, span in MODE_REGIONS[:3]:
        await env.zero_with_check_bytes(base, span)
    await mode_change_with_switch(env, True, 0, True, seed + 2)
    passes = await env.read_reg(REG_SCRUB_PASSES)
    start = env.cycle()
    while await env.read_reg(REG_SCRUB_PASSES) == passes:
        assert env.cycle() - start < 200_000, (
            f"SCRUB_PASSES {passes:#x} did not move after the changes")
        await ClockCycles(dut.clk, 64)

    # EN off and on again while the first change is pending: ECC_BUSY stays
    # high until the second change is in force
    await env.write_reg(tb.REG_ECC_CTRL, 0)
    await env.write_reg(tb.REG_ECC_CTRL, 1)
    env.model.set_ecc(False, env.cycle())
    env.model.set_ecc(True, env.cycle())
    traffic = cocotb.start_soon(random_ports(env, seed + 4, MODE_REGIONS, 30))
    seen = []
    start = env.cycle()
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        seen.append(status & (tb.STATUS_ECC_ON | tb.STATUS_ECC_BUSY))
        if not status & tb.STATUS_ECC_BUSY:
            break
        assert env.cycle() - start < 100_000, f"STATUS {status:#x}"
    assert seen[-1] == tb.STATUS_ECC_ON, (
        f"ECC off and on: STATUS ECC bits {seen[-1]:#x} at the end")
    assert len(seen) > 1, "ECC_BUSY not seen after two changes of EN"
    await traffic
    await env.quiesce()

    # Back to SP3 with ECC on and both ports busy
    traffic = cocotb.start_soon(random_ports(env, seed + 3, MODE_REGIONS, 60))
    check_switch(await env.switch(3), 3, "switch to SP3")
    await traffic
    await env.quiesce()
    await env.write_reg(REG_SCRUB_CTRL, 0)
    await env.quiesce()
    await read_back(env, MODE_REGIONS)
    await env.check_ecc()
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# MR4 rate rising and falling under traffic, long idle, then a burst
# -----------------------------------------------------------------------------
# Device codes: 3 is 1x, 6 is the derated quarter rate, 1 the 4x interval
# and 2 the 2x interval
DERATE_WALK = [6, 3, 6, 1, 6, 2, 3, 6, 3]
SWING_REGIONS = [(0x0900_0000, 0x2000), (0x0900_0000, 0x800),
                 (0x2345_0000, 0x4_0000), (0x0900_1000, 0x1000)]


@cocotb.test()
async def release_derate_swings_idle_burst(dut):
    seed = hunt_seed(87)
    env = TopEnv(dut, seed=seed, sp=0)
    await env.bring_up(watchdog=2_500_000)
    rules = ResponseRules(env)
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_MR4)
    interval = spec.timing_registers(0)["MR4_INTERVAL"]
    for port, (base, span) in enumerate(SWING_REGIONS):
        await env.preload(base, min(span, 0x2000), port)
    set_pauses(env, seed, 0.15)
    for step, code in enumerate(DERATE_WALK):
        traffic = cocotb.start_soon(random_ports(
            env, seed * 10 + step, SWING_REGIONS, 25))
        env.set_temperature(code)
        await wait_rates(env, code, 3 * interval)
        status = await check_irq_pin(env)
        assert status & tb.IRQ_MR4, f"IRQ_STATUS {status:#x} without MR4"
        await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_MR4)
        await traffic

    # Idle across many refresh intervals at the quarter rate, then every
    # port at once
    env.set_temperature(6)
    await wait_rates(env, 6, 3 * interval)
    await env.quiesce()
    await env.write_reg(REG_REF_DEBT_MAX, 0)
    await ClockCycles(dut.clk, 30_000)
    debt = await env.read_reg(REG_REF_DEBT)
    set_pauses(env, seed, 0.0)
    await random_ports(env, seed + 99, SWING_REGIONS, 80)
    await env.quiesce()
    worst = await env.read_reg(REG_REF_DEBT_MAX)
    postpone = (await env.read_reg(tb.REG_REF_CFG)) & 0x7F
    for rank in range(4):
        value = (worst >> (8 * rank)) & 0xFF
        assert value <= postpone, (
            f"REF_DEBT_MAX {worst:#010x}: rank {rank} reached {value}, "
            f"above POSTPONE {postpone}")
    env.log.info("REF_DEBT_MAX %#010x, REF_DEBT before the burst %#010x",
                 worst, debt)
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# Reset at SP0 during an ECC mode change, traffic restarted after bring-up
# -----------------------------------------------------------------------------
RESET_REGIONS = [(0x0900_0000, 0x1000), (0x0900_0000, 0x400),
                 (0x2345_0000, 0x1000), (0x0900_0800, 0x800)]


async def pulse_reset(env, tasks):
    """Assert rst_n between edges, drop every request, release it."""
    dut = env.dut
    await Timer(round(env.clock_period_ns() * 1000 / 3), unit="ps")
    dut.rst_n.value = 0
    for task in tasks:
        task.cancel()
    env.abandon_traffic()
    await ClockCycles(dut.clk, 12)
    for channel in range(2):
        assert int(getattr(dut, f"phy{channel}_reset_n").value) == 0, (
            f"phy{channel}_reset_n high during reset")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4)
    assert env.freq.current_sp == env.sp, (
        f"the PHY clocks SP{env.freq.current_sp} after reset")


@cocotb.test()
async def release_reset_in_ecc_change_at_sp0(dut):
    seed = hunt_seed(88)
    env = TopEnv(dut, seed=seed)
    await env.bring_up(watchdog=2_000_000)
    await env.set_ecc(True)
    for port, (base, span) in enumerate(RESET_REGIONS):
        await env.preload(base, span, port)
    await env.write_reg(REG_SCRUB_INTERVAL, 4)
    await env.write_reg(REG_SCRUB_START, SCRUB_START)
    await env.write_reg(REG_SCRUB_END, SCRUB_END)
    await env.write_reg(REG_SCRUB_CTRL, 1)
    check_switch(await env.switch(0), 0, "switch to SP0")

    # Traffic with W ahead of AW and R held back, then ECC off requested and
    # reset asserted while the change waits for the ports
    for port in range(4):
        rng = random.Random(seed * 10 + port)
        env.ports[port].set_backpressure(rng, aw=0.3, w=0.1, b=0.4, ar=0.3,
                                         r=0.6)
    tasks = [cocotb.start_soon(run_random(
        env, port, random.Random(seed * 100 + port), 100_000, base, span,
        limit=8, lead=0.5)) for port, (base, span) in enumerate(RESET_REGIONS)]
    await ClockCycles(dut.clk, 3000)
    await env.write_reg(tb.REG_ECC_CTRL, 0)
    status = await env.read_reg(tb.REG_STATUS)
    assert status & tb.STATUS_ECC_BUSY, f"STATUS {status:#x} without ECC_BUSY"
    await ClockCycles(dut.clk, 5)
    await pulse_reset(env, tasks)

    status = await env.read_reg(tb.REG_STATUS)
    assert status == 0x0030, f"STATUS {status:#x} after reset"
    for register in (tb.REG_ECC_CTRL, tb.REG_IRQ_STATUS, tb.REG_FSW_STATUS,
                     REG_SCRUB_CTRL):
        value = await env.read_reg(register)
        assert value == 0, f"register {register:#x} reads {value:#x} after reset"

    # Bring-up again at the boot set point, ECC off, then data written now
    # must read back right, first with ECC off and then with it on
    await env.program()
    await env.initialize()
    rules = ResponseRules(env)
    set_pauses(env, seed, 0.2)
    for port, (base, span) in enumerate(RESET_REGIONS):
        await env.preload(base, span, port)
    await random_ports(env, seed + 1, RESET_REGIONS, 60)
    await env.quiesce()
    await read_back(env, RESET_REGIONS)
    for base, span in RESET_REGIONS[:3]:
        await env.zero_with_check_bytes(base, span)
    await env.set_ecc(True)
    check_switch(await env.switch(0), 0, "switch to SP0 after the reset")
    await random_ports(env, seed + 2, RESET_REGIONS, 60)
    await env.quiesce()
    await read_back(env, RESET_REGIONS)
    await env.check_ecc()
    status = await check_irq_pin(env)
    assert not status & (tb.IRQ_ECC_CE | tb.IRQ_ECC_UE), (
        f"IRQ_STATUS {status:#x}: ECC error raised with no error injected")
    rules.check()
    await env.finish()


# -----------------------------------------------------------------------------
# pytest entry
# -----------------------------------------------------------------------------
CASES = [
    "release_wrap_fixed_sizes_ecc_sparse",
    "release_4k_edges_shared_id_sp0_xor",
    "release_init_queued_second_start",
    "release_second_init_open_rows",
    "release_irq_masked_then_unmasked",
    "release_running_sp_timing_writes",
    "release_switch_during_ecc_change_scrub",
    "release_derate_swings_idle_burst",
    "release_reset_in_ecc_change_at_sp0",
]

# Known design faults: case and reason, run as strict expected failures
KNOWN = {}

if not cocotb.is_simulation:
    import pytest

    from test_hunt import run_seeded, seeded_params
    from test_top import runner  # noqa: F401

    @pytest.mark.parametrize("name, seed", seeded_params(CASES, KNOWN))
    def test_hunt_release(runner, name, seed):  # noqa: F811
        run_seeded(runner, "test_hunt_release", "release-", name, seed)
