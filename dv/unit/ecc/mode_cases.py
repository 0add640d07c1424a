# =============================================================================
# mode_cases.py : cocotb cases of the ECC mode sequencer
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly


class ModeMonitor:
    """Checks the order of the mode change every cycle from the sequence in
    the specification, independently of the state encoding."""

    def __init__(self, dut):
        self.dut = dut
        self.history = []
        self.errors = []
        self.flush_seen = False
        self.inval_seen = False
        self.inval_cycles = 0
        self.inval_pulses = 0
        self.flush_cycles = 0

    def sample(self):
        dut = self.dut
        return {
            "cfg": int(dut.cfg_ecc_en.value),
            "idle": int(dut.port_idle.value) == 0xF and int(dut.chan_idle.value) == 0x3,
            "done": int(dut.ecc_flush_done.value) == 0x3,
            "on": int(dut.ecc_on.value),
            "busy": int(dut.ecc_busy.value),
            "hold": int(dut.ecc_hold.value),
            "flush": int(dut.ecc_flush_req.value),
            "inval": int(dut.ecc_inval.value),
            "rst": int(dut.rst_n.value),
        }

    def check(self, cycle, now):
        def fail(text):
            self.errors.append(f"cycle {cycle}: {text}")

        if not now["rst"]:
            if now["on"] or now["busy"] or now["flush"] or now["inval"]:
                fail("outputs not cleared in reset")
            self.history = []
            self.flush_seen = self.inval_seen = False
            return
        if now["hold"] != now["busy"]:
            fail("hold differs from busy")
        if len(self.history) >= 2:
            last, before = self.history[-1], self.history[-2]
            idle_two = last["idle"] and before["idle"]
            if last["cfg"] != last["on"] and not last["busy"] and not now["busy"]:
                fail("a change of the enable did not raise busy")
            if (now["flush"] or now["inval"]) and not now["busy"]:
                fail("flush or invalidate outside busy")
            if now["inval"] and not last["inval"]:
                if not idle_two:
                    fail("invalidate without two idle cycles before it")
                self.inval_pulses += 1
                self.inval_seen = True
            if now["inval"] and last["inval"]:
                fail("invalidate longer than one cycle")
            if now["flush"] and not last["flush"]:
                if not idle_two:
                    fail("flush request without two idle cycles before it")
                if last["on"] != 1:
                    fail("flush request with ECC already off")
            if last["flush"] and not now["flush"]:
                if not last["done"]:
                    fail("flush request dropped before both flush done")
                self.flush_seen = True
            if now["flush"]:
                self.flush_cycles += 1
            if now["on"] and not last["on"]:
                if not self.inval_seen:
                    fail("ECC on without an invalidate first")
                self.inval_seen = False
            if last["on"] and not now["on"]:
                if not self.flush_seen or now["flush"]:
                    fail("ECC off before the flush finished")
                if not idle_two:
                    fail("ECC off while the channels were not idle")
                self.flush_seen = False
            if last["busy"] and not now["busy"] and last["on"] != last["cfg"] and now["on"] != last["cfg"]:
                fail("busy dropped before the mode changed")
        self.history.append(now)
        self.history = self.history[-2:]


class ModeEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.monitor = ModeMonitor(dut)
        self.cycle = 0
        self.port_idle = 0xF
        self.chan_idle = 0x3
        self.flush_done = 0
        self.flush_delay = (5, 5)
        self.flush_timer = [None, None]
        self.enable = None
        self.reset_level = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.cfg_ecc_en.value = 0
        dut.port_idle.value = 0xF
        dut.chan_idle.value = 0x3
        dut.ecc_flush_done.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def step(self, cycles=1, idle_fn=None):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.reset_level is not None:
                dut.rst_n.value = self.reset_level
                self.reset_level = None
            if self.enable is not None:
                dut.cfg_ecc_en.value = self.enable
                self.enable = None
            if idle_fn is not None:
                self.port_idle, self.chan_idle = idle_fn(self.cycle)

            # Stand-in channels answer a flush after their own delay
            flush = int(dut.ecc_flush_req.value)
            for channel in (0, 1):
                if not flush:
                    self.flush_timer[channel] = None
                    self.flush_done &= ~(1 << channel)
                elif self.flush_timer[channel] is None:
                    self.flush_timer[channel] = self.cycle + self.flush_delay[channel]
                elif self.cycle >= self.flush_timer[channel]:
                    self.flush_done |= 1 << channel
            dut.port_idle.value = self.port_idle
            dut.chan_idle.value = self.chan_idle
            dut.ecc_flush_done.value = self.flush_done
            await ReadOnly()
            self.monitor.check(self.cycle, self.monitor.sample())
            if self.monitor.errors:
                raise AssertionError("\n".join(self.monitor.errors[:5]))

    async def wait_for(self, condition, limit, idle_fn=None):
        for _ in range(limit):
            if condition():
                return
            await self.step(1, idle_fn)
        raise AssertionError(f"cycle watchdog: not reached within {limit} cycles")

    async def set_enable(self, value, idle_fn=None):
        # The enable changes inside a monitored step, so no cycle goes unchecked
        self.enable = value
        await self.step(1, idle_fn)


def settled(dut, value):
    return lambda: int(dut.ecc_on.value) == value and int(dut.ecc_busy.value) == 0


@cocotb.test()
async def mode_on(dut):
    env = ModeEnv(dut, 31)
    await env.start()
    await env.step(5)
    assert int(dut.ecc_on.value) == 0 and int(dut.ecc_busy.value) == 0
    await env.set_enable(1)
    await env.wait_for(settled(dut, 1), 20)
    assert env.monitor.inval_pulses == 1
    await env.step(10)
    assert int(dut.ecc_on.value) == 1 and int(dut.ecc_busy.value) == 0


@cocotb.test()
async def mode_off_flush(dut):
    env = ModeEnv(dut, 32)
    await env.start()
    await env.set_enable(1)
    await env.wait_for(settled(dut, 1), 20)

    # Ports busy for a while, channels finish their flushes at different times
    env.flush_delay = (7, 19)
    await env.set_enable(0)
    await env.step(30, idle_fn=lambda cycle: (0x5, 0x3))
    assert int(dut.ecc_busy.value) == 1 and int(dut.ecc_hold.value) == 1
    assert int(dut.ecc_flush_req.value) == 0 and int(dut.ecc_on.value) == 1
    await env.wait_for(settled(dut, 0), 60, idle_fn=lambda cycle: (0xF, 0x3))
    assert env.monitor.flush_cycles >= 19, env.monitor.flush_cycles

    # Channel still busy after both flushes keeps ECC on
    await env.set_enable(1)
    await env.wait_for(settled(dut, 1), 20)
    env.flush_delay = (3, 3)
    await env.set_enable(0)
    await env.wait_for(lambda: int(dut.ecc_flush_req.value) == 1, 20)
    await env.step(20, idle_fn=lambda cycle: (0xF, 0x1))
    assert int(dut.ecc_on.value) == 1 and int(dut.ecc_flush_req.value) == 0
    await env.wait_for(settled(dut, 0), 20, idle_fn=lambda cycle: (0xF, 0x3))


@cocotb.test()
async def mode_idle_lag(dut):
    env = ModeEnv(dut, 33)
    await env.start()

    # Idle only in every other cycle must never be taken as idle
    await env.set_enable(1)
    await env.step(40, idle_fn=lambda cycle: (0xF if cycle % 2 else 0x7, 0x3))
    assert int(dut.ecc_on.value) == 0 and int(dut.ecc_inval.value) == 0
    assert env.monitor.inval_pulses == 0
    await env.wait_for(settled(dut, 1), 20, idle_fn=lambda cycle: (0xF, 0x3))

    # Random idle patterns through several changes
    rng = random.Random(7)
    for target in (0, 1, 0, 1):
        await env.set_enable(target)
        await env.wait_for(settled(dut, target), 400,
                           idle_fn=lambda cycle: (0xF if rng.random() < 0.6 else rng.randrange(15),
                                                  0x3 if rng.random() < 0.7 else rng.randrange(3)))


@cocotb.test()
async def mode_reset(dut):
    env = ModeEnv(dut, 34)
    await env.start()
    await env.set_enable(1)
    await env.wait_for(settled(dut, 1), 20)
    env.flush_delay = (50, 50)
    await env.set_enable(0)
    await env.wait_for(lambda: int(dut.ecc_flush_req.value) == 1, 20)
    env.reset_level = 0
    await env.step(3)
    assert int(dut.ecc_on.value) == 0 and int(dut.ecc_flush_req.value) == 0
    assert int(dut.ecc_busy.value) == 0
    env.reset_level = 1
    env.enable = 1
    await env.step(1)
    await env.wait_for(settled(dut, 1), 20)


@cocotb.test()
async def mode_bound(dut):
    env = ModeEnv(dut, 35)
    await env.start()
    await env.step(3)

    async def first_cycle(condition, limit, idle_fn=None):
        await env.wait_for(condition, limit, idle_fn)
        return env.cycle

    # Off to on: ECC_ON in the third and busy clear in the fourth cycle after
    # the first of the idle cycles, which last to the end
    for busy_cycles in (0, 25):
        start = env.cycle + 1
        idle_from = start + busy_cycles
        idle_fn = lambda cycle: (0xF if cycle >= idle_from else 0xB, 0x3)
        await env.set_enable(1, idle_fn)
        on = await first_cycle(lambda: int(dut.ecc_on.value) == 1, 60, idle_fn)
        done = await first_cycle(settled(dut, 1), 60, idle_fn)
        assert on - idle_from == 3, f"ECC on {on - idle_from} cycles after idle"
        assert done - idle_from == 4, f"busy clear {done - idle_from} cycles after idle"

        # On to off: the same after both flushes are done and the channels idle
        env.flush_delay = (6, 11)
        await env.set_enable(0)
        flush_end = None
        off = None
        while not (int(dut.ecc_on.value) == 0 and int(dut.ecc_busy.value) == 0):
            await env.step(1)
            if flush_end is None and env.flush_done == 0x3:
                flush_end = env.cycle
            assert env.cycle - start < 200, "cycle watchdog: ECC off not in force"
            if int(dut.ecc_on.value) == 0 and off is None:
                off = env.cycle
        assert flush_end is not None
        assert off - flush_end == 2, f"ECC off {off - flush_end} cycles after the flush"
        assert env.cycle - flush_end == 3, f"busy clear {env.cycle - flush_end} cycles after the flush"
