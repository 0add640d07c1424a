# =============================================================================
# test_ecc_mode.py : ECC mode changes with W beats ahead of their AW
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from pdm_tb import env as tb
from pdm_tb.env import BURST_INCR, FULL_STROBE, TopEnv, WriteRequest

# Each port writes lines of its own. A port's W buffer holds 4 beats, so a
# one-line burst is taken whole ahead of its AW and a two-line burst leaves
# its fifth beat waiting for the AW.
BASE = 0x0C00_0000
PORT_STRIDE = 0x1000
W_BUFFER = 4

# Cycle limits of the steps. With every port and channel idle at the EN
# write, turning ECC on completes four cycles after ECC_BUSY rises, and
# STATUS is read one cycle old over a three-cycle APB read.
W_LIMIT = 200
HOLD_CYCLES = 64
ON_LIMIT = 24
CHANGE_LIMIT = 20_000
WRITE_LIMIT = 20_000


# -----------------------------------------------------------------------------
# W and AW sent apart
# -----------------------------------------------------------------------------
def send_w(driver, address, beats, awid):
    """Queue the W beats of a burst with no AW behind them."""
    request = WriteRequest(address, beats, awid, BURST_INCR, 4, 0, 0, 0)
    for index, (value, strobe) in enumerate(beats):
        beat = driver.w._transaction_obj()
        beat.wdata = value
        beat.wstrb = strobe
        beat.wlast = int(index == len(beats) - 1)
        driver.w.send_nowait(beat)
    return request


def send_aw(driver, request):
    driver.aw_feed.put_nowait(request)


def w_waiting(port):
    """W beats of a port not yet taken, the one presented included."""
    return port.w.count() + int(bool(port.w.active))


async def wait_w_taken(env, beats, limit=W_LIMIT):
    """Wait until every port has taken the W beats its buffer holds, and
    check that it takes no more while the AW is held back."""
    want = max(beats - W_BUFFER, 0)
    start = env.cycle()
    while not all(w_waiting(port) <= want for port in env.ports):
        if env.cycle() - start > limit:
            left = [w_waiting(port) for port in env.ports]
            raise AssertionError(f"W beats left per port {left} after {limit} "
                                 f"cycles, the W buffer must take "
                                 f"{min(beats, W_BUFFER)} ahead of the AW")
        await ClockCycles(env.dut.clk, 1)
    await ClockCycles(env.dut.clk, HOLD_CYCLES)
    left = [w_waiting(port) for port in env.ports]
    assert left == [want] * 4, (
        f"W beats left per port {left} {HOLD_CYCLES} cycles later, expected "
        f"{want} waiting for the AW behind a buffer of {W_BUFFER}")


async def wait_mode(env, on, limit):
    """Poll STATUS until ECC_ON shows the mode and ECC_BUSY is low.

    Returns the first STATUS word that showed the change pending or done,
    and the cycles to completion."""
    start = env.cycle()
    first = None
    busy_seen = []
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        busy = bool(status & tb.STATUS_ECC_BUSY)
        done = not busy and bool(status & tb.STATUS_ECC_ON) == on
        if first is None and (busy or done):
            first = status
        if busy:
            busy_seen.append(env.cycle())
        if done:
            return first, env.cycle() - start, busy_seen
        if env.cycle() - start > limit:
            held = [port.outstanding() for port in env.ports]
            raise AssertionError(
                f"watchdog: ECC change to {int(on)} not complete after "
                f"{limit} cycles, STATUS {status:#x} (ECC_BUSY "
                f"{int(busy)}, ECC_ON {int(bool(status & tb.STATUS_ECC_ON))}), "
                f"(writes, reads) outstanding per port {held}")
        await ClockCycles(env.dut.clk, 4)


async def wait_writes(env, requests, limit):
    start = env.cycle()
    while not all(request.done.is_set() for request in requests):
        if env.cycle() - start > limit:
            open_ports = [index for index, request in enumerate(requests)
                          if not request.done.is_set()]
            raise AssertionError(f"watchdog: writes of ports {open_ports} "
                                 f"without B {limit} cycles after their AW "
                                 f"was sent")
        await ClockCycles(env.dut.clk, 8)


# -----------------------------------------------------------------------------
# Case body
# -----------------------------------------------------------------------------
async def change_with_w_first(dut, on, beats, seed):
    env = TopEnv(dut, seed=seed)
    await env.bring_up(watchdog=400_000)
    rng = env.rng
    span = 4 * PORT_STRIDE

    # ECC is turned on only over zeroed data and check bytes
    await env.zero_with_check_bytes(BASE, span)
    if not on:
        await env.set_ecc(True)

    # The lines hold known data in the old mode
    for port in range(4):
        old = [(rng.getrandbits(128), FULL_STROBE) for _ in range(beats)]
        env.ports[port].write_nowait(BASE + PORT_STRIDE * port, old,
                                     awid=port)
    await env.quiesce()

    # W beats of a burst on every port, then the ECC_CTRL.EN write
    requests = []
    for port in range(4):
        address = BASE + PORT_STRIDE * port
        data = [(rng.getrandbits(128), FULL_STROBE) for _ in range(beats)]
        requests.append(send_w(env.ports[port], address, data, awid=port))
    await wait_w_taken(env, beats)
    await env.write_reg(tb.REG_ECC_CTRL, int(on))
    written = env.cycle()

    # ECC_BUSY is high from the cycle after the write, so every AW sent now
    # is accepted in the new mode.
    env.model.set_ecc(on, written)
    for port in range(4):
        send_aw(env.ports[port], requests[port])
    first, cycles, busy_seen = await wait_mode(env, on, CHANGE_LIMIT)
    env.log.info("ECC change to %d: first STATUS %#x, complete %d cycles "
                 "after the EN write", on, first, cycles)
    if on:
        assert cycles <= ON_LIMIT, (
            f"ECC on with every port and channel idle took {cycles} cycles "
            f"from the EN write to STATUS, limit {ON_LIMIT}")

    await wait_writes(env, requests, WRITE_LIMIT)
    for port, request in enumerate(requests):
        assert request.resp == 0, f"port {port}: BRESP {request.resp}"
        if busy_seen:
            assert request.aw_cycle >= busy_seen[-1] - 4, (
                f"port {port}: AW accepted in cycle {request.aw_cycle}, "
                f"STATUS showed ECC_BUSY in cycle {busy_seen[-1]}")

    # Every line reads back through another port, checked by the model
    reads = []
    for port in range(4):
        address = BASE + PORT_STRIDE * port
        reads.append(env.ports[(port + 1) % 4].read_nowait(
            address, beats - 1, arid=port))
    await env.drain(WRITE_LIMIT)
    for request in reads:
        assert request.resp == [0] * beats, (
            f"read {request.address:#x}: RRESP {request.resp}")
    status = await env.read_reg(tb.REG_STATUS)
    assert bool(status & tb.STATUS_ECC_ON) == on and \
        not status & tb.STATUS_ECC_BUSY, f"STATUS {status:#x} after the reads"
    if on:
        await env.check_ecc()
    await env.finish()


@cocotb.test()
async def ecc_mode_change_w_before_aw_on(dut):
    await change_with_w_first(dut, True, W_BUFFER, seed=81)


@cocotb.test()
async def ecc_mode_change_w_before_aw_off(dut):
    await change_with_w_first(dut, False, 2 * W_BUFFER, seed=82)
