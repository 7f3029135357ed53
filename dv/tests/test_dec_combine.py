"""Combine-and-decode of two and three copies (profile 0: boot RS(255,247), enterprise
RS(255,239); and profile 1 in GF(2^10)): a symbol wrong in one copy of three is outvoted; two
copies agreeing on a wrong symbol give that symbol (an error for the decoder); where all three
differ, and wherever two copies disagree, the symbol is an erasure; with and without an erasure
bitmap (OR of the bitmap and the disagreements); copies at different byte alignments; the memory
returns the copies' read bursts out of order and interleaved between IDs (random per-burst
latency). Expected output and records from the model's vote and decision."""

import pyuvm

from env.axi_reorder import ReorderReads
from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import combine_job, three_copies, two_copies


@pyuvm.test()
class DecCombineTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        reorder = ReorderReads(env.mem, env.dut.core_clk, env.clk.core_ps, env.seed ^ 0x0DE,
                               max_latency=40)
        await self.bring_up()
        env.mem.set_stalls(prob=0.1, max_run=3, channels=("r", "w", "aw", "b"))
        p0, p1 = env.profiles[0], env.profiles[1]
        nk, t = p0.nk, p0.t
        three = [
            three_copies(rng, p0, 40, 0, 0),  # majority everywhere
            three_copies(rng, p0, 20, t, 0),  # two agree on a wrong symbol: t errors
            three_copies(rng, p0, 10, 0, nk, zero_right=nk // 2),  # no two agree: n-k erasures
            three_copies(rng, p0, 10, t // 2, nk - 2 * (t // 2)),  # 2v+e = n-k
            three_copies(rng, p0, 10, t // 2, nk + 1 - 2 * (t // 2)),  # 2v+e = n-k+1
            three_copies(rng, p0, 0, 0, nk + 1),  # overflow
            three_copies(rng, p0, 5, 1, 2),
        ]
        two = [two_copies(rng, p0, nk, 0), two_copies(rng, p0, nk - 2, 1),
               two_copies(rng, p0, 2, t - 1), two_copies(rng, p0, nk + 1, 0),
               two_copies(rng, p0, 3, t // 2)]
        bm3 = [three_copies(rng, p0, 8, 1, 2), three_copies(rng, p0, 8, 0, nk - 4),
               three_copies(rng, p0, 8, 1, nk - 5)]
        bmaps3 = [[s for s in rng.sample(range(p0.stored), 8)] for _ in bm3]
        bm3[1][0][bmaps3[1][0]] = 1  # a flagged symbol wrong in copy 0 only
        bm2 = [two_copies(rng, p0, 3, 0), two_copies(rng, p0, nk - 6, 1)]
        bmaps2 = [rng.sample(range(p0.stored), 4) for _ in bm2]
        g10 = [three_copies(rng, p1, 20, 1, p1.nk - 3), three_copies(rng, p1, 10, p1.t, 0)]
        jobs = [combine_job(env, 0, 0xC00, 0, three, misalign=(0, 5, 13)),
                combine_job(env, 0, 0xC01, 0, two, misalign=(7, 0, None), dst_misalign=3),
                combine_job(env, 0, 0xC02, 0, bm3, bmaps3, misalign=(1, 2, 3),
                            bmp_misalign=9),
                combine_job(env, 0, 0xC03, 0, bm2, bmaps2, misalign=(15, 9, None),
                            dst_misalign=1, bmp_misalign=0),
                combine_job(env, 0, 0xC04, 1, g10, misalign=(3, 0, 11), dst_misalign=5)]
        for j in jobs:
            env.logger.info(f"job 0x{j.tag:04x} {j.prof.name()}, {j.desc.copies} copies: "
                            f"(v, e, ok, reason) "
                            f"{[(r.n_err, r.n_era, r.ok, r.reason) for r in j.results]}")
        await env.drv.submit(0, jobs)
        await self.finish()
        env.logger.info(f"{reorder.reordered} read bursts returned ahead of an older one")
        if reorder.reordered == 0:
            raise AssertionError("no read burst was returned out of order")
