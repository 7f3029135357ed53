"""ers_csee: real codewords at the edge of the capacity, on every profile of every table
(both fields, odd n-k, shortened, punctured, fcr values): 2v+e exactly n-k (correctable: every
errata value exact, n_err = v) and 2v+e = n-k+1 (beyond capacity: the solver result the
model's solver gives, Berlekamp-Massey on the errata syndromes, with the decision and rows the
specification gives for it), for e = p (punctured only), p+1, n-k-1, n-k and one random e of
each parity, with random stalls. sigma and omega carry a random common scale factor."""

import pyuvm

from csee_base_test import CseeBaseTest
from model.rs_model import make_case, profile_sets


@pyuvm.test()
class CseeCapacityTest(CseeBaseTest):
    async def body(self):
        rng = self.rng
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                nk, p = prof.nk, prof.punct
                es = {p, min(p + 1, nk), max(p, nk - 1), nk}
                for par in (0, 1):
                    pick = [e for e in range(p, nk + 1) if e % 2 == par]
                    if pick:
                        es.add(rng.choice(pick))
                for e in sorted(es):
                    # 2v+e = n-k when n-k-e is even, else the next v gives n-k+1; the other
                    # edge comes from e+1 or e-1 in the same set.
                    for v in sorted({(nk - e) // 2, (nk - e) // 2 + 1}):
                        if 2 * v + e > nk + 1 or v > prof.n - e:
                            continue
                        case = make_case(prof, rng, v, e - p, check_decode=False)
                        tag = f"2v+e = {2 * v + e} (n-k {nk}) table {set_name}"
                        if case.decodable:
                            self.send_case(case, pi, desc=tag)
                        else:
                            self.send_beyond(case, pi, desc=tag)
            await self.drain()
