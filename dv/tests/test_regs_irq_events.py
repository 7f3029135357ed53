"""W1C registers and interrupt outputs with a real event: committing a profile with invalid
fields (k > n) sets ERR_CAUSE.PROF_BAD and IRQ_STATUS.ERROR and leaves the profile INVALID;
irq_error follows IRQ_STATUS AND IRQ_ENABLE; writing 1 clears each status bit on its own,
writing 0 or writing 1 to a clear bit changes nothing; the profile is then restored."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import require_units
from env.reg_checks import RegCheckError, check_irq_pins, settle_irq
from env.regmap import R, p_reg
from model.top_model import Profile


@pyuvm.test()
class RegsIrqEventsTest(ErsBaseTest):
    budget_cycles = 300_000

    async def body(self):
        require_units("regs", "prof")
        env = self.env
        regs = env.regs
        drv = env.drv
        dut = env.dut
        for p in env.profiles:
            await drv.wait_profile_valid(p)
        p = 2 if env.params["N_PROFILES"] > 2 else 1
        bad = R["ERS_ERR_PROF_BAD"]
        err = R["ERS_IRQ_ERROR"]

        async def expect(reg, want, what):
            got = await regs.rd(R[reg])
            if got != want:
                raise RegCheckError(f"{what}: {reg[6:]} = 0x{got:08x}, expected 0x{want:08x}")

        await drv.set_profile(p, Profile(0, 10, 20), wait=False)
        await settle_irq(dut)
        state = await regs.rd(p_reg(p, R["ERS_P_STATE"]))
        if state & R["ERS_P_STATE_MASK"] != R["ERS_PS_INVALID"]:
            raise RegCheckError(f"profile {p} with k > n: STATE 0x{state:08x}, expected INVALID")
        await expect("ERS_R_ERR_CAUSE", bad, "bad profile commit")
        await expect("ERS_R_IRQ_STATUS", err, "bad profile commit")
        check_irq_pins(dut, when="error pending, interrupt disabled")
        await regs.wr(R["ERS_R_IRQ_ENABLE"], err)
        await settle_irq(dut)
        check_irq_pins(dut, error=1, when="error pending and enabled")
        await regs.wr(R["ERS_R_IRQ_STATUS"], 0)
        await regs.wr(R["ERS_R_ERR_CAUSE"], ~bad & 0xFFFFFFFF)
        await expect("ERS_R_IRQ_STATUS", err, "after writing 0 / other bits")
        await expect("ERS_R_ERR_CAUSE", bad, "after writing 1 to the clear cause bits")
        await regs.wr(R["ERS_R_IRQ_STATUS"], err)
        await settle_irq(dut)
        await expect("ERS_R_IRQ_STATUS", 0, "after W1C of ERROR")
        await expect("ERS_R_ERR_CAUSE", bad, "cause stays until cleared itself")
        check_irq_pins(dut, when="after clearing IRQ_STATUS")
        await regs.wr(R["ERS_R_ERR_CAUSE"], bad)
        await expect("ERS_R_ERR_CAUSE", 0, "after W1C of PROF_BAD")
        await regs.wr(R["ERS_R_IRQ_ENABLE"], 0)
        shipped = env.profiles.get(p)
        if shipped:
            await drv.set_profile(p, shipped)
        else:
            await drv.set_profile(p, Profile(0, 0, 0), wait=False)
            # Zero fields are invalid too: the cause is raised again, then cleared.
            await settle_irq(dut)
            await regs.wr(R["ERS_R_ERR_CAUSE"], bad)
            await regs.wr(R["ERS_R_IRQ_STATUS"], err)
        await expect("ERS_R_ERR_CAUSE", 0, "at the end")
        await expect("ERS_R_IRQ_STATUS", 0, "at the end")
