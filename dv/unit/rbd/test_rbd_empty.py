"""ers_rbd: rebuild jobs with an empty list on the profiles without puncturing (e = 0, one
plist transfer with en = 0 and last): a codeword with zero syndromes is rebuilt with one
all-zero row 0 (last) and a decision with n_era = 0; a codeword with 1..n-k errors falls back
(passes unchanged, no row, no decision)."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets


@pyuvm.test()
class RbdEmptyTest(RbdBaseTest):
    covers = ("e0", "fallback")

    async def body(self):
        rng = self.rng
        for set_name, rows in rbd_profile_sets(self.params.config).items():
            self.load_table(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                if prof.punct:
                    continue
                for _ in range(3):
                    specs = [{"n_err": 0}, {"n_err": 0}, {"n_err": rng.randint(1, prof.nk)}]
                    rng.shuffle(specs)
                    self.add_job(pi, [], specs=specs)
            await self.drain()
        self.outcome_figure("e = 0")
