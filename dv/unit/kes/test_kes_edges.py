"""ers_kes_bank: directed cases on every profile: no errata (sigma a constant, omega zero
unless punctured, sig_deg 0); one error; erasures only (e = n-k, v = 0: sigma a constant,
omega the coefficients n-k.. of Gamma*S); erasures flagged on correct symbols (in gamma, not in
sigma), alone and with errors; errata at the first and last positions; overflow between
decodable codewords; a word with as many errors as symbols can hold (far beyond capacity).
First the bench's checks are run on a scratch RiBM's results (kes_ref.self_test): they must
accept those and reject the errata locator in place of sigma, a missing gamma, a wrong omega
scale and a success with a wrong locator."""

import pyuvm

from kes_base_test import KesBaseTest
from kes_ref import self_test
from model.rs_model import make_case, profile_sets


@pyuvm.test()
class KesEdgesTest(KesBaseTest):
    async def body(self):
        rng = self.rng
        if not self_test(count=60, seed=rng.randrange(1 << 30), log=self.logger.info):
            self.engine.error("the bench's result checks failed their self-test")
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                free = prof.nk - prof.punct
                self.send_case(make_case(prof, rng, 0, 0), pi, desc="no errors")
                if free >= 2:
                    self.send_case(make_case(prof, rng, 1, 0), pi, desc="one error")
                self.send_case(make_case(prof, rng, 0, free), pi, desc="erasures only, e = n-k")
                self.send_overflow(prof, pi)
                self.send_case(make_case(prof, rng, 0, free, erased_keep_prob=1.0), pi,
                               desc="e = n-k, every erased symbol correct")
                e_half = free // 2
                self.send_case(make_case(prof, rng, (free - e_half) // 2, e_half,
                                         erased_keep_prob=1.0), pi,
                               desc="errors at capacity with correct erased symbols")
                self.send_case(make_case(prof, rng, (free - e_half) // 2 + 1, e_half,
                                         erased_keep_prob=1.0, check_decode=False), pi,
                               desc="one error beyond capacity, correct erased symbols")
                if free >= 4:
                    self.send_case(make_case(prof, rng, 1, era_pos=[0],
                                             err_pos=[prof.n - 1]), pi,
                                   desc="error at n-1, erasure at 0")
                    self.send_case(make_case(prof, rng, 1, era_pos=[prof.n - 1],
                                             err_pos=[prof.punct]), pi,
                                   desc="erasure at n-1, error at the lowest unpunctured")
                self.send_case(make_case(prof, rng, prof.n - prof.punct, 0, check_decode=False),
                               pi, desc="every symbol in error")
            await self.drain()
        self.logger.info(f"checked {self.sb.matched} codewords")
