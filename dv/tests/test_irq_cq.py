"""Completion interrupts through the clock crossing: a job whose descriptor does not ask for an
interrupt leaves CQ_IRQ_STATUS clear; one that asks (descriptor bit 7, coalescing off) sets
CQ_IRQ_STATUS bit q once its entry has landed, and irq_cq[q] follows status AND enable on
reg_clk: low while the enable is clear, high when it is set, low after the W1C. A job on a
second queue sets only its own bit. irq_error and irq_halt stay low."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import ENCODE_UNITS, require_units
from env.reg_checks import RegCheckError, check_irq_pins, settle_irq
from env.regmap import R
from env.stimulus import encode_job


@pyuvm.test()
class IrqCqTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*ENCODE_UNITS)
        env = self.env
        regs = env.regs
        dut = env.dut
        nq = env.params["N_QUEUES"]
        queues = (0, nq - 1)
        await self.bring_up(queues=queues)
        status = R["ERS_R_CQ_IRQ_STATUS"]
        enable = R["ERS_R_CQ_IRQ_ENABLE"]

        async def expect(want_status, want_pins, when):
            await settle_irq(dut)
            got = await regs.rd(status)
            if got != want_status:
                raise RegCheckError(f"{when}: CQ_IRQ_STATUS 0x{got:x}, expected "
                                    f"0x{want_status:x}")
            check_irq_pins(dut, cq=want_pins, when=when)

        async def one_job(q, tag, irq):
            job = encode_job(env, q, tag, 0, 1)
            job.desc.irq = irq
            await self.run_jobs(q, [job])

        await one_job(0, 0xB00, False)
        await expect(0, 0, "after a job without the interrupt flag")
        await one_job(0, 0xB01, True)
        await expect(1, 0, "after a job with the flag, enable clear")
        await regs.wr(enable, 1)
        await expect(1, 1, "enable set")
        await regs.wr(status, 1)
        await expect(0, 0, "after the W1C")
        q = queues[1]
        await regs.wr(enable, (1 << nq) - 1)
        await one_job(q, 0xB02, True)
        await expect(1 << q, 1 << q, f"after a job with the flag on queue {q}")
        await regs.wr(status, 1 << q)
        await expect(0, 0, "after the second W1C")
        await regs.wr(enable, 0)
        await self.finish()
