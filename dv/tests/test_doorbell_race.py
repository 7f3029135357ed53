"""Doorbell races: on two queues at once, software writes one descriptor at a time and rings the
SQ tail doorbell after each (the doorbells of both queues pipelined on the AXI4-Lite port, so
they land while the engine fetches the earlier descriptors of the same queue), rings a doorbell
again with an unchanged tail, and consumes completions with CQ head doorbells written while
further entries are landing. Every job completes once, in order per queue, with correct data;
no descriptor is fetched twice or skipped (the descriptor fetches cover each ring entry used
exactly once per pass); SQ head and CQ tail end at software's pointers."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import RS_DESC
from env.regmap import R, q_reg
from env.stimulus import decode_job, encode_job

JOBS = 12


@pyuvm.test()
class DoorbellRaceTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        drv = env.drv
        rng = env.rng
        nq = env.params["N_QUEUES"]
        queues = (0, nq - 1)
        await self.bring_up(queues=queues, sq_size=16, cq_size=16)
        t = env.profiles[0].t
        jobs = {q: [] for q in queues}
        for i in range(JOBS):
            ops = []
            for q in queues:
                tag = (q << 8) | i
                job = (encode_job(env, q, tag, 0, 1) if (i + q) % 3 == 0
                       else decode_job(env, q, tag, 0, [rng.randint(0, t)]))
                jobs[q].append(job)
                qm = drv.queues[q]
                idx = qm.push(job)
                env.sb.host_write(qm.desc_addr(idx), job.desc.pack())
                env.sb.expect_job(job)
                ops.append(("w", q_reg(q, R["ERS_Q_SQ_TAIL"]), qm.sq_tail))
                if i % 4 == 1:
                    ops.append(("w", q_reg(q, R["ERS_Q_SQ_TAIL"]), qm.sq_tail))  # same value
            res = await env.regs.batch(ops)
            if any(resp for _, resp in res):
                raise AssertionError(f"doorbells answered {[r for _, r in res]}")
            if i % 3 == 2:
                for q in queues:
                    await drv.poll(q)
        await self.finish()
        nb = env.mem.nb
        for q in queues:
            qm = drv.queues[q]
            base = qm.sq_base % env.mem.size
            fetched = [0] * qm.sq_size
            for b in env.monitor.ar:
                lo = b.addr % env.mem.size
                if b.id != RS_DESC or not base <= lo < base + qm.sq_size * 32:
                    continue
                hi = (lo // nb + b.len + 1) * nb
                for idx in range((lo - base) // 32, (hi - base) // 32):
                    fetched[idx] += 1
            want = [1 if i < JOBS else 0 for i in range(qm.sq_size)]
            if fetched != want:
                raise AssertionError(f"queue {q}: descriptor fetches per ring entry {fetched}, "
                                     f"expected {want}")
            if len(qm.completed) != JOBS:
                raise AssertionError(f"queue {q}: {len(qm.completed)} of {JOBS} completed")
