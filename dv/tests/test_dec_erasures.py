"""Errors-and-erasures decoding from an erasure bitmap (boot RS(255,247) and RS(528,520),
enterprise RS(255,239) and RS(528,514)), every codeword's result from the model: random e
erasures with random v errors (2v+e <= n-k), 2v+e exactly n-k and n-k+1, erasures at the first
and the last transmitted symbol, erasures flagged on symbols that are correct, e = n-k, and
erasure overflow (e > n-k: the codeword written unmodified, reason 1 in its record;
e = 100 and every symbol erased, where the record's erasure count saturates at 63); a job of
32 codewords with random e (0..n-k+2) and v (up to one past the radius). Bitmaps and data at
random and odd byte offsets, random memory latency and backpressure."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import decode_job_era, errata


def erasure_cases(rng, prof):
    nk, last = prof.nk, prof.stored - 1
    cases = []
    for _ in range(6):  # random e and v within the radius
        e = rng.randint(1, nk)
        cases.append(errata(rng, prof, rng.randint(0, (nk - e) // 2), e))
    for v in (0, nk // 2 - 1, rng.randint(1, nk // 2 - 1)):  # 2v+e = n-k
        cases.append(errata(rng, prof, v, nk - 2 * v))
    for v in (1, nk // 2, rng.randint(1, nk // 2)):  # 2v+e = n-k+1
        cases.append(errata(rng, prof, v, nk + 1 - 2 * v))
    # first and last transmitted symbols erased (and wrong), with errors up to the radius
    ch, fl = errata(rng, prof, (nk - 4) // 2, 2, keep=(0, last))
    cases.append((sorted(ch + [0, last]), sorted(fl + [0, last])))
    ch, fl = errata(rng, prof, 0, nk - 2, keep=(0, last))
    cases.append((sorted(ch + [last]), sorted(fl + [0, last])))  # symbol 0 erased but right
    cases.append(errata(rng, prof, (nk - 3) // 2, 3, erase_correct=2))  # correct symbols flagged
    cases.append(errata(rng, prof, 0, nk, erase_correct=nk // 2))  # e = n-k
    cases.append(errata(rng, prof, 0, nk, erase_correct=0))
    cases.append(errata(rng, prof, 1, nk + 1))  # overflow
    cases.append(errata(rng, prof, 0, rng.randint(nk + 2, min(60, prof.stored))))
    cases.append(errata(rng, prof, 2, 100, erase_correct=10))  # past the count's range
    cases.append(errata(rng, prof, 0, prof.stored))  # every symbol erased
    return cases


@pyuvm.test()
class DecErasuresTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        await self.bring_up()
        env.mem.set_stalls(prob=0.1, max_run=4)
        p0 = env.profiles[0]
        cases = erasure_cases(rng, p0)
        rng.shuffle(cases)
        half = len(cases) // 2
        jobs = [decode_job_era(env, 0, 0xE00, 0, cases[:half], 0, 0, 0),
                decode_job_era(env, 0, 0xE01, 0, cases[half:], 5, 11, 3),
                decode_job_era(env, 0, 0xE02, 0, [errata(rng, p0, 1, p0.nk - 2)], None, None,
                               None)]
        rand = []
        for _ in range(32):  # random e and v, a few past the radius
            e = rng.randint(0, p0.nk + 2)
            rand.append(errata(rng, p0, rng.randint(0, max(0, p0.nk + 1 - e) // 2), e,
                               erase_correct=rng.randint(0, e // 4)))
        jobs.append(decode_job_era(env, 0, 0xE04, 0, rand))
        p1 = env.profiles[1]
        g10 = [errata(rng, p1, 1, p1.nk - 2, keep=(0,)), errata(rng, p1, 0, p1.nk),
               errata(rng, p1, 1, p1.nk - 1), errata(rng, p1, 0, p1.nk + 1)]
        jobs.append(decode_job_era(env, 0, 0xE03, 1, g10, 9, 1, 7))
        for j in jobs:
            env.logger.info(f"job 0x{j.tag:04x} {j.prof.name()}: {j.desc.count} codewords, "
                            f"(v, e, ok, reason) "
                            f"{[(r.n_err, r.n_era, r.ok, r.reason) for r in j.results]}")
        await env.drv.submit(0, jobs)
        await self.finish()
