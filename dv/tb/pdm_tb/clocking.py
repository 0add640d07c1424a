# =============================================================================
# clocking.py : clk driver with period changes and cycle count
# =============================================================================

from bisect import bisect_right


# -----------------------------------------------------------------------------
# Period segments
# -----------------------------------------------------------------------------
class ClockTimeline:
    """Cycle count of a clock whose period changes, kept per segment.

    Every segment starts with a low phase at its origin, so its falling edges
    lie at origin + k * period. cycle() counts the falling edges up to and
    including the time asked, which is the number of rising edges before the
    one at that time. A change must be made at a falling edge or while the
    clock is low.
    """

    def __init__(self, period_ps, origin_ps=0):
        self.origins = [int(origin_ps)]
        self.bases = [0]
        self.periods = [int(period_ps)]

    @property
    def period_ps(self):
        return self.periods[-1]

    def _segment(self, time_ps):
        if time_ps >= self.origins[-1]:
            return len(self.origins) - 1
        return max(0, bisect_right(self.origins, time_ps) - 1)

    def cycle(self, time_ps):
        index = self._segment(time_ps)
        elapsed = int(time_ps) - self.origins[index]
        if elapsed < 0:
            return self.bases[index]
        return self.bases[index] + elapsed // self.periods[index]

    def change(self, time_ps, period_ps):
        time_ps = int(time_ps)
        if time_ps < self.origins[-1]:
            raise ValueError(f"clock change at {time_ps} ps is before the "
                             f"last change at {self.origins[-1]} ps")
        base = self.cycle(time_ps)
        if time_ps == self.origins[-1]:
            self.origins.pop()
            self.bases.pop()
            self.periods.pop()
        self.origins.append(time_ps)
        self.bases.append(base)
        self.periods.append(int(period_ps))

    def rise_ps(self, count):
        """Time of the rising edge at which cycle() equals count."""
        index = max(0, bisect_right(self.bases, count) - 1)
        period = self.periods[index]
        return self.origins[index] + (count - self.bases[index]) * period \
            + period // 2

    def fall_ps(self, count):
        """Time of the falling edge at which cycle() reaches count, if the
        period does not change again."""
        return self.origins[-1] + (count - self.bases[-1]) * self.periods[-1]

    def period_at(self, time_ps):
        return self.periods[self._segment(time_ps)]


# -----------------------------------------------------------------------------
# cocotb driver
# -----------------------------------------------------------------------------
class ClockDriver:
    """Drives clk and changes its period without a glitch."""

    def __init__(self, signal, period_ps):
        self.signal = signal
        self.start_period_ps = int(period_ps)
        self.timeline = None
        self.clock = None
        self.listeners = []
        self.waiters = set()

    @property
    def running(self):
        return self.timeline is not None

    @property
    def period_ps(self):
        if self.timeline is None:
            return self.start_period_ps
        return self.timeline.period_ps

    def now_ps(self):
        from cocotb.simtime import get_sim_time

        return int(get_sim_time("ps"))

    def cycle(self):
        if self.timeline is None:
            return 0
        return self.timeline.cycle(self.now_ps())

    # The first segment is counted from half a period before the first rising
    # edge, so cycle() gives the same numbers as a count of whole periods from
    # time zero when the clock is started at half a period.
    def start(self):
        from cocotb.clock import Clock

        period = self.start_period_ps
        self.timeline = ClockTimeline(period, self.now_ps() - period // 2)
        self.clock = Clock(self.signal, period, unit="ps")
        self.clock.start(start_high=True)

    def launch_ns(self):
        """At a falling edge, the rising edge of the cycle it samples, in ns."""
        timeline = self.timeline
        return timeline.rise_ps(timeline.cycle(self.now_ps()) - 1) / 1000

    # Each wait runs a timer to the falling edge of its deadline at the
    # present period and is re-armed by every change. No coroutine runs per
    # edge, and First is avoided because a cancelled task awaiting it does
    # not end cleanly.
    async def wait_cycles(self, count):
        """Return at the falling edge where cycle() has advanced by count."""
        from cocotb.triggers import Event

        waiter = _CycleWaiter(self, self.cycle() + count, Event())
        self.waiters.add(waiter)
        try:
            waiter.arm()
            await waiter.done.wait()
        finally:
            waiter.disarm()
            self.waiters.discard(waiter)

    def change(self, period_ps):
        """Restart clk low with a new period, at a falling edge or while low."""
        from cocotb.clock import Clock

        period_ps = int(period_ps)
        if int(self.signal.value):
            raise RuntimeError("clock period changed while clk is high")
        if period_ps == self.timeline.period_ps:
            return
        self.clock.stop()
        self.timeline.change(self.now_ps(), period_ps)
        self.clock = Clock(self.signal, period_ps, unit="ps")
        self.clock.start(start_high=False)
        for waiter in list(self.waiters):
            waiter.arm()
        for listener in self.listeners:
            listener(period_ps)


class _CycleWaiter:
    def __init__(self, driver, deadline, done):
        self.driver = driver
        self.deadline = deadline
        self.done = done
        self.task = None

    def arm(self):
        import cocotb

        self.disarm()
        timeline = self.driver.timeline
        if timeline is None:
            delay = self.deadline * self.driver.period_ps
        else:
            delay = timeline.fall_ps(self.deadline) - self.driver.now_ps()
        if delay <= 0:
            self.done.set()
        else:
            self.task = cocotb.start_soon(self._run(delay))

    def disarm(self):
        if self.task is not None and not self.task.done():
            self.task.cancel()
        self.task = None

    async def _run(self, delay):
        from cocotb.triggers import Timer

        await Timer(delay, unit="ps")
        self.done.set()
