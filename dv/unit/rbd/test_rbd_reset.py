"""ers_rbd: synchronous reset in the middle of traffic (lists part way, constants being
computed, codewords waiting, rows and decisions pending), three times; after each reset fresh
jobs with new lists on the same slots must be exact, and nothing from before the reset may
appear on any output."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets
from rbd_ref import bad_list, random_positions


@pyuvm.test()
class RbdResetTest(RbdBaseTest):
    covers = ("rebuilt", "bad_list")

    def random_jobs(self, count):
        rng = self.rng
        for _ in range(count):
            pi = rng.choice(self.prof.valid_indices())
            prof = self.rows[pi]
            room = prof.nk - prof.punct
            if rng.random() < 0.15:
                entries = bad_list(prof, rng, "high_bits", rng.randint(1, room))
            else:
                entries = random_positions(prof, rng, rng.randint(0, room))
            e = len(entries) + prof.punct
            specs = [{"n_err": 1 if (e < prof.nk and rng.random() < 0.2) else 0}
                     for _ in range(rng.randint(1, 3))]
            self.add_job(pi, entries, specs=specs)

    async def body(self):
        rows = list(rbd_profile_sets(self.params.config).values())[0]
        self.load_table(rows)
        await self.engine.cycles(2)
        for _ in range(3):
            self.random_jobs(6)
            await self.engine.cycles(self.rng.randrange(20, 150))
            self.flush_all()
            await self.engine.apply_reset(self.rng.randrange(1, 5))
            self.random_jobs(8)
            await self.drain()
        self.outcome_figure("reset")
