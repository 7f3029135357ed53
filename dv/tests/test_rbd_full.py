"""The two ends of the rebuild path's erasure count (Architecture, "Rebuild path"), on both
shipped profiles:
  * e = n-k: no redundancy left to check, every codeword rebuilt with record flag unchecked;
    the lost symbols at random positions and at the n-k highest and lowest positions; one
    codeword also carries an error outside the list, which no check can see: the output is
    the codeword that agrees with the received word on every position not listed (the model's
    erasure-only solution, not the transmitted codeword), still unchecked;
  * e = 0 (n_list = 0, no list read): clean codewords are rebuilt (n_erasures 0), codewords
    with errors fall back to errors-only decoding, corrected up to t errors and uncorrectable
    past it.
Expected outputs and records from the model; random offsets and backpressure."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import REBUILD_UNITS, require_units
from env.stimulus import describe_rebuild, rebuild_job, rebuild_positions


@pyuvm.test()
class RbdFullTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        env = self.env
        rng = env.rng
        await self.bring_up()
        env.mem.set_stalls(prob=0.1, max_run=4)
        jobs = []
        tag = 0x5500
        for idx in (0, 1):
            prof = env.profiles[idx]
            nk, t = prof.nk, prof.t
            jobs.append(rebuild_job(env, 0, tag, idx, rebuild_positions(rng, prof, nk),
                                    [0, 0, 1, 0]))
            jobs.append(rebuild_job(env, 0, tag + 1, idx, list(range(prof.n - nk, prof.n)),
                                    [0, 0]))
            jobs.append(rebuild_job(env, 0, tag + 2, idx, list(range(nk)), [0, 0]))
            jobs.append(rebuild_job(env, 0, tag + 3, idx, [], [0, 1, t, t + 1, 0, t - 1]))
            tag += 0x10
        for j in jobs:
            env.logger.info(describe_rebuild(j))
        full = [r for j in jobs if j.desc.n_list == j.prof.nk for r in j.results]
        if not all(r.rebuilt and r.unchecked for r in full):
            raise AssertionError("the model does not rebuild every e = n-k codeword unchecked")
        require_units(*REBUILD_UNITS)
        await self.run_jobs(0, jobs)
        await self.finish()
