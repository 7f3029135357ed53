"""ers_rbd: e < n-k with one and with several (2..n-k-e) errors outside the erased positions
beside clean codewords of the same job, on every profile: the spare errata syndromes are not
all zero, so the codeword leaves on kes unchanged (fallback to the errors-and-erasures path),
with no errata row and no decision; the clean ones of the job are rebuilt."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets
from rbd_ref import random_positions


@pyuvm.test()
class RbdFallbackTest(RbdBaseTest):
    covers = ("fallback", "fallback_multi", "rebuilt")

    async def body(self):
        rng = self.rng
        for set_name, rows in rbd_profile_sets(self.params.config).items():
            self.load_table(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                for _ in range(4):
                    e = rng.randrange(prof.punct, prof.nk)
                    entries = random_positions(prof, rng, e - prof.punct,
                                               ["message", "parity"])
                    room = prof.nk - e
                    specs = [{"n_err": 0}, {"n_err": 1}, {"n_err": rng.randint(1, room)}]
                    if room >= 2:
                        specs.append({"n_err": rng.randint(2, room)})
                    rng.shuffle(specs)
                    self.add_job(pi, entries, specs=specs)
            await self.drain()
        self.outcome_figure("fallback")
