"""ers_csee: real codewords at every erasure count e from the punctured positions up to n-k,
on every profile of every table, with v = 0, v at the capacity ((n-k-e)/2) and a random v
between: erased symbols received wrong, all received correct (value 0 to XOR there) and
mixed; every errata value exact, n_err = v, n_era = e. The erasure locator gamma is sent
unscaled while sigma and omega share a random scale factor."""

import pyuvm

from csee_base_test import CseeBaseTest
from model.rs_model import make_case, profile_sets


@pyuvm.test()
class CseeErasuresTest(CseeBaseTest):
    async def body(self):
        rng = self.rng
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                nk, p = prof.nk, prof.punct
                step = 1 if nk <= 16 else 3
                for e in list(range(p, nk + 1, step)) + [nk]:
                    cap = (nk - e) // 2
                    for v in sorted({0, cap, rng.randrange(0, cap + 1)}):
                        keep = rng.choice((0.0, 1.0, 0.5))
                        case = make_case(prof, rng, v, e - p, check_decode=False,
                                         erased_keep_prob=keep)
                        self.send_case(case, pi, desc=f"erased kept {keep}")
                await self.drain()
