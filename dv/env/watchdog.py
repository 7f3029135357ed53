"""Cycle watchdog: counts core_clk cycles and fails the test when a phase of it runs past its
budget, or when nothing moves (no AXI handshake, no register access) for STALL_LIMIT cycles
while the phase is armed, with a description of what was still outstanding."""

import cocotb
from cocotb.triggers import ClockCycles

STALL_LIMIT = 100_000


class WatchdogTimeout(AssertionError):
    pass


class Watchdog:
    def __init__(self, dut, log, describe=lambda: "", progress=lambda: 0,
                 stall_limit=STALL_LIMIT):
        self.dut = dut
        self.log = log
        self.describe = describe
        self.progress = progress
        self.stall_limit = stall_limit
        self.limit = None
        self.phase = ""
        self.count = 0
        self.total = 0
        self._last = None
        self._still = 0
        self._task = cocotb.start_soon(self._run())

    def arm(self, cycles, phase):
        """Start a new budget of `cycles` core cycles for the named phase."""
        self.limit = cycles
        self.phase = phase
        self.count = 0
        self._still = 0

    def disarm(self):
        self.limit = None

    def _expire(self, why):
        msg = f"watchdog: '{self.phase}' {why}; {self.describe()}"
        self.log.error(msg)
        raise WatchdogTimeout(msg)

    async def _run(self):
        step = 64
        while True:
            await ClockCycles(self.dut.core_clk, step)
            self.total += step
            if self.limit is None:
                continue
            self.count += step
            now = self.progress()
            self._still = self._still + step if now == self._last else 0
            self._last = now
            if self.count > self.limit:
                self._expire(f"did not finish within {self.limit} core cycles")
            if self._still > self.stall_limit:
                self._expire(f"no AXI or register activity for {self._still} core cycles")
