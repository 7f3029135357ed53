"""ers_rbd: every erasure count e from 1 (or the punctured count p) to n-k on every profile of
every table, listed positions at random with one in the message, one in the parity region and
one at an edge (n-1 or p) where the count allows, the punctured positions p-1..0 added by the
unit; one or two clean codewords per job, random valid/ready stalls everywhere. Each codeword is
rebuilt: skip token, its rows and values, one decision (unchecked at e = n-k)."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets
from rbd_ref import random_positions


@pyuvm.test()
class RbdEveryETest(RbdBaseTest):
    covers = ("rebuilt", "e_eq_nk", "rebuilt_punct")

    async def body(self):
        for set_name, rows in rbd_profile_sets(self.params.config).items():
            self.load_table(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                for e in range(max(1, prof.punct), prof.nk + 1):
                    entries = random_positions(prof, self.rng, e - prof.punct,
                                               ["message", "parity", "edge"])
                    self.add_job(pi, entries, specs=[None] * self.rng.randint(1, 2))
            await self.drain()
        self.outcome_figure("every e")
