"""Error and halt interrupts, status, mask and write-one-to-clear, through the crossing:
  * error causes from real events: a descriptor that fails its checks (ERR_CAUSE.JOB), a write
    to a profile while it is computing (refused with SLVERR, ERR_CAUSE.PROF_LOCKED), a commit
    of invalid fields (ERR_CAUSE.PROF_BAD); each sets IRQ_STATUS.ERROR; irq_error is
    IRQ_STATUS.ERROR AND IRQ_ENABLE.ERROR (low with the enable clear, high when set); each
    cause bit clears by its own W1C, writes of 0 change nothing, IRQ_STATUS.ERROR clears on
    its own;
  * halt: a halt armed on any codeword sets IRQ_STATUS.HALT; irq_halt follows the enable;
    IRQ_STATUS.HALT clears by W1C while the halt is still in effect (an event-set status) and
    STATUS.HALTED stays until HALT_RESUME; irq_error is not disturbed by the halt, nor
    irq_halt by the errors; the job then completes intact."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess
from env.reg_agent import SLVERR
from env.reg_checks import RegCheckError, check_irq_pins, settle_irq
from env.regmap import R, p_reg
from env.stimulus import decode_job
from model.top_model import PKGC, Descriptor, JobExpect, Profile


@pyuvm.test()
class IrqErrorHaltTest(ErsBaseTest):
    budget_cycles = 800_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        regs = env.regs
        dut = env.dut
        await self.bring_up(queues=(0,), sq_size=8, cq_size=8)
        mon = MonitorAccess(env)
        err, halt = R["ERS_IRQ_ERROR"], R["ERS_IRQ_HALT"]
        errs = []

        async def expect(reg, want, what):
            got = await regs.rd(R[reg])
            if got != want:
                errs.append(f"{what}: {reg[6:]} 0x{got:x}, expected 0x{want:x}")

        async def pins(what, error=0, halted=0):
            await settle_irq(dut)
            try:
                check_irq_pins(dut, error=error, halt=halted, when=what)
            except RegCheckError as exc:
                errs.append(str(exc))

        # JOB: a descriptor with a bad opcode.
        dst = env.memmap.data(64, "refused-descriptor destination")
        bad = JobExpect(queue=0, tag=0x3100, desc=Descriptor(0, 0, 1, 0x3100, src0=dst, dst=dst),
                        prof=env.profiles[0], status=PKGC["CPL_BAD_OPCODE"])
        await self.run_jobs(0, [bad])
        await expect("ERS_R_ERR_CAUSE", R["ERS_ERR_JOB"], "bad descriptor")
        await expect("ERS_R_IRQ_STATUS", err, "bad descriptor")
        await pins("error pending, disabled")
        await regs.wr(R["ERS_R_IRQ_ENABLE"], err)
        await pins("error pending, enabled", error=1)
        # PROF_LOCKED: a profile written while it computes.
        p = 2 if env.params["N_PROFILES"] > 2 else 1
        prof = env.profiles.get(p, Profile(0, 100, 92))
        await env.drv.set_profile(p, prof, wait=False)
        resp = await regs.write(p_reg(p, R["ERS_P_N"]), prof.n)
        state = await regs.rd(p_reg(p, R["ERS_P_STATE"]))
        if state & R["ERS_P_STATE_MASK"] == R["ERS_PS_COMPUTING"] or resp == SLVERR:
            want = R["ERS_ERR_JOB"] | R["ERS_ERR_PROF_LOCKED"]
            if resp != SLVERR:
                errs.append("write to a computing profile answered OKAY")
            await expect("ERS_R_ERR_CAUSE", want, "write to a computing profile")
        else:
            env.logger.info("profile computation finished before the write: PROF_LOCKED not "
                            "exercised")
        await env.drv.wait_profile_valid(p)
        # PROF_BAD.
        await env.drv.set_profile(p, Profile(0, 10, 20), wait=False)
        cause = await regs.rd(R["ERS_R_ERR_CAUSE"])
        if not cause & R["ERS_ERR_PROF_BAD"]:
            errs.append(f"bad commit: ERR_CAUSE 0x{cause:x} without PROF_BAD")
        await regs.wr(R["ERS_R_ERR_CAUSE"], 0)
        await expect("ERS_R_ERR_CAUSE", cause, "W1C of 0")
        for bit in ("ERS_ERR_JOB", "ERS_ERR_PROF_LOCKED", "ERS_ERR_PROF_BAD"):
            cause &= ~R[bit]
            await regs.wr(R["ERS_R_ERR_CAUSE"], R[bit])
            await expect("ERS_R_ERR_CAUSE", cause, f"W1C of {bit[8:]}")
        await expect("ERS_R_IRQ_STATUS", err, "causes cleared, status not")
        await pins("causes cleared, status pending", error=1)
        await regs.wr(R["ERS_R_IRQ_STATUS"], err)
        await pins("status cleared")
        await env.drv.set_profile(p, prof)
        # Halt interrupt.
        await regs.wr(R["ERS_R_IRQ_ENABLE"], 0)
        await mon.halt_arm(any_cw=True)
        job = decode_job(env, 0, 0x3200, 0, [1, 0])
        await env.drv.submit(0, [job])
        waited = 0
        while not (await mon.halt_status())["halted"]:
            await env.clk.core_cycles(50)
            waited += 50
            if waited > 20000:
                raise RegCheckError("no halt")
        await expect("ERS_R_IRQ_STATUS", halt, "halted")
        await pins("halt pending, disabled")
        await regs.wr(R["ERS_R_IRQ_ENABLE"], halt | err)
        await pins("halt pending, enabled", halted=1)
        await regs.wr(R["ERS_R_IRQ_STATUS"], halt)
        await expect("ERS_R_IRQ_STATUS", 0, "W1C of HALT while halted")
        await pins("halt status cleared, still halted")
        st = await regs.rd(R["ERS_R_STATUS"])
        if not st & R["ERS_STATUS_HALTED"]:
            errs.append(f"STATUS 0x{st:x}: HALTED cleared by the W1C")
        await mon.halt_resume()
        await env.drv.run_until_done([0])
        st = await regs.rd(R["ERS_R_STATUS"])
        if st & R["ERS_STATUS_HALTED"]:
            errs.append(f"STATUS 0x{st:x}: HALTED after the resume")
        await regs.wr(R["ERS_R_IRQ_ENABLE"], 0)
        if errs:
            raise RegCheckError(f"{len(errs)} interrupt checks failed: " + "; ".join(errs[:12]))
        await self.finish()
