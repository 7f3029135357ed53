"""RS(255,239) hard decoding from one queue (boot: RS(255,247)), single-codeword jobs: 0..t
errors at random positions; errors at the first symbol (position n-1), the last (position 0),
both, and t errors including both; t+1 errors (uncorrectable in the model unless it finds a
miscorrection within the radius: data written unmodified, record and completion say so).
Source and destination at random byte alignment; rings of 8 entries, so both wrap and the
phase bit inverts."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import decode_job


@pyuvm.test()
class DecSingleTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        await self.bring_up(sq_size=8, cq_size=8)  # 17 jobs: both rings wrap twice
        prof = env.profiles[0]
        t, last = prof.t, prof.stored - 1
        rng = env.rng
        specs = [v for v in range(t + 1)]
        specs += [[0], [last], [0, last], sorted([0, last] + rng.sample(range(1, last), t - 2))]
        specs += [t + 1] * 3 + [sorted([0, last] + rng.sample(range(1, last), t - 1))]
        jobs = [decode_job(env, 0, 0x100 + i, 0, [spec]) for i, spec in enumerate(specs)]
        unc = sum(j.n_unc for j in jobs)
        env.logger.info(f"{len(jobs)} single-codeword jobs, {unc} uncorrectable in the model")
        await self.run_jobs(0, jobs)
        await self.finish()
