"""A full CQ handled by credit (the architecture's job flow: a queue is dispatched only while
jobs in flight plus CQ occupancy stay below the CQ size, so a completion never waits for CQ
space): queue 0 has a 4-entry CQ and 10 one-codeword jobs submitted at once, and software does
not consume completions for a long time. Exactly CQ size - 1 = 3 entries land (CQ_TAIL 3, the
fourth slot untouched), no entry is overwritten and the engine holds the rest without losing
one; the other queue keeps running meanwhile. Software then consumes one entry at a time,
slowly, and every job completes once, in order, with correct data."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.regmap import R, q_reg
from env.stimulus import decode_job
from model.top_model import PKGC

CQ_SIZE = 4
JOBS = 10


@pyuvm.test()
class CqCreditTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        drv = env.drv
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await drv.identify()
        for p in env.profiles:
            await drv.wait_profile_valid(p)
        await drv.setup_queue(0, 16, CQ_SIZE)
        await drv.setup_queue(q1, 16, 16)
        await drv.enable()
        t = env.profiles[0].t
        qm = drv.queues[0]
        jobs = [decode_job(env, 0, 0x500 + i, 0, [rng.randint(0, t)]) for i in range(JOBS)]
        await drv.submit(0, jobs)
        others = [decode_job(env, q1, 0x580 + i, 0, [rng.randint(0, t)]) for i in range(4)]
        await drv.submit(q1, others)
        await env.clk.core_cycles(6000)
        tail = await env.regs.rd(q_reg(0, R["ERS_Q_CQ_TAIL"]))
        phases = [env.mem.read(qm.cq_base + i * PKGC["CPL_BYTES"], 16)[15] >> 7
                  for i in range(CQ_SIZE)]
        if tail != CQ_SIZE - 1 or phases != [1] * (CQ_SIZE - 1) + [0]:
            raise AssertionError(f"with software not consuming: CQ_TAIL {tail}, phase bits "
                                 f"{phases}; expected {CQ_SIZE - 1} entries landed")
        await drv.run_until_done([q1])
        # Slow consumption: one entry per poll.
        while qm.pending:
            raw = env.mem.read(qm.cq_entry_addr(), PKGC["CPL_BYTES"])
            if raw[15] >> 7 == qm.phase:
                env.sb.check_completion(qm, qm.pending[0], raw)
                qm.sq_head = int.from_bytes(raw[4:6], "little")
                qm.pop()
                await env.regs.wr(q_reg(0, R["ERS_Q_CQ_HEAD"]), qm.cq_head)
            await env.clk.core_cycles(300)
            tail = await env.regs.rd(q_reg(0, R["ERS_Q_CQ_TAIL"]))
            occupancy = (tail - qm.cq_head) % CQ_SIZE
            if occupancy > CQ_SIZE - 1:
                raise AssertionError(f"CQ occupancy {occupancy}")
        await self.finish()
