"""Punctured codes of one beat (n = P, so z = 0 and B = 1): the punctured parity placeholders sit
in the first beat of every codeword, and the architecture's packer flags them as erasures in
each codeword of a job, not only in the first. Two profiles written through the profile
registers: n-k = 3 with p = 2 (the placeholders use two of the three parity symbols' worth of
radius: as errors they would be beyond it) and n-k = 2 with p = 1 (a placeholder taken as an
error is still corrected, but the record's error and erasure counts differ). Encode jobs, and
decode jobs of several codewords with the punctured parity only and with one more error or
bitmap erasure where the radius allows it. Expected codewords and records from the model."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.stimulus import decode_job, decode_job_era, encode_job, errata
from model.top_model import Profile


@pyuvm.test()
class DecPunctureOneBeatTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*sorted(set(DECODE_UNITS + ENCODE_UNITS)))
        env = self.env
        rng = env.rng
        n = env.params["P"]
        await self.bring_up()
        profs = {0: Profile(0, n, n - 3, punct=2), 1: Profile(0, n, n - 2, fcr=1, punct=1)}
        for idx, prof in profs.items():
            if not await env.drv.set_profile(idx, prof):
                raise AssertionError(f"{prof.name()} refused by the commit check")
            env.profiles[idx] = prof
        jobs = []
        tag = 0xC00
        for idx, prof in profs.items():
            room = prof.nk - prof.punct  # 2v+e left beside the punctured erasures
            jobs += [encode_job(env, 0, tag, idx, 4),
                     decode_job(env, 0, tag + 1, idx, [0, 0, 0, 0, 0]),
                     decode_job_era(env, 0, tag + 2, idx,
                                    [([], []), errata(rng, prof, 0, room), ([], []),
                                     errata(rng, prof, 0, room), ([], [])])]
            tag += 0x10
        await env.drv.submit(0, jobs)
        await self.finish()
