"""ers_kes_bank: for every profile of every table and every e, the two sides of the capacity
edge: the most errors that are still correctable (2v+e = n-k, or n-k-1 when the parity does
not allow n-k; full checks of sigma, gamma and omega; odd n-k included) and one error more
(2v+e = n-k+1 or n-k+2: beyond capacity, the verdict of the independent Berlekamp-Massey
recursion), punctured positions counted as erasures."""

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
                    edge = (prof.nk - e) // 2
                    for v in (edge, edge + 1):
                        v = min(v, prof.n - e)
                        tag = f"2v+e = {2 * v + e}, n-k = {prof.nk}"
                        case = make_case(prof, rng, v, e - prof.punct,
                                         check_decode=rng.random() < 0.5)
                        self.send_case(case, pi, desc=f"{tag} table {set_name}")
                await self.drain()
        self.logger.info(f"checked {self.sb.matched} codewords")
