"""Ring wrap and prefetch across the wrap: queue 0 with a 6-entry SQ and an 8-entry CQ runs 20
jobs (encode and decode, one to three codewords), submitted as ring space allows, so both rings
wrap several times and the CQ phase bit flips. Every descriptor fetch burst lies inside the SQ
ring (never across its end, never across 4 KB) and at least one fetch ends at the ring's end
with the next one starting at its base; every job completes once in order with correct data and
records, the SQ head and CQ tail end where software's pointers are."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import RS_DESC
from env.stimulus import decode_job, encode_job
from model.top_model import PKGC

SQ_SIZE = 6
CQ_SIZE = 8
JOBS = 20


@pyuvm.test()
class RingWrapTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        rng = env.rng
        await self.bring_up(sq_size=SQ_SIZE, cq_size=CQ_SIZE)
        env.mem.set_stalls(prob=0.1, max_run=3)
        t = env.profiles[0].t
        jobs = []
        for i in range(JOBS):
            n = rng.randint(1, 3)
            if i % 3 == 0:
                jobs.append(encode_job(env, 0, 0x400 + i, 0, n))
            else:
                jobs.append(decode_job(env, 0, 0x400 + i, 0, [rng.randint(0, t)] * n))
        await self.run_jobs(0, jobs)
        await self.finish()
        qm = env.drv.queues[0]
        ring_lo = qm.sq_base % env.mem.size
        ring_hi = ring_lo + SQ_SIZE * PKGC["DESC_BYTES"]
        nb = env.mem.nb
        fetches = [b for b in env.monitor.ar if b.id == RS_DESC]
        bad = []
        for b in fetches:
            lo = b.addr % env.mem.size
            hi = (lo // nb + b.len + 1) * nb
            if lo < ring_lo or hi > ring_hi or lo >> 12 != (hi - 1) >> 12:
                bad.append(f"0x{lo:x}..0x{hi:x}")
        if bad:
            raise AssertionError(f"descriptor fetches outside the ring [0x{ring_lo:x}, "
                                 f"0x{ring_hi:x}) or across 4 KB: {bad[:6]}")
        wraps = sum(1 for a, b in zip(fetches, fetches[1:])
                    if (a.addr % env.mem.size // nb + a.len + 1) * nb == ring_hi
                    and b.addr % env.mem.size == ring_lo)
        env.logger.info(f"{len(fetches)} descriptor fetches, {wraps} across the ring's wrap")
        if not wraps:
            raise AssertionError("no descriptor fetch ended at the ring's end followed by one "
                                 "at its base")
        if len(qm.completed) != JOBS:
            raise AssertionError(f"{len(qm.completed)} of {JOBS} jobs completed")
