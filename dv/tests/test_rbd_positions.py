"""Rebuild jobs on the shipped profiles (boot RS(255,247) and RS(528,520), enterprise
RS(255,239) and RS(528,514)), every codeword's result from the model (Architecture, "Rebuild
path"): one job per erasure count e = 1..n-k, the e listed positions drawn at random from the
message region, the parity region or both in turn (the list in random order), three codewords
each with random contents at the lost symbols; the first and the last stored symbol listed
(positions n-1 and 0); e = n-k on every region mix (record flag unchecked). Lists, sources and
destinations at random byte offsets (lists at even ones), random memory latency and
backpressure. Every codeword is rebuilt: the transmitted codeword, n_errors 0, n_erasures e,
flag rebuilt."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import REBUILD_UNITS, require_units
from env.stimulus import describe_rebuild, rebuild_job, rebuild_positions

REGIONS = (("message",), ("parity",), ("message", "parity"))


def position_jobs(env, q, tag, idx):
    rng = env.rng
    prof = env.profiles[idx]
    jobs = []
    for e in range(1, prof.nk + 1):
        regions = REGIONS[e % 3]
        if regions == ("parity",) and e > prof.nk - prof.punct:
            regions = REGIONS[2]
        listed = rebuild_positions(rng, prof, e, regions)
        jobs.append(rebuild_job(env, q, tag, idx, listed, [0, 0, 0]))
        tag += 1
    # first and last stored symbol, and the other region mixes at e = n-k
    jobs.append(rebuild_job(env, q, tag, idx, [prof.n - 1, 0], [0, 0]))
    tag += 1
    rest = [i for i in range(prof.n) if i not in (prof.n - 1, 0)]
    jobs.append(rebuild_job(env, q, tag, idx, [prof.n - 1, 0] + rng.sample(rest, prof.nk - 2),
                            [0, 0]))
    tag += 1
    jobs.append(rebuild_job(env, q, tag, idx, rebuild_positions(rng, prof, prof.nk,
                                                                ("message",)), [0, 0]))
    return jobs


@pyuvm.test()
class RbdPositionsTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        env = self.env
        await self.bring_up()
        env.mem.set_stalls(prob=0.1, max_run=4)
        jobs = position_jobs(env, 0, 0x5100, 0) + position_jobs(env, 0, 0x5200, 1)
        for j in jobs:
            if any(not r.rebuilt for r in j.results):
                raise AssertionError(f"job 0x{j.tag:04x}: the model does not rebuild every "
                                     f"codeword of an error-free rebuild job")
            env.logger.info(describe_rebuild(j))
        require_units(*REBUILD_UNITS)
        await self.run_jobs(0, jobs)
        await self.finish()
