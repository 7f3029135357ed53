"""Rebuild codewords with errors beyond the lost symbols (Architecture, "Rebuild path"): with
e < n-k listed positions the spare errata syndromes are not zero and the codeword falls back
to the errors-and-erasures path with the same erasures (record flag fallback), which corrects
2v+e <= n-k and marks the rest uncorrectable, written back unmodified with the reason the
decode rules give. On both shipped profiles, for e = 1, a middle e and e = n-k-2: one job each
whose codewords are clean (rebuilt), with one extra error, with the most extra errors within
the radius (2v+e = n-k or n-k-1), one past it, and several past it, in random order; and
e = n-k-1 with one extra error (2v+e = n-k+1: uncorrectable). Every decision and output from
the model (cross-checked against reedsolo and galois); random offsets and backpressure."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import REBUILD_UNITS, require_units
from env.stimulus import describe_rebuild, rebuild_job, rebuild_positions


@pyuvm.test()
class RbdFallbackTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        env = self.env
        rng = env.rng
        await self.bring_up()
        env.mem.set_stalls(prob=0.1, max_run=4)
        jobs = []
        tag = 0x5400
        for idx in (0, 1):
            prof = env.profiles[idx]
            nk = prof.nk
            for e in (1, nk // 2 - 1, nk - 2):
                vmax = (nk - e) // 2
                extra = [0, 1, vmax, vmax + 1, vmax + 3, 0, 1]
                rng.shuffle(extra)
                jobs.append(rebuild_job(env, 0, tag, idx, rebuild_positions(rng, prof, e),
                                        extra))
                tag += 1
            jobs.append(rebuild_job(env, 0, tag, idx, rebuild_positions(rng, prof, nk - 1),
                                    [1, 0, 2]))
            tag += 1
        kinds = {"rebuilt": 0, "fallback corrected": 0, "fallback uncorrectable": 0}
        for j in jobs:
            env.logger.info(describe_rebuild(j))
            for r in j.results:
                if r.rebuilt:
                    kinds["rebuilt"] += 1
                elif r.ok:
                    kinds["fallback corrected"] += 1
                else:
                    kinds["fallback uncorrectable"] += 1
        if not all(kinds.values()):
            raise AssertionError(f"the cases do not cover every decision kind: {kinds}")
        env.logger.info(f"decisions: {kinds}")
        require_units(*REBUILD_UNITS)
        await self.run_jobs(0, jobs)
        await self.finish()
