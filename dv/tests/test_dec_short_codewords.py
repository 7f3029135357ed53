"""Short codewords back to back: random profiles of a few beats per codeword written through
the profile registers, where the decode framing, the solver and the Chien search run at
their shortest. Each round takes random fields and first consecutive roots, n-k from 2 to
2*T_MAX, k >= 1 and a random punctured parity count, of three kinds: one-beat codewords
(n <= P: the front pad and the punctured lanes share the beat with the data), codewords of up
to three beats, and n-k = 2*T_MAX codewords of at most three beats, which arrive faster than
one solver takes them (boot: two rounds of two profiles in profiles 0 and 1; enterprise: one
round in profiles 2 to 5). On each profile: a decode job of many codewords with an erasure
bitmap, mixing no errata, random errors and erasures within the radius, exactly
2v+e+p = n-k, one past it and erasure overflow (on the solver-bound profile mostly one to four
erasures), so that codewords with and without erasures follow each other faster than the
solver takes them and the stages queue behind one another; six one-codeword decode jobs with
bitmaps back to back (a stream of the next job complete before the current job ends); an
encode job of one-beat or two-beat messages; a three-copy combine-and-decode job. Random
stalls on the R, W and B channels. Every job from the model (codewords, records,
completions)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.stimulus import combine_job, decode_job_era, encode_job, errata, three_copies
from model.top_model import Profile, profile_commit_ok


def short_profile(rng, p_lanes, t_max, kind):
    """A legal profile of at most three beats: "one beat" (n <= P), "few beats" (n <= 3P),
    or "solver bound" (n-k = 2*T_MAX, at most three beats: codewords arrive faster than one
    solver takes them)."""
    while True:
        field = rng.randrange(2)
        nk = 2 * t_max if kind == "solver bound" else rng.randint(2, 2 * t_max)
        hi = p_lanes if kind == "one beat" else 3 * p_lanes
        if nk + 1 > hi:
            continue
        n = rng.randint(nk + 1, hi)
        prof = Profile(field, n, n - nk, fcr=rng.randrange(1024),
                       punct=rng.choice([0, 0, rng.randint(0, nk - 1)]))
        if profile_commit_ok(prof, t_max):
            return prof


def cw_cases(rng, prof, count, few_erasures=False):
    """(changed, flagged) per codeword: a mix over the radius and past it; with few_erasures
    mostly one to four bitmap erasures (short errata-syndrome steps, long solver runs)."""
    room = prof.nk - prof.punct
    out = []
    for _ in range(count):
        kind = rng.random()
        if few_erasures and kind < 0.7:
            e = rng.randint(1, min(4, room))
            v = rng.randint(0, (room - e) // 2)
        elif kind < 0.25:
            v, e = 0, 0
        elif kind < 0.45:
            v, e = min(rng.randint(1, max(1, room // 2)), room // 2), 0
        elif kind < 0.70:
            v = rng.randint(0, room // 2)
            e = rng.randint(0, room - 2 * v)
        elif kind < 0.82:
            v = rng.randint(0, room // 2)
            e = room - 2 * v
        elif kind < 0.92:
            v = rng.randint(0, (room + 1) // 2)
            e = room + 1 - 2 * v
        else:
            v, e = 0, rng.randint(room + 1, max(room + 1, prof.stored))
        e = min(e, prof.stored - v)
        out.append(errata(rng, prof, v, e))
    return out


@pyuvm.test()
class DecShortCodewordsTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*sorted(set(DECODE_UNITS + ENCODE_UNITS)))
        env = self.env
        rng = env.rng
        p_lanes = env.params["P"]
        t_max = env.params["T_MAX"]
        await self.bring_up(sq_size=32, cq_size=32)
        env.mem.set_stalls(prob=0.15, max_run=8, channels=("r", "w", "b"))
        if env.params["N_PROFILES"] >= 8:
            rounds = [[(2, "one beat"), (3, "few beats"), (4, "solver bound"),
                       (5, "one beat")]]
        else:
            rounds = [[(0, "one beat"), (1, "solver bound")],
                      [(0, "one beat"), (1, "few beats")]]
        tag = 0xE00
        for rnd in rounds:
            jobs = []
            for idx, kind in rnd:
                prof = short_profile(rng, p_lanes, t_max, kind)
                if not await env.drv.set_profile(idx, prof):
                    raise AssertionError(f"{prof.name()} refused by the commit check")
                env.profiles[idx] = prof
            for idx, kind in rnd:
                prof = env.profiles[idx]
                count = 40 if p_lanes == 16 else 24
                big = decode_job_era(env, 0, tag, idx,
                                     cw_cases(rng, prof, count, kind == "solver bound"))
                jobs.append(big)
                for j in range(6):
                    jobs.append(decode_job_era(env, 0, tag + 1 + j, idx,
                                               cw_cases(rng, prof, 1)))
                jobs.append(encode_job(env, 0, tag + 8, idx, 12))
                room = prof.nk - prof.punct
                cps = []
                for _ in range(4):
                    one = rng.randint(0, min(2, prof.stored))
                    two = rng.randint(0, min(1, prof.stored - one))
                    cps.append(three_copies(rng, prof, one, two,
                                            rng.randint(0, min(room, prof.stored - one - two))))
                jobs.append(combine_job(env, 0, tag + 9, idx, cps))
                env.logger.info(f"profile {idx} {prof.name()}: (v, e, ok, reason) "
                                f"{[(r.n_err, r.n_era, r.ok, r.reason) for r in big.results]}")
                tag += 0x10
            await self.run_jobs(0, jobs)
        await self.finish()
