"""Cycle engine of the unit benches.

All bench inputs change at the falling edge of clk; every agent then samples at ReadOnly of the
same half cycle, that is, the values the next rising edge takes. A transfer seen in cycle c
happens at the rising edge that ends cycle c; a register loaded there is seen in cycle c+1.
Latencies are differences of these cycle numbers (one register stage = 1 cycle).

The engine also checks that the unit's outputs are registered: a watched output must not
change between the falling edge (before the bench's writes take effect) and ReadOnly (after
them), since only bench inputs change there. Watchdog: wait_until() fails the test when its
condition is not met within the given number of cycles.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer


class CycleEngine:
    """One per test: clock, synchronous reset, agent scheduling, output-register check."""

    def __init__(self, dut, rng, period_ns=10, clk="clk", rst="rst", log=None):
        self.dut = dut
        self.rng = rng
        self.period_ns = period_ns
        self.clk = getattr(dut, clk)
        self.rst = getattr(dut, rst)
        self.log = log or dut._log
        self.cycle = 0
        self.in_reset = True
        self._reset_left = 0
        self.agents = []
        self.watched = []
        self.errors = []
        self._tick = Event()
        self._scheduled = []

    def schedule(self, fn):
        """Run fn() at the start of the next drive phase (for writes from a test body, which
        resumes in the read-only phase)."""
        self._scheduled.append(fn)

    def add_agent(self, agent):
        self.agents.append(agent)
        return agent

    def watch_registered(self, *names):
        """Outputs that must come from registers (no path from any bench input)."""
        for name in names:
            self.watched.append((name, getattr(self.dut, name)))

    def error(self, text):
        if len(self.errors) < 50:
            self.log.error(text)
        self.errors.append(text)

    async def start(self, reset_cycles=5):
        # Reset is applied before the first rising edge (the clock starts low), so no checker
        # samples the random initial state outside reset.
        self.rst.value = 1
        await Timer(1, unit="ns")
        Clock(self.clk, self.period_ns, unit="ns").start(start_high=False)
        self._reset_left = reset_cycles
        cocotb.start_soon(self._loop())
        await self.wait_reset_done()

    async def apply_reset(self, cycles=4):
        """Synchronous reset in the middle of traffic; agents drop what they hold."""
        self._reset_left = cycles
        await self.wait_reset_done()

    async def wait_reset_done(self):
        while self._reset_left > 0 or self.in_reset:
            await self.next_cycle()

    async def next_cycle(self):
        self._tick.clear()
        await self._tick.wait()

    async def cycles(self, n):
        for _ in range(n):
            await self.next_cycle()

    async def wait_until(self, cond, limit, what):
        """Watchdog: wait until cond() holds, at most limit cycles; an error when it does not."""
        start = self.cycle
        while not cond():
            if self.cycle - start > limit:
                self.error(f"watchdog: {what} not done after {limit} cycles")
                return False
            await self.next_cycle()
        return True

    async def _loop(self):
        while True:
            await FallingEdge(self.clk)
            self.cycle += 1
            pre = [int(h.value) for _, h in self.watched]
            was_reset = self.in_reset
            if self._reset_left > 0:
                self._reset_left -= 1
                self.rst.value = 1
                self.in_reset = True
            else:
                self.rst.value = 0
                self.in_reset = False
            for fn in self._scheduled:
                fn()
            self._scheduled.clear()
            for agent in self.agents:
                agent.drive(self.cycle)
            await ReadOnly()
            # A cycle in which rst changes is skipped: rst is not a unit interface input.
            watched = self.watched if was_reset == self.in_reset else []
            for (name, h), before in zip(watched, pre):
                after = int(h.value)
                if after != before:
                    self.error(f"cycle {self.cycle}: output {name} changed from {before} to "
                               f"{after} with the bench inputs (not registered)")
            for agent in self.agents:
                agent.sample(self.cycle)
            self._tick.set()


def make_rng(seed, name):
    """Per-test random generator on a fixed seed."""
    return random.Random(f"{seed}:{name}")
