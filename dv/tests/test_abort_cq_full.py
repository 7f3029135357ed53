"""Queue abort with a full CQ (the queue manager's chapter, "CQ full during an abort"): queue 0
has a 4-entry CQ and eight one-codeword jobs, and software does not consume completions, so
three entries land and the rest wait for credit (four of them prefetched). Software aborts the
queue and still does not consume: no entry is dropped or overwritten, ABORT_DONE stays clear and
ACTIVE set. Once software consumes the CQ, the prefetched descriptors complete as aborted, in
order, ABORT_DONE rises, and after its W1C and a re-enable the descriptor left in the ring runs
normally; every completion is checked and the whole memory at the end."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import abort_queue, mark_abort_window, reenable_queue
from env.regmap import R, q_reg
from env.stimulus import decode_job
from model.top_model import PKGC

CQ_SIZE = 4
JOBS = 8


@pyuvm.test()
class AbortCqFullTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        drv = env.drv
        regs = env.regs
        rng = env.rng
        await self.bring_up(sq_size=16, cq_size=CQ_SIZE)
        t = env.profiles[0].t
        qm = drv.queues[0]
        jobs = [decode_job(env, 0, 0x7E0 + i, 0, [rng.randint(0, t)]) for i in range(JOBS)]
        await drv.submit(0, jobs)
        for _ in range(400):
            if await regs.rd(q_reg(0, R["ERS_Q_CQ_TAIL"])) == CQ_SIZE - 1:
                break
            await env.clk.core_cycles(50)
        await env.clk.core_cycles(1000)
        mark_abort_window(env, 0)
        await regs.wr(q_reg(0, R["ERS_Q_CTRL"]), R["ERS_QCTRL_ABORT"])
        await env.clk.core_cycles(3000)
        st = await regs.rd(q_reg(0, R["ERS_Q_STATUS"]))
        tail = await regs.rd(q_reg(0, R["ERS_Q_CQ_TAIL"]))
        phases = [env.mem.read(qm.cq_base + i * PKGC["CPL_BYTES"], 16)[15] >> 7
                  for i in range(CQ_SIZE)]
        if st & R["ERS_QSTATUS_ABORT_DONE"] or not st & R["ERS_QSTATUS_ACTIVE"]:
            raise AssertionError(f"abort with a full CQ: Q_STATUS 0x{st:x}, expected ACTIVE set "
                                 f"and ABORT_DONE clear while software does not consume")
        if tail != CQ_SIZE - 1 or phases != [1] * (CQ_SIZE - 1) + [0]:
            raise AssertionError(f"abort with a full CQ: CQ_TAIL {tail}, phase bits {phases}")
        head = await abort_queue(env, 0, write=False)
        if len(qm.pending) != (qm.sq_tail - head) % qm.sq_size:
            raise AssertionError(f"after ABORT_DONE: {len(qm.pending)} jobs pending, SQ_HEAD "
                                 f"{head}")
        for job in qm.pending:
            job.outcomes = None
            job.abort_window = False
        await reenable_queue(env, 0)
        await self.finish()
