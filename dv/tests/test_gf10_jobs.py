"""GF(2^10) at the top level with the shipped profile 1 (enterprise RS(528,514), boot
RS(528,520)): 10-bit symbols packed densely LSB first, each codeword on a byte boundary, the
unused bits of its last byte written as zero. Encode jobs of 1 and 8 codewords and decode jobs
of 1 codeword (t errors, first and last symbol among them) and 8 codewords (0..t errors, one
with t+1), interleaved in one queue at odd byte offsets, with random memory latency and
backpressure. Expected codewords, corrections and records from the model, checked against
reedsolo and galois.ReedSolomon."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.stimulus import decode_job, encode_job


@pyuvm.test()
class Gf10JobsTest(ErsBaseTest):
    budget_cycles = 2_000_000

    async def body(self):
        require_units(*sorted(set(DECODE_UNITS + ENCODE_UNITS)))
        env = self.env
        rng = env.rng
        await self.bring_up()
        env.mem.set_stalls(prob=0.15, max_run=4)
        prof = env.profiles[1]
        if prof.m != 10:
            raise AssertionError(f"profile 1 is {prof.name()}, expected a GF(2^10) code")
        t, last = prof.t, prof.stored - 1
        both_ends = sorted([0, last] + rng.sample(range(1, last), t - 2))
        multi = [rng.randint(0, t) for _ in range(7)] + [t + 1]
        rng.shuffle(multi)
        jobs = [encode_job(env, 0, 0xA00, 1, 1, 3, 5),
                decode_job(env, 0, 0xA01, 1, [both_ends], 7, 1),
                encode_job(env, 0, 0xA02, 1, 8, 1, 9),
                decode_job(env, 0, 0xA03, 1, multi, 13, 2)]
        env.logger.info(f"{prof.name()}: {len(jobs)} jobs, "
                        f"{sum(j.n_unc for j in jobs)} codewords uncorrectable in the model")
        await env.drv.submit(0, jobs)
        await self.finish()
