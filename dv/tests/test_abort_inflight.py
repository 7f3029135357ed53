"""Queue abort with traffic in flight (the architecture's error table and the queue manager's
abort): queue 0 runs long decode jobs and the last queue runs its own jobs; once queue 0's first
job is writing and its second is reading, software aborts queue 0 and keeps consuming its CQ.
Fetching stops, every accepted descriptor of queue 0 completes exactly once, in order, as
aborted (or OK if it had finished), the aborted jobs with traffic are cut short (not every
source byte is read) and each completion entry follows every B response of its job's writes;
then ABORT_DONE is set, ERR_CAUSE.JOB with IRQ_STATUS.ERROR. The descriptors not fetched stay in
the ring: after the W1C of ABORT_DONE and a re-enable they run normally. The other queue's jobs
complete with correct data throughout; the whole memory is checked at the end."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import (RS_COPY, WC_CPL, abort_queue, check_err_cause, mark_abort_window,
                           read_areas, reenable_queue, write_areas)
from env.regmap import R
from env.stimulus import decode_job, encode_job
from model.top_model import CPL_ABORTED


@pyuvm.test()
class AbortInflightTest(ErsBaseTest):
    budget_cycles = 800_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        drv = env.drv
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        env.mem.set_stalls(prob=0.15, max_run=4)
        t = env.profiles[0].t
        # At 256 bits the read pacing's limit (6.75 codewords and the read-ahead allowance over
        # the memory's latency) covers a 6-codeword job whole, so that all its reads may be
        # granted before its first beat returns: longer jobs there keep a job in mid-read when
        # the abort lands.
        n_cw = 6 if env.mem.nb < 32 else 16
        q0_jobs = [decode_job(env, 0, 0x700 + i, 0, [rng.randint(0, t) for _ in range(n_cw)])
                   for i in range(12)]
        q1_jobs = [(encode_job(env, q1, 0x780 + i, 0, 2) if i % 2 else
                    decode_job(env, q1, 0x780 + i, 0, [rng.randint(0, t)] * 2))
                   for i in range(6)]
        await drv.submit(0, q0_jobs)
        await drv.submit(q1, q1_jobs)
        first = q0_jobs[0]
        while not env.monitor.w_beat_with(first.dst):
            await env.clk.core_cycles(16)
        # The abort lands while the next job of the queue is reading: the read engine serves
        # the jobs' reads in dispatch order, so once the first job writes, its reads may all
        # be done; the second job's first copy-0 beat marks a job in mid-read.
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
            raise AssertionError("no job completed as aborted")
        await check_err_cause(env, R["ERS_ERR_JOB"], "after the abort")
        for job in qm.pending:
            job.outcomes = None
            job.abort_window = False
        await reenable_queue(env, 0)
        await self.finish()
        mon = env.monitor
        # Cut short: an aborted job that had started reading did not read all its source.
        nb = env.mem.nb
        cut = 0
        for job in aborted:
            _, lo, hi = read_areas(job)[0]
            words = {b.lo for b in mon.r if b.id == RS_COPY[0] and lo - nb < b.lo < hi}
            total = (hi - 1) // nb - lo // nb + 1
            if words and len(words) < total:
                cut += 1
        if not cut:
            raise AssertionError("no aborted job was cut short: every aborted job that read "
                                 "its source read all of it")
        # Each completion entry after every B response of its job's writes.
        bcyc = mon.b_cycle_of()
        cq_lo = qm.cq_base % env.mem.size
        entries = [bu.cycle for bu in mon.aw if bu.id == WC_CPL and
                   cq_lo <= bu.addr % env.mem.size < cq_lo + 16 * qm.cq_size]
        if len(entries) != len(qm.completed):
            raise AssertionError(f"{len(entries)} completion writes to queue 0's CQ, "
                                 f"{len(qm.completed)} completions")
        errs = []
        for job, entry in zip(qm.completed, entries):
            areas = write_areas(job)
            last_b = 0
            for bu, bc in zip(mon.aw, bcyc):
                a = bu.addr % env.mem.size
                if any(ch == bu.id and lo - nb < a < hi for ch, lo, hi in areas):
                    last_b = max(last_b, bc if bc is not None else 1 << 62)
            if last_b >= entry:
                errs.append(f"job 0x{job.tag:04x}: completion AW at cycle {entry}, a B of its "
                            f"writes at {last_b}")
        if errs:
            raise AssertionError("; ".join(errs[:6]))
