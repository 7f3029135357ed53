"""ers_kes_bank: every erasure count e from the punctured count to n-k on every profile of
every table, back to back with random valid/ready stalls on both sides: for each e a random
decodable case, one at 2v+e = n-k (or n-k-1 when the parity does not allow n-k), one at
2v+e = n-k+1 (or n-k+2), beyond capacity: the verdict of the independent Berlekamp-Massey
recursion, and with fail = 0 its locator and evaluator. Erased symbols are kept correct at
random (make_case), so erasures on correct symbols occur for every e."""

import pyuvm

from kes_base_test import KesBaseTest
from model.rs_model import make_case, profile_sets


@pyuvm.test()
class KesEveryETest(KesBaseTest):
    async def body(self):
        rng = self.rng
        fails = 0
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                for e in range(prof.punct, prof.nk + 1):
                    free = prof.nk - e
                    cases = [(rng.randrange(0, free // 2 + 1), "random v"),
                             (free // 2, "2v+e at capacity")]
                    if e < prof.nk:
                        cases.append((min(free // 2 + 1, prof.n - e), "2v+e beyond capacity"))
                    for v, tag in cases:
                        case = make_case(prof, rng, v, e - prof.punct,
                                         check_decode=rng.random() < 0.2)
                        fails += not case.decodable
                        self.send_case(case, pi, desc=f"e={e} {tag} table {set_name}")
                await self.drain()
        self.logger.info(f"checked {self.sb.matched} codewords ({fails} beyond capacity)")
