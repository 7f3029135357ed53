"""The solver bank at full load: a profile with n-k = 2*T_MAX (enterprise RS(255,223), t = 16,
in profile 2; boot RS(255,247) rewritten into profile 0), written through the registers.
A job of 24 back-to-back codewords with exactly t errors each (both enterprise solvers busy)
while the W channel is stalled for long stretches (up to 150 cycles); then a job whose
codewords alternate between erasure overflow (no solver work) and full-length solver work (t
errors, or errors and bitmap erasures at 2v+e = n-k), which must still be released in order.
Every codeword's data and record from the model."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import decode_job, decode_job_era, errata
from model.top_model import Profile


@pyuvm.test()
class DecPairedSolversTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        await self.bring_up()
        t_max = env.params["T_MAX"]
        idx = 2 if env.params["N_PROFILES"] > 2 else 0
        prof = Profile(0, 255, 255 - 2 * t_max, fcr=rng.randrange(256))
        if not await env.drv.set_profile(idx, prof):
            raise AssertionError(f"{prof.name()} refused by the commit check")
        env.profiles[idx] = prof
        t, nk = prof.t, prof.nk
        env.mem.set_stalls(prob=0.03, max_run=150, channels=("w",))
        full = decode_job(env, 0, 0x5A0, idx, [t] * 24, 0, 0)
        await env.drv.submit(0, [full])
        await env.drv.run_until_done([0])
        env.mem.set_stalls(prob=0.02, max_run=100, channels=("w",))
        cases = []
        for c in range(16):
            if c % 2 == 0:
                cases.append(errata(rng, prof, rng.randrange(2), nk + 1 + rng.randrange(8)))
            elif c % 4 == 1:
                cases.append(errata(rng, prof, t, 0))
            else:
                v = rng.randint(1, t - 1)
                cases.append(errata(rng, prof, v, nk - 2 * v))
        alt = decode_job_era(env, 0, 0x5A1, idx, cases, 3, 7, 1)
        env.logger.info(f"alternating job: (v, e, ok, reason) "
                        f"{[(r.n_err, r.n_era, r.ok, r.reason) for r in alt.results]}")
        await env.drv.submit(0, [alt])
        await self.finish()
