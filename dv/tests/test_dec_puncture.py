"""Punctured and shortened profiles written through the profile registers (enterprise and wide
profiles 2 and 3, boot profiles 0 and 1 rewritten): GF(2^8) RS(240,224) p = 4 fcr = 1 (boot
RS(240,232) p = 2) and GF(2^10) RS(600,580) p = 3 fcr = 5 (boot RS(600,593), odd n-k). Encode
writes each codeword without its last p parity symbols; decode reinserts them as erasures:
punctured parity alone, with errors, with errors and bitmap erasures at exactly 2v+e = n-k and
n-k+1, bitmap erasures up to e = n-k and one more (overflow); a received word within the radius
of a codeword that differs from the sent one in the punctured positions (the decoder corrects to
it) and one whose nearest full-length codeword differs in the shortened region (a locator root
outside the shortened length: uncorrectable); combine-and-decode of three copies (with a bitmap)
and two copies on both profiles, the disagreements adding to the punctured erasures. Expected
codewords, corrections and records from the model."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.stimulus import (combine_job, decode_job, decode_job_era, encode_job, errata, near_miss,
                          three_copies, two_copies)
from model.top_model import Profile

PROFILES = {
    "enterprise": {2: Profile(0, 240, 224, fcr=1, punct=4), 3: Profile(1, 600, 580, fcr=5,
                                                                         punct=3)},
    "boot": {0: Profile(0, 240, 232, fcr=1, punct=2), 1: Profile(1, 600, 593, fcr=5, punct=3)},
}
# Wide: the enterprise profiles; at P = 32 RS(240,224) has a front pad of 16 lanes and
# RS(600,580) one of 8, with the punctured placeholders in the last beat.
PROFILES["wide"] = PROFILES["enterprise"]


def punct_cases(rng, prof):
    nk, p = prof.nk, prof.punct
    room = nk - p  # 2v+e of the errors and bitmap erasures at the radius
    return [
        ([], []),  # punctured parity only
        errata(rng, prof, room // 2, 0),
        errata(rng, prof, room // 2 - 1, room - 2 * (room // 2 - 1)),  # 2v+e+p = n-k
        errata(rng, prof, 1, room - 2),
        errata(rng, prof, room // 2, room + 1 - 2 * (room // 2)),  # 2v+e+p = n-k+1
        errata(rng, prof, 1, room - 1),
        errata(rng, prof, 0, room, erase_correct=1),  # e = n-k with the punctured ones
        errata(rng, prof, 0, room + 1),  # overflow
        (near_miss(prof, rng, "punctured"), []),
        (near_miss(prof, rng, "shortened"), []),
    ]


@pyuvm.test()
class DecPunctureTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*sorted(set(DECODE_UNITS + ENCODE_UNITS)))
        env = self.env
        rng = env.rng
        await self.bring_up()
        profs = PROFILES[env.cfg_name]
        for idx, prof in profs.items():
            if not await env.drv.set_profile(idx, prof):
                raise AssertionError(f"{prof.name()} refused by the commit check")
            env.profiles[idx] = prof
        env.mem.set_stalls(prob=0.1, max_run=4)
        jobs = []
        tag = 0xB00
        for idx, prof in profs.items():
            cases = punct_cases(rng, prof)
            rng.shuffle(cases)
            jobs += [encode_job(env, 0, tag, idx, 3, 3, 0),
                     decode_job_era(env, 0, tag + 1, idx, cases, 1, 6, 5),
                     decode_job(env, 0, tag + 2, idx, [0, (prof.nk - prof.punct) // 2,
                                                      (prof.nk - prof.punct) // 2 + 1], 0, 3)]
            room = prof.nk - prof.punct
            jobs.append(combine_job(env, 0, tag + 3, idx,
                                    [three_copies(rng, prof, 12, 1, room - 3),
                                     three_copies(rng, prof, 6, room // 2, 0)],
                                    [rng.sample(range(prof.stored), 1), []], (2, 9, 0), 7, 4))
            jobs.append(combine_job(env, 0, tag + 4, idx,
                                    [two_copies(rng, prof, room, 0),
                                     two_copies(rng, prof, room - 1, 1)], None, (0, 13, None)))
            tag += 0x10
        for j in jobs:
            if j.results:
                env.logger.info(f"job 0x{j.tag:04x} {j.prof.name()}: (v, e, ok, reason) "
                                f"{[(r.n_err, r.n_era, r.ok, r.reason) for r in j.results]}")
        await env.drv.submit(0, jobs)
        await self.finish()
