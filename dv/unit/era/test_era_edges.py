"""ers_era: directed erasure patterns on every profile of every table: none; the first
position (n-1) only; the last (0) only; both; exactly n-k (punctured included); n-k+1
(overflow); every valid lane of the first beat; every lane of a middle beat; a run across a
beat boundary; every position (overflow)."""

import pyuvm

from era_base_test import EraBaseTest
from model.rs_model import make_case, profile_sets


@pyuvm.test()
class EraEdgesTest(EraBaseTest):
    def patterns(self, prof):
        p = self.params.p
        rng = self.rng
        punct = set(range(prof.punct))
        free = [i for i in range(prof.n) if i not in punct]
        top = prof.top(p)
        first_beat = [i for i in range(top, top - p, -1) if i < prof.n and i not in punct]
        mid = prof.beats(p) // 2
        mid_beat = [prof.position(p, mid, lane) for lane in range(p)]
        # Pad lanes (positions at or above n) are not erasable: a profile of one or two beats
        # has its middle beat at the front pad (P = 32: RS(17,2), RS(40,8), RS(63,50)).
        mid_beat = [i for i in mid_beat if i < prof.n and i not in punct]
        run_start = prof.position(p, mid, p - 2)
        run = [i for i in range(run_start, run_start - 4, -1)
               if 0 <= i < prof.n and i not in punct]
        yield "none", []
        yield "first position", [prof.n - 1]
        yield "last position", [0] if 0 not in punct else []
        yield "first and last", [prof.n - 1] + ([0] if 0 not in punct else [])
        yield "exactly n-k", rng.sample(free, prof.nk - prof.punct)
        yield "n-k+1 (overflow)", rng.sample(free, prof.nk - prof.punct + 1)
        yield "first beat", first_beat
        yield "middle beat", mid_beat
        yield "run across a beat boundary", run
        yield "every position (overflow)", free

    async def body(self):
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                for name, era in self.patterns(prof):
                    case = make_case(prof, self.rng, 0, era_pos=era, check_decode=False)
                    self.send_case(case, pi, desc=name)
            await self.drain()
        self.logger.info(f"checked {self.sb.matched} codewords")
