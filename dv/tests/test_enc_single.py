"""RS(255,239) encoding (boot: RS(255,247)) of single-codeword jobs from one queue: random
messages, the all-zero message (zero parity), the all-ones message, a single non-zero symbol at
the first message position (degree n-1) and at the last (degree n-k), so that every row of the
generator coefficient matrix is exercised; sources and destinations at random byte alignment.
Expected codewords from the model, whose parity agrees with reedsolo and galois.ReedSolomon;
rings of 8 entries, so both rings wrap and the phase bit inverts."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import ENCODE_UNITS, require_units
from env.stimulus import encode_job


@pyuvm.test()
class EncSingleTest(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        require_units(*ENCODE_UNITS)
        env = self.env
        rng = env.rng
        await self.bring_up(sq_size=8, cq_size=8)
        prof = env.profiles[0]
        k, top = prof.k, (1 << prof.m) - 1
        first = [rng.randrange(1, top + 1)] + [0] * (k - 1)
        last = [0] * (k - 1) + [rng.randrange(1, top + 1)]
        msgs = [None] * 8 + [[0] * k, [top] * k, first, last]
        jobs = [encode_job(env, 0, 0x600 + i, 0, 1,
                           messages=None if msg is None else [msg])
                for i, msg in enumerate(msgs)]
        env.logger.info(f"{len(jobs)} single-codeword encode jobs, {prof.name()}")
        await self.run_jobs(0, jobs)
        await self.finish()
