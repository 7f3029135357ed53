"""Decode, encode and combine-and-decode over every queue at once: each queue (weights 1 to 3)
gets, in a random order, an encode job, a decode job with random errors (0 to t a codeword), a
decode job with an erasure bitmap (errors and erasures within the radius, one codeword at
2v+e = n-k and one past it), a three-copy and a two-copy combine-and-decode job, of 1 to 5
codewords each; even queues use the shipped GF(2^8) profile 0, odd queues the GF(2^10)
profile 1, so that both fields' packing and unpacking stream through the engine interleaved
with each other and with every opcode. Buffers at random byte offsets, random stalls on every
AXI channel, everything submitted before the engine is enabled. Every job completes once, in
order in its queue, with data, records and completion entry from the model, and the whole
memory is checked at the end."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.stimulus import (combine_job, decode_job, decode_job_era, encode_job, errata,
                          three_copies, two_copies)


def era_cases(rng, prof, count):
    """Errata of a bitmap decode job: within the radius, then 2v+e = n-k, then one past it."""
    nk = prof.nk
    out = []
    for c in range(count):
        if c == count - 1 and count > 2:
            v = rng.randint(0, (nk + 1) // 2)
            out.append(errata(rng, prof, v, nk + 1 - 2 * v))
        elif c == count - 2 and count > 2:
            v = rng.randint(0, nk // 2)
            out.append(errata(rng, prof, v, nk - 2 * v))
        else:
            v = rng.randint(0, nk // 2)
            out.append(errata(rng, prof, v, rng.randint(0, nk - 2 * v)))
    return out


@pyuvm.test()
class QueueOpsMixTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*sorted(set(DECODE_UNITS + ENCODE_UNITS)))
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        queues = list(range(nq))
        weights = {q: rng.randint(1, 3) for q in queues}
        await self.bring_up(queues=queues, sq_size=8, cq_size=8, weights=weights)
        await env.drv.enable(False)
        env.mem.set_stalls(prob=0.1, max_run=4)
        for q in queues:
            idx = q % 2
            prof = env.profiles[idx]
            t, nk = prof.t, prof.nk
            tag = 0x7000 | q << 8

            def count():
                return rng.randint(1, 5)

            jobs = [
                encode_job(env, q, tag, idx, count()),
                decode_job(env, q, tag + 1, idx, [rng.randint(0, t) for _ in range(count())]),
                decode_job_era(env, q, tag + 2, idx, era_cases(rng, prof, rng.randint(3, 5))),
                combine_job(env, q, tag + 3, idx,
                            [three_copies(rng, prof, rng.randint(0, 8), rng.randint(0, t // 2),
                                          rng.randint(0, nk // 2)) for _ in range(count())]),
                combine_job(env, q, tag + 4, idx,
                            [two_copies(rng, prof, rng.randint(0, nk - 2), rng.randint(0, 1))
                             for _ in range(count())]),
            ]
            rng.shuffle(jobs)
            await env.drv.submit(q, jobs)
        await env.drv.enable(True)
        await self.finish()
