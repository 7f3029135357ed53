"""ers_csee: random solver results for every table's profiles, back to back with random
valid/ready stalls on all three interfaces: decodable codewords (0..t errors, 0..n-k
erasures, punctured positions, erasures on correct symbols), words past the radius through
the model's solver (wrong sigma: flags, root count or miscorrection), error locators with
random valid roots and random evaluators, random polynomials as sigma, degree failures,
erasure overflows, a sigma root in the pad or shortened region and a sigma root at an
erasure position (a double root of psi)."""

import pyuvm

from csee_base_test import CseeBaseTest
from csee_stimulus import CseeStimulus
from model.rs_model import erasure_locator, profile_sets


@pyuvm.test()
class CseeRandomTest(CseeBaseTest):
    async def body(self):
        stim = CseeStimulus(self)
        rng = self.rng
        count = 60 if self.params.p >= 16 else 40
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for _ in range(count):
                pi = rng.choice(idx)
                prof = rows[pi]
                gf = prof.gf
                roll = rng.random()
                e = rng.randrange(prof.punct, prof.nk + 1)
                dmax = stim.max_deg(prof, e)
                if roll < 0.36:
                    self.send_case(self.random_decodable(prof), pi)
                elif roll < 0.42:
                    self.send_case(self.random_decodable(prof, keep=1.0), pi,
                                   desc="erased symbols all correct")
                elif roll < 0.54:
                    self.send_beyond(self.random_beyond(prof), pi)
                elif roll < 0.64:
                    d = rng.randrange(0, dmax + 1)
                    stim.send_roots(prof, pi, stim.valid_roots(prof, d), "random roots")
                elif roll < 0.70:
                    d = rng.randrange(0, dmax + 1)
                    # sigma[0] nonzero, as every solver result has it (x = 0 is no X^-1)
                    sigma = [gf.rand_nonzero(rng)] + \
                        [rng.randrange(gf.size) for _ in range(d - 1)] + [gf.rand_nonzero(rng)]
                    sigma = sigma[:d + 1]
                    era = stim.erasures(prof, e)
                    self.send(prof, pi, sigma, erasure_locator(prof, era),
                              stim.random_omega(prof), d, e, desc="random polynomial sigma")
                elif roll < 0.77:
                    self.send_loc(prof, pi, self.loc_with_fail(self.random_decodable(prof)),
                                  desc="degree failure")
                elif roll < 0.84:
                    self.send_overflow(prof, pi, fail=int(rng.random() < 0.3))
                elif roll < 0.92:
                    out = stim.pad_positions(prof) + stim.shortened_positions(prof)
                    if out and dmax >= 1:
                        d = rng.randrange(1, dmax + 1)
                        pos = stim.valid_roots(prof, d - 1) + [rng.choice(out)]
                        stim.send_roots(prof, pi, pos, "one root outside the valid positions")
                else:
                    e = max(e, 1)
                    dmax = stim.max_deg(prof, e)
                    if e >= 1 and dmax >= 1:
                        era = stim.erasures(prof, e)
                        d = rng.randrange(1, dmax + 1)
                        pos = stim.valid_roots(prof, d - 1, avoid=era) + [rng.choice(era)]
                        stim.send_roots(prof, pi, pos, "sigma root at an erasure", era=era)
            await self.drain()
