"""A completion entry's own write answers an error (the queue manager's chapter, "Completion
entry write error": the entry counts as written, the CQ tail advances past it, the entry may be
missing in memory, and the queue enters its CQ error state): three one-codeword jobs on queue 0,
the second one's entry write answers DECERR (the memory drops its data). Q_STATUS.CQ_ERROR is
set, ERR_CAUSE.JOB and IRQ_STATUS.ERROR are raised, Q_CTRL.ENABLE reads clear and a write of it
is answered OKAY and not taken while CQ_ERROR is set; the jobs already dispatched complete and
their entries are written, the second slot of the ring stays as software left it, and the
second job's data and records are correct (only its entry was lost). Software finds the landed
entries from CQ_TAIL, skips the lost one, clears CQ_ERROR and enables the queue again: the job
not yet dispatched, if any, and two more jobs complete normally. Jobs of another queue are not
affected; the whole memory is checked at the end."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import WC_CPL, check_err_cause
from env.regmap import R, q_reg
from env.stimulus import decode_job
from model.top_model import PKGC


@pyuvm.test()
class CplWriteErrorTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        drv = env.drv
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        t = env.profiles[0].t
        qm = drv.queues[0]
        jobs = [decode_job(env, 0, 0x150 + i, 0, [rng.randint(0, t)]) for i in range(3)]
        other = [decode_job(env, q1, 0x250 + i, 0, [rng.randint(0, t)]) for i in range(2)]
        lo = qm.cq_base + 1 * PKGC["CPL_BYTES"]
        rule = env.mem.add_error("w", lo, lo + PKGC["CPL_BYTES"], AxiResp.DECERR, ids=WC_CPL)
        await drv.submit(0, jobs)
        await drv.submit(q1, other)
        cq_error = R.get("ERS_QSTATUS_CQ_ERROR", 1 << 2)  # Q_STATUS bit 2
        status = q_reg(0, R["ERS_Q_STATUS"])
        ctrl = q_reg(0, R["ERS_Q_CTRL"])
        for _ in range(60):
            st = await env.regs.rd(status)
            if st & cq_error:
                break
            await env.clk.core_cycles(100)
        else:
            raise AssertionError(f"Q_STATUS 0x{st:x}: no CQ error after the entry's write error")
        if rule.hits != 1:
            raise AssertionError(f"the second entry's write got {rule.hits} errors")
        await check_err_cause(env, R["ERS_ERR_JOB"], "after a completion write error")
        if await env.regs.rd(ctrl) & R["ERS_QCTRL_ENABLE"]:
            raise AssertionError("Q_CTRL.ENABLE still set in the CQ error state")
        await env.regs.wr(ctrl, R["ERS_QCTRL_ENABLE"])
        if await env.regs.rd(ctrl) & R["ERS_QCTRL_ENABLE"]:
            raise AssertionError("Q_CTRL.ENABLE taken while CQ_ERROR is set")
        # The jobs already dispatched complete: wait until ACTIVE falls or every entry landed.
        for _ in range(400):
            st = await env.regs.rd(status)
            tail = await env.regs.rd(q_reg(0, R["ERS_Q_CQ_TAIL"]))
            if tail == 3 or not st & R["ERS_QSTATUS_ACTIVE"]:
                break
            await env.clk.core_cycles(100)
        done = await drv.poll(0)
        if [j.tag for j in done] != [0x150]:
            raise AssertionError(f"before the lost entry: {[hex(j.tag) for j in done]} "
                                 f"completed, expected 0x150 only")
        if tail < 2:
            raise AssertionError(f"CQ_TAIL {tail}: the lost entry not counted as written")
        # Software skips the lost entry: the job's own output was written correctly.
        lost = qm.pending[0]
        env.sb.check_job_memory(lost)
        qm.pop()
        await env.regs.wr(q_reg(0, R["ERS_Q_CQ_HEAD"]), qm.cq_head)
        await drv.poll(0)
        await env.regs.wr(status, cq_error)
        if await env.regs.rd(status) & cq_error:
            raise AssertionError("CQ_ERROR not cleared by its W1C")
        await env.regs.wr(ctrl, R["ERS_QCTRL_ENABLE"])
        more = [decode_job(env, 0, 0x158 + i, 0, [rng.randint(0, t)]) for i in range(2)]
        await drv.submit(0, more)
        await self.finish()
