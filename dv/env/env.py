"""pyuvm environment of ers_top: clocks and resets, the AXI4 memory with its monitor, the
AXI4-Lite register agent, the register-level software driver, the scoreboard and the cycle
watchdog. Components are built in build_phase; the end-of-test checks run in check_phase (no
transaction left open, no protocol error seen by the monitor, whole memory as expected)."""

import logging
import random
import zlib

import cocotb
from cocotb.triggers import Timer
from pyuvm import uvm_component, uvm_env

from env.axi_mem import ErsMemory
from env.axi_monitor import AxiMonitor
from env.clocks import ClockReset
from env.config import detect_config
from env.memmap import MemMap
from env.reg_agent import RegAgent
from env.scoreboard import Scoreboard
from env.sw_driver import SwDriver
from env.watchdog import Watchdog
from model.top_model import SHIPPED_PROFILES

MEM_SIZE = 1 << 21


class MemAgent(uvm_component):
    """AXI4 subordinate memory and the cycle monitor of the manager port."""

    def attach(self):
        env = self.parent
        self.mem = ErsMemory(env.dut, MEM_SIZE, env.seed ^ 0x5EED)
        self.monitor = AxiMonitor(env.dut, env.params["AXI_DW"] // 8)
        logging.getLogger("cocotb.m_axi").setLevel(logging.WARNING)
        logging.getLogger(f"cocotb.{env.dut._name}.m_axi").setLevel(logging.WARNING)

    def check_phase(self):
        if not self.parent.end_checks:
            return
        rd, wr, wpend = self.monitor.outstanding()
        errs = list(self.monitor.protocol_errors[:8])
        if rd or wr or wpend:
            errs.append(f"{rd} read bursts, {wr} write bursts without B, {wpend} W/AW unmatched "
                        f"at the end of the test")
        if errs:
            raise AssertionError("AXI4 manager port: " + "; ".join(errs))


class RegAgentComp(uvm_component):
    def attach(self):
        self.agent = RegAgent(self.parent.dut, self.logger)


class ScoreboardComp(uvm_component):
    def attach(self):
        env = self.parent
        self.sb = Scoreboard(env.mem_agent.mem, env.memmap, self.logger)

    def check_phase(self):
        if self.parent.end_checks:
            self.sb.check_all_memory()
            self.logger.info(f"scoreboard: {self.sb.jobs_checked} jobs, "
                             f"{self.sb.codewords_checked} codewords checked")


class ErsEnv(uvm_env):
    def build_phase(self):
        self.dut = cocotb.top
        self.cfg_name, self.params = detect_config(self.dut)
        test_name = self.parent.get_type_name()
        self.seed = zlib.crc32(f"{test_name}:{cocotb.RANDOM_SEED}".encode())
        self.rng = random.Random(self.seed)
        self.profiles = {i: p for i, p in enumerate(SHIPPED_PROFILES[self.cfg_name])}
        self.addr_ext = {}
        self.end_checks = True
        self.clk = ClockReset(self.dut)
        self.memmap = MemMap(MEM_SIZE, random.Random(self.seed ^ 0xA11C))
        self.mem_agent = MemAgent("mem", self)
        self.reg_comp = RegAgentComp("regs", self)
        self.sb_comp = ScoreboardComp("scoreboard", self)

    async def attach(self):
        """Create the bus models, the monitor, the driver and the watchdog (called by start
        with the design in reset, so that nothing samples its random pre-reset outputs or a
        left-over burst as transactions)."""
        await Timer(1, unit="ps")
        self.mem_agent.attach()
        self.reg_comp.attach()
        self.sb_comp.attach()
        self.mem = self.mem_agent.mem
        self.monitor = self.mem_agent.monitor
        self.regs = self.reg_comp.agent
        self.sb = self.sb_comp.sb
        self.drv = SwDriver(self.dut, self.regs, self.sb, self.memmap, self.params, self.logger)
        self.watchdog = Watchdog(self.dut, self.logger, self.describe, self.activity)
        self.logger.info(f"configuration {self.cfg_name} {self.params}, seed {self.seed}")

    def activity(self):
        mon = self.monitor
        return (len(mon.ar) + len(mon.r) + len(mon.aw) + len(mon.w) + len(mon.b)
                + self.regs.accesses)

    def describe(self):
        rd, wr, wpend = self.monitor.outstanding()
        return (f"jobs outstanding per queue {self.drv.outstanding()}; AXI: {rd} reads, {wr} "
                f"writes open; {len(self.monitor.r)} R and {len(self.monitor.w)} W beats so far; "
                f"{self.regs.accesses} register accesses")

    async def start(self, core_ps=None, reg_ps=None, reg_phase_ps=0):
        """Clocks on, both resets pulsed. The first call creates the bus models only once the
        design is held in reset and its outputs are quiet: a test that failed earlier in the
        same simulation may have left the design in the middle of a burst, and the clocks of
        the new test run it on for the cycles the reset synchronizers take; no model may see
        those beats."""
        kw = {}
        if core_ps:
            kw["core_ps"] = core_ps
        if reg_ps:
            kw["reg_ps"] = reg_ps
        await self.clk.start(reg_phase_ps=reg_phase_ps, **kw)
        if hasattr(self, "mem"):
            await self.clk.reset()
            return
        await self.clk.assert_reset()
        await self.clk.hold()
        await self.attach()
        await self.clk.release()
