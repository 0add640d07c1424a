# =============================================================================
# test_ecc_mode.py : ECC mode changes with W beats ahead of their AW
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from pdm_tb import env as tb
from pdm_tb.env import BURST_INCR, FULL_STROBE, TopEnv, WriteRequest

# Each port writes two lines of its own, one on each channel
BASE = 0x0C00_0000
PORT_STRIDE = 0x1000
BURST_BEATS = 8

# Cycle limits of the steps
W_LIMIT = 200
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


async def wait_w_taken(env, limit=W_LIMIT):
    """Cycles until every port has taken its W beats, or None at the limit.

    The specification gives no depth for W beats held ahead of their AW, so
    a port that stops taking them is logged and the case goes on."""
    start = env.cycle()
    while not all(port.w.idle() for port in env.ports):
        if env.cycle() - start > limit:
            left = [port.w.count() for port in env.ports]
            env.log.warning("W beats still queued per port after %d cycles: %s",
                            limit, left)
            return None
        await ClockCycles(env.dut.clk, 1)
    return env.cycle() - start


async def wait_mode(env, on, limit):
    """Poll STATUS until ECC_ON shows the mode and ECC_BUSY is low.

    Returns the first STATUS word that showed the change pending or done,
    and the cycles to completion."""
    start = env.cycle()
    first = None
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        busy = bool(status & tb.STATUS_ECC_BUSY)
        done = not busy and bool(status & tb.STATUS_ECC_ON) == on
        if first is None and (busy or done):
            first = status
        if done:
            return first, env.cycle() - start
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
async def change_with_w_first(dut, on, seed):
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
        beats = [(rng.getrandbits(128), FULL_STROBE)
                 for _ in range(BURST_BEATS)]
        env.ports[port].write_nowait(BASE + PORT_STRIDE * port, beats,
                                     awid=port)
    await env.quiesce()

    # W beats of a burst on every port, then the ECC_CTRL.EN write
    requests = []
    for port in range(4):
        address = BASE + PORT_STRIDE * port
        beats = [(rng.getrandbits(128), FULL_STROBE)
                 for _ in range(BURST_BEATS)]
        requests.append(send_w(env.ports[port], address, beats, awid=port))
    taken = await wait_w_taken(env)
    env.log.info("W beats taken after %s cycles", taken)
    await env.write_reg(tb.REG_ECC_CTRL, int(on))

    # Once STATUS shows the change pending or done, no AW is accepted in
    # the old mode, so the writes sent now run in the new one.
    start = env.cycle()
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        if status & tb.STATUS_ECC_BUSY or \
                bool(status & tb.STATUS_ECC_ON) == on:
            break
        if env.cycle() - start > CHANGE_LIMIT:
            raise AssertionError(f"STATUS {status:#x}: ECC change to {int(on)} "
                                 f"neither pending nor done after "
                                 f"{CHANGE_LIMIT} cycles")
        await ClockCycles(dut.clk, 2)
    env.model.set_ecc(on, env.cycle())
    for port in range(4):
        send_aw(env.ports[port], requests[port])

    first, cycles = await wait_mode(env, on, CHANGE_LIMIT)
    env.log.info("ECC change to %d: first STATUS %#x, complete after %d "
                 "cycles", on, first, cycles)
    await wait_writes(env, requests, WRITE_LIMIT)
    for port, request in enumerate(requests):
        assert request.resp == 0, f"port {port}: BRESP {request.resp}"
        assert request.aw_cycle is not None, f"port {port}: AW not accepted"

    # Every line reads back through another port, checked by the model
    reads = []
    for port in range(4):
        address = BASE + PORT_STRIDE * port
        reads.append(env.ports[(port + 1) % 4].read_nowait(
            address, BURST_BEATS - 1, arid=port))
    await env.drain(WRITE_LIMIT)
    for request in reads:
        assert request.resp == [0] * BURST_BEATS, (
            f"read {request.address:#x}: RRESP {request.resp}")
    status = await env.read_reg(tb.REG_STATUS)
    assert bool(status & tb.STATUS_ECC_ON) == on and \
        not status & tb.STATUS_ECC_BUSY, f"STATUS {status:#x} after the reads"
    if on:
        await env.check_ecc()
    await env.finish()


@cocotb.test()
async def ecc_mode_change_w_before_aw_on(dut):
    await change_with_w_first(dut, True, seed=81)


@cocotb.test()
async def ecc_mode_change_w_before_aw_off(dut):
    await change_with_w_first(dut, False, seed=82)
