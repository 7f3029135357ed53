"""Random code profiles over the legal range, written through the profile registers: field,
n (up to 2^m-1), k (n-k from 2 to 2*T_MAX, k >= 1), first consecutive root (0..1023) and
punctured parity count p (0..n-k-1), with the edges k = 1, n-k = 2 and n = 2^m-1 with
p = n-k-1 among them. Enterprise: six profiles in profiles 2..7 at once; boot: three rounds
of two profiles rewritten into profiles 0 and 1. On each: an encode job of two codewords and a
decode job of four codewords with an erasure bitmap (random errors and erasures within the
radius, one codeword at 2v+e = n-k and one past it). Read bursts return out of order between
IDs (bitmap and data streams). Every job from the model."""

import pyuvm

from env.axi_reorder import ReorderReads
from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.stimulus import decode_job_era, encode_job, errata
from model.top_model import Profile


def random_profile(rng, t_max, kind=None):
    field = rng.randrange(2)
    n_max = (1 << (10 if field else 8)) - 1
    if kind == "k1":
        nk = rng.randint(2, 2 * t_max)
        n = nk + 1
    elif kind == "nk2":
        nk, n = 2, rng.randint(3, n_max)
    elif kind == "nmax":
        nk, n = rng.randint(2, 2 * t_max), n_max
    else:
        nk = rng.randint(2, 2 * t_max)
        n = rng.randint(nk + 1, n_max)
    punct = nk - 1 if kind == "nmax" else rng.randint(0, nk - 1)
    return Profile(field, n, n - nk, fcr=rng.randrange(1024), punct=punct)


def random_cases(rng, prof):
    room = prof.nk - prof.punct
    cases = []
    for _ in range(2):
        v = rng.randint(0, room // 2)
        cases.append(errata(rng, prof, v, rng.randint(0, room - 2 * v)))
    v = rng.randint(0, room // 2)
    cases.append(errata(rng, prof, v, room - 2 * v))
    v = rng.randint(0, (room + 1) // 2)
    cases.append(errata(rng, prof, v, room + 1 - 2 * v))
    rng.shuffle(cases)
    return cases


@pyuvm.test()
class RandomProfilesTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        require_units(*sorted(set(DECODE_UNITS + ENCODE_UNITS)))
        env = self.env
        rng = env.rng
        ReorderReads(env.mem, env.dut.core_clk, env.clk.core_ps, env.seed ^ 0x0DE)
        await self.bring_up()
        env.mem.set_stalls(prob=0.1, max_run=4, channels=("r", "w", "aw", "b"))
        t_max = env.params["T_MAX"]
        kinds = ["k1", "nk2", "nmax", None, None, None]
        profs = [random_profile(rng, t_max, k) for k in kinds]
        rng.shuffle(profs)
        if env.params["N_PROFILES"] >= 8:
            rounds = [list(zip(range(2, 8), profs))]
        else:
            rounds = [list(zip((0, 1), profs[i:i + 2])) for i in range(0, 6, 2)]
        tag = 0xD00
        for rnd in rounds:
            jobs = []
            for idx, prof in rnd:
                if not await env.drv.set_profile(idx, prof):
                    raise AssertionError(f"{prof.name()} refused by the commit check")
                env.profiles[idx] = prof
            for idx, prof in rnd:
                jobs.append(encode_job(env, 0, tag, idx, 2))
                jobs.append(decode_job_era(env, 0, tag + 1, idx, random_cases(rng, prof)))
                env.logger.info(f"profile {idx} {prof.name()}: (v, e, ok, reason) "
                                f"{[(r.n_err, r.n_era, r.ok, r.reason) for r in jobs[-1].results]}")
                tag += 0x10
            await env.drv.submit(0, jobs)
            await env.drv.run_until_done([0])
        await self.finish()
