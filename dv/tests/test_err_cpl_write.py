"""A completion entry's own write answers an error (the queue manager's chapter: the entry counts
as written, the CQ tail advances past it and the error interrupt is raised; the entry may be
missing in memory): three one-codeword jobs on queue 0, the second one's entry write answers
DECERR (the memory drops its data). The first and third entries land with their phase bit, the
second slot of the ring stays as software left it; CQ_TAIL reaches 3, ERR_CAUSE.JOB and
IRQ_STATUS.ERROR are set; the second job's data and records are correct (only its entry was
lost); jobs of another queue are not affected; the whole memory is checked at the end."""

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
        # Wait for the engine to report every entry written.
        for _ in range(400):
            if await env.regs.rd(q_reg(0, R["ERS_Q_CQ_TAIL"])) == 3:
                break
            await env.clk.core_cycles(100)
        else:
            raise AssertionError("CQ_TAIL did not reach 3")
        done = await drv.poll(0)
        if [j.tag for j in done] != [0x150]:
            raise AssertionError(f"before the lost entry: {[hex(j.tag) for j in done]} "
                                 f"completed, expected 0x150 only")
        if rule.hits != 1:
            raise AssertionError(f"the second entry's write got {rule.hits} errors")
        await check_err_cause(env, R["ERS_ERR_JOB"], "after a completion write error")
        # Software skips the lost entry: the job's own output was written correctly.
        lost = qm.pending[0]
        env.sb.check_job_memory(lost)
        qm.pop()
        await env.regs.wr(q_reg(0, R["ERS_Q_CQ_HEAD"]), qm.cq_head)
        await self.finish()
