"""ers_era: the build stall behind a busy hold register. Short codewords (one to three beats)
with many erasures, back to back with no input or syndrome stalls, and an output that is
seldom ready: the modified-syndrome stage keeps a codeword's Gamma in the hold register while
the next codeword's locator is finished, so that locator waits in the build register (the
unit's chapter: "otherwise it waits in the build register and the build stalls") while the
codeword after it is already being read. Odd and even erasure counts, so that the last group
is a single position, a pair or an end-only group. Values are checked as in every test."""

import pyuvm

from era_base_test import EraBaseTest
from model.rs_model import Profile, make_case


@pyuvm.test()
class EraHoldStallTest(EraBaseTest):
    in_stall = 0.0
    synd_stall = 0.0
    out_ready = 0.1
    synd_delay = 0

    async def body(self):
        nk = min(8, 2 * self.params.t_max)
        rows = [Profile(8, 12, 12 - nk), Profile(10, 9, 9 - nk, fcr=3)]
        self.prof.load(rows)
        await self.engine.cycles(2)
        rng = self.rng
        for pi, prof in enumerate(rows[:self.params.n_profiles]):
            for c in range(24):
                e = nk - (c % 4) if c % 3 else rng.randrange(1, nk + 1)
                case = make_case(prof, rng, 0, era_pos=rng.sample(range(prof.n), e),
                                 check_decode=False)
                self.send_case(case, pi, desc=f"hold stall, e={e}")
        await self.drain()
        self.logger.info(f"checked {self.sb.matched} codewords")
