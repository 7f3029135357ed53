"""Abort of prefetched, never-dispatched jobs and re-enable after abort done: with the write
channel stopped, the last queue's four jobs (a decode job, then three that fail their
checks) hold every job slot; queue 0 then gets six jobs, of which the prefetch takes four
(SQ_HEAD 4) that cannot be dispatched. Software aborts queue 0 and the write channel is let go: the four accepted descriptors complete once each, in order,
as aborted, with no data read or written for them (their sources and destinations untouched),
the two descriptors not fetched stay in the ring; ABORT_DONE rises with ERR_CAUSE.JOB and
IRQ_STATUS.ERROR, is cleared by its W1C, and after a re-enable the two run normally. The other
queue's jobs complete with correct data; the whole memory is checked at the end."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import (abort_queue, check_err_cause, read_areas, reenable_queue,
                           write_areas)
from env.regmap import R, q_reg
from env.stimulus import decode_job
from model.top_model import CPL_ABORTED, PKGC, Descriptor, JobExpect, Outcome

PF_DEPTH = 4  # the queue manager's prefetch entries per queue


@pyuvm.test()
class AbortPrefetchTest(ErsBaseTest):
    budget_cycles = 800_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        drv = env.drv
        regs = env.regs
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        t = env.profiles[0].t
        # The write channel is stopped: the other queue's first job cannot finish (no B
        # response) until it is let go after the abort, and the three descriptors behind it,
        # which fail their checks, hold the other slots without traffic until its turn.
        env.mem.set_stalls(prob=1.0, max_run=1, channels=("aw", "w"))
        busy_jobs = [decode_job(env, q1, 0x7C0, 0, [rng.randint(0, t)] * 4)]
        for i in range(1, 4):
            dst = env.memmap.data(64, f"job 0x{0x7C0 + i:04x} bad descriptor")
            busy_jobs.append(JobExpect(queue=q1, tag=0x7C0 + i, prof=env.profiles[0],
                                       desc=Descriptor(0, 0, 1, 0x7C0 + i, src0=dst, dst=dst),
                                       status=PKGC["CPL_BAD_OPCODE"]))
        await drv.submit(q1, busy_jobs)
        while await regs.rd(q_reg(q1, R["ERS_Q_SQ_HEAD"])) != 4:
            await env.clk.core_cycles(8)
        await env.clk.core_cycles(200)  # the four dispatched
        jobs = [decode_job(env, 0, 0x740 + i, 0, [rng.randint(0, t)]) for i in range(6)]
        await drv.submit(0, jobs)
        for _ in range(400):
            head = await regs.rd(q_reg(0, R["ERS_Q_SQ_HEAD"]))
            if head >= PF_DEPTH:
                break
            await env.clk.core_cycles(8)
        if head != PF_DEPTH:
            raise AssertionError(f"queue 0 SQ_HEAD {head} with every slot busy, expected "
                                 f"{PF_DEPTH} descriptors prefetched")
        for job in jobs[:PF_DEPTH]:
            job.outcomes = [Outcome(CPL_ABORTED)]
        await regs.wr(q_reg(0, R["ERS_Q_CTRL"]), R["ERS_QCTRL_ABORT"])
        env.mem.set_stalls(prob=0.0)
        head = await abort_queue(env, 0, write=False)
        qm = drv.queues[0]
        if head != PF_DEPTH or len(qm.pending) != len(jobs) - PF_DEPTH:
            raise AssertionError(f"after ABORT_DONE: SQ_HEAD {head}, {len(qm.pending)} jobs "
                                 f"pending; expected {PF_DEPTH} and {len(jobs) - PF_DEPTH}")
        nb = env.mem.nb
        touched = []
        for job in jobs[:PF_DEPTH]:
            for _, lo, hi in read_areas(job) + write_areas(job):
                for kind, lst in (("AR", env.monitor.ar), ("AW", env.monitor.aw)):
                    for bu in lst:
                        a = bu.addr % env.mem.size
                        if a < hi and (a // nb + bu.len + 1) * nb > lo:
                            touched.append(f"{kind} 0x{a:x} of job 0x{job.tag:04x}")
        if touched:
            raise AssertionError(f"aborted prefetched jobs moved data: {touched[:4]}")
        await check_err_cause(env, R["ERS_ERR_JOB"], "after the abort")
        await reenable_queue(env, 0)
        await self.finish()
