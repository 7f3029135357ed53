"""ers_rbd: rebuild codewords with ctx.discard (a failed or aborted job) among rebuilt and
fallen-back codewords of the same jobs: each discarded one leaves on kes unchanged, with no
row and no decision, in stream order; its neighbours are unaffected."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets
from rbd_ref import random_positions


@pyuvm.test()
class RbdDiscardTest(RbdBaseTest):
    covers = ("discard", "rebuilt")

    async def body(self):
        rng = self.rng
        count = 16 if self.params.p == 16 else 12
        for set_name, rows in rbd_profile_sets(self.params.config).items():
            self.load_table(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for _ in range(count):
                pi = rng.choice(idx)
                prof = rows[pi]
                e = rng.randrange(prof.punct, prof.nk + 1)
                entries = random_positions(prof, rng, e - prof.punct)
                specs = []
                for _ in range(rng.randint(2, 5)):
                    n_err = 1 if (e < prof.nk and rng.random() < 0.2) else 0
                    specs.append({"n_err": n_err, "discard": int(rng.random() < 0.4)})
                self.add_job(pi, entries, specs=specs)
            await self.drain()
        self.outcome_figure("discard")
