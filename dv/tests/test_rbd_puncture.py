"""Rebuild jobs on punctured and shortened profiles written through the profile registers (as
the decode tests of punctured codes do: enterprise profiles 2 and 3, GF(2^8) RS(240,224) p = 4
fcr = 1 and GF(2^10) RS(600,580) p = 3 fcr = 5; boot profiles 0 and 1 rewritten, RS(240,232)
p = 2 fcr = 1 and RS(600,593) p = 3 fcr = 5, odd n-k). The engine adds the p punctured
positions to the list, so e = n_list + p: one job per n_list = 0..n-k-p (n_list = 0: the
punctured positions alone, no list read), positions at random in the message and the
transmitted parity, the lowest listable position p and the first stored symbol n-1 listed;
n_list = n-k-p (e = n-k, unchecked); a fallback job (one extra error beside n_list = 1, and
errors past the radius). Expected outputs and records from the model; random offsets and
backpressure."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import REBUILD_UNITS, require_units
from env.stimulus import describe_rebuild, rebuild_job, rebuild_positions
from model.top_model import Profile

PROFILES = {
    "enterprise": {2: Profile(0, 240, 224, fcr=1, punct=4), 3: Profile(1, 600, 580, fcr=5,
                                                                         punct=3)},
    "boot": {0: Profile(0, 240, 232, fcr=1, punct=2), 1: Profile(1, 600, 593, fcr=5, punct=3)},
}
# Wide: the enterprise profiles; at P = 32 RS(240,224) has a front pad of 16 lanes and
# RS(600,580) one of 8, with the punctured placeholders in the last beat.
PROFILES["wide"] = PROFILES["enterprise"]


@pyuvm.test()
class RbdPunctureTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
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
        tag = 0x5300
        for idx, prof in profs.items():
            room = prof.nk - prof.punct
            for n_list in range(room + 1):
                listed = rebuild_positions(rng, prof, n_list)
                jobs.append(rebuild_job(env, 0, tag, idx, listed, [0, 0]))
                tag += 1
            jobs.append(rebuild_job(env, 0, tag, idx, [prof.punct, prof.n - 1], [0, 0, 0]))
            tag += 1
            v = (room - 1) // 2
            jobs.append(rebuild_job(env, 0, tag, idx, rebuild_positions(rng, prof, 1),
                                    [0, 1, v, v + 1, 0]))
            tag += 1
        for j in jobs:
            env.logger.info(describe_rebuild(j))
        require_units(*REBUILD_UNITS)
        await self.run_jobs(0, jobs)
        await self.finish()
