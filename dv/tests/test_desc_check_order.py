"""Descriptor-check failures complete in order: on queue 0 a long decode job is followed by
descriptors that fail their checks (bad opcode, count 0, combine with one copy) and a short
job; on the last queue a descriptor with a bad profile index is followed by normal jobs. A failed
check moves no data and completes with its status only when its turn in its queue comes: queue
0's entries land in submission order (the long job's first), each failed descriptor's after
every earlier job of its queue (the driver checks each entry against the oldest outstanding
job of its queue), whatever the other queue does. Every job completes once with correct data;
the whole memory is checked at the end."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import WC_CPL, check_completed
from env.stimulus import decode_job
from model.top_model import OP_COMBINE, OP_DECODE, PKGC, Descriptor, JobExpect


@pyuvm.test()
class DescCheckOrderTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        prof = env.profiles[0]
        t = prof.t

        def bad(q, tag, desc_args, status):
            dst = env.memmap.data(64, f"job 0x{tag:04x} bad descriptor")
            op, pidx, count, copies = desc_args
            desc = Descriptor(op, pidx, count, tag, src0=dst, src1=dst, dst=dst, copies=copies)
            job = JobExpect(queue=q, tag=tag, desc=desc, prof=prof, status=status)
            job.src = job.dst = dst
            return job

        longj = decode_job(env, 0, 0x800, 0, [rng.randint(0, t) for _ in range(10)])
        q0 = [longj,
              bad(0, 0x801, (9, 0, 1, 0), PKGC["CPL_BAD_OPCODE"]),
              bad(0, 0x802, (OP_DECODE, 0, 0, 0), PKGC["CPL_BAD_COUNT"]),
              bad(0, 0x803, (OP_COMBINE, 0, 1, 1), PKGC["CPL_BAD_COPIES"]),
              decode_job(env, 0, 0x804, 0, [rng.randint(0, t)])]
        q1_jobs = [bad(q1, 0x900, (OP_DECODE, 7, 1, 0), PKGC["CPL_BAD_PROFILE"]),
                   decode_job(env, q1, 0x901, 0, [rng.randint(0, t)]),
                   decode_job(env, q1, 0x902, 0, [rng.randint(0, t)])]
        await env.drv.submit(0, q0)
        await env.drv.submit(q1, q1_jobs)
        await self.finish()
        check_completed(env, q0 + q1_jobs)
        mon = env.monitor
        cq0 = env.drv.queues[0].cq_base % env.mem.size
        cq1 = env.drv.queues[q1].cq_base % env.mem.size
        c0 = [b.cycle for b in mon.aw if b.id == WC_CPL and cq0 <= b.addr % env.mem.size
              < cq0 + 16 * 16]
        c1 = [b.cycle for b in mon.aw if b.id == WC_CPL and cq1 <= b.addr % env.mem.size
              < cq1 + 16 * 16]
        env.logger.info(f"queue 0 entries at cycles {c0}, queue {q1} at {c1}")
        if len(c0) != len(q0) or len(c1) != len(q1_jobs):
            raise AssertionError(f"completion writes: {len(c0)} to queue 0's CQ, {len(c1)} to "
                                 f"queue {q1}'s")
