"""ers_rbd: bad position lists of every kind on every profile where the kind exists: an entry
at or above n, an entry below p (a punctured position), an entry with bits 15:10 set, a
repeated position; the defect at a random place of a list of 1..n-k-p entries. Each such job
gets one jobfail pulse (CPL_BAD_LIST, its slot) before any of its codewords leaves, and its
codewords (clean, with errors, discarded) leave on kes unchanged with no row and no decision.
Good jobs follow, some on the same slot, and are rebuilt."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets
from rbd_ref import BAD_KINDS, bad_list, random_positions


@pyuvm.test()
class RbdBadListTest(RbdBaseTest):
    covers = ("bad_range_high", "bad_range_low", "bad_high_bits", "bad_repeat", "bad_list",
              "rebuilt")

    async def body(self):
        rng = self.rng
        for set_name, rows in rbd_profile_sets(self.params.config).items():
            self.load_table(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                room = prof.nk - prof.punct
                for kind in BAD_KINDS:
                    if kind == "range_low" and prof.punct == 0:
                        continue
                    lo = 2 if kind == "repeat" else 1
                    if room < lo:
                        continue
                    for _ in range(2):
                        entries = bad_list(prof, rng, kind, rng.randint(lo, room))
                        specs = [{"n_err": rng.choice([0, 0, 1])} for _ in
                                 range(rng.randint(1, 3))]
                        if rng.random() < 0.3:
                            specs[0]["discard"] = 1
                        job = self.add_job(pi, entries, specs=specs)
                        if rng.random() < 0.5:
                            good = random_positions(prof, rng, rng.randint(0, room))
                            self.add_job(pi, good, specs=[None], slot=job.slot)
            await self.drain()
        self.outcome_figure("bad lists")
