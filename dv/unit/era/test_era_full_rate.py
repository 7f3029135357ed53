"""ers_era: back-to-back codewords with no stalls, the syndromes 2 cycles after the last beat
(the syndrome computer's budget) and the output always ready. For every profile of the main
table, a batch with the punctured erasures only (none for p = 0), one with e = n-k and one
with random e. The architecture gives the unit an initiation interval of at most
max(B, ceil((n-k)/2)) cycles for every e (B beats per codeword, two roots per cycle), so that
it never throttles the input where the solvers do not set the pace: every interval between
the first beats of consecutive codewords of a batch must be within it (a longer one fails the
test). Figures: input beats per cycle, e = 0 pass-through latency against the architecture's
1 cycle, and the latency for e > 0. Values are checked as in every test."""

import pyuvm

from era_base_test import EraBaseTest
from model.rs_model import make_case, profile_sets


@pyuvm.test()
class EraFullRateTest(EraBaseTest):
    in_stall = 0.0
    synd_stall = 0.0
    out_ready = 1.0
    synd_delay = 0
    batch = 8

    async def run_batch(self, prof, pi, label, pick_e):
        p = self.params.p
        start = len(self.src.sent)
        for _ in range(self.batch):
            e = pick_e(prof)
            self.send_case(make_case(prof, self.rng, 0, e - prof.punct, check_decode=False), pi)
        await self.drain()
        firsts = [c for c, item in self.src.sent[start:] if item["sof"]]
        fires = [c for c, _ in self.src.sent[start:]]
        beats = self.batch * prof.beats(p)
        span = fires[-1] - fires[0] + 1
        bound = max(prof.beats(p), -(-prof.nk // 2))
        worst = max(b - a for a, b in zip(firsts, firsts[1:]))
        self.figure(f"era P={p} full rate, {prof.name}, {label}: {beats} beats in {span} "
                    f"cycles ({beats / span:.3f} beats/cycle), longest codeword interval "
                    f"{worst} cycles (bound max(B, ceil((n-k)/2)) = {bound})")
        if worst > bound:
            gaps = [b - a for a, b in zip(firsts, firsts[1:])]
            self.engine.error(f"full rate, {prof.name}, {label}: codeword interval {worst} "
                              f"cycles, over the initiation interval bound {bound} (intervals "
                              f"{gaps})")

    async def body(self):
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        for pi in self.prof.valid_indices():
            prof = rows[pi]
            await self.run_batch(prof, pi, "e = p (punctured only)", lambda prof: prof.punct)
            await self.run_batch(prof, pi, "e = n-k", lambda prof: prof.nk)
            await self.run_batch(prof, pi, "random e",
                                 lambda prof: self.rng.randrange(prof.punct, prof.nk + 1))
        self.report_latency("full rate")
