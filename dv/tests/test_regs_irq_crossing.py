"""Interrupt levels through the clock crossing at several reg_clk/core_clk ratios and phases:
after a reset at each setting, an event in the core domain (the commit of a profile with
invalid fields: ERR_CAUSE.PROF_BAD, IRQ_STATUS.ERROR) drives irq_error high on reg_clk
once IRQ_ENABLE.ERROR is set, low again when the enable is cleared, high when it is set again,
and low after the W1C of IRQ_STATUS.ERROR; irq_cq and irq_halt stay low throughout. In boot,
where every profile is shipped, profile 1 is used and restored."""

import pyuvm

from env.base_test import ErsBaseTest
from env.clocks import CLOCK_SETTINGS
from env.config import require_units
from env.reg_checks import RegCheckError, check_irq_pins, settle_irq
from env.regmap import R
from model.top_model import Profile


@pyuvm.test()
class RegsIrqCrossingTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units("regs", "prof")
        env = self.env
        regs = env.regs
        drv = env.drv
        dut = env.dut
        npf = env.params["N_PROFILES"]
        p = 2 if npf > 2 else npf - 1
        err = R["ERS_IRQ_ERROR"]
        bad = R["ERS_ERR_PROF_BAD"]
        for core_ps, reg_ps, phase in CLOCK_SETTINGS[::2] + CLOCK_SETTINGS[-1:]:
            where = f"core {core_ps} ps, reg {reg_ps} ps, phase {phase} ps"
            await env.clk.start(core_ps, reg_ps, phase)
            await env.clk.reset()
            try:
                for q in env.profiles:
                    await drv.wait_profile_valid(q)
                await settle_irq(dut)
                check_irq_pins(dut, when="after reset")
                await regs.wr(R["ERS_R_IRQ_ENABLE"], err)
                await drv.set_profile(p, Profile(0, 40, 60), wait=False)
                await settle_irq(dut)
                check_irq_pins(dut, error=1, when="error pending and enabled")
                if await regs.rd(R["ERS_R_ERR_CAUSE"]) != bad:
                    raise RegCheckError("ERR_CAUSE is not PROF_BAD after the bad commit")
                await regs.wr(R["ERS_R_IRQ_ENABLE"], 0)
                await settle_irq(dut)
                check_irq_pins(dut, when="error pending, enable cleared")
                await regs.wr(R["ERS_R_IRQ_ENABLE"], err)
                await settle_irq(dut)
                check_irq_pins(dut, error=1, when="enable set again")
                await regs.wr(R["ERS_R_IRQ_STATUS"], err)
                await settle_irq(dut)
                check_irq_pins(dut, when="after the W1C of IRQ_STATUS.ERROR")
                await regs.wr(R["ERS_R_ERR_CAUSE"], bad)
                await regs.wr(R["ERS_R_IRQ_ENABLE"], 0)
                if await regs.rd(R["ERS_R_ERR_CAUSE"]) or await regs.rd(R["ERS_R_IRQ_STATUS"]):
                    raise RegCheckError("ERR_CAUSE / IRQ_STATUS not clear at the end")
            except RegCheckError as exc:
                raise RegCheckError(f"{where}: {exc}") from None
        if p in env.profiles:
            await drv.set_profile(p, env.profiles[p])
        await env.clk.start()
        await env.clk.reset()
