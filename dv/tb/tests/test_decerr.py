# =============================================================================
# test_decerr.py : accesses above the device size and the DECERR log
# =============================================================================

import cocotb

from pdm_tb import env as tb
from pdm_tb.env import TopEnv
from pdm_tb.refmodel import RESP_DECERR, RESP_OKAY, device_size


def info_fields(value):
    return value & 0x3, (value >> 4) & 1, (value >> 16) & 0xFFFF


@cocotb.test()
async def decerr_above_size(dut):
    env = TopEnv(dut, row_bits=14, two_ranks=False)
    await env.bring_up(watchdog=200_000)
    rng = env.rng
    size = device_size(14, False)
    assert size == 0x2000_0000
    await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_DECERR)
    await env.write_reg(tb.REG_IRQ_STATUS, 0x7)
    assert int(dut.irq.value) == 0, "irq high with no enabled status bit"

    # Backed line and its aliases above the size
    below = 0x0000_2040
    data = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
    await env.ports[0].write(below, data)
    count = 0
    cases = [(1, True, size + below), (2, False, 2 * size + below),
             (3, True, 0xFFFF_FFC0), (0, False, size), (2, True, 0x8000_0000),
             (1, False, 0xE000_0040)]
    for port, write, address in cases:
        if write:
            beats = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
            request = await env.ports[port].write(address, beats, awid=7)
            assert request.resp == RESP_DECERR, (
                f"write {address:#x}: BRESP {request.resp}")
        else:
            request = await env.ports[port].read(address, 3, arid=7)
            assert request.resp == [RESP_DECERR] * 4, (
                f"read {address:#x}: RRESP {request.resp}")
        count += 1
        logged = await env.read_reg(tb.REG_DECERR_ADDR)
        info = await env.read_reg(tb.REG_DECERR_INFO)
        got_port, got_write, got_count = info_fields(info)
        assert logged == address, f"DECERR_ADDR {logged:#x} expected {address:#x}"
        assert (got_port, got_write, got_count) == (port, int(write), count), (
            f"DECERR_INFO {info:#x}: port {got_port} write {got_write} "
            f"count {got_count}, expected {port} {int(write)} {count}")
        status = await env.read_reg(tb.REG_IRQ_STATUS)
        assert status & tb.IRQ_DECERR, f"IRQ_STATUS {status:#x} without DECERR"
        assert int(dut.irq.value) == 1, "irq low with DECERR enabled and set"
        await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_DECERR)
        status = await env.read_reg(tb.REG_IRQ_STATUS)
        assert not status & tb.IRQ_DECERR, "IRQ_STATUS.DECERR not cleared by W1C"

    # The last line below the size is backed
    last = size - 0x40
    request = await env.ports[3].write(last, data)
    assert request.resp == RESP_OKAY
    read = await env.ports[2].read(below, 3)
    assert read.resp == [RESP_OKAY] * 4
    await env.ports[2].read(last, 3)

    # Multi-line burst above the size counts every line
    before = info_fields(await env.read_reg(tb.REG_DECERR_INFO))[2]
    await env.ports[1].read(size + 0x1000, 63, arid=1)
    after = info_fields(await env.read_reg(tb.REG_DECERR_INFO))[2]
    assert after - before == 16, f"DECERR count rose by {after - before}, expected 16"
    await env.finish()
