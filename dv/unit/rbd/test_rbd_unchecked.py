"""ers_rbd: e = n-k on every profile (the punctured positions counted): no errata syndrome is
left to check, so every codeword is rebuilt with unchecked = 1. Clean codewords get their true
values; codewords with one or two errors outside the erasures are rebuilt into the one codeword
that agrees with the received word outside the erased positions (reedsolo's erasure decoding),
as the specification's "no redundancy was left to check" implies."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets
from rbd_ref import random_positions


@pyuvm.test()
class RbdUncheckedTest(RbdBaseTest):
    covers = ("e_eq_nk",)

    async def body(self):
        rng = self.rng
        for set_name, rows in rbd_profile_sets(self.params.config).items():
            self.load_table(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                for _ in range(2):
                    entries = random_positions(prof, rng, prof.nk - prof.punct,
                                               ["message", "parity", "edge"])
                    specs = [{"n_err": 0}, {"n_err": 1}, {"n_err": rng.randint(0, 2)}]
                    rng.shuffle(specs)
                    self.add_job(pi, entries, specs=specs)
            await self.drain()
        self.outcome_figure("e = n-k")
