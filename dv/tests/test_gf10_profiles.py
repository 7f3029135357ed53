"""GF(2^10) with erasures, shortening and puncturing: the shipped profile 1 (enterprise
RS(528,514), boot RS(528,520)) decoding with an erasure bitmap, and two random GF(2^10)
profiles with odd n-k, shortened (n < 1023) and punctured (p >= 1), random first consecutive
root, written through the profile registers (enterprise profiles 4 and 5; boot profile 0
rewritten, then profile 1 once its jobs are done), each with encode jobs and decode jobs
(errors, bitmap erasures and punctured parity up to 2v+e = n-k, one past it, overflow), with
read bursts returned out of order between IDs. Every job's bytes and records from the model,
checked against reedsolo and galois.ReedSolomon."""

import pyuvm

from env.axi_reorder import ReorderReads
from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.stimulus import decode_job_era, encode_job, errata
from model.top_model import Profile


def random_gf10_profile(rng, t_max, n_max):
    """Odd n-k in 3..2*T_MAX-1, p in 1..n-k-1, k >= 1, n <= n_max."""
    nk = rng.randrange(3, 2 * t_max, 2)
    n = rng.randint(nk + 1, n_max)
    return Profile(1, n, n - nk, fcr=rng.randrange(1024), punct=rng.randint(1, nk - 1))


def gf10_cases(rng, prof):
    room = prof.nk - prof.punct
    v = rng.randint(0, room // 2)
    return [
        errata(rng, prof, v, room - 2 * v),  # 2v+e+p = n-k
        errata(rng, prof, room // 2, 0),
        errata(rng, prof, (room + 1) // 2, room + 1 - 2 * ((room + 1) // 2)),  # n-k+1
        errata(rng, prof, 0, room, erase_correct=1),
        errata(rng, prof, 0, room + 1),  # overflow
    ]


@pyuvm.test()
class Gf10ProfilesTest(ErsBaseTest):
    budget_cycles = 2_000_000

    async def body(self):
        require_units(*sorted(set(DECODE_UNITS + ENCODE_UNITS)))
        env = self.env
        rng = env.rng
        ReorderReads(env.mem, env.dut.core_clk, env.clk.core_ps, env.seed ^ 0x0DE)
        await self.bring_up()
        env.mem.set_stalls(prob=0.1, max_run=4, channels=("r", "w", "aw", "b"))
        t_max = env.params["T_MAX"]
        boot = env.params["N_PROFILES"] < 6
        # Short codes in boot (4 symbols a cycle) and enterprise alike: the simulation time
        # goes with n.
        profs = [random_gf10_profile(rng, t_max, 400), random_gf10_profile(rng, t_max, 1023)]
        p1 = env.profiles[1]
        if p1.m != 10:
            raise AssertionError(f"profile 1 is {p1.name()}, expected a GF(2^10) code")
        nk = p1.nk
        shipped = [errata(rng, p1, 1, nk - 2, keep=(0, p1.stored - 1)),
                   errata(rng, p1, nk // 2 - 2, 4), errata(rng, p1, 0, nk + 1)]
        rounds = [[(1, None, shipped), (0 if boot else 4, profs[0], None)],
                  [(1 if boot else 5, profs[1], None)]]
        tag = 0xA40
        for rnd in rounds:
            jobs = []
            for idx, prof, cases in rnd:
                if prof is not None:
                    if not await env.drv.set_profile(idx, prof):
                        raise AssertionError(f"{prof.name()} refused by the commit check")
                    env.profiles[idx] = prof
                    cases = gf10_cases(rng, prof)
                    jobs.append(encode_job(env, 0, tag, idx, 2, rng.randrange(16),
                                           rng.randrange(16)))
                jobs.append(decode_job_era(env, 0, tag + 1, idx, cases, rng.randrange(16),
                                           rng.randrange(16), rng.randrange(16)))
                tag += 0x10
                env.logger.info(f"profile {idx} {env.profiles[idx].name()}: (v, e, ok, reason) "
                                f"{[(r.n_err, r.n_era, r.ok, r.reason) for r in jobs[-1].results]}")
            await env.drv.submit(0, jobs)
            await env.drv.run_until_done([0])
        await self.finish()
