"""ers_rbd: codewords of decode jobs (ctx.rebuild = 0, random solver-input payloads, overflow
among them) interleaved codeword by codeword with the codewords of rebuild jobs on other slots,
and whole decode jobs between rebuild jobs: every decode codeword leaves on kes unchanged, in
stream order, with no row and no decision; the rebuild codewords around them are rebuilt or
fall back as their syndromes say."""

import pyuvm

from rbd_base_test import JOB_SLOTS, RbdBaseTest, rbd_profile_sets
from rbd_ref import random_positions


@pyuvm.test()
class RbdInterleaveTest(RbdBaseTest):
    covers = ("pass", "rebuilt", "fallback")

    async def body(self):
        rng = self.rng
        count = 24 if self.params.p == 16 else 16
        for set_name, rows in rbd_profile_sets(self.params.config).items():
            self.load_table(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for _ in range(count):
                prof_r = rng.choice(idx)
                prof = rows[prof_r]
                e = rng.randrange(prof.punct, prof.nk + 1)
                entries = random_positions(prof, rng, e - prof.punct)
                slot_r, slot_d = rng.sample(range(JOB_SLOTS), 2)
                if rng.random() < 0.3:
                    # a whole decode job, then the rebuild job
                    dec = self.new_job(rng.choice(idx), rebuild=False, slot=slot_d)
                    n_dec = rng.randint(1, 4)
                    for k in range(n_dec):
                        self.add_cw(dec, last_cw=int(k == n_dec - 1))
                    self.add_job(prof_r, entries, specs=[None] * rng.randint(1, 3),
                                 slot=slot_r)
                    continue
                job = self.new_job(prof_r, entries, slot=slot_r)
                dec = self.new_job(rng.choice(idx), rebuild=False, slot=slot_d)
                n_rbd = rng.randint(2, 5)
                n_dec = rng.randint(2, 6)
                order = ["r"] * n_rbd + ["d"] * n_dec
                rng.shuffle(order)
                k_r = k_d = 0
                for who in order:
                    if who == "r":
                        k_r += 1
                        n_err = 1 if (e < prof.nk and rng.random() < 0.2) else 0
                        self.add_cw(job, n_err=n_err, last_cw=int(k_r == n_rbd))
                    else:
                        k_d += 1
                        self.add_cw(dec, last_cw=int(k_d == n_dec))
            await self.drain()
        self.outcome_figure("interleave")
