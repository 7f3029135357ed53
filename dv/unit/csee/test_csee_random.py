"""ers_csee: random solver results for every table's profiles, back to back with random
valid/ready stalls on all three interfaces: decodable codewords (0..t errors, 0..n-k
erasures, punctured positions), beyond-capacity codewords through the model's
Berlekamp-Massey, locators with random valid roots and random evaluators, degree failures,
erasure overflows and locators with a root in the pad or shortened region."""

import pyuvm

from csee_base_test import CseeBaseTest
from csee_stimulus import CseeStimulus
from model.rs_model import profile_sets


@pyuvm.test()
class CseeRandomTest(CseeBaseTest):
    async def body(self):
        stim = CseeStimulus(self)
        rng = self.rng
        count = 60 if self.params.p == 16 else 40
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for _ in range(count):
                pi = rng.choice(idx)
                prof = rows[pi]
                roll = rng.random()
                if roll < 0.55:
                    self.send_case(self.random_decodable(prof), pi)
                elif roll < 0.7:
                    self.send_beyond(self.random_beyond(prof), pi)
                elif roll < 0.8:
                    d = rng.randrange(0, prof.nk + 1)
                    stim.send_roots(prof, pi, stim.valid_roots(prof, d), "random roots")
                elif roll < 0.87:
                    case = self.random_decodable(prof)
                    self.send(prof, pi, case.lam, case.omega, case.n_era + case.n_err,
                              case.n_era, fail=1, desc="degree failure")
                elif roll < 0.94:
                    case = self.random_decodable(prof)
                    self.send(prof, pi, case.lam, case.omega, case.n_era + case.n_err,
                              rng.randrange(64), overflow=1, desc="erasure overflow")
                else:
                    out = stim.pad_positions(prof) + stim.shortened_positions(prof)
                    if out:
                        d = rng.randrange(1, prof.nk + 1)
                        pos = stim.valid_roots(prof, d - 1) + [rng.choice(out)]
                        stim.send_roots(prof, pi, pos, "one root outside the valid positions")
            await self.drain()
        self.logger.info(f"checked {self.sb_dec.matched} codewords ({self.stats})")
