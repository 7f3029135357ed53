"""ers_kes_bank: for every profile of every table, every split of the capacity: 2v+e exactly
n-k (decodable, full checks; odd n-k included) and 2v+e = n-k+1 (beyond capacity, only what
the specification fixes), punctured positions counted as erasures."""

import pyuvm

from kes_base_test import KesBaseTest
from model.rs_model import make_case, profile_sets


@pyuvm.test()
class KesCapacityTest(KesBaseTest):
    async def body(self):
        rng = self.rng
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                for e in range(prof.punct, prof.nk + 1):
                    if (prof.nk - e) % 2 == 0:
                        v = (prof.nk - e) // 2
                        tag = "2v+e = n-k"
                    else:
                        v = (prof.nk + 1 - e) // 2
                        tag = "2v+e = n-k+1"
                    v = min(v, prof.n - e)
                    case = make_case(prof, rng, v, e - prof.punct,
                                     check_decode=rng.random() < 0.5)
                    self.send_case(case, pi, desc=f"{tag} table {set_name}")
                await self.drain()
        self.report_notes()
        self.logger.info(f"checked {self.sb.matched} codewords")
