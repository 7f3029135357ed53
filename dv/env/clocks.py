"""Clocks and resets of ers_top: core_clk and reg_clk with chosen periods and phase, both
active-low resets held for a number of cycles of the slower clock."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

CORE_PS = 2000  # 500 MHz
REG_PS = 10000  # 100 MHz

# Clock settings of the register tests: (core_clk period, reg_clk period, reg_clk phase) in ps.
CLOCK_SETTINGS = [
    (2000, 10000, 0),  # nominal: 500 MHz core, 100 MHz reg
    (2000, 10000, 3000),  # nominal, reg edge between core edges
    (10000, 10000, 0),  # equal, in phase
    (10000, 10000, 5000),  # equal, inverted
    (10000, 10000, 1000),  # equal, small skew
    (6000, 10000, 0),  # core 1.67x reg
    (2000, 3000, 500),  # core 1.5x reg, both fast
    (14000, 10000, 0),  # core slower: 0.71x
    (40000, 10000, 2000),  # core 4x slower than reg
    (26000, 4000, 1000),  # core 6.5x slower
]


class ClockReset:
    def __init__(self, dut):
        self.dut = dut
        self.core = None
        self.reg = None
        self.core_ps = CORE_PS
        self.reg_ps = REG_PS
        dut.core_rst_n.value = 0
        dut.reg_rst_n.value = 0

    async def start(self, core_ps=CORE_PS, reg_ps=REG_PS, reg_phase_ps=0):
        """(Re)start both clocks; reg_clk's first rising edge comes reg_phase_ps after core's."""
        self.stop()
        self.core_ps, self.reg_ps = core_ps, reg_ps
        self.core = Clock(self.dut.core_clk, core_ps, unit="ps")
        self.reg = Clock(self.dut.reg_clk, reg_ps, unit="ps")
        self.dut.reg_clk.value = 0
        self.core.start(start_high=True)
        if reg_phase_ps:
            await Timer(reg_phase_ps, unit="ps")
        self.reg.start(start_high=True)
        await Timer(1, unit="ps")

    def stop(self):
        for clk in (self.core, self.reg):
            if clk is not None:
                clk.stop()
        self.core = self.reg = None

    async def reset(self, cycles=16):
        """Assert both resets together for `cycles` cycles of the slower clock, release them
        on their own clock edges and wait until the reset synchronizers have let go."""
        await self.assert_reset()
        await self.hold(cycles)
        await self.release()

    async def hold(self, cycles=16):
        """Wait `cycles` cycles of the slower clock (with the resets asserted: long enough for
        both reset synchronizers to pass them on)."""
        slow = self.dut.reg_clk if self.reg_ps >= self.core_ps else self.dut.core_clk
        await ClockCycles(slow, cycles)

    async def assert_reset(self):
        await RisingEdge(self.dut.core_clk)
        self.dut.core_rst_n.value = 0
        self.dut.reg_rst_n.value = 0

    async def release(self):
        await RisingEdge(self.dut.reg_clk)
        self.dut.reg_rst_n.value = 1
        await RisingEdge(self.dut.core_clk)
        self.dut.core_rst_n.value = 1
        await ClockCycles(self.dut.reg_clk, 4)
        await ClockCycles(self.dut.core_clk, 4)

    async def core_cycles(self, n):
        await ClockCycles(self.dut.core_clk, n)


def start_soon(coro):
    return cocotb.start_soon(coro)
