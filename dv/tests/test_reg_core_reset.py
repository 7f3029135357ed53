"""A core-domain reset while a register access is in flight must not hang the AXI4-Lite port
(the architecture's register crossing; the access completes with an error response): a read
and a write of a core-domain register are started and core_rst_n alone is pulsed while the
access is crossing (it may have been answered already: any response, but it completes within a
bounded time); then a read and a write are issued while the core is held in reset, and complete
with a response other than OKAY. After each, the port answers normally (ID reads its value,
SCRATCH keeps a written value) and the engine runs a job after software brings it up again."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.regmap import R
from env.stimulus import decode_job

BOUND_NS = 40_000  # 20,000 core cycles, far above any crossing


@pyuvm.test()
class RegCoreResetTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        dut = env.dut
        regs = env.regs
        await self.bring_up()
        for kind, held in (("read", False), ("write", False), ("read", True),
                           ("write", True)):
            if held:
                # The access is issued while the core is held in reset: it cannot be answered
                # by the core and must still complete, with an error response.
                dut.core_rst_n.value = 0
                await ClockCycles(dut.core_clk, 8)
            if kind == "read":
                task = cocotb.start_soon(regs.read(R["ERS_R_SCRATCH"]))
                valid, ready = dut.s_axil_arvalid, dut.s_axil_arready
            else:
                task = cocotb.start_soon(regs.write(R["ERS_R_SCRATCH"], 0x5A5A0000))
                valid, ready = dut.s_axil_awvalid, dut.s_axil_awready
            while not (valid.value and ready.value):
                await RisingEdge(dut.reg_clk)
            if held:
                await ClockCycles(dut.core_clk, 2000)
            else:
                # The address handshake is at this edge: the request is crossing.
                dut.core_rst_n.value = 0
                await ClockCycles(dut.core_clk, 32)
            dut.core_rst_n.value = 1
            try:
                res = await with_timeout(task, BOUND_NS, "ns")
            except Exception as exc:
                raise AssertionError(f"{kind} in flight at a core reset did not complete within "
                                     f"{BOUND_NS} ns: {exc!r}") from None
            resp = res[1] if kind == "read" else res
            when = "issued during" if held else "crossing at"
            env.logger.info(f"{kind} {when} a core reset answered {resp}")
            if held and resp == 0:
                raise AssertionError(f"{kind} {when} a core reset answered OKAY")
            await ClockCycles(dut.core_clk, 64)
            ident = await regs.rd(R["ERS_R_ID"])
            if ident != R["ERS_ID_VALUE"]:
                raise AssertionError(f"ID 0x{ident:08x} after the core reset")
            await regs.wr(R["ERS_R_SCRATCH"], 0x1234_5678)
            if await regs.rd(R["ERS_R_SCRATCH"]) != 0x1234_5678:
                raise AssertionError("SCRATCH does not keep its value after the core reset")
        # The core reset cleared the engine's state: software brings it up again.
        env.drv.queues.clear()
        env.sb.resync()
        await self.bring_up()
        job = decode_job(env, 0, 0x180, 0, [1])
        await self.run_jobs(0, [job])
        await self.finish()
