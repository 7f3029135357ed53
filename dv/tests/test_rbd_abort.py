"""Queue abort during rebuild jobs (the architecture's error table and "Rebuild path"): queue
0 runs rebuild jobs of twelve codewords each (rebuilt and fallen-back codewords) and the last
queue runs decode and rebuild jobs of its own; once queue 0's first job is writing and its
second is reading, software aborts queue 0 and keeps consuming its CQ. Every accepted
descriptor of queue 0 completes exactly once, in order, as aborted or OK; an aborted job's
output bytes are each as before or as the model says; at least one aborted job was cut short;
ABORT_DONE, ERR_CAUSE.JOB and IRQ_STATUS.ERROR are set. After the W1C of ABORT_DONE and a
re-enable the descriptors left in the ring run normally (rebuild jobs with new lists), and the
other queue's jobs complete with the model's data throughout."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import REBUILD_UNITS, require_units
from env.err_tools import (RS_COPY, abort_queue, check_err_cause, mark_abort_window,
                           read_areas, reenable_queue)
from env.regmap import R
from env.stimulus import decode_job, rebuild_job, rebuild_positions
from model.top_model import CPL_ABORTED


@pyuvm.test()
class RbdAbortTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        env = self.env
        drv = env.drv
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        env.mem.set_stalls(prob=0.15, max_run=4)
        p0 = env.profiles[0]

        def rbd(q, tag, idx, count):
            prof = env.profiles[idx]
            e = rng.randint(1, prof.nk)
            extra = [rng.choice([0, 0, 1]) if e < prof.nk - 1 else 0 for _ in range(count)]
            return rebuild_job(env, q, tag, idx, rebuild_positions(rng, prof, e), extra)

        q0_jobs = [rbd(0, 0x5A00 + i, i % 2, 12) for i in range(10)]
        q1_jobs = [(rbd(q1, 0x5A80 + i, 0, 2) if i % 2 else
                    decode_job(env, q1, 0x5A80 + i, 0, [rng.randint(0, p0.t)] * 2))
                   for i in range(6)]
        require_units(*REBUILD_UNITS)
        await drv.submit(0, q0_jobs)
        await drv.submit(q1, q1_jobs)
        first = q0_jobs[0]
        while not env.monitor.w_beat_with(first.dst):
            await env.clk.core_cycles(16)
        nb = env.mem.nb
        _, lo2, hi2 = read_areas(q0_jobs[1])[0]
        while not any(b.id == RS_COPY[0] and lo2 - nb < b.lo < hi2 for b in env.monitor.r[-64:]):
            await env.clk.core_cycles(4)
        mark_abort_window(env, 0)
        head = await abort_queue(env, 0)
        qm = drv.queues[0]
        unfetched = (qm.sq_tail - head) % qm.sq_size
        if len(qm.pending) != unfetched:
            raise AssertionError(f"after ABORT_DONE: {len(qm.pending)} jobs of queue 0 without "
                                 f"a completion, {unfetched} descriptors not fetched (SQ_HEAD "
                                 f"{head})")
        aborted = [j for j in qm.completed if j.cpl.status == CPL_ABORTED]
        env.logger.info(f"abort: {len(qm.completed)} completions, {len(aborted)} aborted, "
                        f"{unfetched} descriptors left in the ring")
        if not aborted:
            raise AssertionError("no rebuild job completed as aborted")
        await check_err_cause(env, R["ERS_ERR_JOB"], "after the abort")
        for job in qm.pending:
            job.outcomes = None
            job.abort_window = False
        await reenable_queue(env, 0)
        # New jobs after the abort: the rebuild unit takes new lists.
        more = [rbd(0, 0x5AC0 + i, i % 2, 3) for i in range(3)]
        await drv.submit(0, more)
        await self.finish()
        mon = env.monitor
        cut = 0
        for job in aborted:
            _, lo, hi = read_areas(job)[0]
            words = {b.lo for b in mon.r if b.id == RS_COPY[0] and lo - nb < b.lo < hi}
            total = (hi - 1) // nb - lo // nb + 1
            if words and len(words) < total:
                cut += 1
        if not cut:
            raise AssertionError("no aborted rebuild job was cut short")
