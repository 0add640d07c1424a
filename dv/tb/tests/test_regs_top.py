# =============================================================================
# test_regs_top.py : register access through APB at the top
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from pdm_tb import env as tb
from pdm_tb.env import TopEnv

# Global registers: offset, reset value, writable mask
GLOBAL = [
    (tb.REG_ID,           0x5044_4D43, 0x0000_0000),
    (tb.REG_CTRL,         0x0000_0706, 0x0000_07DE),
    (tb.REG_STATUS,       0x0000_0030, 0x0000_0000),
    (tb.REG_IRQ_ENABLE,   0x0000_0000, 0x0000_FFFF),
    (tb.REG_DECERR_ADDR,  0x0000_0000, 0x0000_0000),
    (tb.REG_DECERR_INFO,  0x0000_0000, 0x0000_0000),
    (tb.REG_SCHED_WM,     0x0000_0410, 0x0000_3F3F),
    (tb.REG_SCHED_STARVE, 0x0000_0400, 0x0000_FFFF),
    (tb.REG_SCHED_QOS,    0x0000_000C, 0x0000_000F),
    (tb.REG_ARB_AGE,      0x0000_0040, 0x0000_FFFF),
    (tb.REG_PORT_QOS,     0x0000_0000, 0x0000_FFFF),
    (tb.REG_REF_CFG,      0x0000_3038, 0x0000_7F7F),
    (tb.REG_INIT_RESET,   0x0000_2710, 0x00FF_FFFF),
    (tb.REG_INIT_CKE,     0x0000_2710, 0x00FF_FFFF),
    (tb.REG_INIT_CMD,     0x0000_0064, 0x00FF_FFFF),
    (tb.REG_MR4_STATUS,   0x0000_2222, 0x0000_0000),
    (tb.REG_ECC_CTRL,     0x0000_0000, 0x0000_0001),
    (tb.REG_FSW_CTRL,     0x0000_CF00, 0x0000_CF30),
    (tb.REG_FSW_STATUS,   0x0000_0000, 0x0000_0000),
    (tb.REG_FSW_TIMEOUT0, 0xFFFF_FFFF, 0xFFFF_FFFF),
    (tb.REG_FSW_TIMEOUT1, 0x00FF_FFFF, 0x00FF_FFFF),
    (0x090,               0x0000_0000, 0x0000_0F30),
    (0x094,               0x0444_7C00, 0x3FFF_7F7F),
    (0x098,               0x1004_0810, 0x7F0F_FFFF),
    (0x09C,               0x0000_0000, 0x0000_0000),
] + [(0x200 + 0x10 * sp + offset, 0x0000_0000, mask)
     for sp in range(4)
     for offset, mask in ((0x0, 0x7F7F_7F7F), (0x4, 0x3F3F_3F3F), (0x8, 0x0000_00FF))] + [(offset, 0x0000_0000, 0x0000_0000)
     for offset in (tb.REG_ECC_COUNT + tb.REG_ECC_CE_ADDR + tb.REG_ECC_CE_INFO
                    + tb.REG_ECC_UE_ADDR + tb.REG_ECC_UE_INFO)]

# Set-point block: offset, reset value or None, writable mask. TIM5 resets
# its tZQLAT byte to the largest value. The reset values of the fields whose
# kind the register table leaves open (WL, DERATE and the wide fields) are
# checked against either reading, all ones or zero.
SET_POINT = [
    (0x00, 0xFFFF_FFFF, 0xFFFF_FFFF),
    (0x04, 0xFFFF_FFFF, 0xFFFF_FFFF),
    (0x08, 0xFFFF_FFFF, 0xFFFF_FFFF),
    (0x0C, 0xFFFF_FFFF, 0xFFFF_FFFF),
    (0x10, 0xFFFF_FFFF, 0xFFFF_FFFF),
    (0x14, None,        0x00FF_FFFF),
    (0x18, None,        0x0000_FFFF),
    (0x1C, 0x0000_FFFF, 0x0001_FFFF),
    (0x20, None,        0x00FF_FFFF),
    (0x24, None,        0x00FF_FFFF),
    (0x28, None,        0x0000_FFFF),
    (0x2C, None,        0x0000_FFFF),
    (0x30, 0x0000_0000, 0x7FFF_FFFF),
    (0x34, 0x0000_0000, 0x7FFF_FFFF),
    (0x38, 0x0000_0000, 0x0000_7F7F),
    (0x3C, 0x0000_0000, 0x3F3F_3F3F),
]

UNMAPPED = [0x00C, 0x07C, 0x0EC, 0x0F0, 0x0F4, 0x0F8, 0x0FC, 0x20C, 0x21C,
            0x22C, 0x23C, 0x25C, 0x26C, 0x29C, 0x2B0, 0x3FC, 0x500, 0x800, 0xFFC]

FSW_IRQ_BITS = (tb.IRQ_FSW_DONE | tb.IRQ_FSW_ABORT | tb.IRQ_FSW_FATAL
                | tb.IRQ_FSW_REFUSED)

# Slot 0 holding the boot set point SP3, valid and operating
FSW_STATUS_AFTER_INIT = (3 << tb.FSW_SLOT0_SP_LSB) | tb.FSW_SLOT0_VALID


@cocotb.test()
async def regs_reset_values(dut):
    env = TopEnv(dut, phy=True)
    await env.start(watchdog=40_000)
    wrong = []

    for offset, reset, _ in GLOBAL + [(tb.REG_IRQ_STATUS, 0, 0)]:
        value = await env.read_reg(offset)
        if value != reset:
            wrong.append(f"{offset:#05x} reads {value:#x}, expected {reset:#x}")

    for sp in range(4):
        base = tb.REG_SP_BASE + tb.REG_SP_STRIDE * sp
        for offset, reset, mask in SET_POINT:
            value = await env.read_reg(base + offset)
            if reset is not None:
                if value != reset:
                    wrong.append(f"SP{sp} {offset:#04x} reads {value:#x}, "
                                 f"expected {reset:#x}")
            elif offset == 0x14:
                if value & 0xFF != 0xFF or value & ~mask:
                    wrong.append(f"SP{sp} TIM5 reads {value:#x}")
            elif value not in (0, mask):
                wrong.append(f"SP{sp} {offset:#04x} reads {value:#x}, neither "
                             f"zero nor every field at its largest value")

    await env.finish(drain=False)
    assert not wrong, "reset values: " + "; ".join(wrong)


@cocotb.test()
async def regs_pslverr_unmapped(dut):
    env = TopEnv(dut, phy=True)
    await env.start(watchdog=40_000)
    before = {offset: await env.read_reg(offset) for offset, _, _ in GLOBAL}

    for offset in UNMAPPED:
        value = await env.read_reg(offset, error=True)
        assert value == 0, f"unmapped {offset:#05x} returned {value:#x}"
        await env.write_reg(offset, 0xFFFF_FFFF, error=True)
    for offset, _, _ in GLOBAL:
        value = await env.read_reg(offset)
        assert value == before[offset], (
            f"{offset:#05x} changed from {before[offset]:#x} to {value:#x} "
            f"by unmapped writes")

    # Mapped accesses answer without PSLVERR
    await env.read_reg(tb.REG_ID)
    await env.write_reg(tb.REG_SCHED_QOS, 0xC)
    await ClockCycles(dut.clk, 4)
    await env.finish(drain=False)


@cocotb.test()
async def regs_read_write_and_strobes(dut):
    env = TopEnv(dut, phy=True)
    await env.start(watchdog=60_000)
    rng = env.rng

    writable = [(o, m) for o, _, m in GLOBAL if o != tb.REG_CTRL]
    for sp in range(4):
        base = tb.REG_SP_BASE + tb.REG_SP_STRIDE * sp
        writable += [(base + o, m) for o, _, m in SET_POINT]

    shadow = {}
    for offset, mask in writable:
        pattern = rng.getrandbits(32)
        await env.write_reg(offset, pattern)
        before = shadow.get(offset)
        shadow[offset] = pattern & mask
        if mask == 0:
            shadow[offset] = before
    for offset, mask in writable:
        value = await env.read_reg(offset)
        if mask == 0:
            continue
        assert value == shadow[offset], (
            f"{offset:#05x} reads {value:#x}, expected {shadow[offset]:#x}")

    # Read-only registers keep their values
    assert await env.read_reg(tb.REG_ID) == tb.ID_VALUE
    assert await env.read_reg(tb.REG_STATUS) & tb.STATUS_INIT_DONE == 0

    # Byte strobes
    for offset, mask in writable:
        if mask == 0:
            continue
        strobe = rng.randrange(1, 15)
        pattern = rng.getrandbits(32)
        await env.write_reg(offset, pattern, strobe=strobe)
        lanes = sum(0xFF << (8 * i) for i in range(4) if (strobe >> i) & 1)
        shadow[offset] = (shadow[offset] & ~lanes) | (pattern & lanes & mask)
        value = await env.read_reg(offset)
        assert value == shadow[offset], (
            f"{offset:#05x} strobe {strobe:#x}: reads {value:#x}, expected {shadow[offset]:#x}")

    # CTRL keeps INIT_START at zero on read
    await env.write_reg(tb.REG_CTRL, 0x0000_07DE)
    assert await env.read_reg(tb.REG_CTRL) == 0x0000_07DE
    await env.finish(drain=False)


@cocotb.test()
async def regs_init_interrupt(dut):
    env = TopEnv(dut)
    await env.start(watchdog=100_000)
    await env.program()
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_INIT_DONE)
    assert int(dut.irq.value) == 0
    await env.initialize()

    status = await env.read_reg(tb.REG_STATUS)
    assert status & tb.STATUS_INIT_DONE
    assert not status & tb.STATUS_INIT_BUSY, f"STATUS {status:#x} still busy"
    assert (status >> 2) & 3 == env.sp, f"CUR_SP {(status >> 2) & 3}"
    await ClockCycles(dut.clk, 200)
    status = await env.read_reg(tb.REG_STATUS)
    assert status & (tb.STATUS_CH0_IDLE | tb.STATUS_CH1_IDLE) == (
        tb.STATUS_CH0_IDLE | tb.STATUS_CH1_IDLE), f"STATUS {status:#x} not idle"
    assert await env.read_reg(tb.REG_IRQ_STATUS) & tb.IRQ_INIT_DONE
    assert int(dut.irq.value) == 1, "irq low with INIT_DONE enabled and set"

    await env.write_reg(tb.REG_IRQ_ENABLE, 0)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq high with every enable clear"
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_INIT_DONE)
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_INIT_DONE)
    assert await env.read_reg(tb.REG_IRQ_STATUS) & tb.IRQ_INIT_DONE == 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq high after W1C"

    # Traffic still runs
    await env.ports[0].write(0x40, [(0x1234, 0xFFFF)] * 4)
    await env.ports[1].read(0x40, 3)
    await env.finish()


@cocotb.test()
async def regs_fsw_access(dut):
    env = TopEnv(dut, phy=True)
    await env.start(watchdog=40_000)

    # FSW_CTRL fields read back, REQ reads zero
    value = (2 << tb.FSW_CTRL_TARGET_LSB) | (0x5 << tb.FSW_CTRL_USABLE_LSB)
    value |= 2 << tb.FSW_CTRL_RECOVERY_LSB
    await env.write_reg(tb.REG_FSW_CTRL, value)
    assert await env.read_reg(tb.REG_FSW_CTRL) == value
    assert await env.read_reg(tb.REG_FSW_STATUS) == 0

    # A request before initialization is refused and changes nothing else
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_FSW_REFUSED)
    await env.write_reg(tb.REG_FSW_CTRL, value | tb.FSW_CTRL_REQ)
    await ClockCycles(dut.clk, 8)
    ctrl = await env.read_reg(tb.REG_FSW_CTRL)
    assert ctrl == value, f"FSW_CTRL {ctrl:#x} after REQ, expected {value:#x}"
    status = await env.read_reg(tb.REG_FSW_STATUS)
    assert status == tb.FSW_REFUSED, f"FSW_STATUS {status:#x} after a refusal"
    irq_status = await env.read_reg(tb.REG_IRQ_STATUS)
    assert irq_status & FSW_IRQ_BITS == tb.IRQ_FSW_REFUSED, (
        f"IRQ_STATUS {irq_status:#x} after a refusal")
    assert int(dut.irq.value) == 1, "irq low with FSW_REFUSED enabled and raised"
    assert int(dut.phy_freq_req.value) == 0, "refused request reached the PHY"
    assert not await env.read_reg(tb.REG_STATUS) & tb.STATUS_FSW_BUSY

    # FSW_STATUS ignores writes, IRQ_STATUS clears by W1C
    await env.write_reg(tb.REG_FSW_STATUS, 0xFFFF_FFFF)
    assert await env.read_reg(tb.REG_FSW_STATUS) == tb.FSW_REFUSED
    await env.write_reg(tb.REG_IRQ_STATUS, FSW_IRQ_BITS)
    assert await env.read_reg(tb.REG_IRQ_STATUS) & FSW_IRQ_BITS == 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq high after W1C"

    # The time-out fields hold every value
    for register, mask in ((tb.REG_FSW_TIMEOUT0, 0xFFFF_FFFF),
                           (tb.REG_FSW_TIMEOUT1, 0x00FF_FFFF)):
        for pattern in (0, 0x0102_0304, 0xA5A5_A5A5):
            await env.write_reg(register, pattern)
            got = await env.read_reg(register)
            assert got == pattern & mask, (
                f"{register:#05x} reads {got:#x}, expected {pattern & mask:#x}")
    await env.finish(drain=False)


@cocotb.test()
async def regs_fsw_after_init(dut):
    env = TopEnv(dut)
    await env.start(watchdog=100_000)
    await env.program()

    # CA delay outputs stay zero until INIT_START loads the boot set point
    taps = [0x2A, 0x15, 0x3F, 0x01]
    base = tb.REG_SP_BASE + tb.REG_SP_STRIDE * env.sp
    word = sum(tap << (8 * index) for index, tap in enumerate(taps))
    await env.write_reg(base + 0x3C, word)
    await ClockCycles(dut.clk, 4)

    def outputs():
        return [int(getattr(dut, f"phy{channel}_ca_delay{rank}").value)
                for channel in range(2) for rank in range(2)]

    assert outputs() == [0, 0, 0, 0], f"CA delays {outputs()} before INIT_START"
    assert await env.read_reg(tb.REG_FSW_STATUS) == 0
    await env.initialize()
    assert outputs() == taps, f"CA delays {outputs()} after INIT_START, expected {taps}"
    status = await env.read_reg(tb.REG_FSW_STATUS)
    assert status == FSW_STATUS_AFTER_INIT, (
        f"FSW_STATUS {status:#010x} after initialization, expected "
        f"{FSW_STATUS_AFTER_INIT:#010x}")
    assert await env.read_reg(tb.REG_IRQ_STATUS) & FSW_IRQ_BITS == 0

    # A later CA_DELAY write waits for a switch to load it
    await env.write_reg(base + 0x3C, 0x0102_0304)
    await ClockCycles(dut.clk, 32)
    assert outputs() == taps, f"CA delays {outputs()} changed without a switch"
    await env.finish()
